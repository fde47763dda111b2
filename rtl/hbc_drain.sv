// Crossbar from every data lane to the read destinations, one line per destination per cycle.
module hbc_drain
  import hbc_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [NUM_STACKS*NUM_LANES-1:0][NUM_DEST-1:0] lane_avail,
    output logic [NUM_STACKS*NUM_LANES-1:0][NUM_DEST-1:0] lane_grant,
    input  logic [NUM_STACKS*NUM_LANES-1:0]               lane_valid,
    input  logic [NUM_STACKS*NUM_LANES-1:0][  DEST_W-1:0] lane_dest,
    input  logic [NUM_STACKS*NUM_LANES-1:0][   TAG_W-1:0] lane_tag,
    input  logic [NUM_STACKS*NUM_LANES-1:0][  LINE_W-1:0] lane_data,
    output logic [            NUM_DEST-1:0]               dest_valid,
    output logic [            NUM_DEST-1:0][   TAG_W-1:0] dest_tag,
    output logic [            NUM_DEST-1:0][  LINE_W-1:0] dest_data
);

  localparam int unsigned NUM_SRC = NUM_STACKS * NUM_LANES;

  // ELIGIBLE PAIRS
  // A pair granted in the previous cycle is skipped, because the lane's
  // avail bit does not yet show that grant and the lane may hold one line.
  logic [ NUM_SRC-1:0][NUM_DEST-1:0] pair_eligible;
  logic [NUM_DEST-1:0][ NUM_SRC-1:0] dest_req;
  logic [NUM_DEST-1:0][ NUM_SRC-1:0] dest_pick;
  logic [ NUM_SRC-1:0][NUM_DEST-1:0] lane_req;
  logic [ NUM_SRC-1:0][NUM_DEST-1:0] lane_pick;
  logic [NUM_DEST-1:0]               dest_accepted;

  assign pair_eligible = lane_avail & ~lane_grant;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DEST; d++) begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        dest_req[d][s] = pair_eligible[s][d];
        lane_req[s][d] = dest_pick[d][s];
      end
    end
  end

  always_comb begin
    dest_accepted = '0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      dest_accepted = dest_accepted | lane_pick[s];
    end
  end

  // GRANT STAGE
  // Each destination pointer moves only when its pick is accepted, which
  // keeps the destination pointers apart under load.
  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest_arb
    hbc_rr_arb #(
        .N(NUM_SRC)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (dest_req[d]),
        .advance(dest_accepted[d]),
        .grant  (dest_pick[d])
    );
  end

  // ACCEPT STAGE
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_lane_arb
    hbc_rr_arb #(
        .N(NUM_DEST)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (lane_req[s]),
        .advance(1'b1),
        .grant  (lane_pick[s])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_grant <= '0;
    end else begin
      lane_grant <= lane_pick;
    end
  end

  // LINE SELECT
  logic [NUM_DEST-1:0][NUM_SRC-1:0] line_sel;
  logic [NUM_DEST-1:0]              line_valid;
  logic [NUM_DEST-1:0][  TAG_W-1:0] line_tag;
  logic [NUM_DEST-1:0][ LINE_W-1:0] line_data;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DEST; d++) begin
      line_tag[d]  = '0;
      line_data[d] = '0;
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        line_sel[d][s] = lane_valid[s] && (lane_dest[s] == DEST_W'(d));
        if (line_sel[d][s]) begin
          line_tag[d]  = line_tag[d] | lane_tag[s];
          line_data[d] = line_data[d] | lane_data[s];
        end
      end
      line_valid[d] = |line_sel[d];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_valid <= '0;
    end else begin
      dest_valid <= line_valid;
    end
  end

  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest_out
    always_ff @(posedge clk) begin
      if (line_valid[d]) begin
        dest_tag[d]  <= line_tag[d];
        dest_data[d] <= line_data[d];
      end
    end
  end

endmodule
