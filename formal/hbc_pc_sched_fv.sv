// Formal harness of one PC scheduler with its refresh slice.
module hbc_pc_sched_fv
  import hbc_pkg::*;
#(
    parameter bit SHORT_TIMING = 1'b0  // smallest spacings, for the progress task
) (
    input logic        clk,
    input logic        phy_ready,
    input logic        idle_close,
    input logic        recover_done,
    input logic        ref_tick,
    input logic        ref_pace,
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
  // Short timings keep the model within reach of the solver. tRCD above 3 takes the pending-bit
  // path of the timing unit, and tRC - tRP and tRCD, not tRAS, set the ACT to PRE spacing.
  // REF_TREFI is the smallest legal value, so a second tick can come 32 cycles after recovery,
  // and a pull-in limit of 2 lets a bank be pulled in once. A forced refresh must still fit in a
  // hot tick period (16 cycles), which the longest close of 7 cycles and tRP of 2 allow.
  hbc_timing_t      cfg_timing;
  hbc_sched_cfg_t   cfg_sched;
  hbc_refresh_cfg_t cfg_refresh;

  always_comb begin
    cfg_timing                 = '0;
    cfg_timing.rcd             = 8'd4;
    cfg_timing.rp              = 8'd2;
    cfg_timing.ras             = 8'd3;
    cfg_timing.rc              = 8'd6;
    cfg_timing.rrd_s           = 8'd1;
    cfg_timing.rrd_l           = 8'd3;
    cfg_timing.faw             = 8'd4;
    cfg_timing.ccd_s           = 8'd1;
    cfg_timing.ccd_l           = 8'd3;
    cfg_timing.wtr_s           = 8'd1;
    cfg_timing.wtr_l           = 8'd2;
    cfg_timing.rtw             = 8'd3;
    cfg_timing.wr              = 8'd1;
    cfg_timing.rtp             = 8'd1;
    cfg_timing.rfcpb           = 10'd4;
    cfg_timing.rfcab           = 10'd6;
    cfg_timing.rrefd           = 8'd1;
    cfg_sched.write_high       = 5'd3;
    cfg_sched.write_low        = 5'd1;
    cfg_sched.age_cap          = 10'd4;
    cfg_sched.idle_close       = idle_close;
    cfg_refresh.enable         = 1'b1;
    cfg_refresh.trefi          = 16'd32;
    cfg_refresh.postpone_limit = 4'd1;
    cfg_refresh.pullin_limit   = 4'd2;

    // The progress task takes every spacing at one cycle and the age cap at 2, which give the
    // smallest service bound (63 cycles). The bound allows for one forced refresh, and REF_TREFI 74
    // keeps a second tick out of the task's depth of 74.
    if (SHORT_TIMING) begin
      cfg_timing.rcd    = 8'd1;
      cfg_timing.rp     = 8'd1;
      cfg_timing.ras    = 8'd1;
      cfg_timing.rc     = 8'd1;
      cfg_timing.rrd_s  = 8'd1;
      cfg_timing.rrd_l  = 8'd1;
      cfg_timing.faw    = 8'd1;
      cfg_timing.ccd_s  = 8'd1;
      cfg_timing.ccd_l  = 8'd1;
      cfg_timing.wtr_s  = 8'd1;
      cfg_timing.wtr_l  = 8'd1;
      cfg_timing.rtw    = 8'd1;
      cfg_timing.wr     = 8'd1;
      cfg_timing.rtp    = 8'd1;
      cfg_timing.rfcpb  = 10'd1;
      cfg_timing.rfcab  = 10'd1;
      cfg_timing.rrefd  = 8'd1;
      cfg_sched.age_cap = 10'd2;
      cfg_refresh.trefi = 16'd74;
    end
  end

  // DERIVED SPACINGS AND AGE TICK
  // The recovery count of the derive unit is 1,024 ready cycles, far past any depth here, so its
  // output is left unused and the harness raises recovered when the solver chooses.
  hbc_sched_timing_t sched_timing;
  logic              age_tick;
  logic              derive_recovered;

  hbc_sched_derive u_derive (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_timing  (cfg_timing),
      .cfg_sched   (cfg_sched),
      .phy_ready   (phy_ready),
      .sched_timing(sched_timing),
      .age_tick    (age_tick),
      .recovered   (derive_recovered)
  );

  // RECOVERY AND TICKS
  // Recovered stays high until the next reset. The tick counter is held at 0 unless refresh is
  // enabled, the PHY ready and recovery over, so a tick needs at least REF_TREFI / 2 running
  // cycles in a row, the tick cycle included. The pace input is left free, which at this REF_TREFI
  // is close to what the pace counter gives (a pulse every two cycles, or every cycle while hot).
  logic        recovered_q;
  logic        tick_running;
  logic [15:0] tick_count_q;

  assign tick_running = cfg_refresh.enable && phy_ready && recovered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovered_q  <= 1'b0;
      tick_count_q <= '0;
    end else begin
      if (recover_done) begin
        recovered_q <= 1'b1;
      end
      if (!tick_running || ref_tick) begin
        tick_count_q <= '0;
      end else if (tick_count_q != '1) begin
        tick_count_q <= tick_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (!ref_tick
            || (tick_running && (17'(tick_count_q) + 17'd1 >= 17'(cfg_refresh.trefi >> 1))));
  end

  // The progress task holds the PHY ready, which cuts its run time about five times. A cycle with
  // the PHY not ready counts in no wait, and the lane grants can still hold back columns.
  always_comb begin
    if (SHORT_TIMING) begin
      assume (phy_ready);
    end
  end

  // REQUEST SPACE
  // Two rows of the four banks in two bank groups give every hit, miss, conflict
  // and bank-group case.
  always_comb begin
    assume (enq_req.row[ROW_W-1:1] == '0);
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
      .sched_timing  (sched_timing),
      .cfg_sched     (cfg_sched),
      .cfg_refresh   (cfg_refresh),
      .age_tick      (age_tick),
      .recovered     (recovered_q),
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

  // IDLE ROW CLOSE
  // The field is a free input rather than a constant, so every task covers idle close on, off and
  // changing in any cycle. The scheduler registers it, and no rule depends on it holding still.
  // The covers ask for an idle PRE, and for a request whose handshake meets it on the row bus.
  logic idle_pre_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_pre_q <= 1'b0;
    end else begin
      idle_pre_q <= dut.idle_take;
    end
  end

  idle_pre_seen :
  cover property (@(posedge clk) disable iff (!rst_n) idle_pre_q);
  idle_pre_met_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      idle_pre_q && enq_valid && (enq_req.bank == row_cmd.bank));

  // PROPERTIES
  // The checker reads the raw timing registers, so its rules do not depend on the derive unit.
  hbc_pc_sched_prop_chk u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_timing (cfg_timing),
      .cfg_sched  (cfg_sched),
      .cfg_refresh(cfg_refresh),
      .recovered  (recovered_q),
      .phy_ready  (phy_ready),
      .ref_tick   (ref_tick),
      .enq_valid  (enq_valid),
      .enq_req    (enq_req),
      .credit     (credit),
      .rd_grant   (rd_grant),
      .wr_grant   (wr_grant),
      .row_cmd    (row_cmd),
      .col_cmd    (col_cmd)
  );

endmodule
