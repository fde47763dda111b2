// Assertions for the stack router.
module hbc_stack_router_chk
  import hbc_pkg::*;
#(
    parameter  int unsigned STACK_ID = 0,
    localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned NUM_WR   = NUM_CH / 2
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic         [       NUM_CH-1:0]                 in_valid,
    input logic         [       NUM_CH-1:0]                 in_ready,
    input hbc_mem_req_t [       NUM_CH-1:0]                 in_req,
    input hbc_wline_t   [       NUM_CH-1:0]                 in_line,
    input logic         [       NUM_CH-1:0]                 adm_valid,
    input logic         [       NUM_CH-1:0][     TAG_W-1:0] adm_tag,
    input logic         [PCS_PER_STACK-1:0]                 pc_enq_valid,
    input hbc_pc_req_t  [PCS_PER_STACK-1:0]                 pc_enq_req,
    input logic         [PCS_PER_STACK-1:0]                 pc_credit,
    input logic         [    NUM_LANES-1:0]                 pool_free_valid,
    input logic         [    NUM_LANES-1:0]                 pool_alloc,
    input logic         [    NUM_LANES-1:0]                 pool_wr_valid,
    input logic         [    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_wr_idx,
    input hbc_wline_t   [    NUM_LANES-1:0]                 pool_wr_line,
    input logic         [              1:0]                 epoch_busy,
    input logic         [PCS_PER_STACK-1:0][  CREDIT_W-1:0] credit_cnt_q,
    input logic         [PCS_PER_STACK-1:0][    NUM_CH-1:0] pc_grant,
    input logic         [    NUM_LANES-1:0][    NUM_WR-1:0] lane_grant,
    input logic         [       NUM_WR-1:0]                 write_urgent
);

  localparam int unsigned WINDOW_ENTRIES = 3;  // head, second and skid
  localparam int unsigned SHADOW_DEPTH = WINDOW_ENTRIES + 1;
  localparam int unsigned SHADOW_IDX_W = 2;
  localparam int unsigned SHADOW_CNT_W = 3;
  localparam int unsigned FOLD_W = 32;
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned HEAD_WAIT_W = 16;
  localparam int unsigned GAP_W = 8;

  // WAIT BOUNDS
  // A PC arbiter grants one of its requesters in every cycle that has one, and its priority moves
  // past the winner. A head that requests without a break is therefore granted before any other
  // channel is granted twice. A read head that can request waits at most NUM_CH - 1 cycles. While
  // its lane has no urgent head, a write head that can request waits through at most NUM_WR - 1
  // allocations of its lane to other writes, and while it holds the lane grant only read channels
  // compete at its PC, so it waits at most NUM_CH / 2 cycles there.
  //
  // A write head becomes urgent in the cycle after its PC has had a credit in URGENT_MISSES cycles
  // without admitting it, which takes at most URGENT_MISSES * (CREDIT_GAP + 1) cycles. Its lane
  // then serves urgent heads only. The lane's priority moves only when a pool entry is taken, so
  // before the holder is admitted the grant can pass only to an urgent head above the last winner,
  // and while a holder waits the pool offer stays up once it is up and the holder asks its PC in
  // every cycle with a credit. The holder is admitted within
  //   S = POOL_GAP + (NUM_CH / 2 + 1) * (CREDIT_GAP + 1)
  // cycles, because at most NUM_CH / 2 reads go first. Before an urgent head gets its turn, each
  // other writer can be admitted once and can take the lane from the holder once, when it becomes
  // urgent itself, so a write head waits at most
  //   WRITE_WAIT_MAX = URGENT_MISSES * (CREDIT_GAP + 1) + (2 * NUM_WR - 1) * S
  // cycles. The bound holds while no PC of the head's lane keeps a zero credit count for more than
  // CREDIT_GAP cycles and the lane's pool offer is never down for more than POOL_GAP cycles. Both
  // gaps are measured, and a head is not checked if either was exceeded while it waited.
  localparam int unsigned READ_WAIT_MAX = NUM_CH - 1;
  localparam int unsigned LANE_PASS_MAX = NUM_WR - 1;
  localparam int unsigned LANE_HOLD_MAX = NUM_CH / 2;
  localparam int unsigned URGENT_MISSES = 32;
  localparam int unsigned CREDIT_GAP = 64;
  localparam int unsigned POOL_GAP = 64;
  localparam int unsigned HOLD_MAX = POOL_GAP + (NUM_CH / 2 + 1) * (CREDIT_GAP + 1);
  localparam int unsigned WRITE_WAIT_MAX = URGENT_MISSES * (CREDIT_GAP + 1) +
      (2 * NUM_WR - 1) * HOLD_MAX;

  typedef struct packed {
    logic              is_write;
    logic [PC_W-1:0]   pc;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [TAG_W-1:0]  tag;
    logic              epoch;
    logic [FOLD_W-1:0] fold;
  } shadow_t;

  function automatic logic [FOLD_W-1:0] line_fold(hbc_wline_t line);
    logic [FOLD_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < $bits(hbc_wline_t) / FOLD_W; i++) begin
      fold = fold ^ line[i*FOLD_W+:FOLD_W];
    end
    return fold;
  endfunction

  // SHADOW WINDOWS
  // Each channel's entries are kept in arrival order and removed when the router grants them.
  // The granted PC names the entry, which must be the oldest one for that PC.
  shadow_t [   NUM_CH-1:0][SHADOW_DEPTH-1:0] shadow_q;
  logic    [   NUM_CH-1:0][SHADOW_CNT_W-1:0] shadow_cnt_q;
  shadow_t [   NUM_CH-1:0]                   popped_q;
  logic    [   NUM_CH-1:0]                   popped_valid_q;
  logic    [   NUM_CH-1:0]                   in_fire;
  logic    [   NUM_CH-1:0]                   pop_valid;
  logic    [   NUM_CH-1:0]                   pop_found;
  logic    [   NUM_CH-1:0][SHADOW_IDX_W-1:0] pop_index;
  logic    [   NUM_CH-1:0]                   pass;
  logic    [   NUM_CH-1:0]                   head_can;
  logic    [   NUM_CH-1:0]                   head_popped;
  logic    [   NUM_CH-1:0][      LANE_W-1:0] pop_lane;
  logic    [   NUM_WR-1:0]                   head_urgent;
  logic    [   NUM_WR-1:0]                   head_unchecked;
  logic    [   NUM_WR-1:0][      LANE_W-1:0] write_head_lane;
  logic    [NUM_LANES-1:0]                   lane_urgent;
  logic    [NUM_LANES-1:0]                   lane_late;
  logic    [   NUM_CH-1:0][ HEAD_WAIT_W-1:0] head_wait_q;
  logic    [   NUM_CH-1:0][      WAIT_W-1:0] head_missed_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_channel
    shadow_t [ SHADOW_DEPTH-1:0] shadow_next;
    logic    [ SHADOW_CNT_W-1:0] cnt_next;
    logic    [         PC_W-1:0] pop_pc;
    shadow_t                     in_entry;
    logic    [         PC_W-1:0] head_pc;
    logic    [PCS_PER_STACK-1:0] grant_column;
    logic    [       LANE_W-1:0] head_lane;

    assign in_fire[c]  = in_valid[c] && in_ready[c];
    assign head_pc     = shadow_q[c][0].pc;
    assign head_lane   = head_pc[LANE_W-1:0];
    assign pop_lane[c] = pop_pc[LANE_W-1:0];

    always_comb begin
      in_entry = '{
          is_write: in_req[c].is_write,
          pc: in_req[c].pc,
          bank: in_req[c].bank,
          row: in_req[c].row,
          col: in_req[c].col,
          tag: in_req[c].tag,
          epoch: in_req[c].epoch,
          fold: (c % 2 == 1) ? line_fold(in_line[c]) : '0
      };

      pop_valid[c] = 1'b0;
      pop_pc = '0;
      for (int p = 0; p < PCS_PER_STACK; p++) begin
        grant_column[p] = pc_grant[p][c];
        if (pc_grant[p][c]) begin
          pop_valid[c] = 1'b1;
          pop_pc       = PC_W'(p);
        end
      end

      pop_found[c] = 1'b0;
      pop_index[c] = '0;
      for (int i = SHADOW_DEPTH - 1; i >= 0; i--) begin
        if ((SHADOW_CNT_W'(i) < shadow_cnt_q[c]) && (shadow_q[c][i].pc == pop_pc)) begin
          pop_found[c] = 1'b1;
          pop_index[c] = SHADOW_IDX_W'(i);
        end
      end

      head_can[c] = (shadow_cnt_q[c] != '0) && (credit_cnt_q[head_pc] != '0) &&
          ((c % 2 == 0) || pool_free_valid[head_lane]);
      head_popped[c] = pop_valid[c] && pop_found[c] && (pop_index[c] == '0);
      pass[c] = pop_valid[c] && pop_found[c] && (pop_index[c] != '0);

      // Next shadow
      shadow_next = shadow_q[c];
      cnt_next = shadow_cnt_q[c];
      if (pop_valid[c] && pop_found[c]) begin
        for (int i = 0; i < SHADOW_DEPTH - 1; i++) begin
          if (SHADOW_IDX_W'(i) >= pop_index[c]) begin
            shadow_next[i] = shadow_next[i+1];
          end
        end
        cnt_next = cnt_next - 1'b1;
      end
      if (in_fire[c] && (cnt_next < SHADOW_CNT_W'(SHADOW_DEPTH))) begin
        shadow_next[cnt_next[SHADOW_IDX_W-1:0]] = in_entry;
        cnt_next = cnt_next + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_cnt_q[c]   <= '0;
        popped_valid_q[c] <= 1'b0;
      end else begin
        shadow_cnt_q[c]   <= cnt_next;
        popped_valid_q[c] <= pop_valid[c];
      end
    end

    // Head wait, in cycles and in cycles with a credit at the head's PC
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_wait_q[c]   <= '0;
        head_missed_q[c] <= '0;
      end else if ((shadow_cnt_q[c] == '0) || head_popped[c]) begin
        head_wait_q[c]   <= '0;
        head_missed_q[c] <= '0;
      end else begin
        if (head_wait_q[c] != '1) begin
          head_wait_q[c] <= head_wait_q[c] + 1'b1;
        end
        if ((credit_cnt_q[head_pc] != '0) && (head_missed_q[c] != '1)) begin
          head_missed_q[c] <= head_missed_q[c] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      shadow_q[c] <= shadow_next;
      if (pop_valid[c]) begin
        popped_q[c] <= shadow_q[c][pop_index[c]];
      end
    end

    a_channel_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[c] |-> (in_req[c].is_write == 1'(c % 2)));

    // Window and registered ready
    a_window_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_cnt_q[c] <= SHADOW_CNT_W'(WINDOW_ENTRIES));

    a_ready_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_ready[c] == (shadow_cnt_q[c] < SHADOW_CNT_W'(WINDOW_ENTRIES)));

    a_one_per_channel :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_column));

    // Passing the head
    a_adm_known :
    assert property (@(posedge clk) disable iff (!rst_n) pop_valid[c] |-> pop_found[c]);

    a_pass_from_second :
    assert property (@(posedge clk) disable iff (!rst_n) pass[c] |-> (pop_index[c] == 1));

    a_pass_head_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) pass[c] |-> !head_can[c]);

    if (c % 2 == 1) begin : g_write
      localparam int unsigned W = c / 2;
      logic [WAIT_W-1:0] lane_pass_q;
      logic [WAIT_W-1:0] lane_hold_q;
      logic              premise_missed_q;
      logic              premise_missed;

      assign head_urgent[W] = (shadow_cnt_q[c] != '0) &&
          (head_missed_q[c] >= WAIT_W'(URGENT_MISSES));
      assign write_head_lane[W] = head_lane;
      assign premise_missed = premise_missed_q || lane_late[head_lane];
      assign head_unchecked[W] = premise_missed;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          premise_missed_q <= 1'b0;
        end else if ((shadow_cnt_q[c] == '0) || head_popped[c]) begin
          premise_missed_q <= 1'b0;
        end else begin
          premise_missed_q <= premise_missed;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_pass_q <= '0;
          lane_hold_q <= '0;
        end else begin
          if (head_can[c] && !head_popped[c] && !lane_urgent[head_lane]) begin
            lane_pass_q <= lane_pass_q + WAIT_W'(pool_alloc[head_lane]);
          end else begin
            lane_pass_q <= '0;
          end
          if (head_can[c] && lane_grant[head_lane][W] && !head_popped[c]) begin
            lane_hold_q <= lane_hold_q + 1'b1;
          end else begin
            lane_hold_q <= '0;
          end
        end
      end

      a_pass_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          (pass[c] && !pool_free_valid[head_lane]) |-> (pop_pc[LANE_W-1:0] != head_lane));

      a_write_lane_wait :
      assert property (@(posedge clk) disable iff (!rst_n) lane_pass_q <= WAIT_W'(LANE_PASS_MAX));

      a_write_pc_wait :
      assert property (@(posedge clk) disable iff (!rst_n) lane_hold_q <= WAIT_W'(LANE_HOLD_MAX));

      a_write_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          !premise_missed |-> (head_wait_q[c] <= HEAD_WAIT_W'(WRITE_WAIT_MAX)));

      // Urgent heads
      a_urgent_flag :
      assert property (@(posedge clk) disable iff (!rst_n) write_urgent[W] == head_urgent[W]);

      a_urgent_not_passed :
      assert property (@(posedge clk) disable iff (!rst_n) head_urgent[W] |-> !pass[c]);

      c_urgent_admitted :
      cover property (@(posedge clk) disable iff (!rst_n) head_urgent[W] && head_popped[c]);

      c_urgent_checked :
      cover property (@(posedge clk) disable iff (!rst_n)
          head_urgent[W] && head_popped[c] && !premise_missed);

      a_write_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          popped_valid_q[c] |->
          (pool_wr_valid[popped_q[c].pc[LANE_W-1:0]] &&
           (line_fold(
          pool_wr_line[popped_q[c].pc[LANE_W-1:0]]
      ) == popped_q[c].fold)));
    end else begin : g_read
      logic [WAIT_W-1:0] read_wait_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_wait_q <= '0;
        end else if (head_can[c] && !head_popped[c]) begin
          read_wait_q <= read_wait_q + 1'b1;
        end else begin
          read_wait_q <= '0;
        end
      end

      a_read_wait :
      assert property (@(posedge clk) disable iff (!rst_n) read_wait_q <= WAIT_W'(READ_WAIT_MAX));

      a_adm_tag_form :
      assert property (@(posedge clk) disable iff (!rst_n)
          popped_valid_q[c] |->
          (pc_enq_req[popped_q[c].pc].tag == {DEST_W'(c / 2), popped_q[c].tag}));
    end

    // Admission outputs
    a_adm_valid :
    assert property (@(posedge clk) disable iff (!rst_n) adm_valid[c] == popped_valid_q[c]);

    a_adm_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        popped_valid_q[c] |->
        ((adm_tag[c] == popped_q[c].tag) &&
         (pc_enq_req[popped_q[c].pc].is_write == popped_q[c].is_write) &&
         (pc_enq_req[popped_q[c].pc].bank == popped_q[c].bank) &&
         (pc_enq_req[popped_q[c].pc].row == popped_q[c].row) &&
         (pc_enq_req[popped_q[c].pc].col == popped_q[c].col)));

    a_adm_pc :
    assert property (@(posedge clk) disable iff (!rst_n)
        popped_valid_q[c] |-> pc_enq_valid[popped_q[c].pc]);
  end

  // PASS COVERAGE
  logic port_read_pass;
  logic port_write_pass;

  always_comb begin
    port_read_pass  = 1'b0;
    port_write_pass = 1'b0;
    for (int c = 0; c < 2 * NUM_PORTS; c++) begin
      if (c % 2 == 0) begin
        port_read_pass = port_read_pass || pass[c];
      end else begin
        port_write_pass = port_write_pass || pass[c];
      end
    end
  end

  c_pass_port_read :
  cover property (@(posedge clk) disable iff (!rst_n) port_read_pass);

  c_pass_port_write :
  cover property (@(posedge clk) disable iff (!rst_n) port_write_pass);

  c_pass_mig_read :
  cover property (@(posedge clk) disable iff (!rst_n) pass[MIG_RD_CH]);

  c_pass_mig_write :
  cover property (@(posedge clk) disable iff (!rst_n) pass[MIG_WR_CH]);

  // ONE ADMISSION PER QUEUE
  logic [$clog2(NUM_CH+1)-1:0] adm_count;
  logic [$clog2(PCS_PER_STACK+1)-1:0] enq_count;

  always_comb begin
    adm_count = '0;
    enq_count = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      adm_count = adm_count + $bits(adm_count)'(adm_valid[c]);
    end
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      enq_count = enq_count + $bits(enq_count)'(pc_enq_valid[p]);
    end
  end

  a_adm_matches_enq :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(adm_count) == 32'(enq_count));

  // CREDITS
  logic [PCS_PER_STACK-1:0][CREDIT_W:0] queue_room_q;

  for (genvar p = 0; p < PCS_PER_STACK; p++) begin : g_pc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_room_q[p] <= (CREDIT_W + 1)'(QUEUE_DEPTH);
      end else begin
        queue_room_q[p] <= queue_room_q[p] - (CREDIT_W + 1)'(pc_enq_valid[p]) +
            (CREDIT_W + 1)'(pc_credit[p]);
      end
    end

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pc_grant[p]));

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit_cnt_q[p] <= CREDIT_W'(QUEUE_DEPTH));

    a_enq_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        pc_enq_valid[p] |-> (queue_room_q[p] != '0));

    a_room_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_room_q[p] <= (CREDIT_W + 1)'(QUEUE_DEPTH));
  end

  // POOL WRITES AND LANE RESERVATION
  logic [PCS_PER_STACK-1:0][GAP_W-1:0] credit_zero_q;

  for (genvar p = 0; p < PCS_PER_STACK; p++) begin : g_credit_gap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_zero_q[p] <= '0;
      end else if (credit_cnt_q[p] != '0) begin
        credit_zero_q[p] <= '0;
      end else if (credit_zero_q[p] != '1) begin
        credit_zero_q[p] <= credit_zero_q[p] + 1'b1;
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [PCS_PER_STACK/NUM_LANES-1:0] lane_write_enq;
    logic                               tag_match;
    logic [                  GAP_W-1:0] pool_down_q;
    logic                               credit_late;
    logic                               foreign_alloc;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_down_q <= '0;
      end else if (pool_free_valid[l]) begin
        pool_down_q <= '0;
      end else if (pool_down_q != '1) begin
        pool_down_q <= pool_down_q + 1'b1;
      end
    end

    always_comb begin
      credit_late = 1'b0;
      for (int k = 0; k < PCS_PER_STACK / NUM_LANES; k++) begin
        credit_late = credit_late || (32'(credit_zero_q[k*NUM_LANES+l]) > CREDIT_GAP);
      end
      lane_late[l]   = credit_late || (32'(pool_down_q) > POOL_GAP);
      lane_urgent[l] = 1'b0;
      foreign_alloc  = 1'b0;
      for (int w = 0; w < NUM_WR; w++) begin
        lane_urgent[l] = lane_urgent[l] || (head_urgent[w] && (int'(write_head_lane[w]) == l));
        foreign_alloc = foreign_alloc ||
            (pop_valid[2*w+1] && (int'(pop_lane[2*w+1]) == l) && !head_urgent[w]);
      end
    end

    // Only an urgent head takes a lane that has one.
    a_urgent_reserve :
    assert property (@(posedge clk) disable iff (!rst_n) lane_urgent[l] |-> !foreign_alloc);

    always_comb begin
      tag_match = 1'b1;
      for (int k = 0; k < PCS_PER_STACK / NUM_LANES; k++) begin
        lane_write_enq[k] = pc_enq_valid[k*NUM_LANES+l] && pc_enq_req[k*NUM_LANES+l].is_write;
        if (lane_write_enq[k] && (pc_enq_req[k*NUM_LANES+l].tag != QTAG_W'(pool_wr_idx[l]))) begin
          tag_match = 1'b0;
        end
      end
    end

    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) pool_alloc[l] |-> pool_free_valid[l]);

    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_write_enq));

    a_write_pairs :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_wr_valid[l] == (lane_write_enq != '0));

    a_write_tag :
    assert property (@(posedge clk) disable iff (!rst_n) pool_wr_valid[l] |-> tag_match);

    a_write_follows_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) pool_alloc[l] |=> pool_wr_valid[l]);

    a_write_needs_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) !pool_alloc[l] |=> !pool_wr_valid[l]);
  end

  // EPOCHS
  logic [1:0] epoch_held;

  always_comb begin
    epoch_held = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (popped_valid_q[c]) begin
        epoch_held[popped_q[c].epoch] = 1'b1;
      end
      for (int i = 0; i < SHADOW_DEPTH; i++) begin
        if (SHADOW_CNT_W'(i) < shadow_cnt_q[c]) begin
          epoch_held[shadow_q[c][i].epoch] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_epoch
    a_epoch_busy :
    assert property (@(posedge clk) disable iff (!rst_n) epoch_busy[e] == epoch_held[e]);
  end

  // BLOCKED CYCLES
  // A channel is blocked in a cycle with a valid head and no admission from the channel. The
  // counts, the longest head wait and the write heads admitted urgent or outside the premise of
  // a_write_wait are reported at the end of the run and never checked.
  int unsigned cycles;
  int unsigned blocked_cycles     [NUM_CH];
  int unsigned backpressure_cycles[NUM_CH];
  int unsigned longest_wait       [NUM_CH];
  int unsigned urgent_heads       [NUM_CH];
  int unsigned unchecked_heads    [NUM_CH];

  initial begin
    cycles = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      blocked_cycles[c]      = 0;
      backpressure_cycles[c] = 0;
      longest_wait[c]        = 0;
      urgent_heads[c]        = 0;
      unchecked_heads[c]     = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycles <= cycles + 1;
      for (int c = 0; c < NUM_CH; c++) begin
        blocked_cycles[c] <= blocked_cycles[c] + 32'((shadow_cnt_q[c] != '0) && !pop_valid[c]);
        backpressure_cycles[c] <= backpressure_cycles[c] + 32'(in_valid[c] && !in_ready[c]);
        if (head_popped[c] && (32'(head_wait_q[c]) > longest_wait[c])) begin
          longest_wait[c] <= 32'(head_wait_q[c]);
        end
      end
      for (int w = 0; w < NUM_WR; w++) begin
        urgent_heads[2*w+1] <= urgent_heads[2*w+1] + 32'(head_popped[2*w+1] && head_urgent[w]);
        unchecked_heads[2*w+1] <= unchecked_heads[2*w+1] +
            32'(head_popped[2*w+1] && head_unchecked[w]);
      end
    end
  end

  final begin
    for (int c = 0; c < NUM_CH; c++) begin
      $write("router s%0d ch%0d blocked %0.4f backpressure %0.4f", STACK_ID, c,
             (cycles == 0) ? 0.0 : real'(blocked_cycles[c]) / real'(cycles),
             (cycles == 0) ? 0.0 : real'(backpressure_cycles[c]) / real'(cycles));
      $display(" longest head wait %0d urgent %0d unchecked %0d cycles %0d", longest_wait[c],
               urgent_heads[c], unchecked_heads[c], cycles);
    end
  end

endmodule

bind hbc_stack_router hbc_stack_router_chk #(.STACK_ID(STACK_ID)) chk (.*);
