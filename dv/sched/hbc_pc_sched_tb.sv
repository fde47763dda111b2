// Flat-port wrapper that lets the C++ bench drive one scheduler field by field.
module hbc_pc_sched_tb
  import hbc_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  // TIMING
  input  logic [7:0]        tim_rcd,
  input  logic [7:0]        tim_rp,
  input  logic [7:0]        tim_ras,
  input  logic [7:0]        tim_rc,
  input  logic [7:0]        tim_rrd_s,
  input  logic [7:0]        tim_rrd_l,
  input  logic [7:0]        tim_faw,
  input  logic [7:0]        tim_ccd_s,
  input  logic [7:0]        tim_ccd_l,
  input  logic [7:0]        tim_wtr_s,
  input  logic [7:0]        tim_wtr_l,
  input  logic [7:0]        tim_rtw,
  input  logic [7:0]        tim_wr,
  input  logic [7:0]        tim_rtp,
  input  logic [9:0]        tim_rfcpb,
  input  logic [9:0]        tim_rfcab,
  input  logic [7:0]        tim_rrefd,
  // SCHEDULER AND REFRESH
  input  logic [4:0]        sched_write_high,
  input  logic [4:0]        sched_write_low,
  input  logic [9:0]        sched_age_cap,
  input  logic              sched_idle_close,
  input  logic              ref_enable,
  input  logic [15:0]       ref_trefi,
  input  logic [3:0]        ref_postpone_limit,
  input  logic [3:0]        ref_pullin_limit,
  input  logic              phy_ready,
  input  logic              ref_tick,
  input  logic              ref_pace,
  // QUEUE
  input  logic              enq_valid,
  input  logic              enq_is_write,
  input  logic [BANK_W-1:0] enq_bank,
  input  logic [ROW_W-1:0]  enq_row,
  input  logic [COL_W-1:0]  enq_col,
  input  logic [QTAG_W-1:0] enq_tag,
  output logic              credit,
  // LANE
  output logic              rd_cand,
  output logic              wr_cand,
  input  logic              rd_grant,
  input  logic              wr_grant,
  input  logic              pool_near_full,
  // COMMANDS
  output logic              row_valid,
  output logic [2:0]        row_op,
  output logic [BANK_W-1:0] row_bank,
  output logic [ROW_W-1:0]  row_addr,
  output logic              col_valid,
  output logic              col_write,
  output logic [BANK_W-1:0] col_bank,
  output logic [COL_W-1:0]  col_addr,
  output logic [QTAG_W-1:0] col_tag,
  output logic              evt_refpb,
  output logic              evt_refab,
  // BUILD
  output logic [7:0]        build_queue_depth,
  output logic [7:0]        build_num_dest
);

  hbc_timing_t      cfg_timing;
  hbc_sched_cfg_t   cfg_sched;
  hbc_refresh_cfg_t cfg_refresh;
  hbc_pc_req_t      enq_req;
  hbc_sched_timing_t sched_timing;
  logic             age_tick;
  logic [NUM_STACKS-1:0] recovered;
  hbc_row_cmd_t     row_cmd;
  hbc_col_cmd_t     col_cmd;

  // CONFIGURATION
  always_comb begin
    cfg_timing.rcd   = tim_rcd;
    cfg_timing.rp    = tim_rp;
    cfg_timing.ras   = tim_ras;
    cfg_timing.rc    = tim_rc;
    cfg_timing.rrd_s = tim_rrd_s;
    cfg_timing.rrd_l = tim_rrd_l;
    cfg_timing.faw   = tim_faw;
    cfg_timing.ccd_s = tim_ccd_s;
    cfg_timing.ccd_l = tim_ccd_l;
    cfg_timing.wtr_s = tim_wtr_s;
    cfg_timing.wtr_l = tim_wtr_l;
    cfg_timing.rtw   = tim_rtw;
    cfg_timing.wr    = tim_wr;
    cfg_timing.rtp   = tim_rtp;
    cfg_timing.rfcpb = tim_rfcpb;
    cfg_timing.rfcab = tim_rfcab;
    cfg_timing.rrefd = tim_rrefd;

    cfg_sched.write_high = sched_write_high;
    cfg_sched.write_low  = sched_write_low;
    cfg_sched.age_cap    = sched_age_cap;
    cfg_sched.idle_close = sched_idle_close;

    cfg_refresh.enable         = ref_enable;
    cfg_refresh.trefi          = ref_trefi;
    cfg_refresh.postpone_limit = ref_postpone_limit;
    cfg_refresh.pullin_limit   = ref_pullin_limit;

    enq_req.is_write = enq_is_write;
    enq_req.bank     = enq_bank;
    enq_req.row      = enq_row;
    enq_req.col      = enq_col;
    enq_req.tag      = enq_tag;
  end

  // SHARED DERIVED VALUES
  hbc_sched_derive u_derive (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_timing  (cfg_timing),
    .cfg_sched   (cfg_sched),
    .phy_ready   ({NUM_STACKS{phy_ready}}),
    .sched_timing(sched_timing),
    .age_tick    (age_tick),
    .recovered   (recovered)
  );

  // DEVICE UNDER TEST
  hbc_pc_sched u_sched (
    .clk           (clk),
    .rst_n         (rst_n),
    .sched_timing  (sched_timing),
    .cfg_sched     (cfg_sched),
    .cfg_refresh   (cfg_refresh),
    .age_tick      (age_tick),
    .recovered     (recovered[0]),
    .phy_ready     (phy_ready),
    .ref_tick      (ref_tick),
    .ref_pace      (ref_pace),
    .enq_valid     (enq_valid),
    .enq_req       (enq_req),
    .credit        (credit),
    .rd_cand       (rd_cand),
    .wr_cand       (wr_cand),
    .rd_grant      (rd_grant),
    .wr_grant      (wr_grant),
    .pool_near_full(pool_near_full),
    .row_cmd       (row_cmd),
    .col_cmd       (col_cmd),
    .evt_refpb     (evt_refpb),
    .evt_refab     (evt_refab)
  );

  // COMMAND FIELDS
  assign row_valid = row_cmd.valid;
  assign row_op    = row_cmd.op;
  assign row_bank  = row_cmd.bank;
  assign row_addr  = row_cmd.row;
  assign col_valid = col_cmd.valid;
  assign col_write = col_cmd.is_write;
  assign col_bank  = col_cmd.bank;
  assign col_addr  = col_cmd.col;
  assign col_tag   = col_cmd.tag;

  assign build_queue_depth = 8'(QUEUE_DEPTH);
  assign build_num_dest    = 8'(NUM_DEST);

endmodule
