// Data lane with a write pool, a return FIFO and the data-slot arbiter of its PCs.
module hbc_data_lane
  import hbc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pool_alloc,
    output logic pool_free_valid,
    output logic [POOL_IDX_W-1:0] pool_free_idx,
    input logic pool_wr_valid,
    input logic [POOL_IDX_W-1:0] pool_wr_idx,
    input hbc_wline_t pool_wr_line,
    input logic [PCS_PER_LANE-1:0] pc_rd_cand,
    input logic [PCS_PER_LANE-1:0] pc_wr_cand,
    output logic [PCS_PER_LANE-1:0] pc_rd_grant,
    output logic [PCS_PER_LANE-1:0] pc_wr_grant,
    output logic pool_near_full,
    input hbc_col_cmd_t [PCS_PER_LANE-1:0] pc_col_cmd,
    output logic [PCS_PER_LANE-1:0] hbm_wdata_valid,
    output logic [BEAT_W-1:0] hbm_wdata,  // shared by the lane's PCs
    output logic [PCS_PER_LANE-1:0][BEAT_STRB_W-1:0] hbm_wdata_strb,
    input logic [PCS_PER_LANE-1:0] hbm_rdata_valid,
    input logic [PCS_PER_LANE-1:0][BEAT_W-1:0] hbm_rdata,
    output logic [NUM_DEST-1:0] ret_avail,
    input logic [NUM_DEST-1:0] ret_grant,
    output logic ret_valid,
    output logic [DEST_W-1:0] ret_dest,
    output logic [TAG_W-1:0] ret_tag,
    output logic [LINE_W-1:0] ret_data
);

  localparam int unsigned POOL_CNT_W = $clog2(POOL_DEPTH + 1);
  localparam int unsigned RET_IDX_W = $clog2(RET_DEPTH);
  localparam int unsigned RET_CNT_W = $clog2(RET_DEPTH + 1);
  localparam int unsigned LAND_W = RET_IDX_W + DEST_W;

  typedef struct packed {
    logic                    valid;
    logic [PCS_PER_LANE-1:0] pc;
    logic [POOL_IDX_W-1:0]   idx;
  } hbc_lane_wr_stage_t;

  typedef struct packed {
    logic [RET_IDX_W-1:0] entry;
    logic [DEST_W-1:0]    dest;
  } hbc_lane_land_t;

  // COLUMN COMMAND DECODE
  logic        [PCS_PER_LANE-1:0] col_rd_hit;
  logic        [PCS_PER_LANE-1:0] col_wr_hit;
  logic        [  POOL_IDX_W-1:0] col_wr_idx;
  logic        [      QTAG_W-1:0] col_rd_bits;
  hbc_rd_tag_t                    col_rd_tag;
  logic                           unused_bits;

  always_comb begin
    col_wr_idx  = '0;
    col_rd_bits = '0;
    for (int unsigned k = 0; k < PCS_PER_LANE; k++) begin
      col_rd_hit[k] = pc_col_cmd[k].valid && !pc_col_cmd[k].is_write;
      col_wr_hit[k] = pc_col_cmd[k].valid && pc_col_cmd[k].is_write;
      if (col_wr_hit[k]) begin
        col_wr_idx = col_wr_idx | pc_col_cmd[k].tag[POOL_IDX_W-1:0];
      end
      if (col_rd_hit[k]) begin
        col_rd_bits = col_rd_bits | pc_col_cmd[k].tag;
      end
    end
  end

  assign col_rd_tag = col_rd_bits;

  // WRITE POOL FREE LIST
  logic               [POOL_DEPTH-1:0] pool_free_q;  // free entries other than the one on offer
  logic               [POOL_DEPTH-1:0] pool_pick;
  logic               [POOL_IDX_W-1:0] pool_pick_idx;
  logic               [POOL_DEPTH-1:0] pool_release;
  logic                                pool_take;
  logic                                pool_alloc_fire;
  logic               [POOL_CNT_W-1:0] pool_used_q;
  logic               [POOL_CNT_W-1:0] pool_used_next;
  hbc_lane_wr_stage_t                  wr_s1_q;
  hbc_lane_wr_stage_t                  wr_s2_q;
  hbc_lane_wr_stage_t                  wr_s3_q;
  hbc_lane_wr_stage_t                  wr_s4_q;

  assign pool_pick       = pool_free_q & ~(pool_free_q - 1'b1);
  assign pool_alloc_fire = pool_alloc && pool_free_valid;
  assign pool_take       = pool_alloc_fire || !pool_free_valid;

  always_comb begin
    pool_pick_idx = '0;
    for (int unsigned i = 0; i < POOL_DEPTH; i++) begin
      if (pool_pick[i]) begin
        pool_pick_idx = pool_pick_idx | POOL_IDX_W'(i);
      end
    end
  end

  // The entry is returned once its last beat sits in the output flop, so
  // a new owner can write the RAM no earlier than the cycle after that beat.
  assign pool_release = wr_s4_q.valid ? (POOL_DEPTH'(1) << wr_s4_q.idx) : '0;

  always_comb begin
    pool_used_next = pool_used_q;
    if (pool_alloc_fire && !wr_s4_q.valid) begin
      pool_used_next = pool_used_q + 1'b1;
    end else if (!pool_alloc_fire && wr_s4_q.valid) begin
      pool_used_next = pool_used_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q     <= '1;
      pool_free_valid <= 1'b0;
      pool_free_idx   <= '0;
      pool_used_q     <= '0;
      pool_near_full  <= 1'b0;
    end else begin
      pool_free_q <= (pool_free_q & ~(pool_take ? pool_pick : '0)) | pool_release;
      if (pool_take) begin
        pool_free_valid <= (pool_free_q != '0);
        pool_free_idx   <= pool_pick_idx;
      end
      pool_used_q    <= pool_used_next;
      pool_near_full <= (pool_used_next >= POOL_CNT_W'(POOL_NEAR_FULL));
    end
  end

  // WRITE POOL STORAGE
  hbc_wline_t pool_rd_line;

  hbc_ram_1r1w #(
      .DEPTH(POOL_DEPTH),
      .WIDTH($bits(hbc_wline_t))
  ) u_pool_ram (
      .clk    (clk),
      .wr_en  (pool_wr_valid),
      .wr_addr(pool_wr_idx),
      .wr_data(pool_wr_line),
      .rd_en  (wr_s2_q.valid),
      .rd_addr(wr_s2_q.idx),
      .rd_data(pool_rd_line)
  );

  // WRITE BEAT PIPELINE
  // The RAM is read two cycles after the WR so that its output register holds
  // the line for both beats without a second copy of the line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_s1_q <= '0;
      wr_s2_q <= '0;
      wr_s3_q <= '0;
      wr_s4_q <= '0;
    end else begin
      wr_s1_q <= '{valid: |col_wr_hit, pc: col_wr_hit, idx: col_wr_idx};
      wr_s2_q <= wr_s1_q;
      wr_s3_q <= wr_s2_q;
      wr_s4_q <= wr_s3_q;
    end
  end

  logic [BEAT_STRB_W-1:0] beat_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hbm_wdata_valid <= '0;
    end else begin
      hbm_wdata_valid <= (wr_s3_q.valid ? wr_s3_q.pc : '0) | (wr_s4_q.valid ? wr_s4_q.pc : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_s3_q.valid) begin
      hbm_wdata   <= pool_rd_line.data[BEAT_W-1:0];
      beat_strb_q <= pool_rd_line.mask[BEAT_STRB_W-1:0];
    end else if (wr_s4_q.valid) begin
      hbm_wdata   <= pool_rd_line.data[LINE_W-1:BEAT_W];
      beat_strb_q <= pool_rd_line.mask[MASK_W-1:BEAT_STRB_W];
    end
  end

  // Strobes are gated per PC because the data flop is shared by the lane.
  for (genvar k = 0; k < PCS_PER_LANE; k++) begin : g_strb
    assign hbm_wdata_strb[k] = hbm_wdata_valid[k] ? beat_strb_q : '0;
  end

  // RETURN ENTRY ALLOCATION
  logic [   RET_DEPTH-1:0] ret_busy_q;
  logic [   RET_DEPTH-1:0] ret_pick;
  logic [   RET_IDX_W-1:0] ret_pick_idx;
  logic [   RET_DEPTH-1:0] ret_release;
  logic [   RET_CNT_W-1:0] ret_credit_q;  // entries neither busy nor reserved
  logic [   RET_CNT_W-1:0] ret_credit_next;
  logic                    col_rd_issue;
  logic                    rd_reserve;
  logic                    rd_grant_dropped;
  logic                    drain_take;
  logic [   RET_IDX_W-1:0] drain_entry;
  logic [       TAG_W-1:0] ret_index_q                                        [RET_DEPTH];
  logic [PCS_PER_LANE-1:0] rd_grant_prev_q;
  logic [PCS_PER_LANE-1:0] rd_arb_grant;

  assign col_rd_issue     = |col_rd_hit;
  assign ret_pick         = ~ret_busy_q & ~(~ret_busy_q - 1'b1);
  assign ret_release      = drain_take ? (RET_DEPTH'(1) << drain_entry) : '0;
  assign rd_reserve       = |rd_arb_grant;
  assign rd_grant_dropped = |(rd_grant_prev_q & ~col_rd_hit);

  always_comb begin
    ret_pick_idx = '0;
    for (int unsigned i = 0; i < RET_DEPTH; i++) begin
      if (ret_pick[i]) begin
        ret_pick_idx = ret_pick_idx | RET_IDX_W'(i);
      end
    end
  end

  always_comb begin
    ret_credit_next = ret_credit_q;
    ret_credit_next = ret_credit_next - RET_CNT_W'(rd_reserve);
    ret_credit_next = ret_credit_next + RET_CNT_W'(rd_grant_dropped);
    ret_credit_next = ret_credit_next + RET_CNT_W'(drain_take);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_busy_q      <= '0;
      ret_credit_q    <= RET_CNT_W'(RET_DEPTH);
      rd_grant_prev_q <= '0;
    end else begin
      ret_busy_q      <= (ret_busy_q | (col_rd_issue ? ret_pick : '0)) & ~ret_release;
      ret_credit_q    <= ret_credit_next;
      rd_grant_prev_q <= pc_rd_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (col_rd_issue) begin
      ret_index_q[ret_pick_idx] <= col_rd_tag.index;
    end
  end

  // READ DATA LANDING
  // Lines land in issue order, so a FIFO of entry numbers pairs each beat
  // pair on hbm_rdata with the RD that asked for it.
  hbc_lane_land_t                 land_push;
  hbc_lane_land_t                 land_head;
  logic                           land_head_valid;
  logic                           land_pop;
  logic                           land_beat_q;
  logic                           land_any;
  logic           [   BEAT_W-1:0] land_data;
  logic           [   LINE_W-1:0] ret_line_q      [RET_DEPTH];
  logic                           land_ready;
  logic           [RET_CNT_W-1:0] land_count;

  assign land_push = '{entry: ret_pick_idx, dest: col_rd_tag.dest};
  assign land_any  = land_head_valid && (|hbm_rdata_valid);
  assign land_pop  = land_any && land_beat_q;

  always_comb begin
    land_data = '0;
    for (int unsigned k = 0; k < PCS_PER_LANE; k++) begin
      land_data = land_data | (hbm_rdata_valid[k] ? hbm_rdata[k] : '0);
    end
  end

  hbc_fifo #(
      .WIDTH(LAND_W),
      .DEPTH(RET_DEPTH)
  ) u_land_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(col_rd_issue),
      .push_ready(land_ready),
      .push_data (land_push),
      .pop_valid (land_head_valid),
      .pop_ready (land_pop),
      .pop_data  (land_head),
      .count     (land_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_beat_q <= 1'b0;
    end else if (land_any) begin
      land_beat_q <= !land_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (land_any && !land_beat_q) begin
      ret_line_q[land_head.entry][BEAT_W-1:0] <= land_data;
    end
    if (land_any && land_beat_q) begin
      ret_line_q[land_head.entry][LINE_W-1:BEAT_W] <= land_data;
    end
  end

  // PER DESTINATION QUEUES
  // A line is offered to the drain after its first beat. The earliest grant
  // reaches the lane two cycles later, when the second beat is stored.
  logic [NUM_DEST-1:0]                dest_push;
  logic [NUM_DEST-1:0]                dest_pop;
  logic [NUM_DEST-1:0]                dest_valid;
  logic [NUM_DEST-1:0][RET_IDX_W-1:0] dest_head;
  logic [NUM_DEST-1:0][RET_CNT_W-1:0] dest_count;
  logic [NUM_DEST-1:0]                dest_avail_next;
  logic [NUM_DEST-1:0]                drain_accept;
  logic [NUM_DEST-1:0]                dest_ready;

  assign drain_accept = ret_grant & ~(ret_grant - 1'b1);
  assign dest_pop     = drain_accept & dest_valid;
  assign drain_take   = |dest_pop;

  for (genvar d = 0; d < NUM_DEST; d++) begin : g_dest
    assign dest_push[d] = land_any && !land_beat_q && (land_head.dest == DEST_W'(unsigned'(d)));

    hbc_fifo #(
        .WIDTH(RET_IDX_W),
        .DEPTH(RET_DEPTH)
    ) u_dest_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(dest_push[d]),
        .push_ready(dest_ready[d]),
        .push_data (land_head.entry),
        .pop_valid (dest_valid[d]),
        .pop_ready (dest_pop[d]),
        .pop_data  (dest_head[d]),
        .count     (dest_count[d])
    );

    assign dest_avail_next[d] = dest_push[d] || (dest_count[d] > RET_CNT_W'(1'b1)) ||
        (dest_valid[d] && !dest_pop[d]);
  end

  always_comb begin
    drain_entry = '0;
    for (int unsigned d = 0; d < NUM_DEST; d++) begin
      if (dest_pop[d]) begin
        drain_entry = drain_entry | dest_head[d];
      end
    end
  end

  // DRAIN OUTPUT
  logic [DEST_W-1:0] drain_dest;

  always_comb begin
    drain_dest = '0;
    for (int unsigned d = 0; d < NUM_DEST; d++) begin
      if (dest_pop[d]) begin
        drain_dest = drain_dest | DEST_W'(d);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_avail <= '0;
      ret_valid <= 1'b0;
    end else begin
      ret_avail <= dest_avail_next;
      ret_valid <= drain_take;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_take) begin
      ret_dest <= drain_dest;
      ret_tag  <= ret_index_q[drain_entry];
      ret_data <= ret_line_q[drain_entry];
    end
  end

  // DATA SLOT ARBITER
  // Each kind of grant is issued at most every other cycle, because a line
  // holds the landing port or the pool read port for two cycles. A PC whose
  // command shows on col_cmd is skipped for one cycle, because its candidate
  // flag was computed before that entry left the queue and is usually stale.
  logic                    rd_slot_open;
  logic                    wr_slot_open;
  logic [PCS_PER_LANE-1:0] wr_arb_grant;

  assign rd_slot_open = !(|pc_rd_grant) && (ret_credit_q != '0);
  assign wr_slot_open = !(|pc_wr_grant);

  hbc_rr_arb #(
      .N(PCS_PER_LANE)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rd_slot_open ? (pc_rd_cand & ~col_rd_hit) : '0),
      .advance(1'b1),
      .grant  (rd_arb_grant)
  );

  // A PC holding a RD grant gets no WR grant in the same cycle, since it can
  // use only one of them.
  hbc_rr_arb #(
      .N(PCS_PER_LANE)
  ) u_wr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (wr_slot_open ? (pc_wr_cand & ~col_wr_hit & ~rd_arb_grant) : '0),
      .advance(1'b1),
      .grant  (wr_arb_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_rd_grant <= '0;
      pc_wr_grant <= '0;
    end else begin
      pc_rd_grant <= rd_arb_grant;
      pc_wr_grant <= wr_arb_grant;
    end
  end

  // UNUSED INPUTS
  // Bank and column are for the PHY only. The FIFO status outputs are not
  // needed because every queued line owns a return entry, so no FIFO overflows.
  always_comb begin
    unused_bits = ^{land_ready, land_count, dest_ready};
    for (int unsigned k = 0; k < PCS_PER_LANE; k++) begin
      unused_bits = unused_bits ^ (^pc_col_cmd[k].bank) ^ (^pc_col_cmd[k].col);
    end
  end

endmodule
