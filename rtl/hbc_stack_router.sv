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
  localparam int unsigned ENTRIES = 3;  // head, second and skid
  localparam int unsigned LINE_SLOT_W = 2;
  localparam int unsigned URGENT_MISSES = 32;  // credits a write head lets go before it is urgent
  localparam int unsigned MISS_W = $clog2(URGENT_MISSES) + 1;

  // The stack index is not needed inside the router.
  logic unused_stack_id;
  assign unused_stack_id = ^STACK_ID;

  // CHANNEL WINDOWS
  // Each channel keeps up to three entries in arrival order: the head, the second and the skid.
  // Only the head and the second can be admitted. The skid only holds what arrives while
  // in_ready, which is registered, has not yet fallen.
  logic         [       NUM_CH-1:0][      ENTRIES-1:0]                    win_valid_q;
  hbc_mem_req_t [       NUM_CH-1:0][      ENTRIES-1:0]                    win_req_q;
  logic         [       NUM_CH-1:0][              1:0][PCS_PER_STACK-1:0] win_pc_q;
  logic         [       NUM_WR-1:0][      ENTRIES-1:0][  LINE_SLOT_W-1:0] win_slot_q;
  hbc_wline_t   [       NUM_WR-1:0][      ENTRIES-1:0]                    line_slot_q;
  logic         [       NUM_CH-1:0]                                       in_fire;
  logic         [       NUM_CH-1:0]                                       chan_pop;
  logic         [       NUM_CH-1:0]                                       pop_head;

  // PRESENTED ENTRY
  logic         [       NUM_CH-1:0]                                       head_can;
  logic         [       NUM_CH-1:0]                                       second_can;
  logic         [       NUM_CH-1:0]                                       second_eligible;
  logic         [       NUM_CH-1:0]                                       present_second;
  logic         [       NUM_CH-1:0]                                       pres_can;
  hbc_mem_req_t [       NUM_CH-1:0]                                       pres_req;
  logic         [       NUM_CH-1:0][PCS_PER_STACK-1:0]                    pres_pc;
  logic         [       NUM_WR-1:0][       LANE_W-1:0]                    pres_lane;
  logic         [       NUM_WR-1:0][  LINE_SLOT_W-1:0]                    pres_slot;
  logic         [PCS_PER_STACK-1:0]                                       credit_ok;
  logic         [       NUM_WR-1:0]                                       write_urgent;
  logic         [       NUM_WR-1:0][       LANE_W-1:0]                    write_head_lane;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_window
    logic [      ENTRIES-1:0] valid;
    logic                     pop;
    logic                     second_to_first;
    logic                     in_to_first;
    logic                     skid_to_second;
    logic                     in_to_second;
    logic                     in_to_skid;
    logic                     same_pc;
    logic [PCS_PER_STACK-1:0] in_pc;
    logic [PCS_PER_STACK-1:0] skid_pc;

    assign valid           = win_valid_q[c];
    assign in_ready[c]     = !valid[2];
    assign in_fire[c]      = in_valid[c] && in_ready[c];
    assign pop             = chan_pop[c];

    // Moves into the head and second positions.
    assign second_to_first = pop_head[c] && valid[1];
    assign in_to_first     = in_fire[c] && (!valid[0] || (pop_head[c] && !valid[1]));
    assign skid_to_second  = pop && valid[2];
    assign in_to_second    = in_fire[c] && (pop ? valid[1] : (valid[0] && !valid[1]));
    assign in_to_skid      = in_fire[c] && !pop && valid[1];

    always_comb begin
      for (int p = 0; p < PCS_PER_STACK; p++) begin
        in_pc[p]   = (int'(in_req[c].pc) == p);
        skid_pc[p] = (int'(win_req_q[c][2].pc) == p);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_valid_q[c] <= '0;
      end else if (pop || in_fire[c]) begin
        if (pop) begin
          win_valid_q[c][0] <= valid[1] || in_fire[c];
          win_valid_q[c][1] <= valid[2] || (in_fire[c] && valid[1]);
          win_valid_q[c][2] <= 1'b0;
        end else begin
          win_valid_q[c][0] <= 1'b1;
          win_valid_q[c][1] <= valid[1] || valid[0];
          win_valid_q[c][2] <= valid[2] || valid[1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (second_to_first || in_to_first) begin
        win_req_q[c][0] <= in_to_first ? in_req[c] : win_req_q[c][1];
        win_pc_q[c][0]  <= in_to_first ? in_pc : win_pc_q[c][1];
      end
      if (skid_to_second || in_to_second) begin
        win_req_q[c][1] <= in_to_second ? in_req[c] : win_req_q[c][2];
        win_pc_q[c][1]  <= in_to_second ? in_pc : skid_pc;
      end
      if (in_to_skid) begin
        win_req_q[c][2] <= in_req[c];
      end
    end

    // The head is presented while it can request. Otherwise the second is presented if it goes
    // to another PC and, for a write whose head waits for a pool entry, to another lane.
    assign same_pc           = (win_req_q[c][0].pc == win_req_q[c][1].pc);
    assign present_second[c] = !head_can[c] && second_eligible[c];
    assign pres_can[c]       = head_can[c] || (present_second[c] && second_can[c]);
    assign pres_req[c]       = present_second[c] ? win_req_q[c][1] : win_req_q[c][0];
    assign pres_pc[c]        = present_second[c] ? win_pc_q[c][1] : win_pc_q[c][0];
    assign pop_head[c]       = pop && !present_second[c];

    if (c % 2 == 1) begin : g_write
      localparam int unsigned W = c / 2;
      logic [     LANE_W-1:0] head_lane;
      logic [     LANE_W-1:0] second_lane;
      logic [    ENTRIES-1:0] slot_used;
      logic [LINE_SLOT_W-1:0] free_slot;
      logic                   head_credit;
      logic [     MISS_W-1:0] missed_q;
      logic                   missed_clear;
      logic                   missed_en;

      assign head_lane = win_req_q[c][0].pc[LANE_W-1:0];
      assign second_lane = win_req_q[c][1].pc[LANE_W-1:0];

      // The second is held back while the head is urgent, so the channel takes no pool entry
      // that the head's lane has reserved for it.
      assign head_credit = (win_pc_q[c][0] & credit_ok) != '0;
      assign head_can[c] = valid[0] && head_credit && pool_free_valid[head_lane];
      assign second_can[c]      = valid[1] && ((win_pc_q[c][1] & credit_ok) != '0) &&
          pool_free_valid[second_lane];
      assign second_eligible[c] = valid[1] && !same_pc && !write_urgent[W] &&
          (pool_free_valid[head_lane] || (head_lane != second_lane));
      assign pres_lane[W] = present_second[c] ? second_lane : head_lane;
      assign pres_slot[W] = present_second[c] ? win_slot_q[W][1] : win_slot_q[W][0];

      // MISSED CREDITS
      // The head counts the cycles in which its PC has a credit and it is not admitted. The count
      // stops at URGENT_MISSES, whose bit marks the head urgent. A PC with no credit makes no head
      // urgent, but one with credits behind a full pool does, as in a PHY stall of the large build.
      assign missed_clear = pop_head[c] || !valid[0];
      assign missed_en = missed_clear || (head_credit && !write_urgent[W]);
      assign write_urgent[W] = missed_q[MISS_W-1];
      assign write_head_lane[W] = head_lane;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          missed_q <= '0;
        end else if (missed_en) begin
          missed_q <= missed_clear ? '0 : missed_q + 1'b1;
        end
      end

      // A line is written once into a free slot and stays there until its entry is admitted.
      // The skid is empty whenever a line arrives, so one of the three slots is free.
      always_comb begin
        slot_used = '0;
        for (int k = 0; k < 2; k++) begin
          if (valid[k]) begin
            slot_used[win_slot_q[W][k]] = 1'b1;
          end
        end
        free_slot = '0;
        for (int s = ENTRIES - 1; s >= 0; s--) begin
          if (!slot_used[s]) begin
            free_slot = LINE_SLOT_W'(s);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (in_fire[c]) begin
          line_slot_q[W][free_slot] <= in_line[c];
        end
        if (second_to_first || in_to_first) begin
          win_slot_q[W][0] <= in_to_first ? free_slot : win_slot_q[W][1];
        end
        if (skid_to_second || in_to_second) begin
          win_slot_q[W][1] <= in_to_second ? free_slot : win_slot_q[W][2];
        end
        if (in_to_skid) begin
          win_slot_q[W][2] <= free_slot;
        end
      end
    end else begin : g_read
      logic unused_line;

      assign unused_line        = ^in_line[c];
      assign head_can[c]        = valid[0] && ((win_pc_q[c][0] & credit_ok) != '0);
      assign second_can[c]      = valid[1] && ((win_pc_q[c][1] & credit_ok) != '0);
      assign second_eligible[c] = valid[1] && !same_pc;
    end
  end

  // PC CREDITS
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
  // While a lane has an urgent head, its arbiter sees only the urgent heads, and the winner keeps
  // the lane through cycles in which its PC has no credit. A head that can request only in some
  // cycles could otherwise lose the lane in each of them to writers whose PCs have credit.
  logic [NUM_LANES-1:0][NUM_WR-1:0] lane_request;
  logic [NUM_LANES-1:0][NUM_WR-1:0] lane_urgent;
  logic [NUM_LANES-1:0][NUM_WR-1:0] lane_arb_request;
  logic [NUM_LANES-1:0][NUM_WR-1:0] lane_grant;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int w = 0; w < NUM_WR; w++) begin
        lane_request[l][w] = pres_can[2*w+1] && (int'(pres_lane[w]) == l);
        lane_urgent[l][w]  = write_urgent[w] && (int'(write_head_lane[w]) == l);
      end
      lane_arb_request[l] = (lane_urgent[l] != '0) ? lane_urgent[l] : lane_request[l];
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    hbc_rr_arb #(
        .N(NUM_WR)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (lane_arb_request[l]),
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
        pc_request[p][c] = pres_can[c] && pres_pc[c][p];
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
    chan_pop = '0;
    pc_write = '0;
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      chan_pop = chan_pop | pc_grant[p];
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
  hbc_pc_req_t [       NUM_CH-1:0] pres_pc_req;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pres_pc_req[c].is_write = pres_req[c].is_write;
      pres_pc_req[c].bank     = pres_req[c].bank;
      pres_pc_req[c].row      = pres_req[c].row;
      pres_pc_req[c].col      = pres_req[c].col;
      pres_pc_req[c].tag      = (c % 2 == 1) ? '0 : {DEST_W'(c / 2), pres_req[c].tag};
    end
  end

  always_comb begin
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      enq_req_next[p] = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        enq_req_next[p] = enq_req_next[p] | (pc_grant[p][c] ? pres_pc_req[c] : '0);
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
      adm_valid     <= chan_pop;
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
      if (chan_pop[c]) begin
        adm_tag[c]     <= pres_req[c].tag;
        adm_epoch_q[c] <= pres_req[c].epoch;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (pool_alloc[l]) begin
        pool_wr_idx[l]   <= pool_free_idx[l];
        pool_wr_sel_q[l] <= lane_grant[l];
      end
    end
    for (int w = 0; w < NUM_WR; w++) begin
      if (chan_pop[2*w+1]) begin
        line_out_q[w] <= line_slot_q[w][pres_slot[w]];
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
        epoch_busy[e] = epoch_busy[e] || (adm_valid[c] && (adm_epoch_q[c] == 1'(e)));
        for (int k = 0; k < ENTRIES; k++) begin
          epoch_busy[e] = epoch_busy[e] || (win_valid_q[c][k] && (win_req_q[c][k].epoch == 1'(e)));
        end
      end
    end
  end

endmodule
