// Assertions on the write pool and return FIFO bookkeeping of one data lane.
module hbc_data_lane_chk
  import hbc_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   pool_alloc,
    input logic                                                   pool_free_valid,
    input logic       [          POOL_IDX_W-1:0]                  pool_free_idx,
    input logic                                                   pool_wr_valid,
    input logic       [          POOL_IDX_W-1:0]                  pool_wr_idx,
    input hbc_wline_t                                             pool_wr_line,
    input logic       [          POOL_DEPTH-1:0]                  pool_free_q,
    input logic       [          POOL_DEPTH-1:0]                  pool_release,
    input logic       [$clog2(POOL_DEPTH+1)-1:0]                  pool_used_q,
    input logic                                                   pool_near_full,
    input logic       [        PCS_PER_LANE-1:0]                  col_rd_hit,
    input logic       [        PCS_PER_LANE-1:0]                  col_wr_hit,
    input logic       [          POOL_IDX_W-1:0]                  col_wr_idx,
    input logic       [        PCS_PER_LANE-1:0]                  pc_rd_grant,
    input logic       [        PCS_PER_LANE-1:0]                  rd_grant_prev_q,
    input logic       [        PCS_PER_LANE-1:0]                  rd_arb_grant,
    input logic       [           RET_DEPTH-1:0]                  ret_busy_q,
    input logic       [ $clog2(RET_DEPTH+1)-1:0]                  ret_credit_q,
    input logic       [        PCS_PER_LANE-1:0]                  hbm_wdata_valid,
    input logic       [              BEAT_W-1:0]                  hbm_wdata,
    input logic       [        PCS_PER_LANE-1:0][BEAT_STRB_W-1:0] hbm_wdata_strb,
    input logic       [        PCS_PER_LANE-1:0]                  hbm_rdata_valid,
    input logic                                                   land_head_valid,
    input logic       [            NUM_DEST-1:0]                  ret_grant,
    input logic       [            NUM_DEST-1:0]                  dest_valid,
    input logic                                                   ret_valid,
    input logic       [              DEST_W-1:0]                  ret_dest
);

  // SHADOW POOL
  logic       [   POOL_DEPTH-1:0] allocated_q;
  logic       [   POOL_DEPTH-1:0] written_q;
  hbc_wline_t                     shadow_line_q  [     POOL_DEPTH];
  hbc_wline_t                     expect_line_q  [WRITE_LATENCY+2];
  logic       [WRITE_LATENCY+1:0] expect_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      written_q   <= '0;
    end else begin
      allocated_q <= (allocated_q | ((pool_alloc && pool_free_valid) ?
                                     (POOL_DEPTH'(1) << pool_free_idx) : '0)) & ~pool_release;
      written_q   <= (written_q | (pool_wr_valid ? (POOL_DEPTH'(1) << pool_wr_idx) : '0)) &
          ~pool_release;
    end
  end

  always_ff @(posedge clk) begin
    if (pool_wr_valid) begin
      shadow_line_q[pool_wr_idx] <= pool_wr_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[WRITE_LATENCY:0], |col_wr_hit};
    end
  end

  always_ff @(posedge clk) begin
    expect_line_q[0] <= shadow_line_q[col_wr_idx];
    for (int unsigned i = 1; i < WRITE_LATENCY + 2; i++) begin
      expect_line_q[i] <= expect_line_q[i-1];
    end
  end

  // READS FROM BEFORE THE RESET
  // rd_all_q runs through a block reset like the HBM, while rd_since_q restarts with the block, so
  // an entry set only in rd_all_q is a RD from before the last reset. Its beats find the landing
  // FIFO empty, since no RD issues within the recovery wait.
  logic [  READ_LATENCY:0][PCS_PER_LANE-1:0] rd_all_q;
  logic [  READ_LATENCY:0][PCS_PER_LANE-1:0] rd_since_q;
  logic [PCS_PER_LANE-1:0]                   rd_stale;  // beat due from such a RD

  initial begin
    rd_all_q = '0;
  end

  always @(posedge clk) begin
    rd_all_q <= {rd_all_q[READ_LATENCY-1:0], col_rd_hit};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_since_q <= '0;
    end else begin
      rd_since_q <= {rd_since_q[READ_LATENCY-1:0], col_rd_hit};
    end
  end

  assign rd_stale = (rd_all_q[READ_LATENCY-1] & ~rd_since_q[READ_LATENCY-1]) |
      (rd_all_q[READ_LATENCY] & ~rd_since_q[READ_LATENCY]);

  // ENTRY COUNTS
  int unsigned pool_listed;
  int unsigned pool_used;
  int unsigned pool_allocated;
  int unsigned ret_accounted;

  always_comb begin
    pool_listed = unsigned'($countones(pool_free_q)) + 32'(pool_free_valid);
    pool_used = 32'(pool_used_q);
    pool_allocated = unsigned'($countones(allocated_q));
    ret_accounted = 32'(ret_credit_q) + unsigned'($countones(ret_busy_q)) + 32'(|pc_rd_grant) +
        32'(|rd_grant_prev_q);
  end

  // POOL FREE LIST
  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pool_alloc |-> pool_free_valid);

  a_pool_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) pool_listed + pool_used == POOL_DEPTH);

  a_pool_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pool_allocated == pool_used);

  a_near_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_near_full == (pool_allocated >= POOL_NEAR_FULL));

  a_offer_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_free_valid |-> !pool_free_q[pool_free_idx]);

  a_offer_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_free_valid |-> !allocated_q[pool_free_idx]);

  a_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_release & ~allocated_q) == '0);

  a_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_wr_valid |-> (allocated_q[pool_wr_idx] ||
                       (pool_alloc && pool_free_valid && (pool_free_idx == pool_wr_idx))));

  a_wr_entry_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|col_wr_hit) |-> (allocated_q[col_wr_idx] && written_q[col_wr_idx]));

  // WRITE BEAT CONTENT
  a_beat0_content :
  assert property (@(posedge clk) disable iff (!rst_n)
    expect_valid_q[WRITE_LATENCY-1] |->
        (hbm_wdata == expect_line_q[WRITE_LATENCY-1].data[BEAT_W-1:0]));

  a_beat1_content :
  assert property (@(posedge clk) disable iff (!rst_n)
    expect_valid_q[WRITE_LATENCY] |->
        (hbm_wdata == expect_line_q[WRITE_LATENCY].data[LINE_W-1:BEAT_W]));

  for (genvar k = 0; k < PCS_PER_LANE; k++) begin : g_strb
    a_beat0_strb :
    assert property (@(posedge clk) disable iff (!rst_n)
      (expect_valid_q[WRITE_LATENCY-1] && hbm_wdata_valid[k]) |->
          (hbm_wdata_strb[k] == expect_line_q[WRITE_LATENCY-1].mask[BEAT_STRB_W-1:0]));

    a_beat1_strb :
    assert property (@(posedge clk) disable iff (!rst_n)
      (expect_valid_q[WRITE_LATENCY] && hbm_wdata_valid[k]) |->
          (hbm_wdata_strb[k] == expect_line_q[WRITE_LATENCY].mask[MASK_W-1:BEAT_STRB_W]));

    a_strb_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !hbm_wdata_valid[k] |-> (hbm_wdata_strb[k] == '0));
  end

  // RETURN FIFO RESERVATIONS
  a_ret_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) ret_accounted == RET_DEPTH);

  a_rd_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (|rd_arb_grant) |-> (ret_credit_q != '0));

  a_rd_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) (|col_rd_hit) |-> (ret_busy_q != '1));

  a_land_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|(hbm_rdata_valid & ~rd_stale)) |-> land_head_valid);

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|(hbm_rdata_valid & rd_stale)) |-> !land_head_valid);

  // DRAIN SIDE
  a_one_ret_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_grant));

  a_ret_grant_has_line :
  assert property (@(posedge clk) disable iff (!rst_n) (ret_grant & ~dest_valid) == '0);

  a_ret_dest_range :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> (32'(ret_dest) < NUM_DEST));

endmodule

bind hbc_data_lane hbc_data_lane_chk chk (.*);
