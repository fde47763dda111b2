// Pooled HBM controller top level: host ports, stacks, rebalancer and registers.
module hbc_top
  import hbc_pkg::*;
#(
    parameter int unsigned AXI_ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4 HOST PORTS
    input  logic [NUM_PORTS-1:0]                 s_axi_awvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_awready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_awid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [NUM_PORTS-1:0][           7:0] s_axi_awlen,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awsize,
    input  logic [NUM_PORTS-1:0][           1:0] s_axi_awburst,
    input  logic [NUM_PORTS-1:0]                 s_axi_awlock,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awcache,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awprot,
    input  logic [NUM_PORTS-1:0]                 s_axi_wvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_wready,
    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic [NUM_PORTS-1:0]                 s_axi_wlast,
    output logic [NUM_PORTS-1:0]                 s_axi_bvalid,
    input  logic [NUM_PORTS-1:0]                 s_axi_bready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_bid,
    output logic [NUM_PORTS-1:0][           1:0] s_axi_bresp,
    input  logic [NUM_PORTS-1:0]                 s_axi_arvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_arready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_arid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [NUM_PORTS-1:0][           7:0] s_axi_arlen,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_arsize,
    input  logic [NUM_PORTS-1:0][           1:0] s_axi_arburst,
    input  logic [NUM_PORTS-1:0]                 s_axi_arlock,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arcache,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_arprot,
    output logic [NUM_PORTS-1:0]                 s_axi_rvalid,
    input  logic [NUM_PORTS-1:0]                 s_axi_rready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata,
    output logic [NUM_PORTS-1:0][           1:0] s_axi_rresp,
    output logic [NUM_PORTS-1:0]                 s_axi_rlast,

    // APB REGISTER PORT
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // STACK SIDEBAND
    input logic [NUM_STACKS-1:0][7:0] hbm_temp,
    input logic [NUM_STACKS-1:0]      hbm_phy_ready,

    // PER-PC COMMAND AND DATA
    output logic [NUM_PCS-1:0]                  hbm_row_valid,
    output logic [NUM_PCS-1:0][            2:0] hbm_row_cmd,
    output logic [NUM_PCS-1:0][     BANK_W-1:0] hbm_row_bank,
    output logic [NUM_PCS-1:0][      ROW_W-1:0] hbm_row_addr,
    output logic [NUM_PCS-1:0]                  hbm_col_valid,
    output logic [NUM_PCS-1:0]                  hbm_col_write,
    output logic [NUM_PCS-1:0][     BANK_W-1:0] hbm_col_bank,
    output logic [NUM_PCS-1:0][      COL_W-1:0] hbm_col_addr,
    output logic [NUM_PCS-1:0]                  hbm_wdata_valid,
    output logic [NUM_PCS-1:0][     BEAT_W-1:0] hbm_wdata,
    output logic [NUM_PCS-1:0][BEAT_STRB_W-1:0] hbm_wdata_strb,
    input  logic [NUM_PCS-1:0]                  hbm_rdata_valid,
    input  logic [NUM_PCS-1:0][     BEAT_W-1:0] hbm_rdata,

    output logic irq
);

  localparam int unsigned NUM_MAPS = 2 * NUM_PORTS + 1;
  localparam int unsigned NUM_EPOCH_SRC = NUM_MAPS + NUM_STACKS;
  localparam int unsigned MIG_MAP = 2 * NUM_PORTS;
  localparam int unsigned TOTAL_LANES = NUM_STACKS * NUM_LANES;

  // RESET
  logic rst_core_n;

  hbc_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_core_n)
  );

  // CONFIGURATION
  hbc_timing_t                                                              cfg_timing;
  hbc_refresh_cfg_t                                                         cfg_refresh;
  hbc_sched_cfg_t                                                           cfg_sched;
  hbc_rebal_cfg_t                                                           cfg_rebal;
  hbc_extent_t       [    NUM_PORTS-1:0][HOST_GRANULES-1:0]                 cfg_extent;
  hbc_owner_t        [ DEV_GRANULES-1:0]                                    cfg_owner;
  hbc_region_cfg_t   [  NUM_REGIONS-1:0]                                    cfg_region;
  hbc_region_stack_t [  NUM_REGIONS-1:0][   NUM_STACKS-1:0]                 cfg_region_stack;
  hbc_table_entry_t  [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0]                 cfg_cur_table;
  hbc_table_entry_t  [TABLE_ENTRIES-1:0]                                    cfg_stage_table;
  logic              [     REGION_W-1:0]                                    cfg_mig_region;

  // REBALANCER AND MIGRATION
  logic                                                                     regs_mig_sw_start;
  hbc_table_wr_t                                                            rebal_regs_table_wr;
  logic                                                                     rebal_mig_auto_start;
  logic                                                                     rebal_regs_noslot;
  logic              [   NUM_STACKS-1:0]                                    rebal_hot;
  logic              [   NUM_STACKS-1:0][              7:0]                 rebal_temp_sync;
  hbc_mig_state_t                                                           mig_state;
  logic                                                                     mig_busy;
  logic                                                                     mig_swap;
  logic                                                                     mig_evt_line;
  logic                                                                     mig_evt_done;
  logic                                                                     mig_evt_refused;
  logic              [              1:0]                                    mig_err_code;
  logic              [     BUCKET_W-1:0]                                    mig_bucket;
  logic              [       BOFF_W-1:0]                                    mig_ptr;
  logic              [NUM_EPOCH_SRC-1:0][              1:0]                 epoch_busy;

  // INGRESS TO MAP
  logic              [     NUM_MAPS-1:0]                                    map_in_valid;
  logic              [     NUM_MAPS-1:0]                                    map_in_ready;
  hbc_line_req_t     [     NUM_MAPS-1:0]                                    map_in_req;
  hbc_wline_t        [     NUM_MAPS-1:0]                                    map_in_line;
  logic              [     NUM_MAPS-1:0]                                    map_err_valid;
  logic              [     NUM_MAPS-1:0][        TAG_W-1:0]                 map_err_tag;
  logic                                                                     mig_map_use_staging;

  // MAP TO ROUTER
  logic              [  NUM_PORTS*2-1:0][   NUM_STACKS-1:0]                 map_out_valid;
  logic              [  NUM_PORTS*2-1:0][   NUM_STACKS-1:0]                 map_out_ready;
  logic              [   NUM_STACKS-1:0][              1:0]                 mig_out_valid;
  logic              [   NUM_STACKS-1:0][              1:0]                 mig_out_ready;
  hbc_mem_req_t      [     NUM_MAPS-1:0]                                    map_out_req;
  hbc_wline_t        [     NUM_MAPS-1:0]                                    map_out_line;

  // ROUTER PORTS
  logic              [   NUM_STACKS-1:0][       NUM_CH-1:0]                 router_in_valid;
  logic              [   NUM_STACKS-1:0][       NUM_CH-1:0]                 router_in_ready;
  hbc_mem_req_t      [   NUM_STACKS-1:0][       NUM_CH-1:0]                 router_in_req;
  hbc_wline_t        [   NUM_STACKS-1:0][       NUM_CH-1:0]                 router_in_line;
  logic              [   NUM_STACKS-1:0][       NUM_CH-1:0]                 router_adm_valid;
  logic              [   NUM_STACKS-1:0][       NUM_CH-1:0][     TAG_W-1:0] router_adm_tag;
  logic              [    NUM_PORTS-1:0][   NUM_STACKS-1:0]                 ingress_adm_rd_valid;
  logic              [    NUM_PORTS-1:0][   NUM_STACKS-1:0]                 ingress_adm_valid;
  logic              [    NUM_PORTS-1:0][   NUM_STACKS-1:0][     TAG_W-1:0] ingress_adm_tag;
  logic              [   NUM_STACKS-1:0]                                    mig_adm_rd_valid;
  logic              [   NUM_STACKS-1:0][        TAG_W-1:0]                 mig_adm_rd_tag;
  logic              [   NUM_STACKS-1:0]                                    mig_adm_wr_valid;
  logic              [   NUM_STACKS-1:0][        TAG_W-1:0]                 mig_adm_wr_tag;

  // ROUTER, SCHEDULERS AND LANES
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_enq_valid;
  hbc_pc_req_t       [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_enq_req;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_credit;
  logic              [   NUM_STACKS-1:0][    NUM_LANES-1:0]                 pool_free_valid;
  logic              [   NUM_STACKS-1:0][    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_free_idx;
  logic              [   NUM_STACKS-1:0][    NUM_LANES-1:0]                 pool_alloc;
  logic              [   NUM_STACKS-1:0][    NUM_LANES-1:0]                 pool_wr_valid;
  logic              [   NUM_STACKS-1:0][    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_wr_idx;
  hbc_wline_t        [   NUM_STACKS-1:0][    NUM_LANES-1:0]                 pool_wr_line;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_rd_cand;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_wr_cand;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 lane_rd_grant;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 lane_wr_grant;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 lane_pool_near_full;
  hbc_row_cmd_t      [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_row_cmd;
  hbc_col_cmd_t      [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_col_cmd;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_evt_refpb;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 sched_evt_refab;
  logic              [   NUM_STACKS-1:0]                                    tick_sched_tick;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0]                 tick_sched_pace;

  // RETURN PATH
  logic              [  TOTAL_LANES-1:0][     NUM_DEST-1:0]                 lane_ret_avail;
  logic              [  TOTAL_LANES-1:0][     NUM_DEST-1:0]                 drain_ret_grant;
  logic              [  TOTAL_LANES-1:0]                                    lane_ret_valid;
  logic              [  TOTAL_LANES-1:0][       DEST_W-1:0]                 lane_ret_dest;
  logic              [  TOTAL_LANES-1:0][        TAG_W-1:0]                 lane_ret_tag;
  logic              [  TOTAL_LANES-1:0][       LINE_W-1:0]                 lane_ret_data;
  logic              [     NUM_DEST-1:0]                                    drain_dest_valid;
  logic              [     NUM_DEST-1:0][        TAG_W-1:0]                 drain_dest_tag;
  logic              [     NUM_DEST-1:0][       LINE_W-1:0]                 drain_dest_data;

  // EVENTS
  logic              [    NUM_PORTS-1:0]                                    ingress_evt_rd_line;
  logic              [    NUM_PORTS-1:0]                                    ingress_evt_wr_line;
  logic              [    NUM_PORTS-1:0]                                    ingress_evt_iso_err;
  logic              [    NUM_PORTS-1:0]                                    ingress_evt_region_err;
  hbc_err_event_t    [    NUM_PORTS-1:0]                                    ingress_err_event;

  // ISOLATION FENCE
  logic                                                                     regs_ingress_iso_hold;
  logic              [    NUM_PORTS-1:0]                                    ingress_regs_iso_busy;
  logic                                                                     ingress_regs_any_busy;

  assign ingress_regs_any_busy = |ingress_regs_iso_busy;

  // REGISTER BLOCK
  hbc_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .phy_ready       (hbm_phy_ready),
      .cfg_timing      (cfg_timing),
      .cfg_refresh     (cfg_refresh),
      .cfg_sched       (cfg_sched),
      .cfg_rebal       (cfg_rebal),
      .cfg_extent      (cfg_extent),
      .cfg_owner       (cfg_owner),
      .iso_hold        (regs_ingress_iso_hold),
      .iso_busy        (ingress_regs_any_busy),
      .cfg_region      (cfg_region),
      .cfg_region_stack(cfg_region_stack),
      .cfg_cur_table   (cfg_cur_table),
      .cfg_stage_table (cfg_stage_table),
      .cfg_mig_region  (cfg_mig_region),
      .sw_mig_start    (regs_mig_sw_start),
      .rebal_table_wr  (rebal_regs_table_wr),
      .auto_start      (rebal_mig_auto_start),
      .mig_busy        (mig_busy),
      .mig_swap        (mig_swap),
      .mig_err_code    (mig_err_code),
      .mig_bucket      (mig_bucket),
      .mig_ptr         (mig_ptr),
      .evt_mig_line    (mig_evt_line),
      .evt_mig_done    (mig_evt_done),
      .evt_mig_refused (mig_evt_refused),
      .evt_rebal_noslot(rebal_regs_noslot),
      .hot             (rebal_hot),
      .temp_sync       (rebal_temp_sync),
      .evt_rd_line     (ingress_evt_rd_line),
      .evt_wr_line     (ingress_evt_wr_line),
      .evt_iso_err     (ingress_evt_iso_err),
      .evt_region_err  (ingress_evt_region_err),
      .err_event       (ingress_err_event),
      .evt_refpb       (sched_evt_refpb),
      .evt_refab       (sched_evt_refab),
      .irq             (irq)
  );

  // SCHEDULER SPACINGS, AGE TICK AND RESET RECOVERY
  hbc_sched_timing_t                  sched_timing;
  logic                               sched_age_tick;
  logic              [NUM_STACKS-1:0] sched_recovered;

  hbc_sched_derive u_sched_derive (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .cfg_timing  (cfg_timing),
      .cfg_sched   (cfg_sched),
      .phy_ready   (hbm_phy_ready),
      .sched_timing(sched_timing),
      .age_tick    (sched_age_tick),
      .recovered   (sched_recovered)
  );

  // REBALANCER
  hbc_rebalancer u_rebalancer (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .temperature     (hbm_temp),
      .cfg_rebal       (cfg_rebal),
      .cfg_region      (cfg_region),
      .cfg_region_stack(cfg_region_stack),
      .cfg_cur_table   (cfg_cur_table),
      .mig_busy        (mig_busy),
      .hot             (rebal_hot),
      .temp_sync       (rebal_temp_sync),
      .table_wr        (rebal_regs_table_wr),
      .auto_start      (rebal_mig_auto_start),
      .evt_noslot      (rebal_regs_noslot)
  );

  // MIGRATION ENGINE
  hbc_migrate u_migrate (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .cfg_rebal       (cfg_rebal),
      .cfg_region      (cfg_region),
      .cfg_region_stack(cfg_region_stack),
      .cfg_cur_table   (cfg_cur_table),
      .cfg_stage_table (cfg_stage_table),
      .cfg_mig_region  (cfg_mig_region),
      .sw_start        (regs_mig_sw_start),
      .auto_start      (rebal_mig_auto_start),
      .mig_state       (mig_state),
      .mig_busy        (mig_busy),
      .mig_swap        (mig_swap),
      .evt_mig_line    (mig_evt_line),
      .evt_mig_done    (mig_evt_done),
      .evt_mig_refused (mig_evt_refused),
      .mig_err_code    (mig_err_code),
      .mig_bucket      (mig_bucket),
      .mig_ptr         (mig_ptr),
      .map_valid       (map_in_valid[MIG_MAP]),
      .map_ready       (map_in_ready[MIG_MAP]),
      .map_req         (map_in_req[MIG_MAP]),
      .map_line        (map_in_line[MIG_MAP]),
      .map_use_staging (mig_map_use_staging),
      .adm_rd_valid    (mig_adm_rd_valid),
      .adm_rd_tag      (mig_adm_rd_tag),
      .adm_wr_valid    (mig_adm_wr_valid),
      .adm_wr_tag      (mig_adm_wr_tag),
      .ret_valid       (drain_dest_valid[MIG_DEST]),
      .ret_tag         (drain_dest_tag[MIG_DEST]),
      .ret_data        (drain_dest_data[MIG_DEST]),
      .epoch_busy      (epoch_busy)
  );

  // HOST PORTS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    hbc_ingress #(
        .PORT_ID(port),
        .ID_W   (AXI_ID_W)
    ) u_ingress (
        .clk             (clk),
        .rst_n           (rst_core_n),
        .axi_awvalid     (s_axi_awvalid[port]),
        .axi_awready     (s_axi_awready[port]),
        .axi_awid        (s_axi_awid[port]),
        .axi_awaddr      (s_axi_awaddr[port]),
        .axi_awlen       (s_axi_awlen[port]),
        .axi_awsize      (s_axi_awsize[port]),
        .axi_awburst     (s_axi_awburst[port]),
        .axi_awlock      (s_axi_awlock[port]),
        .axi_awcache     (s_axi_awcache[port]),
        .axi_awprot      (s_axi_awprot[port]),
        .axi_wvalid      (s_axi_wvalid[port]),
        .axi_wready      (s_axi_wready[port]),
        .axi_wdata       (s_axi_wdata[port]),
        .axi_wstrb       (s_axi_wstrb[port]),
        .axi_wlast       (s_axi_wlast[port]),
        .axi_bvalid      (s_axi_bvalid[port]),
        .axi_bready      (s_axi_bready[port]),
        .axi_bid         (s_axi_bid[port]),
        .axi_bresp       (s_axi_bresp[port]),
        .axi_arvalid     (s_axi_arvalid[port]),
        .axi_arready     (s_axi_arready[port]),
        .axi_arid        (s_axi_arid[port]),
        .axi_araddr      (s_axi_araddr[port]),
        .axi_arlen       (s_axi_arlen[port]),
        .axi_arsize      (s_axi_arsize[port]),
        .axi_arburst     (s_axi_arburst[port]),
        .axi_arlock      (s_axi_arlock[port]),
        .axi_arcache     (s_axi_arcache[port]),
        .axi_arprot      (s_axi_arprot[port]),
        .axi_rvalid      (s_axi_rvalid[port]),
        .axi_rready      (s_axi_rready[port]),
        .axi_rid         (s_axi_rid[port]),
        .axi_rdata       (s_axi_rdata[port]),
        .axi_rresp       (s_axi_rresp[port]),
        .axi_rlast       (s_axi_rlast[port]),
        .cfg_extent      (cfg_extent[port]),
        .cfg_owner       (cfg_owner),
        .iso_hold        (regs_ingress_iso_hold),
        .iso_busy        (ingress_regs_iso_busy[port]),
        .map_rd_valid    (map_in_valid[2*port]),
        .map_rd_ready    (map_in_ready[2*port]),
        .map_rd_req      (map_in_req[2*port]),
        .map_wr_valid    (map_in_valid[2*port+1]),
        .map_wr_ready    (map_in_ready[2*port+1]),
        .map_wr_req      (map_in_req[2*port+1]),
        .map_wr_line     (map_in_line[2*port+1]),
        .map_rd_err_valid(map_err_valid[2*port]),
        .map_rd_err_tag  (map_err_tag[2*port]),
        .map_wr_err_valid(map_err_valid[2*port+1]),
        .map_wr_err_tag  (map_err_tag[2*port+1]),
        .adm_rd_valid    (ingress_adm_rd_valid[port]),
        .adm_wr_valid    (ingress_adm_valid[port]),
        .adm_wr_tag      (ingress_adm_tag[port]),
        .ret_valid       (drain_dest_valid[port]),
        .ret_tag         (drain_dest_tag[port]),
        .ret_data        (drain_dest_data[port]),
        .evt_rd_line     (ingress_evt_rd_line[port]),
        .evt_wr_line     (ingress_evt_wr_line[port]),
        .evt_iso_err     (ingress_evt_iso_err[port]),
        .evt_region_err  (ingress_evt_region_err[port]),
        .err_event       (ingress_err_event[port])
    );

    // Read pipelines carry no write data.
    assign map_in_line[2*port] = '0;

    for (genvar kind = 0; kind < 2; kind++) begin : g_map
      localparam int unsigned MAP = 2 * port + kind;

      hbc_addr_map #(
          .MIGRATION(0),
          .HAS_DATA (kind)
      ) u_addr_map (
          .clk             (clk),
          .rst_n           (rst_core_n),
          .in_valid        (map_in_valid[MAP]),
          .in_ready        (map_in_ready[MAP]),
          .in_req          (map_in_req[MAP]),
          .in_line         (map_in_line[MAP]),
          .in_use_staging  (1'b0),
          .cfg_region      (cfg_region),
          .cfg_region_stack(cfg_region_stack),
          .cfg_cur_table   (cfg_cur_table),
          .cfg_stage_table (cfg_stage_table),
          .cfg_mig_region  (cfg_mig_region),
          .mig_state       (mig_state),
          .out_valid       (map_out_valid[MAP]),
          .out_ready       (map_out_ready[MAP]),
          .out_req         (map_out_req[MAP]),
          .out_line        (map_out_line[MAP]),
          .err_valid       (map_err_valid[MAP]),
          .err_tag         (map_err_tag[MAP]),
          .epoch_busy      (epoch_busy[MAP])
      );
    end

    for (genvar stack = 0; stack < NUM_STACKS; stack++) begin : g_adm
      assign ingress_adm_rd_valid[port][stack] = router_adm_valid[stack][2*port];
      assign ingress_adm_valid[port][stack]    = router_adm_valid[stack][2*port+1];
      assign ingress_adm_tag[port][stack]   = router_adm_tag[stack][2*port+1];
    end
  end

  // MIGRATION MAP PIPELINE
  hbc_addr_map #(
      .MIGRATION(1),
      .HAS_DATA (1)
  ) u_mig_addr_map (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .in_valid        (map_in_valid[MIG_MAP]),
      .in_ready        (map_in_ready[MIG_MAP]),
      .in_req          (map_in_req[MIG_MAP]),
      .in_line         (map_in_line[MIG_MAP]),
      .in_use_staging  (mig_map_use_staging),
      .cfg_region      (cfg_region),
      .cfg_region_stack(cfg_region_stack),
      .cfg_cur_table   (cfg_cur_table),
      .cfg_stage_table (cfg_stage_table),
      .cfg_mig_region  (cfg_mig_region),
      .mig_state       (mig_state),
      .out_valid       (mig_out_valid),
      .out_ready       (mig_out_ready),
      .out_req         (map_out_req[MIG_MAP]),
      .out_line        (map_out_line[MIG_MAP]),
      .err_valid       (map_err_valid[MIG_MAP]),
      .err_tag         (map_err_tag[MIG_MAP]),
      .epoch_busy      (epoch_busy[MIG_MAP])
  );

  // STACKS
  for (genvar stack = 0; stack < NUM_STACKS; stack++) begin : g_stack

    // Router channel order: port reads and writes interleaved, then migration read and write.
    for (genvar map = 0; map < 2 * NUM_PORTS; map++) begin : g_channel
      assign router_in_valid[stack][map] = map_out_valid[map][stack];
      assign router_in_req[stack][map]   = map_out_req[map];
      assign router_in_line[stack][map]  = map_out_line[map];
      assign map_out_ready[map][stack]   = router_in_ready[stack][map];
    end

    assign router_in_valid[stack][MIG_RD_CH] = mig_out_valid[stack][0];
    assign router_in_valid[stack][MIG_WR_CH] = mig_out_valid[stack][1];
    assign router_in_req[stack][MIG_RD_CH]   = map_out_req[MIG_MAP];
    assign router_in_req[stack][MIG_WR_CH]   = map_out_req[MIG_MAP];
    assign router_in_line[stack][MIG_RD_CH]  = map_out_line[MIG_MAP];
    assign router_in_line[stack][MIG_WR_CH]  = map_out_line[MIG_MAP];
    assign mig_out_ready[stack][0]           = router_in_ready[stack][MIG_RD_CH];
    assign mig_out_ready[stack][1]           = router_in_ready[stack][MIG_WR_CH];
    assign mig_adm_rd_valid[stack]           = router_adm_valid[stack][MIG_RD_CH];
    assign mig_adm_rd_tag[stack]             = router_adm_tag[stack][MIG_RD_CH];
    assign mig_adm_wr_valid[stack]           = router_adm_valid[stack][MIG_WR_CH];
    assign mig_adm_wr_tag[stack]             = router_adm_tag[stack][MIG_WR_CH];

    hbc_stack_router #(
        .STACK_ID(stack)
    ) u_router (
        .clk            (clk),
        .rst_n          (rst_core_n),
        .in_valid       (router_in_valid[stack]),
        .in_ready       (router_in_ready[stack]),
        .in_req         (router_in_req[stack]),
        .in_line        (router_in_line[stack]),
        .adm_valid      (router_adm_valid[stack]),
        .adm_tag        (router_adm_tag[stack]),
        .pc_enq_valid   (sched_enq_valid[stack]),
        .pc_enq_req     (sched_enq_req[stack]),
        .pc_credit      (sched_credit[stack]),
        .pool_free_valid(pool_free_valid[stack]),
        .pool_free_idx  (pool_free_idx[stack]),
        .pool_alloc     (pool_alloc[stack]),
        .pool_wr_valid  (pool_wr_valid[stack]),
        .pool_wr_idx    (pool_wr_idx[stack]),
        .pool_wr_line   (pool_wr_line[stack]),
        .epoch_busy     (epoch_busy[NUM_MAPS+stack])
    );

    hbc_refresh_tick u_refresh_tick (
        .clk        (clk),
        .rst_n      (rst_core_n),
        .cfg_refresh(cfg_refresh),
        .phy_ready  (hbm_phy_ready[stack] && sched_recovered[stack]),
        .hot        (rebal_hot[stack]),
        .tick       (tick_sched_tick[stack]),
        .pace       (tick_sched_pace[stack])
    );

    for (genvar pc = 0; pc < PCS_PER_STACK; pc++) begin : g_pc
      localparam int unsigned GLOBAL_PC = stack * PCS_PER_STACK + pc;

      hbc_pc_sched u_pc_sched (
          .clk           (clk),
          .rst_n         (rst_core_n),
          .sched_timing  (sched_timing),
          .cfg_sched     (cfg_sched),
          .cfg_refresh   (cfg_refresh),
          .age_tick      (sched_age_tick),
          .recovered     (sched_recovered[stack]),
          .phy_ready     (hbm_phy_ready[stack]),
          .ref_tick      (tick_sched_tick[stack]),
          .ref_pace      (tick_sched_pace[stack][pc]),
          .enq_valid     (sched_enq_valid[stack][pc]),
          .enq_req       (sched_enq_req[stack][pc]),
          .credit        (sched_credit[stack][pc]),
          .rd_cand       (sched_rd_cand[stack][pc]),
          .wr_cand       (sched_wr_cand[stack][pc]),
          .rd_grant      (lane_rd_grant[stack][pc]),
          .wr_grant      (lane_wr_grant[stack][pc]),
          .pool_near_full(lane_pool_near_full[stack][pc]),
          .row_cmd       (sched_row_cmd[stack][pc]),
          .col_cmd       (sched_col_cmd[stack][pc]),
          .evt_refpb     (sched_evt_refpb[stack][pc]),
          .evt_refab     (sched_evt_refab[stack][pc])
      );

      assign hbm_row_valid[GLOBAL_PC] = sched_row_cmd[stack][pc].valid;
      assign hbm_row_cmd[GLOBAL_PC]   = sched_row_cmd[stack][pc].op;
      assign hbm_row_bank[GLOBAL_PC]  = sched_row_cmd[stack][pc].bank;
      assign hbm_row_addr[GLOBAL_PC]  = sched_row_cmd[stack][pc].row;
      assign hbm_col_valid[GLOBAL_PC] = sched_col_cmd[stack][pc].valid;
      assign hbm_col_write[GLOBAL_PC] = sched_col_cmd[stack][pc].is_write;
      assign hbm_col_bank[GLOBAL_PC]  = sched_col_cmd[stack][pc].bank;
      assign hbm_col_addr[GLOBAL_PC]  = sched_col_cmd[stack][pc].col;
    end

    hbc_data_buf #(
        .STACK_ID(stack)
    ) u_data_buf (
        .clk              (clk),
        .rst_n            (rst_core_n),
        .pool_alloc       (pool_alloc[stack]),
        .pool_free_valid  (pool_free_valid[stack]),
        .pool_free_idx    (pool_free_idx[stack]),
        .pool_wr_valid    (pool_wr_valid[stack]),
        .pool_wr_idx      (pool_wr_idx[stack]),
        .pool_wr_line     (pool_wr_line[stack]),
        .pc_rd_cand       (sched_rd_cand[stack]),
        .pc_wr_cand       (sched_wr_cand[stack]),
        .pc_rd_grant      (lane_rd_grant[stack]),
        .pc_wr_grant      (lane_wr_grant[stack]),
        .pc_pool_near_full(lane_pool_near_full[stack]),
        .pc_col_cmd       (sched_col_cmd[stack]),
        .hbm_wdata_valid  (hbm_wdata_valid[stack*PCS_PER_STACK+:PCS_PER_STACK]),
        .hbm_wdata        (hbm_wdata[stack*PCS_PER_STACK+:PCS_PER_STACK]),
        .hbm_wdata_strb   (hbm_wdata_strb[stack*PCS_PER_STACK+:PCS_PER_STACK]),
        .hbm_rdata_valid  (hbm_rdata_valid[stack*PCS_PER_STACK+:PCS_PER_STACK]),
        .hbm_rdata        (hbm_rdata[stack*PCS_PER_STACK+:PCS_PER_STACK]),
        .ret_avail        (lane_ret_avail[stack*NUM_LANES+:NUM_LANES]),
        .ret_grant        (drain_ret_grant[stack*NUM_LANES+:NUM_LANES]),
        .ret_valid        (lane_ret_valid[stack*NUM_LANES+:NUM_LANES]),
        .ret_dest         (lane_ret_dest[stack*NUM_LANES+:NUM_LANES]),
        .ret_tag          (lane_ret_tag[stack*NUM_LANES+:NUM_LANES]),
        .ret_data         (lane_ret_data[stack*NUM_LANES+:NUM_LANES])
    );
  end

  // READ RETURN DRAIN
  hbc_drain u_drain (
      .clk       (clk),
      .rst_n     (rst_core_n),
      .lane_avail(lane_ret_avail),
      .lane_grant(drain_ret_grant),
      .lane_valid(lane_ret_valid),
      .lane_dest (lane_ret_dest),
      .lane_tag  (lane_ret_tag),
      .lane_data (lane_ret_data),
      .dest_valid(drain_dest_valid),
      .dest_tag  (drain_dest_tag),
      .dest_data (drain_dest_data)
  );

endmodule
