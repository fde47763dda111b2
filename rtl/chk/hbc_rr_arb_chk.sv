// Grant, priority and fairness assertions of one round-robin arbiter.
module hbc_rr_arb_chk #(
    parameter  int unsigned N      = 4,
    localparam int unsigned WAIT_W = $clog2(N) + 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  logic                     moved;
  logic                     seen_q;
  logic                     moved_q;
  logic [N-1:0]             req_q;
  logic [N-1:0]             grant_q;
  logic [N-1:0][WAIT_W-1:0] wait_q;  // grants taken by others while the request waits

  assign moved = advance && (grant != '0);

  // LAST CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      moved_q <= 1'b0;
      req_q   <= '0;
      grant_q <= '0;
    end else begin
      seen_q  <= 1'b1;
      moved_q <= moved;
      req_q   <= req;
      grant_q <= grant;
    end
  end

  // GRANT
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));

  // PRIORITY MOVES ONLY ON A TAKEN GRANT
  a_grant_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_q && !moved_q && (req == req_q) |-> (grant == grant_q));

  // FAIRNESS
  // A request held high is granted after at most N - 1 taken grants to the others.
  for (genvar i = 0; i < N; i++) begin : g_req
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else if (!req[i] || grant[i]) begin
        wait_q[i] <= '0;
      end else if (moved && (wait_q[i] != '1)) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      req[i] && (32'(wait_q[i]) >= N - 1) |-> grant[i]);
  end

endmodule

bind hbc_rr_arb hbc_rr_arb_chk #(.N(N)) chk (.*);
