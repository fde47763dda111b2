// Formal harness of one PC scheduler with its refresh slice.
module hbc_pc_sched_fv
  import hbc_pkg::*;
(
    input logic        clk,
    input logic        phy_ready,
    input logic        ref_tick,
    input logic        enq_valid,
    input hbc_pc_req_t enq_req,
    input logic        rd_grant,
    input logic        wr_grant,
    input logic        pool_near_full
);

  // RESET
  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // CONFIGURATION
  // Short timings keep the model within reach of the solver, and tRC still
  // exceeds tRRD_L as on a real device.
  hbc_timing_t      cfg_timing;
  hbc_sched_cfg_t   cfg_sched;
  hbc_refresh_cfg_t cfg_refresh;

  always_comb begin
    cfg_timing                 = '0;
    cfg_timing.rcd             = 8'd2;
    cfg_timing.rp              = 8'd2;
    cfg_timing.ras             = 8'd3;
    cfg_timing.rc              = 8'd5;
    cfg_timing.rrd_s           = 8'd1;
    cfg_timing.rrd_l           = 8'd2;
    cfg_timing.faw             = 8'd4;
    cfg_timing.ccd_s           = 8'd1;
    cfg_timing.ccd_l           = 8'd2;
    cfg_timing.wtr_s           = 8'd1;
    cfg_timing.wtr_l           = 8'd2;
    cfg_timing.rtw             = 8'd2;
    cfg_timing.wr              = 8'd1;
    cfg_timing.rtp             = 8'd1;
    cfg_timing.rfcpb           = 10'd4;
    cfg_timing.rfcab           = 10'd6;
    cfg_timing.rrefd           = 8'd1;
    cfg_sched.write_high       = 5'd3;
    cfg_sched.write_low        = 5'd1;
    cfg_sched.age_cap          = 10'd4;
    cfg_refresh.enable         = 1'b1;
    cfg_refresh.trefi          = 16'd48;
    cfg_refresh.postpone_limit = 4'd1;
    cfg_refresh.pullin_limit   = 4'd1;
  end

  // REQUEST SPACE
  // Two rows and four banks in two bank groups give every hit, miss, conflict
  // and bank-group case. Refresh still runs over all 16 banks.
  always_comb begin
    assume (enq_req.row[ROW_W-1:1] == '0);
    assume (enq_req.bank[1] == 1'b0 && enq_req.bank[3] == 1'b0);
    assume (enq_req.col[COL_W-1:1] == '0);
    assume (enq_req.tag[QTAG_W-1:3] == '0);
  end

  // UNIT
  logic         credit;
  logic         rd_cand;
  logic         wr_cand;
  hbc_row_cmd_t row_cmd;
  hbc_col_cmd_t col_cmd;
  logic         evt_refpb;
  logic         evt_refab;

  hbc_pc_sched dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_timing    (cfg_timing),
      .cfg_sched     (cfg_sched),
      .cfg_refresh   (cfg_refresh),
      .phy_ready     (phy_ready),
      .ref_tick      (ref_tick),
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

endmodule
