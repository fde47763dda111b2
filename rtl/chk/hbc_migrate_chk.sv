// Assertions for the migration engine.
module hbc_migrate_chk
  import hbc_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input hbc_rebal_cfg_t                                                 cfg_rebal,
    input hbc_region_cfg_t  [         NUM_REGIONS-1:0]                    cfg_region,
    input hbc_table_entry_t [         NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    input hbc_table_entry_t [       TABLE_ENTRIES-1:0]                    cfg_stage_table,
    input hbc_mig_state_t                                                 mig_state,
    input logic                                                           mig_busy,
    input logic                                                           mig_swap,
    input logic                                                           evt_mig_done,
    input logic                                                           evt_mig_refused,
    input logic                                                           map_valid,
    input logic                                                           map_ready,
    input hbc_line_req_t                                                  map_req,
    input hbc_wline_t                                                     map_line,
    input logic                                                           map_use_staging,
    input logic             [          NUM_STACKS-1:0]                    adm_wr_valid,
    input logic             [          NUM_STACKS-1:0][        TAG_W-1:0] adm_wr_tag,
    input logic                                                           ret_valid,
    input logic             [               TAG_W-1:0]                    ret_tag,
    input logic             [2*NUM_PORTS+NUM_STACKS:0][              1:0] epoch_busy
);

  localparam int unsigned WINDOW = 4;
  localparam int unsigned WIN_IDX_W = 2;
  localparam int unsigned EPOCH_SRCS = 2 * NUM_PORTS + NUM_STACKS + 1;
  localparam int unsigned TOKEN_W = 14;

  // LINE TRACKING
  // A line starts when the epoch flips; its window slot is its offset modulo 4.
  logic                 line_start;
  logic [WIN_IDX_W-1:0] start_slot;
  logic [   BOFF_W-1:0] ptr_prev_q;
  logic                 active_prev_q;
  logic [ BUCKET_W-1:0] bucket_prev_q;
  logic                 epoch_prev_q;
  logic [   WINDOW-1:0] slot_fenced_q;
  logic [   WINDOW-1:0] slot_read_sent_q;
  logic [   WINDOW-1:0] slot_read_back_q;
  logic [   WINDOW-1:0] slot_write_sent_q;
  logic [   WINDOW-1:0] slot_admitted_q;
  logic                 fence_open_q;
  logic [WIN_IDX_W-1:0] fence_slot_q;
  logic                 old_epoch_idle;
  logic                 map_fire;
  logic [WIN_IDX_W-1:0] map_slot;

  assign line_start = mig_state.active && (mig_state.epoch != epoch_prev_q);
  assign start_slot = mig_state.hold_top[WIN_IDX_W-1:0];
  assign map_fire   = map_valid && map_ready;
  assign map_slot   = map_req.tag[WIN_IDX_W-1:0];

  always_comb begin
    old_epoch_idle = 1'b1;
    for (int i = 0; i < EPOCH_SRCS; i++) begin
      if (epoch_busy[i][!mig_state.epoch]) begin
        old_epoch_idle = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_prev_q        <= '0;
      active_prev_q     <= 1'b0;
      bucket_prev_q     <= '0;
      epoch_prev_q      <= 1'b0;
      slot_fenced_q     <= '0;
      slot_read_sent_q  <= '0;
      slot_read_back_q  <= '0;
      slot_write_sent_q <= '0;
      slot_admitted_q   <= '0;
      fence_open_q      <= 1'b0;
      fence_slot_q      <= '0;
    end else begin
      ptr_prev_q    <= mig_state.ptr;
      active_prev_q <= mig_state.active;
      bucket_prev_q <= mig_state.bucket;
      epoch_prev_q  <= mig_state.epoch;

      if (fence_open_q && old_epoch_idle) begin
        fence_open_q                <= 1'b0;
        slot_fenced_q[fence_slot_q] <= 1'b1;
      end
      if (line_start) begin
        fence_open_q                  <= 1'b1;
        fence_slot_q                  <= start_slot;
        slot_fenced_q[start_slot]     <= 1'b0;
        slot_read_sent_q[start_slot]  <= 1'b0;
        slot_read_back_q[start_slot]  <= 1'b0;
        slot_write_sent_q[start_slot] <= 1'b0;
        slot_admitted_q[start_slot]   <= 1'b0;
      end
      if (map_fire && !map_req.is_write) begin
        slot_read_sent_q[map_slot] <= 1'b1;
      end
      if (map_fire && map_req.is_write) begin
        slot_write_sent_q[map_slot] <= 1'b1;
      end
      if (ret_valid) begin
        slot_read_back_q[ret_tag[WIN_IDX_W-1:0]] <= 1'b1;
      end
      for (int s = 0; s < NUM_STACKS; s++) begin
        if (adm_wr_valid[s]) begin
          slot_admitted_q[adm_wr_tag[s][WIN_IDX_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // HOLD RELEASE
  // Every offset the pointer moved past in this bucket must have had its copy
  // write admitted in an earlier cycle.
  logic release_ok;

  always_comb begin
    logic [WIN_IDX_W-1:0] slot;
    release_ok = 1'b1;
    for (int k = 0; k < WINDOW; k++) begin
      slot = ptr_prev_q[WIN_IDX_W-1:0] + WIN_IDX_W'(k);
      if (active_prev_q && mig_state.active && (mig_state.bucket == bucket_prev_q) &&
          (BOFF_W'(k) < (mig_state.ptr - ptr_prev_q)) && !slot_admitted_q[slot]) begin
        release_ok = 1'b0;
      end
    end
  end

  a_release_after_admission :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok);

  a_pointer_steps_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      (active_prev_q && mig_state.active && (mig_state.bucket == bucket_prev_q)) |->
      ((mig_state.ptr - ptr_prev_q) <= BOFF_W'(WINDOW)));

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mig_state.hold_valid |-> ((mig_state.hold_top - mig_state.ptr) < BOFF_W'(WINDOW)));

  a_idle_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !mig_state.active |-> !mig_state.hold_valid);

  // FENCE AND EPOCH
  a_flip_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_start |-> !fence_open_q || old_epoch_idle);

  a_copy_read_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      (map_valid && !map_req.is_write) |-> slot_fenced_q[map_slot]);

  a_copy_read_uses_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_valid |-> (map_use_staging == map_req.is_write));

  a_copy_write_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (map_valid && map_req.is_write) |-> slot_read_back_q[map_slot]);

  a_copy_write_full_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (map_valid && map_req.is_write) |-> (map_line.mask == '1));

  a_admission_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (adm_wr_valid != '0) |-> mig_state.active);

  for (genvar s = 0; s < NUM_STACKS; s++) begin : g_stack
    a_admission_of_sent_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_wr_valid[s] |-> slot_write_sent_q[adm_wr_tag[s][WIN_IDX_W-1:0]]);
  end

  a_data_of_sent_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> (slot_read_sent_q[ret_tag[WIN_IDX_W-1:0]] && (ret_tag < TAG_W'(WINDOW))));

  a_map_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (map_valid && !map_ready) |=> (map_valid && $stable(
      map_req
  ) && $stable(
      map_use_staging
  )));

  // RATE CAP
  // Token count rebuilt from the configuration and the observed starts. A
  // start is seen a cycle late as the epoch flip, so the count runs a cycle
  // behind the engine.
  logic [TOKEN_W-1:0] tokens_q;
  logic [TOKEN_W-1:0] rate_q;
  logic [TOKEN_W-1:0] cap_q;
  logic [TOKEN_W-1:0] tokens_sum;
  logic [TOKEN_W-1:0] tokens_now;

  assign tokens_sum = (line_start ? tokens_q - TOKEN_W'(256) : tokens_q) + rate_q;
  assign tokens_now = (tokens_sum > cap_q) ? cap_q : tokens_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
      rate_q   <= '0;
      cap_q    <= '0;
    end else begin
      tokens_q <= tokens_now;
      rate_q   <= TOKEN_W'(cfg_rebal.rate);
      cap_q    <= (cfg_rebal.burst == '0) ? TOKEN_W'(256) : (TOKEN_W'(cfg_rebal.burst) << 8);
    end
  end

  a_token_available :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> (tokens_q >= TOKEN_W'(256)));

  // START
  // A request that read its entries before the start may choose in the first
  // active cycle, so the walk must open with no hold and with exactly the
  // unmoved buckets done.
  logic [TABLE_ENTRIES-1:0] unmoved;

  always_comb begin
    for (int b = 0; b < TABLE_ENTRIES; b++) begin
      unmoved[b] = !cfg_region[mig_state.region].enable ||
          (cfg_stage_table[b] == cfg_cur_table[mig_state.region][b]);
    end
  end

  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mig_state.active && !active_prev_q) |->
      (!mig_state.hold_valid && (mig_state.ptr == '0) && (mig_state.done == unmoved)));

  // SWAP
  a_swap_all_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mig_swap |-> (mig_state.active && (mig_state.done == '1) && !mig_state.hold_valid));

  a_swap_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      mig_swap |=> (mig_state.active && (mig_state.done == '1)) ##1
                   (mig_state.active && (mig_state.done == '1)));

  a_done_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_mig_done |-> !mig_busy && !mig_state.active);

  a_refuse_idle :
  assert property (@(posedge clk) disable iff (!rst_n) evt_mig_refused |-> !mig_state.active);

  logic unused_chk;
  assign unused_chk = ^{mig_state.region, cfg_rebal, map_line.data};

endmodule

bind hbc_migrate hbc_migrate_chk chk (.*);
