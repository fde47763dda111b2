// Live migration engine: start check, bucket walk, hold, fence, copy and table swap.
module hbc_migrate
  import hbc_pkg::*;
#(
    parameter int unsigned CHECK_ENTRIES = TABLE_ENTRIES  // entries read by the start check
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  hbc_rebal_cfg_t                                                  cfg_rebal,
    input  hbc_region_cfg_t   [         NUM_REGIONS-1:0]                    cfg_region,
    input  hbc_region_stack_t [         NUM_REGIONS-1:0][   NUM_STACKS-1:0] cfg_region_stack,
    input  hbc_table_entry_t  [         NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    input  hbc_table_entry_t  [       TABLE_ENTRIES-1:0]                    cfg_stage_table,
    input  logic              [            REGION_W-1:0]                    cfg_mig_region,
    input  logic                                                            sw_start,
    input  logic                                                            auto_start,
    output hbc_mig_state_t                                                  mig_state,
    output logic                                                            mig_busy,
    output logic                                                            mig_swap,
    output logic                                                            evt_mig_line,
    output logic                                                            evt_mig_done,
    output logic                                                            evt_mig_refused,
    output logic              [                     1:0]                    mig_err_code,
    output logic              [            BUCKET_W-1:0]                    mig_bucket,
    output logic              [              BOFF_W-1:0]                    mig_ptr,
    output logic                                                            map_valid,
    input  logic                                                            map_ready,
    output hbc_line_req_t                                                   map_req,
    output hbc_wline_t                                                      map_line,
    output logic                                                            map_use_staging,
    input  logic              [          NUM_STACKS-1:0]                    adm_rd_valid,
    input  logic              [          NUM_STACKS-1:0][        TAG_W-1:0] adm_rd_tag,
    input  logic              [          NUM_STACKS-1:0]                    adm_wr_valid,
    input  logic              [          NUM_STACKS-1:0][        TAG_W-1:0] adm_wr_tag,
    input  logic                                                            ret_valid,
    input  logic              [               TAG_W-1:0]                    ret_tag,
    input  logic              [              LINE_W-1:0]                    ret_data,
    input  logic              [2*NUM_PORTS+NUM_STACKS:0][              1:0] epoch_busy
);

  localparam int unsigned WINDOW = 4;
  localparam int unsigned WIN_IDX_W = 2;
  localparam int unsigned WIN_CNT_W = 3;
  localparam int unsigned SLOT_MAP = NUM_STACKS * SLOTS_PER_STACK;
  localparam int unsigned SLOT_MAP_W = $clog2(SLOT_MAP);
  localparam int unsigned TOKEN_W = 14;  // up to 15 tokens of 256 plus one cycle of rate
  localparam int unsigned TOKEN_ONE = 256;
  localparam int unsigned EPOCH_SRCS = 2 * NUM_PORTS + NUM_STACKS + 1;
  localparam int unsigned CHECK_IDX_W = BUCKET_W;

  typedef enum logic [2:0] {
    PH_IDLE   = 3'd0,
    PH_CHECK  = 3'd1,
    PH_DECIDE = 3'd2,
    PH_SELECT = 3'd3,
    PH_RUN    = 3'd4,
    PH_SWAP   = 3'd5,
    PH_TAIL   = 3'd6
  } phase_e;

  typedef enum logic [2:0] {
    LINE_FREE    = 3'd0,
    LINE_FENCE   = 3'd1,
    LINE_RD_REQ  = 3'd2,
    LINE_RD_WAIT = 3'd3,
    LINE_WR_REQ  = 3'd4,
    LINE_WR_WAIT = 3'd5,
    LINE_DONE    = 3'd6
  } line_state_e;

  function automatic logic [SLOT_MAP_W-1:0] slot_index(input hbc_table_entry_t entry);
    return SLOT_MAP_W'({entry.stack, entry.slot});
  endfunction

  // PHASE AND LATCHED REGION
  phase_e                  phase_q;
  logic   [  REGION_W-1:0] region_q;
  logic   [DEV_LINE_W-1:0] base_q;
  logic   [    BOFF_W-1:0] last_offset_q;  // offsets per bucket minus one
  logic                    tail_q;
  logic                    start_req;

  assign start_req = (sw_start || auto_start) && (phase_q == PH_IDLE);

  // START CHECK
  // Entries are read one per cycle into a register and folded into per-stack
  // slot bitmaps the cycle after, so the table mux never feeds the bitmaps.
  logic             [  CHECK_IDX_W-1:0] check_index_q;
  logic                                 check_reading_q;
  logic                                 entry_valid_q;
  logic                                 entry_last_q;
  logic             [  CHECK_IDX_W-1:0] entry_index_q;
  hbc_table_entry_t                     entry_cur_q;
  hbc_table_entry_t                     entry_stage_q;
  logic             [     SLOT_MAP-1:0] cur_used_q;
  logic             [     SLOT_MAP-1:0] stage_used_q;
  logic             [     SLOT_MAP-1:0] target_used_q;
  logic             [TABLE_ENTRIES-1:0] moving_q;
  logic                                 shared_slot_q;
  logic                                 past_budget_q;
  logic                                 entry_moving;
  logic             [              1:0] check_error;

  assign entry_moving = (entry_stage_q != entry_cur_q);

  // The lowest code that holds anywhere in the table is reported.
  always_comb begin
    if (shared_slot_q) begin
      check_error = 2'd1;
    end else if ((target_used_q & cur_used_q) != '0) begin
      check_error = 2'd2;
    end else if (past_budget_q) begin
      check_error = 2'd3;
    end else begin
      check_error = 2'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_index_q   <= '0;
      check_reading_q <= 1'b0;
      entry_valid_q   <= 1'b0;
      entry_last_q    <= 1'b0;
    end else begin
      if (start_req) begin
        check_index_q   <= '0;
        check_reading_q <= 1'b1;
      end else if (check_reading_q) begin
        check_index_q   <= check_index_q + 1'b1;
        check_reading_q <= (check_index_q != CHECK_IDX_W'(CHECK_ENTRIES - 1));
      end
      entry_valid_q <= check_reading_q;
      entry_last_q  <= check_reading_q && (check_index_q == CHECK_IDX_W'(CHECK_ENTRIES - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (check_reading_q) begin
      entry_index_q <= check_index_q;
      entry_cur_q   <= cfg_cur_table[region_q][check_index_q];
      entry_stage_q <= cfg_stage_table[check_index_q];
    end
  end

  // BUDGETS
  // The budgets are taken with the start, so a REGION_SHARE write to a disabled MIG_REGION during
  // the check cannot change its result. Only an entry that moves is held to them, because the
  // current table of an enabled region may keep entries past a budget lowered while it was disabled.
  logic [NUM_STACKS-1:0][BUDGET_W-1:0] budget_q;
  logic [BUDGET_W-1:0] entry_budget;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q <= '0;
    end else if (start_req) begin
      for (int s = 0; s < NUM_STACKS; s++) begin
        budget_q[s] <= cfg_region_stack[cfg_mig_region][s].budget;
      end
    end
  end

  always_comb begin
    entry_budget = '0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      if (int'(entry_stage_q.stack) == s) begin
        entry_budget = budget_q[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_used_q    <= '0;
      stage_used_q  <= '0;
      target_used_q <= '0;
      moving_q      <= '0;
      shared_slot_q <= 1'b0;
      past_budget_q <= 1'b0;
    end else if (start_req) begin
      cur_used_q    <= '0;
      stage_used_q  <= '0;
      target_used_q <= '0;
      moving_q      <= '0;
      shared_slot_q <= 1'b0;
      past_budget_q <= 1'b0;
    end else if (entry_valid_q) begin
      cur_used_q[slot_index(entry_cur_q)]     <= 1'b1;
      stage_used_q[slot_index(entry_stage_q)] <= 1'b1;
      if (stage_used_q[slot_index(entry_stage_q)]) begin
        shared_slot_q <= 1'b1;
      end
      if (entry_moving) begin
        target_used_q[slot_index(entry_stage_q)] <= 1'b1;
        moving_q[entry_index_q]                  <= 1'b1;
        if ({1'b0, entry_stage_q.slot} >= entry_budget) begin
          past_budget_q <= 1'b1;
        end
      end
    end
  end

  // RATE TOKENS
  // Tokens are kept in 1/256 line. A burst of 0 is treated as 1 so a start
  // can never wait forever on a cap it cannot reach.
  logic [TOKEN_W-1:0] tokens_q;
  logic [TOKEN_W-1:0] token_cap;
  logic [TOKEN_W-1:0] tokens_left;
  logic [TOKEN_W-1:0] tokens_sum;
  logic               token_ready;
  logic               line_start;

  assign token_cap   = (cfg_rebal.burst == '0) ? TOKEN_W'(TOKEN_ONE) :
                       (TOKEN_W'(cfg_rebal.burst) << 8);
  assign token_ready = (tokens_q >= TOKEN_W'(TOKEN_ONE));
  assign tokens_left = line_start ? (tokens_q - TOKEN_W'(TOKEN_ONE)) : tokens_q;
  assign tokens_sum = tokens_left + TOKEN_W'(cfg_rebal.rate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= (tokens_sum > token_cap) ? token_cap : tokens_sum;
    end
  end

  // WALK STATE
  logic                            active_q;
  logic        [     BUCKET_W-1:0] bucket_q;
  logic        [TABLE_ENTRIES-1:0] done_q;
  logic        [       BOFF_W-1:0] ptr_q;
  logic                            hold_valid_q;
  logic        [       BOFF_W-1:0] hold_top_q;
  logic                            epoch_q;
  logic        [       BOFF_W-1:0] start_offset_q;
  logic                            all_started_q;
  logic        [    WIN_CNT_W-1:0] in_flight_q;
  logic                            fence_busy_q;
  logic        [    WIN_IDX_W-1:0] fence_slot_q;

  line_state_e                     line_state_q   [WINDOW];
  logic        [   DEV_LINE_W-1:0] line_addr_q    [WINDOW];

  // NEXT BUCKET
  logic        [TABLE_ENTRIES-1:0] pending;
  logic                            pending_any;
  logic        [     BUCKET_W-1:0] pending_first;

  assign pending     = ~done_q;
  assign pending_any = (pending != '0);

  always_comb begin
    pending_first = '0;
    for (int i = TABLE_ENTRIES - 1; i >= 0; i--) begin
      if (pending[i]) begin
        pending_first = BUCKET_W'(i);
      end
    end
  end

  // FENCE
  logic [EPOCH_SRCS-1:0] old_epoch_busy;
  logic                  fence_clear;

  always_comb begin
    for (int i = 0; i < EPOCH_SRCS; i++) begin
      old_epoch_busy[i] = epoch_busy[i][!epoch_q];
    end
  end

  assign fence_clear = fence_busy_q && (old_epoch_busy == '0);

  // LINE START
  logic [WIN_IDX_W-1:0] start_slot;

  assign start_slot = start_offset_q[WIN_IDX_W-1:0];
  assign line_start = (phase_q == PH_RUN) && !all_started_q && !fence_busy_q &&
                      (in_flight_q < WIN_CNT_W'(WINDOW)) && token_ready &&
                      (line_state_q[start_slot] == LINE_FREE);

  // ADMISSIONS
  // Admission notices are registered first, so the retire logic works from flops.
  logic [NUM_STACKS-1:0]                adm_valid_q;
  logic [NUM_STACKS-1:0][WIN_IDX_W-1:0] adm_slot_q;
  logic [    WINDOW-1:0]                adm_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_valid_q <= '0;
    end else begin
      adm_valid_q <= adm_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STACKS; s++) begin
      adm_slot_q[s] <= adm_wr_tag[s][WIN_IDX_W-1:0];
    end
  end

  always_comb begin
    adm_hit = '0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      if (adm_valid_q[s]) begin
        adm_hit[adm_slot_q[s]] = 1'b1;
      end
    end
  end

  // RETIRE IN ORDER
  logic [WIN_IDX_W-1:0] front_slot;
  logic [WIN_CNT_W-1:0] retire_count;
  logic [   WINDOW-1:0] retire_mask;
  logic [WIN_CNT_W-1:0] in_flight_next;
  logic                 bucket_finished;

  assign front_slot = ptr_q[WIN_IDX_W-1:0];

  always_comb begin
    logic stop;
    logic [WIN_IDX_W-1:0] slot;
    stop         = 1'b0;
    retire_count = '0;
    retire_mask  = '0;
    for (int k = 0; k < WINDOW; k++) begin
      slot = front_slot + WIN_IDX_W'(k);
      if (!stop && (WIN_CNT_W'(k) < in_flight_q) &&
          ((line_state_q[slot] == LINE_DONE) ||
           ((line_state_q[slot] == LINE_WR_WAIT) && adm_hit[slot]))) begin
        retire_count      = retire_count + 1'b1;
        retire_mask[slot] = 1'b1;
      end else begin
        stop = 1'b1;
      end
    end
  end

  assign in_flight_next  = in_flight_q + WIN_CNT_W'(line_start) - retire_count;
  assign bucket_finished = (phase_q == PH_RUN) && all_started_q && (in_flight_next == '0);

  // COPY REQUEST SELECT
  // Copy writes go ahead of copy reads, oldest line first, to free slots early.
  logic                 issue_free;
  logic                 issue_any;
  logic                 issue_write;
  logic [WIN_IDX_W-1:0] issue_slot;

  assign issue_free = !map_valid || map_ready;

  always_comb begin
    logic [WIN_IDX_W-1:0] slot;
    issue_any   = 1'b0;
    issue_write = 1'b0;
    issue_slot  = '0;
    for (int k = 0; k < WINDOW; k++) begin
      slot = front_slot + WIN_IDX_W'(k);
      if (!issue_any && (line_state_q[slot] == LINE_WR_REQ)) begin
        issue_any   = 1'b1;
        issue_write = 1'b1;
        issue_slot  = slot;
      end
    end
    for (int k = 0; k < WINDOW; k++) begin
      slot = front_slot + WIN_IDX_W'(k);
      if (!issue_any && (line_state_q[slot] == LINE_RD_REQ)) begin
        issue_any  = 1'b1;
        issue_slot = slot;
      end
    end
  end

  logic issue_load;
  assign issue_load = issue_free && issue_any;

  // LINE SLOTS
  logic [DEV_LINE_W-1:0] start_line;
  assign start_line = base_q + hbc_region_line(bucket_q, start_offset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < WINDOW; k++) begin
        line_state_q[k] <= LINE_FREE;
      end
    end else if (phase_q != PH_RUN) begin
      for (int k = 0; k < WINDOW; k++) begin
        line_state_q[k] <= LINE_FREE;
      end
    end else begin
      for (int k = 0; k < WINDOW; k++) begin
        if (retire_mask[k]) begin
          line_state_q[k] <= LINE_FREE;
        end else if (line_start && (start_slot == WIN_IDX_W'(k))) begin
          line_state_q[k] <= LINE_FENCE;
        end else if (fence_clear && (fence_slot_q == WIN_IDX_W'(k))) begin
          line_state_q[k] <= LINE_RD_REQ;
        end else if (issue_load && (issue_slot == WIN_IDX_W'(k))) begin
          line_state_q[k] <= issue_write ? LINE_WR_WAIT : LINE_RD_WAIT;
        end else if (ret_valid && (ret_tag[WIN_IDX_W-1:0] == WIN_IDX_W'(k)) &&
                     (line_state_q[k] == LINE_RD_WAIT)) begin
          line_state_q[k] <= LINE_WR_REQ;
        end else if (adm_hit[k] && (line_state_q[k] == LINE_WR_WAIT)) begin
          line_state_q[k] <= LINE_DONE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_start) begin
      line_addr_q[start_slot] <= start_line;
    end
  end

  // COPY DATA BUFFER
  logic [LINE_W-1:0] copy_data;

  hbc_ram_1r1w #(
      .DEPTH(WINDOW),
      .WIDTH(LINE_W)
  ) u_copy_buf (
      .clk    (clk),
      .wr_en  (ret_valid),
      .wr_addr(ret_tag[WIN_IDX_W-1:0]),
      .wr_data(ret_data),
      .rd_en  (issue_load && issue_write),
      .rd_addr(issue_slot),
      .rd_data(copy_data)
  );

  // MAP REQUEST REGISTER
  // The copy data comes from the buffer's registered read, loaded in the same
  // cycle as the request register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid       <= 1'b0;
      map_req         <= '0;
      map_use_staging <= 1'b0;
    end else if (issue_free) begin
      map_valid <= issue_any && (phase_q == PH_RUN);
      if (issue_any) begin
        map_req.is_write <= issue_write;
        map_req.line     <= line_addr_q[issue_slot];
        map_req.tag      <= TAG_W'(issue_slot);
        map_use_staging  <= issue_write;
      end
    end
  end

  assign map_line.data = copy_data;
  assign map_line.mask = map_req.is_write ? '1 : '0;

  // ENGINE SEQUENCE
  logic [SIZE_LOG2_W-1:0] region_size;
  logic [       BOFF_W:0] offsets_per_bucket;

  assign region_size        = cfg_region[region_q].size_log2;
  assign offsets_per_bucket = (BOFF_W + 1)'(1) << (region_size - SIZE_LOG2_W'(BUCKET_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q         <= PH_IDLE;
      region_q        <= '0;
      base_q          <= '0;
      last_offset_q   <= '0;
      tail_q          <= 1'b0;
      active_q        <= 1'b0;
      bucket_q        <= '0;
      done_q          <= '0;
      ptr_q           <= '0;
      hold_valid_q    <= 1'b0;
      hold_top_q      <= '0;
      epoch_q         <= 1'b0;
      start_offset_q  <= '0;
      all_started_q   <= 1'b0;
      in_flight_q     <= '0;
      fence_busy_q    <= 1'b0;
      fence_slot_q    <= '0;
      mig_swap        <= 1'b0;
      evt_mig_done    <= 1'b0;
      evt_mig_refused <= 1'b0;
      mig_err_code    <= 2'd0;
    end else begin
      mig_swap        <= 1'b0;
      evt_mig_done    <= 1'b0;
      evt_mig_refused <= 1'b0;

      unique case (phase_q)
        PH_IDLE: begin
          if (start_req) begin
            phase_q  <= PH_CHECK;
            region_q <= cfg_mig_region;
          end
        end

        PH_CHECK: begin
          if (entry_last_q) begin
            phase_q <= PH_DECIDE;
          end
        end

        PH_DECIDE: begin
          if (check_error != 2'd0) begin
            phase_q         <= PH_IDLE;
            evt_mig_refused <= 1'b1;
            mig_err_code    <= check_error;
          end else begin
            phase_q       <= PH_SELECT;
            mig_err_code  <= 2'd0;
            active_q      <= 1'b1;
            base_q        <= cfg_region[region_q].base;
            last_offset_q <= BOFF_W'(offsets_per_bucket - 1'b1);
            ptr_q         <= '0;
            hold_valid_q  <= 1'b0;
            done_q        <= cfg_region[region_q].enable ? ~moving_q : '1;
          end
        end

        PH_SELECT: begin
          if (pending_any) begin
            phase_q        <= PH_RUN;
            bucket_q       <= pending_first;
            ptr_q          <= '0;
            hold_top_q     <= '0;
            start_offset_q <= '0;
            all_started_q  <= 1'b0;
            in_flight_q    <= '0;
          end else begin
            phase_q  <= PH_SWAP;
            mig_swap <= 1'b1;
          end
        end

        PH_RUN: begin
          ptr_q        <= ptr_q + BOFF_W'(retire_count);
          in_flight_q  <= in_flight_next;
          hold_valid_q <= (in_flight_next != '0);
          if (line_start) begin
            hold_top_q     <= start_offset_q;
            epoch_q        <= !epoch_q;
            fence_busy_q   <= 1'b1;
            fence_slot_q   <= start_slot;
            start_offset_q <= start_offset_q + 1'b1;
            all_started_q  <= (start_offset_q == last_offset_q);
          end else if (fence_clear) begin
            fence_busy_q <= 1'b0;
          end
          if (bucket_finished) begin
            done_q[bucket_q] <= 1'b1;
            phase_q          <= PH_SELECT;
          end
        end

        // The swap pulse is seen by the register block in this cycle. Every
        // bucket stays done for two more cycles, so a request that read the
        // pre-swap tables in stage 3 still takes the staging entry.
        PH_SWAP: begin
          phase_q <= PH_TAIL;
          tail_q  <= 1'b0;
        end

        PH_TAIL: begin
          tail_q <= 1'b1;
          if (tail_q) begin
            phase_q      <= PH_IDLE;
            active_q     <= 1'b0;
            evt_mig_done <= 1'b1;
          end
        end

        default: begin
          phase_q <= PH_IDLE;
        end
      endcase
    end
  end

  // EVENTS AND STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_mig_line <= 1'b0;
    end else begin
      evt_mig_line <= map_valid && map_ready && map_req.is_write;
    end
  end

  assign mig_busy   = (phase_q != PH_IDLE);
  assign mig_bucket = bucket_q;
  assign mig_ptr    = ptr_q;

  always_comb begin
    mig_state            = '0;
    mig_state.active     = active_q;
    mig_state.region     = region_q;
    mig_state.bucket     = bucket_q;
    mig_state.done       = done_q;
    mig_state.ptr        = ptr_q;
    mig_state.hold_valid = hold_valid_q;
    mig_state.hold_top   = hold_top_q;
    mig_state.epoch      = epoch_q;
  end

  // UNUSED INPUTS
  // Stack placement is the map's job and copy-read admissions are only checked. Of the region
  // stacks only the budgets of MIG_REGION are read.
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{cfg_rebal.hot_threshold, cfg_rebal.hysteresis, cfg_rebal.auto_enable,
                      cfg_rebal.step, cfg_rebal.floor_share, cfg_rebal.interval, cfg_region_stack,
                      adm_rd_valid, adm_rd_tag, ret_tag[TAG_W-1:WIN_IDX_W]};
    for (int s = 0; s < NUM_STACKS; s++) begin
      unused_inputs = unused_inputs ^ (^adm_wr_tag[s][TAG_W-1:WIN_IDX_W]);
    end
  end

endmodule
