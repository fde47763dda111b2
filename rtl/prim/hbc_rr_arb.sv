// Round-robin arbiter whose priority moves only when a grant is taken.
module hbc_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,  // the current grant was used this cycle
    output logic [N-1:0] grant
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req   = req & mask_q;

  // Lowest set bit first among requesters above the last winner, then among all.
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant  = req & ~(req - 1'b1);
  assign grant        = (masked_req != '0) ? masked_grant : plain_grant;

  // PRIORITY POINTER
  // The mask keeps every requester above the winner, so the winner goes last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
