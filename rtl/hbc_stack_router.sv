// Credit-based admission of every requester channel into the PC queues and pools of one stack.
module hbc_stack_router
  import hbc_pkg::*;
#(
    parameter int unsigned STACK_ID = 0
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic         [       NUM_CH-1:0]                 in_valid,
    output logic         [       NUM_CH-1:0]                 in_ready,
    input  hbc_mem_req_t [       NUM_CH-1:0]                 in_req,
    input  hbc_wline_t   [       NUM_CH-1:0]                 in_line,
    output logic         [       NUM_CH-1:0]                 adm_valid,
    output logic         [       NUM_CH-1:0][     TAG_W-1:0] adm_tag,
    output logic         [PCS_PER_STACK-1:0]                 pc_enq_valid,
    output hbc_pc_req_t  [PCS_PER_STACK-1:0]                 pc_enq_req,
    input  logic         [PCS_PER_STACK-1:0]                 pc_credit,
    input  logic         [    NUM_LANES-1:0]                 pool_free_valid,
    input  logic         [    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_free_idx,
    output logic         [    NUM_LANES-1:0]                 pool_alloc,
    output logic         [    NUM_LANES-1:0]                 pool_wr_valid,
    output logic         [    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_wr_idx,
    output hbc_wline_t   [    NUM_LANES-1:0]                 pool_wr_line,
    output logic         [              1:0]                 epoch_busy
);

  // Even channels carry reads and odd channels writes (port reads and writes, then migration).
  localparam int unsigned NUM_WR = NUM_CH / 2;
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);

  // The stack index is not needed inside the router.
  logic unused_stack_id;
  assign unused_stack_id = ^STACK_ID;

  // INPUT REGISTERS
  // Each channel keeps its head in a fixed register with a spare behind it.
  // Allocation then starts from flops with the PC already decoded.
  logic         [NUM_CH-1:0]                    head_valid_q;
  hbc_mem_req_t [NUM_CH-1:0]                    head_req_q;
  logic         [NUM_CH-1:0][PCS_PER_STACK-1:0] head_pc_q;
  hbc_wline_t   [NUM_WR-1:0]                    head_line_q;
  logic         [NUM_CH-1:0]                    spare_valid_q;
  hbc_mem_req_t [NUM_CH-1:0]                    spare_req_q;
  hbc_wline_t   [NUM_WR-1:0]                    spare_line_q;
  logic         [NUM_CH-1:0]                    head_pop;
  logic         [NUM_CH-1:0]                    head_free;
  logic         [NUM_CH-1:0]                    head_fill;
  logic         [NUM_CH-1:0]                    spare_fill;
  logic         [NUM_CH-1:0]                    in_fire;
  hbc_mem_req_t [NUM_CH-1:0]                    head_source;
  logic         [NUM_CH-1:0][       LANE_W-1:0] head_lane;

  assign in_ready   = ~spare_valid_q;
  assign in_fire    = in_valid & in_ready;
  assign head_free  = ~head_valid_q | head_pop;
  assign head_fill  = head_free & (spare_valid_q | in_fire);
  assign spare_fill = in_fire & ~head_free;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_in
    assign head_source[c] = spare_valid_q[c] ? spare_req_q[c] : in_req[c];
    assign head_lane[c]   = head_req_q[c].pc[LANE_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[c]  <= 1'b0;
        spare_valid_q[c] <= 1'b0;
      end else begin
        if (head_free[c]) begin
          head_valid_q[c] <= spare_valid_q[c] || in_fire[c];
        end
        if (spare_fill[c] || (spare_valid_q[c] && head_free[c])) begin
          spare_valid_q[c] <= spare_fill[c];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (head_fill[c]) begin
        head_req_q[c] <= head_source[c];
        for (int p = 0; p < PCS_PER_STACK; p++) begin
          head_pc_q[c][p] <= (int'(head_source[c].pc) == p);
        end
      end
      if (spare_fill[c]) begin
        spare_req_q[c] <= in_req[c];
      end
    end

    if (c % 2 == 1) begin : g_write
      always_ff @(posedge clk) begin
        if (head_fill[c]) begin
          head_line_q[c/2] <= spare_valid_q[c] ? spare_line_q[c/2] : in_line[c];
        end
        if (spare_fill[c]) begin
          spare_line_q[c/2] <= in_line[c];
        end
      end
    end else begin : g_read
      logic unused_line;
      assign unused_line = ^in_line[c];
    end
  end

  // PC CREDITS
  logic [PCS_PER_STACK-1:0]               credit_ok;
  logic [PCS_PER_STACK-1:0][CREDIT_W-1:0] credit_cnt_q;
  logic [PCS_PER_STACK-1:0]               pc_take;

  for (genvar p = 0; p < PCS_PER_STACK; p++) begin : g_credit
    assign credit_ok[p] = (credit_cnt_q[p] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_cnt_q[p] <= CREDIT_W'(QUEUE_DEPTH);
      end else if (pc_take[p] != pc_credit[p]) begin
        credit_cnt_q[p] <= pc_take[p] ? credit_cnt_q[p] - 1'b1 : credit_cnt_q[p] + 1'b1;
      end
    end
  end

  // LANE WRITE ARBITRATION
  logic [NUM_LANES-1:0][NUM_WR-1:0] lane_request;
  logic [NUM_LANES-1:0][NUM_WR-1:0] lane_grant;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int w = 0; w < NUM_WR; w++) begin
        lane_request[l][w] = head_valid_q[2*w+1] && (int'(head_lane[2*w+1]) == l) &&
            ((head_pc_q[2*w+1] & credit_ok) != '0) && pool_free_valid[l];
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    hbc_rr_arb #(
        .N(NUM_WR)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (lane_request[l]),
        .advance(pool_alloc[l]),
        .grant  (lane_grant[l])
    );
  end

  // PC ARBITRATION
  logic [PCS_PER_STACK-1:0][NUM_CH-1:0] pc_request;
  logic [PCS_PER_STACK-1:0][NUM_CH-1:0] pc_grant;
  logic [PCS_PER_STACK-1:0]             pc_write;

  always_comb begin
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        pc_request[p][c] = head_valid_q[c] && head_pc_q[c][p] && credit_ok[p];
        if (c % 2 == 1) begin
          pc_request[p][c] = pc_request[p][c] && lane_grant[p%NUM_LANES][c/2];
        end
      end
    end
  end

  for (genvar p = 0; p < PCS_PER_STACK; p++) begin : g_arb
    hbc_rr_arb #(
        .N(NUM_CH)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (pc_request[p]),
        .advance(pc_take[p]),
        .grant  (pc_grant[p])
    );

    assign pc_take[p] = |pc_request[p];
  end

  always_comb begin
    head_pop = '0;
    pc_write = '0;
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      head_pop = head_pop | pc_grant[p];
      for (int c = 1; c < NUM_CH; c += 2) begin
        pc_write[p] = pc_write[p] || pc_grant[p][c];
      end
    end
  end

  always_comb begin
    pool_alloc = '0;
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      pool_alloc[p%NUM_LANES] = pool_alloc[p%NUM_LANES] || pc_write[p];
    end
  end

  // ENQUEUE REQUEST FORMATION
  hbc_pc_req_t [PCS_PER_STACK-1:0] enq_req_next;
  hbc_pc_req_t [       NUM_CH-1:0] head_pc_req;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      head_pc_req[c].is_write = head_req_q[c].is_write;
      head_pc_req[c].bank     = head_req_q[c].bank;
      head_pc_req[c].row      = head_req_q[c].row;
      head_pc_req[c].col      = head_req_q[c].col;
      head_pc_req[c].tag      = (c % 2 == 1) ? '0 : {DEST_W'(c / 2), head_req_q[c].tag};
    end
  end

  always_comb begin
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      enq_req_next[p] = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        enq_req_next[p] = enq_req_next[p] | (pc_grant[p][c] ? head_pc_req[c] : '0);
      end
      if (pc_write[p]) begin
        enq_req_next[p].tag = QTAG_W'(pool_free_idx[p%NUM_LANES]);
      end
    end
  end

  // OUTPUT REGISTER
  logic       [   NUM_CH-1:0]             adm_epoch_q;
  logic       [NUM_LANES-1:0][NUM_WR-1:0] pool_wr_sel_q;
  hbc_wline_t [   NUM_WR-1:0]             line_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_enq_valid  <= '0;
      adm_valid     <= '0;
      pool_wr_valid <= '0;
    end else begin
      pc_enq_valid  <= pc_take;
      adm_valid     <= head_pop;
      pool_wr_valid <= pool_alloc;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      if (pc_take[p]) begin
        pc_enq_req[p] <= enq_req_next[p];
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (head_pop[c]) begin
        adm_tag[c]     <= head_req_q[c].tag;
        adm_epoch_q[c] <= head_req_q[c].epoch;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (pool_alloc[l]) begin
        pool_wr_idx[l]   <= pool_free_idx[l];
        pool_wr_sel_q[l] <= lane_grant[l];
      end
    end
    for (int w = 0; w < NUM_WR; w++) begin
      if (head_pop[2*w+1]) begin
        line_out_q[w] <= head_line_q[w];
      end
    end
  end

  // POOL WRITE DATA
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      pool_wr_line[l] = '0;
      for (int w = 0; w < NUM_WR; w++) begin
        pool_wr_line[l] = pool_wr_line[l] | (pool_wr_sel_q[l][w] ? line_out_q[w] : '0);
      end
    end
  end

  // EPOCH OCCUPANCY
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      epoch_busy[e] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        epoch_busy[e] = epoch_busy[e] ||
            (head_valid_q[c] && (head_req_q[c].epoch == 1'(e))) ||
            (spare_valid_q[c] && (spare_req_q[c].epoch == 1'(e))) ||
            (adm_valid[c] && (adm_epoch_q[c] == 1'(e)));
      end
    end
  end

endmodule
