// Load, hold and reset assertions of one gated register.
module hbc_gated_reg_chk #(
    parameter int unsigned WIDTH = 1,
    parameter bit RESET = 1'b0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  // LAST CYCLE
  logic             seen_q;
  logic             enable_q;
  logic [WIDTH-1:0] d_q;
  logic [WIDTH-1:0] q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q   <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      seen_q   <= 1'b1;
      enable_q <= enable;
    end
  end

  always_ff @(posedge clk) begin
    d_q <= d;
    q_q <= q;
  end

  // LOAD AND HOLD
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(seen_q && !enable_q) || (q == q_q));

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(seen_q && enable_q) || (q == d_q));

  // RESET VALUE UNTIL THE FIRST LOAD
  if (RESET) begin : g_reset
    logic fresh_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_q <= 1'b1;
      end else if (enable) begin
        fresh_q <= 1'b0;
      end
    end

    a_reset_value :
    assert property (@(posedge clk) disable iff (!rst_n) !fresh_q || (q == RESET_VALUE));
  end

endmodule

bind hbc_gated_reg hbc_gated_reg_chk #(
    .WIDTH      (WIDTH),
    .RESET      (RESET),
    .RESET_VALUE(RESET_VALUE)
) chk (.*);
