// Per-bank refresh credits and refresh command requests of one pseudo-channel.
module hbc_refresh
  import hbc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ref_enable,
    input  logic        [          3:0] postpone_limit,
    input  logic        [          3:0] pullin_limit,
    input  logic                        ref_tick,
    input  logic                        scan_busy,       // a request to scan_bank is queued
    input  logic                        queue_idle,      // no request queued or arriving
    input  logic        [NUM_BANKS-1:0] bank_open,
    input  logic        [NUM_BANKS-1:0] bank_row_ready,
    input  logic                        refpb_ready,
    input  logic                        refpb_spaced,    // half tRFCpb since the last REFpb
    input  logic                        prea_ready,
    input  logic                        refab_ready,
    input  logic                        ref_issue,       // the request below went out
    output logic        [   BANK_W-1:0] scan_bank,
    output logic                        ref_valid,
    output hbc_row_op_e                 ref_op,
    output logic                        ref_block        // forced refresh in progress
);

  localparam int unsigned OWED_W = 5;
  localparam int unsigned CMP_W = OWED_W + 1;
  localparam logic [1:0] TICK_GUARD = 2'd3;

  logic        [OWED_W-1:0] owed_base_q;  // ticks less REFabs
  logic        [OWED_W-1:0] paid_q                            [NUM_BANKS];  // REFpb per bank
  logic        [BANK_W-1:0] scan_q;
  logic                     force_q;
  logic                     armed_q;
  logic        [       1:0] since_tick_q;
  logic signed [ CMP_W-1:0] scan_owed;
  logic signed [ CMP_W-1:0] pullin_floor;
  logic signed [ CMP_W-1:0] postpone_ceiling;
  logic                     scan_over;
  logic                     scan_ahead;
  logic                     scan_eligible;
  logic                     issue_refpb;
  logic                     issue_refab;

  assign scan_bank = scan_q;

  // SCAN OF ONE BANK PER CYCLE
  // Pull-in stops one short of the limit, so a forced REFab never pushes a bank past it.
  // While requests are queued, a bank that owes nothing is refreshed only half a
  // tRFCpb after the last REFpb. The refreshes after a tick then spread over the
  // interval instead of taking most banks of a busy PC at once.
  // A bank owes the shared count less its own REFpbs, modulo 2^OWED_W.
  assign scan_owed = CMP_W'($signed(owed_base_q - paid_q[scan_q]));
  assign pullin_floor = CMP_W'(signed'(2)) - signed'(CMP_W'(pullin_limit));
  assign postpone_ceiling = signed'(CMP_W'(postpone_limit));
  assign scan_over = (scan_owed >= postpone_ceiling);
  assign scan_ahead = (scan_owed <= CMP_W'(signed'(0)));
  assign scan_eligible    = ref_enable && !force_q && !scan_busy && (scan_owed >= pullin_floor)
                         && (refpb_spaced || !scan_ahead || queue_idle);

  // The pointer stays only on a request that did not go out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else if (!ref_valid || ref_issue) begin
      scan_q <= scan_q + 1'b1;
    end
  end

  // CREDIT COUNTERS
  assign issue_refpb = ref_issue && (ref_op == ROW_REFPB);
  assign issue_refab = ref_issue && (ref_op == ROW_REFAB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_base_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        paid_q[b] <= '0;
      end
    end else begin
      if (ref_tick != issue_refab) begin
        owed_base_q <= ref_tick ? owed_base_q + 1'b1 : owed_base_q - 1'b1;
      end
      if (issue_refpb) begin
        paid_q[scan_q] <= paid_q[scan_q] + 1'b1;
      end
    end
  end

  // FORCED REFRESH
  // A tick arms the next REFab. REFab also keeps a few cycles clear of that
  // tick, because the HBM model may place the tick up to two cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_q      <= 1'b0;
      armed_q      <= 1'b0;
      since_tick_q <= '0;
    end else begin
      if (!ref_enable) begin
        force_q <= 1'b0;
      end else if (force_q) begin
        force_q <= !issue_refab;
      end else begin
        force_q <= armed_q && scan_over;
      end
      if (ref_tick) begin
        armed_q <= 1'b1;
      end else if (issue_refab) begin
        armed_q <= 1'b0;
      end
      if (ref_tick) begin
        since_tick_q <= '0;
      end else if (since_tick_q != TICK_GUARD) begin
        since_tick_q <= since_tick_q + 2'd1;
      end
    end
  end

  assign ref_block = force_q;

  // REQUEST
  always_comb begin
    ref_valid = 1'b0;
    ref_op    = ROW_REFPB;
    if (force_q && ref_enable) begin
      if (bank_open != '0) begin
        ref_op    = ROW_PREA;
        ref_valid = prea_ready;
      end else begin
        ref_op    = ROW_REFAB;
        ref_valid = refab_ready && armed_q && (since_tick_q == TICK_GUARD);
      end
    end else if (scan_eligible && bank_row_ready[scan_q]) begin
      if (bank_open[scan_q]) begin
        ref_op    = ROW_PRE;
        ref_valid = 1'b1;
      end else begin
        ref_valid = refpb_ready;
      end
    end
  end

endmodule
