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
    input logic         [    NUM_LANES-1:0][    NUM_WR-1:0] lane_grant
);

  localparam int unsigned WINDOW_ENTRIES = 3;  // head, second and skid
  localparam int unsigned SHADOW_DEPTH = WINDOW_ENTRIES + 1;
  localparam int unsigned SHADOW_IDX_W = 2;
  localparam int unsigned SHADOW_CNT_W = 3;
  localparam int unsigned FOLD_W = 32;
  localparam int unsigned WAIT_W = 8;

  // WAIT BOUNDS
  // A PC arbiter grants one of its requesters in every cycle that has one, and its priority moves
  // past the winner. A head that requests without a break is therefore granted before any other
  // channel is granted twice. A read head that can request waits at most NUM_CH - 1 cycles. A
  // write head waits for its lane grant through at most NUM_WR - 1 allocations of its lane to
  // other writes, and while it holds the lane grant only read channels compete at its PC, so it
  // waits at most NUM_CH / 2 cycles there. The write head's total wait has no cycle bound, because
  // a lane winner that loses its PC credit hands the lane grant on without an allocation.
  localparam int unsigned READ_WAIT_MAX = NUM_CH - 1;
  localparam int unsigned LANE_PASS_MAX = NUM_WR - 1;
  localparam int unsigned LANE_HOLD_MAX = NUM_CH / 2;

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
  shadow_t [NUM_CH-1:0][SHADOW_DEPTH-1:0] shadow_q;
  logic    [NUM_CH-1:0][SHADOW_CNT_W-1:0] shadow_cnt_q;
  shadow_t [NUM_CH-1:0]                   popped_q;
  logic    [NUM_CH-1:0]                   popped_valid_q;
  logic    [NUM_CH-1:0]                   in_fire;
  logic    [NUM_CH-1:0]                   pop_valid;
  logic    [NUM_CH-1:0]                   pop_found;
  logic    [NUM_CH-1:0][SHADOW_IDX_W-1:0] pop_index;
  logic    [NUM_CH-1:0]                   pass;
  logic    [NUM_CH-1:0]                   head_can;
  logic    [NUM_CH-1:0]                   head_popped;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_channel
    shadow_t [ SHADOW_DEPTH-1:0] shadow_next;
    logic    [ SHADOW_CNT_W-1:0] cnt_next;
    logic    [         PC_W-1:0] pop_pc;
    shadow_t                     in_entry;
    logic    [         PC_W-1:0] head_pc;
    logic    [PCS_PER_STACK-1:0] grant_column;
    logic    [       LANE_W-1:0] head_lane;

    assign in_fire[c] = in_valid[c] && in_ready[c];
    assign head_pc    = shadow_q[c][0].pc;
    assign head_lane  = head_pc[LANE_W-1:0];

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

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_pass_q <= '0;
          lane_hold_q <= '0;
        end else begin
          if (head_can[c] && !head_popped[c]) begin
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

  // POOL WRITES
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [PCS_PER_STACK/NUM_LANES-1:0] lane_write_enq;
    logic                               tag_match;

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
  // counts are reported at the end of the run and never checked.
  int unsigned cycles;
  int unsigned blocked_cycles     [NUM_CH];
  int unsigned backpressure_cycles[NUM_CH];

  initial begin
    cycles = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      blocked_cycles[c]      = 0;
      backpressure_cycles[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycles <= cycles + 1;
      for (int c = 0; c < NUM_CH; c++) begin
        blocked_cycles[c] <= blocked_cycles[c] + 32'((shadow_cnt_q[c] != '0) && !pop_valid[c]);
        backpressure_cycles[c] <= backpressure_cycles[c] + 32'(in_valid[c] && !in_ready[c]);
      end
    end
  end

  final begin
    for (int c = 0; c < NUM_CH; c++) begin
      $display("router s%0d ch%0d blocked %0.4f backpressure %0.4f cycles %0d", STACK_ID, c,
               (cycles == 0) ? 0.0 : real'(blocked_cycles[c]) / real'(cycles),
               (cycles == 0) ? 0.0 : real'(backpressure_cycles[c]) / real'(cycles), cycles);
    end
  end

endmodule

bind hbc_stack_router hbc_stack_router_chk #(.STACK_ID(STACK_ID)) chk (.*);
