// Data buffer of one stack, split into lanes that each serve every eighth PC.
module hbc_data_buf
  import hbc_pkg::*;
#(
    parameter int unsigned STACK_ID = 0
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic         [    NUM_LANES-1:0]                  pool_alloc,
    output logic         [    NUM_LANES-1:0]                  pool_free_valid,
    output logic         [    NUM_LANES-1:0][ POOL_IDX_W-1:0] pool_free_idx,
    input  logic         [    NUM_LANES-1:0]                  pool_wr_valid,
    input  logic         [    NUM_LANES-1:0][ POOL_IDX_W-1:0] pool_wr_idx,
    input  hbc_wline_t   [    NUM_LANES-1:0]                  pool_wr_line,
    input  logic         [PCS_PER_STACK-1:0]                  pc_rd_cand,
    input  logic         [PCS_PER_STACK-1:0]                  pc_wr_cand,
    output logic         [PCS_PER_STACK-1:0]                  pc_rd_grant,
    output logic         [PCS_PER_STACK-1:0]                  pc_wr_grant,
    output logic         [PCS_PER_STACK-1:0]                  pc_pool_near_full,
    input  hbc_col_cmd_t [PCS_PER_STACK-1:0]                  pc_col_cmd,
    output logic         [PCS_PER_STACK-1:0]                  hbm_wdata_valid,
    output logic         [PCS_PER_STACK-1:0][     BEAT_W-1:0] hbm_wdata,
    output logic         [PCS_PER_STACK-1:0][BEAT_STRB_W-1:0] hbm_wdata_strb,
    input  logic         [PCS_PER_STACK-1:0]                  hbm_rdata_valid,
    input  logic         [PCS_PER_STACK-1:0][     BEAT_W-1:0] hbm_rdata,
    output logic         [    NUM_LANES-1:0][   NUM_DEST-1:0] ret_avail,
    input  logic         [    NUM_LANES-1:0][   NUM_DEST-1:0] ret_grant,
    output logic         [    NUM_LANES-1:0]                  ret_valid,
    output logic         [    NUM_LANES-1:0][     DEST_W-1:0] ret_dest,
    output logic         [    NUM_LANES-1:0][      TAG_W-1:0] ret_tag,
    output logic         [    NUM_LANES-1:0][     LINE_W-1:0] ret_data
);

  if (STACK_ID >= NUM_STACKS) begin : g_bad_stack
    $error("hbc_data_buf: STACK_ID %0d is not a stack of this build", STACK_ID);
  end

  // LANES
  // Lane l serves PCs l, l + NUM_LANES, l + 2 * NUM_LANES and so on.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic         [PCS_PER_LANE-1:0]                  lane_rd_cand;
    logic         [PCS_PER_LANE-1:0]                  lane_wr_cand;
    logic         [PCS_PER_LANE-1:0]                  lane_rd_grant;
    logic         [PCS_PER_LANE-1:0]                  lane_wr_grant;
    logic                                             lane_near_full;
    hbc_col_cmd_t [PCS_PER_LANE-1:0]                  lane_col_cmd;
    logic         [PCS_PER_LANE-1:0]                  lane_wdata_valid;
    logic         [      BEAT_W-1:0]                  lane_wdata;
    logic         [PCS_PER_LANE-1:0][BEAT_STRB_W-1:0] lane_wdata_strb;
    logic         [PCS_PER_LANE-1:0]                  lane_rdata_valid;
    logic         [PCS_PER_LANE-1:0][     BEAT_W-1:0] lane_rdata;

    for (genvar k = 0; k < PCS_PER_LANE; k++) begin : g_pc
      localparam int unsigned PC = k * NUM_LANES + l;

      assign lane_rd_cand[k]       = pc_rd_cand[PC];
      assign lane_wr_cand[k]       = pc_wr_cand[PC];
      assign lane_col_cmd[k]       = pc_col_cmd[PC];
      assign lane_rdata_valid[k]   = hbm_rdata_valid[PC];
      assign lane_rdata[k]         = hbm_rdata[PC];
      assign pc_rd_grant[PC]       = lane_rd_grant[k];
      assign pc_wr_grant[PC]       = lane_wr_grant[k];
      assign pc_pool_near_full[PC] = lane_near_full;
      assign hbm_wdata_valid[PC]   = lane_wdata_valid[k];
      assign hbm_wdata[PC]         = lane_wdata;
      assign hbm_wdata_strb[PC]    = lane_wdata_strb[k];
    end

    hbc_data_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .pool_alloc     (pool_alloc[l]),
        .pool_free_valid(pool_free_valid[l]),
        .pool_free_idx  (pool_free_idx[l]),
        .pool_wr_valid  (pool_wr_valid[l]),
        .pool_wr_idx    (pool_wr_idx[l]),
        .pool_wr_line   (pool_wr_line[l]),
        .pc_rd_cand     (lane_rd_cand),
        .pc_wr_cand     (lane_wr_cand),
        .pc_rd_grant    (lane_rd_grant),
        .pc_wr_grant    (lane_wr_grant),
        .pool_near_full (lane_near_full),
        .pc_col_cmd     (lane_col_cmd),
        .hbm_wdata_valid(lane_wdata_valid),
        .hbm_wdata      (lane_wdata),
        .hbm_wdata_strb (lane_wdata_strb),
        .hbm_rdata_valid(lane_rdata_valid),
        .hbm_rdata      (lane_rdata),
        .ret_avail      (ret_avail[l]),
        .ret_grant      (ret_grant[l]),
        .ret_valid      (ret_valid[l]),
        .ret_dest       (ret_dest[l]),
        .ret_tag        (ret_tag[l]),
        .ret_data       (ret_data[l])
    );
  end

endmodule
