// Assertions on the lane to destination grants and line transfers of the drain.
module hbc_drain_chk
  import hbc_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [NUM_STACKS*NUM_LANES-1:0][NUM_DEST-1:0] lane_avail,
    input logic [NUM_STACKS*NUM_LANES-1:0][NUM_DEST-1:0] lane_grant,
    input logic [NUM_STACKS*NUM_LANES-1:0]               lane_valid,
    input logic [NUM_STACKS*NUM_LANES-1:0][  DEST_W-1:0] lane_dest,
    input logic [NUM_STACKS*NUM_LANES-1:0][   TAG_W-1:0] lane_tag,
    input logic [NUM_STACKS*NUM_LANES-1:0][  LINE_W-1:0] lane_data,
    input logic [            NUM_DEST-1:0]               dest_valid,
    input logic [            NUM_DEST-1:0][   TAG_W-1:0] dest_tag,
    input logic [            NUM_DEST-1:0][  LINE_W-1:0] dest_data
);

  localparam int unsigned NUM_SRC = NUM_STACKS * NUM_LANES;

  logic [NUM_DEST-1:0][ NUM_SRC-1:0] grant_by_dest;
  logic [NUM_DEST-1:0][ NUM_SRC-1:0] line_by_dest;
  logic [NUM_DEST-1:0][   TAG_W-1:0] line_tag;
  logic [NUM_DEST-1:0][  LINE_W-1:0] line_data;
  logic [ NUM_SRC-1:0][NUM_DEST-1:0] avail_prev_q;
  logic [ NUM_SRC-1:0][NUM_DEST-1:0] grant_prev_q;
  logic [NUM_DEST-1:0]               line_prev_q;
  logic [NUM_DEST-1:0][   TAG_W-1:0] tag_prev_q;
  logic [NUM_DEST-1:0][  LINE_W-1:0] data_prev_q;

  always_comb begin
    line_tag  = '0;
    line_data = '0;
    for (int unsigned d = 0; d < NUM_DEST; d++) begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        grant_by_dest[d][s] = lane_grant[s][d];
        line_by_dest[d][s]  = lane_valid[s] && (32'(lane_dest[s]) == d);
        if (line_by_dest[d][s]) begin
          line_tag[d]  = lane_tag[s];
          line_data[d] = lane_data[s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_prev_q <= '0;
      grant_prev_q <= '0;
      line_prev_q  <= '0;
    end else begin
      avail_prev_q <= lane_avail;
      grant_prev_q <= lane_grant;
      for (int unsigned d = 0; d < NUM_DEST; d++) begin
        line_prev_q[d] <= |line_by_dest[d];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_prev_q  <= line_tag;
    data_prev_q <= line_data;
  end

  // GRANTS
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_lane
    a_one_grant_per_lane :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_grant[s]));

    a_grant_avail :
    assert property (@(posedge clk) disable iff (!rst_n) (lane_grant[s] & ~avail_prev_q[s]) == '0);

    a_grant_gap :
    assert property (@(posedge clk) disable iff (!rst_n) (lane_grant[s] & grant_prev_q[s]) == '0);

    a_line_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid[s] |-> grant_prev_q[s][lane_dest[s]]);

    a_dest_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid[s] |-> (32'(lane_dest[s]) < NUM_DEST));
  end

  // ONE LINE PER DESTINATION
  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest
    a_one_grant_per_dest :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_by_dest[d]));

    a_one_line_per_dest :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(line_by_dest[d]));

    a_line_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n) dest_valid[d] == line_prev_q[d]);

    a_tag_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n)
      dest_valid[d] |-> (dest_tag[d] == tag_prev_q[d]));

    a_data_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n)
      dest_valid[d] |-> (dest_data[d] == data_prev_q[d]));
  end

endmodule

bind hbc_drain hbc_drain_chk chk (.*);
