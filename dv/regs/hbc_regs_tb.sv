// Flat-port wrapper of the register block for the C++ register test.
module hbc_regs_tb
  import hbc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                apb_psel,
    input  logic                                apb_penable,
    input  logic                                apb_pwrite,
    input  logic [                        15:0] apb_paddr,
    input  logic [                        31:0] apb_pwdata,
    output logic [                        31:0] apb_prdata,
    output logic                                apb_pready,
    output logic                                apb_pslverr,
    input  logic [              NUM_STACKS-1:0] phy_ready,
    input  logic                                rebal_valid,
    input  logic                                rebal_to_staging,
    input  logic [                REGION_W-1:0] rebal_region,
    input  logic [                BUCKET_W-1:0] rebal_index,
    input  logic                                rebal_stack,
    input  logic [                  SLOT_W-1:0] rebal_slot,
    input  logic                                auto_start,
    input  logic                                mig_busy,
    input  logic                                mig_swap,
    input  logic [                         1:0] mig_err_code,
    input  logic [                BUCKET_W-1:0] mig_bucket,
    input  logic [                  BOFF_W-1:0] mig_ptr,
    input  logic                                evt_mig_line,
    input  logic                                evt_mig_done,
    input  logic                                evt_mig_refused,
    input  logic                                evt_rebal_noslot,
    input  logic [              NUM_STACKS-1:0] hot,
    input  logic [            8*NUM_STACKS-1:0] temp_sync_flat,
    input  logic [               NUM_PORTS-1:0] evt_rd_line,
    input  logic [               NUM_PORTS-1:0] evt_wr_line,
    input  logic [               NUM_PORTS-1:0] evt_iso_err,
    input  logic [               NUM_PORTS-1:0] evt_region_err,
    input  logic [               NUM_PORTS-1:0] err_valid,
    input  logic [             2*NUM_PORTS-1:0] err_kind_flat,
    input  logic [               NUM_PORTS-1:0] err_is_write,
    input  logic [              AXI_ADDR_W-1:0] err_addr,           // port p reports err_addr + p
    input  logic [NUM_STACKS*PCS_PER_STACK-1:0] evt_refpb_flat,
    input  logic [NUM_STACKS*PCS_PER_STACK-1:0] evt_refab_flat,
    output logic                                sw_mig_start,
    output logic                                iso_hold,
    input  logic                                iso_busy,
    output logic                                irq,
    // probes into the configuration outputs
    input  logic [                REGION_W-1:0] probe_region,
    input  logic [                BUCKET_W-1:0] probe_index,
    input  logic                                probe_stack,
    input  logic [                         1:0] probe_port,
    input  logic [                         9:0] probe_granule,
    output logic [                         8:0] probe_cur_entry,
    output logic [                         8:0] probe_stage_entry,
    output logic [                        31:0] probe_extent,
    output logic [                        31:0] probe_owner,
    output logic [                        31:0] probe_region_base,
    output logic [                        12:0] probe_region_cfg,
    output logic [                        31:0] probe_stack_base,
    output logic [                        14:0] probe_share,
    output logic [                REGION_W-1:0] probe_mig_region,
    output logic [                   17*10-1:0] probe_timing,
    output logic [                        31:0] probe_refresh,
    output logic [                        31:0] probe_sched,
    output logic [                        31:0] probe_therm,
    output logic [                        31:0] probe_rebal,
    output logic [                        23:0] probe_interval,
    output logic [                        31:0] probe_rate
);

  hbc_timing_t                                              cfg_timing;
  hbc_refresh_cfg_t                                         cfg_refresh;
  hbc_sched_cfg_t                                           cfg_sched;
  hbc_rebal_cfg_t                                           cfg_rebal;
  hbc_extent_t       [    NUM_PORTS-1:0][HOST_GRANULES-1:0] cfg_extent;
  hbc_owner_t        [ DEV_GRANULES-1:0]                    cfg_owner;
  hbc_region_cfg_t   [  NUM_REGIONS-1:0]                    cfg_region;
  hbc_region_stack_t [  NUM_REGIONS-1:0][   NUM_STACKS-1:0] cfg_region_stack;
  hbc_table_entry_t  [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table;
  hbc_table_entry_t  [TABLE_ENTRIES-1:0]                    cfg_stage_table;
  logic              [     REGION_W-1:0]                    cfg_mig_region;
  hbc_table_wr_t                                            rebal_table_wr;
  hbc_err_event_t    [    NUM_PORTS-1:0]                    err_event;
  logic              [   NUM_STACKS-1:0][              7:0] temp_sync;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refpb;
  logic              [   NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refab;

  // INPUT PACKING
  assign rebal_table_wr.valid       = rebal_valid;
  assign rebal_table_wr.to_staging  = rebal_to_staging;
  assign rebal_table_wr.region      = rebal_region;
  assign rebal_table_wr.index       = rebal_index;
  assign rebal_table_wr.entry.stack = rebal_stack;
  assign rebal_table_wr.entry.slot  = rebal_slot;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      err_event[p].valid    = err_valid[p];
      err_event[p].kind     = hbc_err_e'(err_kind_flat[2*p+:2]);
      err_event[p].is_write = err_is_write[p];
      err_event[p].addr     = err_addr + AXI_ADDR_W'(p);
    end
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      temp_sync[s] = temp_sync_flat[8*s+:8];
      evt_refpb[s] = evt_refpb_flat[PCS_PER_STACK*s+:PCS_PER_STACK];
      evt_refab[s] = evt_refab_flat[PCS_PER_STACK*s+:PCS_PER_STACK];
    end
  end

  hbc_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .phy_ready       (phy_ready),
      .cfg_timing      (cfg_timing),
      .cfg_refresh     (cfg_refresh),
      .cfg_sched       (cfg_sched),
      .cfg_rebal       (cfg_rebal),
      .cfg_extent      (cfg_extent),
      .cfg_owner       (cfg_owner),
      .iso_hold        (iso_hold),
      .iso_busy        (iso_busy),
      .cfg_region      (cfg_region),
      .cfg_region_stack(cfg_region_stack),
      .cfg_cur_table   (cfg_cur_table),
      .cfg_stage_table (cfg_stage_table),
      .cfg_mig_region  (cfg_mig_region),
      .sw_mig_start    (sw_mig_start),
      .rebal_table_wr  (rebal_table_wr),
      .auto_start      (auto_start),
      .mig_busy        (mig_busy),
      .mig_swap        (mig_swap),
      .mig_err_code    (mig_err_code),
      .mig_bucket      (mig_bucket),
      .mig_ptr         (mig_ptr),
      .evt_mig_line    (evt_mig_line),
      .evt_mig_done    (evt_mig_done),
      .evt_mig_refused (evt_mig_refused),
      .evt_rebal_noslot(evt_rebal_noslot),
      .hot             (hot),
      .temp_sync       (temp_sync),
      .evt_rd_line     (evt_rd_line),
      .evt_wr_line     (evt_wr_line),
      .evt_iso_err     (evt_iso_err),
      .evt_region_err  (evt_region_err),
      .err_event       (err_event),
      .evt_refpb       (evt_refpb),
      .evt_refab       (evt_refab),
      .irq             (irq)
  );

  // PROBES
  // Each probe shows a configuration output in the register layout, or zero
  // when the probe index is outside the build.
  logic [REGION_W-1:0] region_sel;
  logic                stack_ok;
  logic                port_ok;
  logic                granule_ok;

  assign region_sel = probe_region;
  assign stack_ok   = {1'b0, probe_stack} < 2'(NUM_STACKS);
  assign port_ok    = {1'b0, probe_port} < 3'(NUM_PORTS);
  assign granule_ok = {1'b0, probe_granule} < 11'(DEV_GRANULES);

  always_comb begin
    probe_cur_entry = {
      1'(cfg_cur_table[region_sel][probe_index].stack),
      1'd0,
      cfg_cur_table[region_sel][probe_index].slot
    };
    probe_stage_entry = {
      1'(cfg_stage_table[probe_index].stack), 1'd0, cfg_stage_table[probe_index].slot
    };
    probe_extent = '0;
    probe_owner = '0;
    probe_stack_base = '0;
    probe_share = '0;
    if (port_ok) begin
      probe_extent = {
        cfg_extent[PORT_W'(probe_port)][probe_index].valid,
        31'(cfg_extent[PORT_W'(probe_port)][probe_index].granule)
      };
    end
    if (granule_ok) begin
      probe_owner = {
        cfg_owner[DEV_GRAN_W'(probe_granule)].valid, 31'(cfg_owner[DEV_GRAN_W'(probe_granule)].port)
      };
    end
    if (stack_ok) begin
      probe_stack_base = 32'(cfg_region_stack[region_sel][STACK_W'(probe_stack)].base);
      probe_share = {
        cfg_region_stack[region_sel][STACK_W'(probe_stack)].home,
        cfg_region_stack[region_sel][STACK_W'(probe_stack)].budget
      };
    end
    probe_region_base = 32'(cfg_region[region_sel].base);
    probe_region_cfg = {cfg_region[region_sel].size_log2, 7'd0, cfg_region[region_sel].enable};
    probe_mig_region = cfg_mig_region;
    probe_timing = {
      {2'd0, cfg_timing.rrefd},
      cfg_timing.rfcab,
      cfg_timing.rfcpb,
      {2'd0, cfg_timing.rtp},
      {2'd0, cfg_timing.wr},
      {2'd0, cfg_timing.rtw},
      {2'd0, cfg_timing.wtr_l},
      {2'd0, cfg_timing.wtr_s},
      {2'd0, cfg_timing.ccd_l},
      {2'd0, cfg_timing.ccd_s},
      {2'd0, cfg_timing.faw},
      {2'd0, cfg_timing.rrd_l},
      {2'd0, cfg_timing.rrd_s},
      {2'd0, cfg_timing.rc},
      {2'd0, cfg_timing.ras},
      {2'd0, cfg_timing.rp},
      {2'd0, cfg_timing.rcd}
    };
    probe_refresh = {
      cfg_refresh.enable,
      3'd0,
      cfg_refresh.pullin_limit,
      cfg_refresh.postpone_limit,
      4'd0,
      cfg_refresh.trefi
    };
    probe_sched = {cfg_sched.idle_close, 5'd0, cfg_sched.age_cap, 3'd0, cfg_sched.write_low, 3'd0, cfg_sched.write_high};
    probe_therm = {16'd0, cfg_rebal.hysteresis, cfg_rebal.hot_threshold};
    probe_rebal = {15'd0, cfg_rebal.auto_enable, 1'b0, cfg_rebal.floor_share, 1'b0, cfg_rebal.step};
    probe_interval = cfg_rebal.interval;
    probe_rate = {12'd0, cfg_rebal.burst, 6'd0, cfg_rebal.rate};
  end

endmodule
