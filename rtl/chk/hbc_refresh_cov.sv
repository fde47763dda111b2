// Cover points of the refresh slice.
module hbc_refresh_cov
  import hbc_pkg::*;
#(
    localparam int unsigned OWED_W = 5,
    localparam int unsigned CMP_W  = OWED_W + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ref_enable,
    input logic        [       3:0] postpone_limit,
    input logic                     ref_tick,
    input logic                     scan_busy,
    input logic                     ref_issue,
    input hbc_row_op_e              ref_op,
    input logic                     force_q,
    input logic signed [ CMP_W-1:0] scan_owed,
    input logic        [OWED_W-1:0] owed_base_q,
    input logic        [OWED_W-1:0] paid_q        [NUM_BANKS]
);

  // PULL-IN AND POSTPONEMENT
  cov_refpb_pullin :
  cover property (@(posedge clk) disable iff (!rst_n) ref_issue && (ref_op == ROW_REFPB) && (scan_owed <= CMP_W'(signed'(0))));
  cov_refpb_postponed_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ref_enable && !force_q && scan_busy && (scan_owed > CMP_W'(signed'(0))));
  cov_refpb_postpone_limit_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ref_enable && scan_busy && (scan_owed >= signed'(CMP_W'(postpone_limit))));

  // HOT CROSSING AT THE LIMIT
  // The slice does not see the hot flag, so a crossing is read from the tick spacing. A gap
  // under three quarters of the previous one only follows the halving of the refresh interval.
  logic [NUM_BANKS-1:0] bank_at_limit;
  logic [         15:0] gap_q;
  logic [         15:0] last_gap_q;
  logic                 all_at_limit_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_at_limit[b] = (CMP_W'($signed(owed_base_q - paid_q[b])) >=
                          signed'(CMP_W'(postpone_limit)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q          <= '0;
      last_gap_q     <= '0;
      all_at_limit_q <= 1'b0;
    end else if (ref_tick) begin
      gap_q          <= '0;
      last_gap_q     <= gap_q;
      all_at_limit_q <= (bank_at_limit == '1);
    end else begin
      if (gap_q != '1) begin
        gap_q <= gap_q + 16'd1;
      end
      all_at_limit_q <= all_at_limit_q || (bank_at_limit == '1);
    end
  end

  cov_hot_at_postpone_limit :
  cover property (@(posedge clk) disable iff (!rst_n) ref_tick && all_at_limit_q && (last_gap_q != '0)
                                 && ((18'(gap_q) << 2) < ((18'(last_gap_q) << 1) + 18'(last_gap_q))));

endmodule

bind hbc_refresh hbc_refresh_cov cov (.*);
