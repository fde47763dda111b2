// Bound assertions for the refresh slice of one pseudo-channel.
module hbc_refresh_chk
  import hbc_pkg::*;
#(
    localparam int unsigned OWED_W = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ref_enable,
    input logic        [       3:0] postpone_limit,
    input logic        [       3:0] pullin_limit,
    input logic                     ref_tick,
    input logic                     ref_issue,
    input hbc_row_op_e              ref_op,
    input logic                     ref_valid,
    input logic                     ref_block,
    input logic        [BANK_W-1:0] scan_q,
    input logic                     recover_q,
    input logic        [       1:0] pace_credit_q,
    input logic        [OWED_W-1:0] owed_base_q,
    input logic        [OWED_W-1:0] paid_q        [NUM_BANKS]
);

  localparam int unsigned CMP_W = OWED_W + 1;

  logic tick_since_refab_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_since_refab_q <= 1'b0;
    end else if (ref_tick) begin
      tick_since_refab_q <= 1'b1;
    end else if (ref_issue && (ref_op == ROW_REFAB)) begin
      tick_since_refab_q <= 1'b0;
    end
  end

  // CREDIT BOUNDS
  logic signed [CMP_W-1:0] bank_owed[NUM_BANKS];
  logic signed [CMP_W-1:0] postpone_ceiling;
  logic signed [CMP_W-1:0] pullin_floor;

  assign postpone_ceiling = signed'(CMP_W'(postpone_limit));
  assign pullin_floor = -signed'(CMP_W'(pullin_limit));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank

    assign bank_owed[b] = CMP_W'($signed(owed_base_q - paid_q[b]));

    a_postpone_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bank_owed[b] <= postpone_ceiling);

    a_pullin_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bank_owed[b] >= pullin_floor);

  end

  // A REFpb pulls a bank in only to one short of the limit.
  a_pullin_short :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_issue && (ref_op == ROW_REFPB)) || (bank_owed[scan_q] > pullin_floor + 1));

  // COMMANDS
  a_refab_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_issue && (ref_op == ROW_REFAB)) || tick_since_refab_q);

  a_refab_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_valid && ((ref_op == ROW_REFAB) || (ref_op == ROW_PREA))) || ref_block);

  a_idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) ref_enable || recover_q || !ref_valid);

  // PACING
  a_pace_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) pace_credit_q <= 2'd2);

  a_refpb_paced :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ref_issue && (ref_op == ROW_REFPB)) || (pace_credit_q != '0));

  a_recovery_prea_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(recover_q && ref_valid) || (ref_op == ROW_PREA));

endmodule

bind hbc_refresh hbc_refresh_chk chk (.*);
