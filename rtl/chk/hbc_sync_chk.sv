// Latency and reset assertions of one multi-flop synchronizer.
module hbc_sync_chk #(
    parameter  int unsigned WIDTH   = 1,
    parameter  int unsigned STAGES  = 2,
    localparam int unsigned COUNT_W = $clog2(STAGES + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] async_in,
    input logic [WIDTH-1:0] sync_out
);

  // EDGES SINCE THE RESET
  logic [COUNT_W-1:0] edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_q <= '0;
    end else if (edges_q != COUNT_W'(STAGES)) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  // The output is zero until the first sample has passed every stage, then the input of STAGES
  // edges before.
  a_reset_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (edges_q != COUNT_W'(STAGES)) |-> (sync_out == '0));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (edges_q == COUNT_W'(STAGES)) |-> (sync_out == $past(
      async_in, STAGES
  )));

endmodule

bind hbc_sync hbc_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) chk (.*);
