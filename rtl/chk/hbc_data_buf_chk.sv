// Assertions on the grant, write beat and read landing timing of one stack data buffer.
module hbc_data_buf_chk
  import hbc_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic         [    NUM_LANES-1:0] pool_alloc,
    input logic         [    NUM_LANES-1:0] pool_free_valid,
    input logic         [PCS_PER_STACK-1:0] pc_rd_grant,
    input logic         [PCS_PER_STACK-1:0] pc_wr_grant,
    input hbc_col_cmd_t [PCS_PER_STACK-1:0] pc_col_cmd,
    input logic         [PCS_PER_STACK-1:0] hbm_wdata_valid,
    input logic         [PCS_PER_STACK-1:0] hbm_rdata_valid
);

  function automatic logic [PCS_PER_STACK-1:0] lane_pcs(input int unsigned lane);
    logic [PCS_PER_STACK-1:0] pcs;
    pcs = '0;
    for (int unsigned k = 0; k < PCS_PER_LANE; k++) begin
      pcs[k*NUM_LANES+lane] = 1'b1;
    end
    return pcs;
  endfunction

  logic [PCS_PER_STACK-1:0] col_rd;
  logic [PCS_PER_STACK-1:0] col_wr;
  logic [READ_LATENCY:0][PCS_PER_STACK-1:0] rd_hist_q;  // entry i holds the RD of cycle now - 1 - i
  logic [WRITE_LATENCY:0][PCS_PER_STACK-1:0] wr_hist_q;

  // RD history runs through a block reset, because the HBM is not reset and still returns the data
  // of a RD from before it. It starts empty, as the HBM has no read in flight at power-up.
  initial begin
    rd_hist_q = '0;
  end

  always @(posedge clk) begin
    rd_hist_q <= {rd_hist_q[READ_LATENCY-1:0], col_rd};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_hist_q <= '0;
    end else begin
      wr_hist_q[0] <= col_wr;
      for (int unsigned i = 1; i <= WRITE_LATENCY; i++) begin
        wr_hist_q[i] <= wr_hist_q[i-1];
      end
    end
  end

  for (genvar p = 0; p < PCS_PER_STACK; p++) begin : g_pc
    assign col_rd[p] = pc_col_cmd[p].valid && !pc_col_cmd[p].is_write;
    assign col_wr[p] = pc_col_cmd[p].valid && pc_col_cmd[p].is_write;

    // GRANT SPACING PER PC
    a_rd_grant_gap :
    assert property (@(posedge clk) disable iff (!rst_n) pc_rd_grant[p] |=> !pc_rd_grant[p]);

    a_wr_grant_gap :
    assert property (@(posedge clk) disable iff (!rst_n) pc_wr_grant[p] |=> !pc_wr_grant[p]);

    a_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n) !(pc_rd_grant[p] && pc_wr_grant[p]));

    // COMMANDS ONLY ON A GRANT
    a_rd_granted :
    assert property (@(posedge clk) disable iff (!rst_n) col_rd[p] |-> $past(pc_rd_grant[p]));

    a_wr_granted :
    assert property (@(posedge clk) disable iff (!rst_n) col_wr[p] |-> $past(pc_wr_grant[p]));

    // WRITE BEATS AT WR + WL AND WR + WL + 1
    a_wr_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      col_wr[p] |-> ##WRITE_LATENCY hbm_wdata_valid[p] ##1 hbm_wdata_valid[p]);

    a_wr_beats_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      hbm_wdata_valid[p] |->
          (wr_hist_q[WRITE_LATENCY-1][p] || wr_hist_q[WRITE_LATENCY][p]));

    // READ LANDING AT RD + RL AND RD + RL + 1
    a_rd_landing :
    assert property (@(posedge clk) disable iff (!rst_n)
      col_rd[p] |-> ##READ_LATENCY hbm_rdata_valid[p] ##1 hbm_rdata_valid[p]);

    a_rd_landing_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      hbm_rdata_valid[p] |->
          (rd_hist_q[READ_LATENCY-1][p] || rd_hist_q[READ_LATENCY][p]));
  end

  // GRANT SPACING PER LANE
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam logic [PCS_PER_STACK-1:0] LANE_PCS = lane_pcs(unsigned'(l));

    a_rd_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pc_rd_grant & LANE_PCS));

    a_wr_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pc_wr_grant & LANE_PCS));

    a_rd_lane_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((pc_rd_grant & LANE_PCS) != '0) |=> ((pc_rd_grant & LANE_PCS) == '0));

    a_wr_lane_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((pc_wr_grant & LANE_PCS) != '0) |=> ((pc_wr_grant & LANE_PCS) == '0));

    a_alloc_offered :
    assert property (@(posedge clk) disable iff (!rst_n) pool_alloc[l] |-> pool_free_valid[l]);
  end

endmodule

bind hbc_data_buf hbc_data_buf_chk chk (.*);
