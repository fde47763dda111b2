// APB register block, wired from its sub-blocks.
module hbc_regs
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    input logic [NUM_STACKS-1:0] phy_ready,
    output hbc_timing_t cfg_timing,
    output hbc_refresh_cfg_t cfg_refresh,
    output hbc_sched_cfg_t cfg_sched,
    output hbc_rebal_cfg_t cfg_rebal,
    output hbc_extent_t [NUM_PORTS-1:0][HOST_GRANULES-1:0] cfg_extent,
    output hbc_owner_t [DEV_GRANULES-1:0] cfg_owner,
    output logic iso_hold,  // no line leaves an ingress
    input logic iso_busy,  // lines past an ingress exit
    output hbc_region_cfg_t [NUM_REGIONS-1:0] cfg_region,
    output hbc_region_stack_t [NUM_REGIONS-1:0][NUM_STACKS-1:0] cfg_region_stack,
    output hbc_table_entry_t [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    output hbc_table_entry_t [TABLE_ENTRIES-1:0] cfg_stage_table,
    output logic [REGION_W-1:0] cfg_mig_region,
    output logic sw_mig_start,
    input hbc_table_wr_t rebal_table_wr,
    input logic auto_start,
    input logic mig_busy,
    input logic mig_swap,
    input logic [1:0] mig_err_code,
    input logic [BUCKET_W-1:0] mig_bucket,
    input logic [BOFF_W-1:0] mig_ptr,
    input logic evt_mig_line,
    input logic evt_mig_done,
    input logic evt_mig_refused,
    input logic evt_rebal_noslot,
    input logic [NUM_STACKS-1:0] hot,
    input logic [NUM_STACKS-1:0][7:0] temp_sync,
    input logic [NUM_PORTS-1:0] evt_rd_line,
    input logic [NUM_PORTS-1:0] evt_wr_line,
    input logic [NUM_PORTS-1:0] evt_iso_err,
    input logic [NUM_PORTS-1:0] evt_region_err,
    input hbc_err_event_t [NUM_PORTS-1:0] err_event,
    input logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refpb,
    input logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refab,
    output logic irq
);

  // ADDRESS DECODE
  hbc_reg_decode_t decode;
  hbc_reg_decode_t decode_q;

  hbc_regs_decode u_decode (
      .apb_paddr(apb_paddr),
      .decode   (decode)
  );

  // APB PHASES AND WRITE REFUSAL
  logic        apb_setup;
  logic        write_accept;
  logic        mig_busy_seen;
  logic        wr_region_enabled;
  logic        setup_enable_q;
  logic        setup_cfg_bad_q;
  logic        setup_table_bad_q;
  logic        setup_stage_bad_q;
  logic        setup_disable;
  logic [31:0] control_read_value;
  logic [31:0] region_read_value;
  logic [31:0] isolation_read_value;
  logic [31:0] table_read_value;

  hbc_regs_apb u_apb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_pwdata          (apb_pwdata),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .decode              (decode),
      .decode_q            (decode_q),
      .apb_setup           (apb_setup),
      .write_accept        (write_accept),
      .phy_ready           (phy_ready),
      .iso_hold            (iso_hold),
      .iso_busy            (iso_busy),
      .mig_busy_seen       (mig_busy_seen),
      .auto_enable         (cfg_rebal.auto_enable),
      .mig_region          (cfg_mig_region),
      .wr_region_enabled   (wr_region_enabled),
      .setup_enable_q      (setup_enable_q),
      .setup_cfg_bad_q     (setup_cfg_bad_q),
      .setup_table_bad_q   (setup_table_bad_q),
      .setup_stage_bad_q   (setup_stage_bad_q),
      .control_read_value  (control_read_value),
      .region_read_value   (region_read_value),
      .isolation_read_value(isolation_read_value),
      .table_read_value    (table_read_value)
  );

  // CONTROL, TIMING, MIGRATION AND STATUS
  hbc_regs_control u_control (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_pwdata      (apb_pwdata),
      .decode          (decode),
      .decode_q        (decode_q),
      .write_accept    (write_accept),
      .read_value      (control_read_value),
      .cfg_timing      (cfg_timing),
      .cfg_refresh     (cfg_refresh),
      .cfg_sched       (cfg_sched),
      .cfg_rebal       (cfg_rebal),
      .cfg_mig_region  (cfg_mig_region),
      .sw_mig_start    (sw_mig_start),
      .mig_busy_seen   (mig_busy_seen),
      .rebal_table_wr  (rebal_table_wr),
      .auto_start      (auto_start),
      .mig_busy        (mig_busy),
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

  // REGIONS
  logic [NUM_STACKS-1:0][BUDGET_W-1:0] table_budget;
  logic [NUM_STACKS-1:0][BUDGET_W-1:0] stage_budget;

  hbc_regs_regions u_regions (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_pwdata       (apb_pwdata),
      .decode           (decode),
      .decode_q         (decode_q),
      .apb_setup        (apb_setup),
      .apb_pwrite       (apb_pwrite),
      .write_accept     (write_accept),
      .mig_region       (cfg_mig_region),
      .read_value       (region_read_value),
      .cfg_region       (cfg_region),
      .cfg_region_stack (cfg_region_stack),
      .wr_region_enabled(wr_region_enabled),
      .setup_enable_q   (setup_enable_q),
      .setup_cfg_bad_q  (setup_cfg_bad_q),
      .setup_disable    (setup_disable),
      .table_budget     (table_budget),
      .stage_budget     (stage_budget)
  );

  // EXTENTS AND OWNERS
  hbc_regs_isolation u_isolation (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_pwdata   (apb_pwdata),
      .decode       (decode),
      .decode_q     (decode_q),
      .apb_setup    (apb_setup),
      .apb_pwrite   (apb_pwrite),
      .write_accept (write_accept),
      .setup_disable(setup_disable),
      .read_value   (isolation_read_value),
      .cfg_extent   (cfg_extent),
      .cfg_owner    (cfg_owner),
      .iso_hold     (iso_hold),
      .iso_busy     (iso_busy)
  );

  // TABLES
  hbc_regs_tables u_tables (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_pwdata       (apb_pwdata),
      .decode           (decode),
      .decode_q         (decode_q),
      .apb_setup        (apb_setup),
      .apb_pwrite       (apb_pwrite),
      .write_accept     (write_accept),
      .table_budget     (table_budget),
      .stage_budget     (stage_budget),
      .mig_region       (cfg_mig_region),
      .mig_swap         (mig_swap),
      .rebal_table_wr   (rebal_table_wr),
      .read_value       (table_read_value),
      .cfg_cur_table    (cfg_cur_table),
      .cfg_stage_table  (cfg_stage_table),
      .setup_table_bad_q(setup_table_bad_q),
      .setup_stage_bad_q(setup_stage_bad_q)
  );

endmodule
