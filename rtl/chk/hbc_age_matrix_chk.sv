// Order and oldest-pick assertions of one age matrix, against a rank model of the allocations.
module hbc_age_matrix_chk #(
    parameter  int unsigned N       = 16,
    parameter  int unsigned NUM_REQ = 1,
    localparam int unsigned RANK_W  = (N > 1) ? $clog2(N) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      alloc_valid,
    input logic [      N-1:0]        alloc_onehot,
    input logic [NUM_REQ-1:0][N-1:0] req,
    input logic [NUM_REQ-1:0][N-1:0] oldest,
    input logic [      N-1:0][N-1:0] older
);

  // RANK MODEL
  // Rank 0 is the oldest slot. A new entry takes the last rank and the slots behind it move up one.
  // Only slots allocated since the reset are compared, since their order is set by allocations.
  logic [     N-1:0][RANK_W-1:0] rank_q;
  logic [     N-1:0]             allocated_q;
  logic [RANK_W-1:0]             alloc_rank;
  logic                          alloc_one;

  // Yosys has no $onehot, so the one-hot tests are spelled out for a formal harness to read.
  assign alloc_one = (alloc_onehot != '0) && ((alloc_onehot & (alloc_onehot - 1'b1)) == '0);

  always_comb begin
    alloc_rank = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (alloc_onehot[i]) begin
        alloc_rank = alloc_rank | rank_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < N; i++) begin
        rank_q[i] <= RANK_W'(i);
      end
      allocated_q <= '0;
    end else if (alloc_valid && alloc_one) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (alloc_onehot[i]) begin
          rank_q[i] <= RANK_W'(N - 1);
        end else if (rank_q[i] > alloc_rank) begin
          rank_q[i] <= rank_q[i] - 1'b1;
        end
      end
      allocated_q <= allocated_q | alloc_onehot;
    end
  end

  // EXPECTED PICKS
  logic [NUM_REQ-1:0][N-1:0] expected;
  logic [NUM_REQ-1:0]        pick_ok;
  logic [NUM_REQ-1:0]        model_ok;
  logic                      order_ok;
  logic                      antisymmetric;

  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      for (int unsigned i = 0; i < N; i++) begin
        expected[r][i] = req[r][i];
        for (int unsigned j = 0; j < N; j++) begin
          if (req[r][j] && (rank_q[j] < rank_q[i])) begin
            expected[r][i] = 1'b0;
          end
        end
      end
      pick_ok[r] = ((oldest[r] & (oldest[r] - 1'b1)) == '0) && ((oldest[r] & ~req[r]) == '0) &&
          ((oldest[r] != '0) == (req[r] != '0));
      model_ok[r] = ((req[r] & ~allocated_q) != '0) || (oldest[r] == expected[r]);
    end
  end

  always_comb begin
    order_ok      = 1'b1;
    antisymmetric = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        if (i != j) begin
          antisymmetric = antisymmetric && (older[i][j] != older[j][i]);
          if (allocated_q[i] && allocated_q[j]) begin
            order_ok = order_ok && (older[i][j] == (rank_q[i] < rank_q[j]));
          end
        end
      end
    end
  end

  // ALLOCATION
  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_valid || alloc_one);

  // RELATION
  a_antisymmetric :
  assert property (@(posedge clk) disable iff (!rst_n) antisymmetric);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  // OLDEST PER VECTOR
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_pick_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) pick_ok[r]);

    a_pick_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) model_ok[r]);
  end

endmodule

bind hbc_age_matrix hbc_age_matrix_chk #(
    .N      (N),
    .NUM_REQ(NUM_REQ)
) chk (.*);
