// Cover points of one data buffer lane.
module hbc_data_lane_cov
  import hbc_pkg::*;
#(
    localparam int unsigned POOL_CNT_W = $clog2(POOL_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pool_alloc,
    input logic                  pool_near_full,
    input logic [POOL_CNT_W-1:0] pool_used_q
);

  // WRITE POOL
  cov_write_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n) pool_used_q == POOL_CNT_W'(POOL_DEPTH));
  cov_write_pool_near_full_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) pool_near_full && pool_alloc);

endmodule

bind hbc_data_lane hbc_data_lane_cov cov (.*);
