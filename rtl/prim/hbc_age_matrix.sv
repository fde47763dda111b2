// Age matrix that finds the oldest requester in each of several request vectors.
module hbc_age_matrix #(
    parameter int unsigned N = 16,
    parameter int unsigned NUM_REQ = 1,
    localparam int unsigned PAIRS = N * (N - 1) / 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      alloc_valid,
    input  logic [      N-1:0]        alloc_onehot,
    input  logic [NUM_REQ-1:0][N-1:0] req,
    output logic [NUM_REQ-1:0][N-1:0] oldest
);

  // Only the upper triangle is stored, so two entries always have exactly one order.
  function automatic int unsigned pair_index(input int unsigned lo, input int unsigned hi);
    return lo * N - (lo * (lo + 1)) / 2 + (hi - lo - 1);
  endfunction

  logic [PAIRS-1:0] pair_q;  // lower index older
  logic [N-1:0][N-1:0] older;  // [i][j] set when i is older than j

  // ORDER UPDATE
  // A new entry is younger than every other slot, valid or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '1;
    end else if (alloc_valid) begin
      for (int unsigned lo = 0; lo < N; lo++) begin
        for (int unsigned hi = lo + 1; hi < N; hi++) begin
          if (alloc_onehot[hi]) begin
            pair_q[pair_index(lo, hi)] <= 1'b1;
          end else if (alloc_onehot[lo]) begin
            pair_q[pair_index(lo, hi)] <= 1'b0;
          end
        end
      end
    end
  end

  // FULL RELATION
  always_comb begin
    older = '0;
    for (int unsigned lo = 0; lo < N; lo++) begin
      for (int unsigned hi = lo + 1; hi < N; hi++) begin
        older[lo][hi] = pair_q[pair_index(lo, hi)];
        older[hi][lo] = !pair_q[pair_index(lo, hi)];
      end
    end
  end

  // OLDEST PER VECTOR
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      for (int unsigned i = 0; i < N; i++) begin
        logic beaten;
        beaten = 1'b0;
        for (int unsigned j = 0; j < N; j++) begin
          beaten = beaten | (req[r][j] & older[j][i]);
        end
        oldest[r][i] = req[r][i] & !beaten;
      end
    end
  end

endmodule
