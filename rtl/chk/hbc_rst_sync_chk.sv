// Assertion and release assertions of the reset synchronizer.
module hbc_rst_sync_chk #(
    parameter  int unsigned STAGES  = 2,
    localparam int unsigned COUNT_W = $clog2(STAGES + 1)
) (
    input logic clk,
    input logic rst_n_async,
    input logic rst_n_sync
);

  // Flops are random until the first edge with the reset asserted, so the checks start after it.
  logic armed;

  initial begin
    armed = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n_async) begin
      armed <= 1'b1;
    end
  end

  // EDGES SINCE THE RELEASE
  logic [COUNT_W-1:0] edges_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      edges_q <= '0;
    end else if (edges_q != COUNT_W'(STAGES)) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  // The output follows an assertion at once, without waiting for an edge.
  a_assert_async :
  assert property (@(posedge clk) disable iff (!armed) !rst_n_async |-> !rst_n_sync);

  // It rises on the STAGES-th edge after the input's release and at no other time.
  a_release_sync :
  assert property (@(posedge clk) disable iff (!armed) rst_n_sync == (edges_q == COUNT_W'(STAGES)));

endmodule

bind hbc_rst_sync hbc_rst_sync_chk #(.STAGES(STAGES)) chk (.*);
