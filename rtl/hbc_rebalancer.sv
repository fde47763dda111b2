// Hot flags per stack and automatic interleave table reweighting.
module hbc_rebalancer
  import hbc_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic              [ NUM_STACKS-1:0][              7:0] temperature,
    input  hbc_rebal_cfg_t                                         cfg_rebal,
    input  hbc_region_cfg_t   [NUM_REGIONS-1:0]                    cfg_region,
    input  hbc_region_stack_t [NUM_REGIONS-1:0][   NUM_STACKS-1:0] cfg_region_stack,
    input  hbc_table_entry_t  [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    input  logic                                                   mig_busy,
    output logic              [ NUM_STACKS-1:0]                    hot,
    output logic              [ NUM_STACKS-1:0][              7:0] temp_sync,
    output hbc_table_wr_t                                          table_wr,
    output logic                                                   auto_start,
    output logic                                                   evt_noslot
);

  localparam int unsigned COUNT_W = $clog2(TABLE_ENTRIES + 1);
  localparam int unsigned FREE_W = $clog2(SLOTS_PER_STACK + 1);
  localparam int unsigned GUARD_CYCLES = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_PICK,
    ST_COUNT,
    ST_WRITE,
    ST_START,
    ST_GUARD
  } visit_state_e;

  // TEMPERATURE AND HOT FLAGS
  logic [             7:0]      hot_low_mark;
  logic [  NUM_STACKS-1:0]      hot_q;
  logic [8*NUM_STACKS-1:0]      temp_async_flat;
  logic [8*NUM_STACKS-1:0]      temp_sync_flat;
  logic [  NUM_STACKS-1:0][7:0] temp_sample;  // synchronizer output
  logic [  NUM_STACKS-1:0][7:0] temp_last_q;  // sample of the cycle before
  logic [  NUM_STACKS-1:0][7:0] temp_code_q;  // accepted code
  logic [  NUM_STACKS-1:0]      temp_agree;

  always_comb begin
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      temp_async_flat[8*s+:8] = temperature[s];
      temp_sample[s]          = temp_sync_flat[8*s+:8];
      temp_agree[s]           = (temp_sample[s] == temp_last_q[s]);
    end
  end

  hbc_sync #(
      .WIDTH (8 * NUM_STACKS),
      .STAGES(2)
  ) u_temp_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(temp_async_flat),
      .sync_out(temp_sync_flat)
  );

  assign hot_low_mark = (cfg_rebal.hot_threshold > cfg_rebal.hysteresis) ?
                        (cfg_rebal.hot_threshold - cfg_rebal.hysteresis) : 8'd0;

  // AGREEMENT FILTER
  // Each bit has its own synchronizer, so a code in transition can come out for one cycle as a mix
  // of old and new bits (127 to 128 as 0 or 255). A sample is used only when it equals the one
  // before, and a mix lasts one cycle, so only whole codes reach the hot flag and THERM_STATUS.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      temp_last_q <= '0;
      temp_code_q <= '0;
      hot_q       <= '0;
    end else begin
      temp_last_q <= temp_sample;
      for (int unsigned s = 0; s < NUM_STACKS; s++) begin
        if (temp_agree[s]) begin
          temp_code_q[s] <= temp_sample[s];
          if (temp_sample[s] > cfg_rebal.hot_threshold) begin
            hot_q[s] <= 1'b1;
          end else if (temp_sample[s] < hot_low_mark) begin
            hot_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  assign temp_sync = temp_code_q;
  assign hot = hot_q;

  // VISIT STATE
  visit_state_e                                             state_q;
  logic          [               23:0]                      interval_count_q;
  logic          [       REGION_W-1:0]                      last_region_q;
  logic          [       REGION_W-1:0]                      region_q;
  logic          [       BUCKET_W-1:0]                      index_q;
  logic          [         SLOT_W-1:0]                      slot_q;
  logic          [     NUM_STACKS-1:0]                      visit_hot_q;
  logic          [     NUM_STACKS-1:0][                7:0] visit_temp_q;
  logic          [     NUM_STACKS-1:0][SLOTS_PER_STACK-1:0] used_q;  // slots in use
  logic          [     NUM_STACKS-1:0][        COUNT_W-1:0] count_q;  // entries per stack
  logic          [        STACK_W-1:0]                      source_q;
  logic          [        STACK_W-1:0]                      target_q;
  logic          [        COUNT_W-1:0]                      want_q;
  logic          [        COUNT_W-1:0]                      move_q;
  logic          [        COUNT_W-1:0]                      moved_q;
  logic          [SLOTS_PER_STACK-1:0]                      free_q;  // free target slots
  logic          [                2:0]                      guard_q;
  hbc_table_wr_t                                            table_wr_q;
  logic                                                     auto_start_q;
  logic                                                     evt_noslot_q;

  // NEXT REGION
  logic                                                     interval_done;
  logic                                                     region_found;
  logic          [       REGION_W-1:0]                      next_region;

  assign interval_done = ({1'b0, interval_count_q} + 25'd1) >= {1'b0, cfg_rebal.interval};

  always_comb begin
    region_found = 1'b0;
    next_region  = last_region_q;
    for (int unsigned k = 1; k <= NUM_REGIONS; k++) begin
      if (!region_found && cfg_region[last_region_q+REGION_W'(k)].enable) begin
        region_found = 1'b1;
        next_region  = last_region_q + REGION_W'(k);
      end
    end
  end

  // CURRENT ENTRY
  hbc_table_entry_t cur_entry;
  logic             visit_abort;

  assign cur_entry   = cfg_cur_table[region_q][index_q];
  assign visit_abort = !cfg_rebal.auto_enable || mig_busy || !cfg_region[region_q].enable;

  // SOURCE AND TARGET
  // With a hot and a cool stack the hottest hot stack gives entries to the
  // coolest cool one. With no hot stack the lowest stack above its home share
  // gives entries to the lowest stack below its home share.
  logic               hot_found;
  logic               cool_found;
  logic [        7:0] hot_temp;
  logic [        7:0] cool_temp;
  logic [STACK_W-1:0] hot_stack;
  logic [STACK_W-1:0] cool_stack;
  logic               above_found;
  logic               below_found;
  logic [STACK_W-1:0] above_stack;
  logic [STACK_W-1:0] below_stack;
  logic [COUNT_W-1:0] above_surplus;
  logic [COUNT_W-1:0] below_deficit;
  logic [STACK_W-1:0] pick_source;
  logic [STACK_W-1:0] pick_target;
  logic [COUNT_W-1:0] pick_want;
  logic [COUNT_W-1:0] hot_surplus;

  always_comb begin
    hot_found     = 1'b0;
    cool_found    = 1'b0;
    hot_temp      = '0;
    cool_temp     = '0;
    hot_stack     = '0;
    cool_stack    = '0;
    above_found   = 1'b0;
    below_found   = 1'b0;
    above_stack   = '0;
    below_stack   = '0;
    above_surplus = '0;
    below_deficit = '0;
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      if (visit_hot_q[s]) begin
        if (!hot_found || (visit_temp_q[s] > hot_temp)) begin
          hot_found = 1'b1;
          hot_temp  = visit_temp_q[s];
          hot_stack = STACK_W'(s);
        end
      end else begin
        if (!cool_found || (visit_temp_q[s] < cool_temp)) begin
          cool_found = 1'b1;
          cool_temp  = visit_temp_q[s];
          cool_stack = STACK_W'(s);
        end
      end
      if (!above_found && (count_q[s] > cfg_region_stack[region_q][s].home)) begin
        above_found   = 1'b1;
        above_stack   = STACK_W'(s);
        above_surplus = count_q[s] - cfg_region_stack[region_q][s].home;
      end
      if (!below_found && (count_q[s] < cfg_region_stack[region_q][s].home)) begin
        below_found   = 1'b1;
        below_stack   = STACK_W'(s);
        below_deficit = cfg_region_stack[region_q][s].home - count_q[s];
      end
    end
  end

  always_comb begin
    pick_source = '0;
    pick_target = '0;
    pick_want   = '0;
    hot_surplus = '0;
    if (hot_found && cool_found) begin
      pick_source = hot_stack;
      pick_target = cool_stack;
      if (count_q[hot_stack] > cfg_rebal.floor_share) begin
        hot_surplus = count_q[hot_stack] - cfg_rebal.floor_share;
      end
      pick_want = (hot_surplus < cfg_rebal.step) ? hot_surplus : cfg_rebal.step;
    end else if (!hot_found && above_found && below_found) begin
      pick_source = above_stack;
      pick_target = below_stack;
      pick_want   = cfg_rebal.step;
      if (above_surplus < pick_want) begin
        pick_want = above_surplus;
      end
      if (below_deficit < pick_want) begin
        pick_want = below_deficit;
      end
    end
  end

  // FREE SLOTS OF THE TARGET
  logic [SLOTS_PER_STACK-1:0] pick_free;
  logic [       BUDGET_W-1:0] target_budget;
  logic [         FREE_W-1:0] free_count;
  logic [         FREE_W-1:0] want_wide;

  assign target_budget = cfg_region_stack[region_q][pick_target].budget;

  always_comb begin
    for (int unsigned j = 0; j < SLOTS_PER_STACK; j++) begin
      pick_free[j] = !used_q[pick_target][j] && (BUDGET_W'(j) < target_budget);
    end
  end

  always_comb begin
    free_count = '0;
    for (int unsigned j = 0; j < SLOTS_PER_STACK; j++) begin
      free_count = free_count + FREE_W'(free_q[j]);
    end
  end

  assign want_wide = FREE_W'(want_q);

  // WRITE WALK
  // The entry index and the target slot advance together. A moving entry
  // waits while the slot pointer skips slots in use, so the moved entries
  // take the lowest free slots in order without a priority search.
  logic entry_moves;
  logic slot_skip;

  assign entry_moves = (cur_entry.stack == source_q) && (moved_q < move_q);
  assign slot_skip   = entry_moves && !free_q[slot_q];

  // VISIT CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      interval_count_q <= '0;
      last_region_q    <= REGION_W'(NUM_REGIONS - 1);
      region_q         <= '0;
      index_q          <= '0;
      slot_q           <= '0;
      visit_hot_q      <= '0;
      visit_temp_q     <= '0;
      used_q           <= '0;
      count_q          <= '0;
      source_q         <= '0;
      target_q         <= '0;
      want_q           <= '0;
      move_q           <= '0;
      moved_q          <= '0;
      free_q           <= '0;
      guard_q          <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (!cfg_rebal.auto_enable) begin
            interval_count_q <= '0;
          end else if (!mig_busy) begin
            if (!interval_done) begin
              interval_count_q <= interval_count_q + 24'd1;
            end else begin
              interval_count_q <= '0;
              if (region_found) begin
                state_q       <= ST_SCAN;
                region_q      <= next_region;
                last_region_q <= next_region;
                index_q       <= '0;
                visit_hot_q   <= hot_q;
                visit_temp_q  <= temp_sync;
                used_q        <= '0;
                count_q       <= '0;
              end
            end
          end
        end

        ST_SCAN: begin
          for (int unsigned s = 0; s < NUM_STACKS; s++) begin
            if (cur_entry.stack == STACK_W'(s)) begin
              used_q[s][cur_entry.slot] <= 1'b1;
              count_q[s]                <= count_q[s] + 1'b1;
            end
          end
          index_q <= index_q + 1'b1;
          if (visit_abort) begin
            state_q <= ST_IDLE;
          end else if (index_q == BUCKET_W'(TABLE_ENTRIES - 1)) begin
            state_q <= ST_PICK;
          end
        end

        ST_PICK: begin
          source_q <= pick_source;
          target_q <= pick_target;
          want_q   <= pick_want;
          free_q   <= pick_free;
          if (visit_abort || (pick_want == '0)) begin
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_COUNT;
          end
        end

        ST_COUNT: begin
          move_q  <= (free_count < want_wide) ? COUNT_W'(free_count) : want_q;
          moved_q <= '0;
          index_q <= '0;
          slot_q  <= '0;
          if (visit_abort || (free_count == '0)) begin
            state_q <= ST_IDLE;
          end else begin
            state_q <= ST_WRITE;
          end
        end

        ST_WRITE: begin
          if (visit_abort) begin
            state_q <= ST_IDLE;
          end else if (slot_skip) begin
            slot_q <= slot_q + 1'b1;
          end else begin
            index_q <= index_q + 1'b1;
            if (entry_moves) begin
              slot_q  <= slot_q + 1'b1;
              moved_q <= moved_q + 1'b1;
            end
            if (index_q == BUCKET_W'(TABLE_ENTRIES - 1)) begin
              state_q <= ST_START;
            end
          end
        end

        ST_START: begin
          guard_q <= '0;
          state_q <= ST_GUARD;
        end

        // Give the migration engine time to raise mig_busy before the next
        // visit can read the tables.
        ST_GUARD: begin
          guard_q <= guard_q + 3'd1;
          if (guard_q == 3'(GUARD_CYCLES - 1)) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wr_q   <= '0;
      auto_start_q <= 1'b0;
      evt_noslot_q <= 1'b0;
    end else begin
      table_wr_q.valid <= (state_q == ST_WRITE) && !visit_abort && !slot_skip;
      table_wr_q.region <= region_q;
      table_wr_q.to_staging <= 1'b1;
      table_wr_q.index <= index_q;
      table_wr_q.entry <= entry_moves ? hbc_table_entry_t
'{stack: target_q, slot: slot_q}
      : cur_entry;
      auto_start_q <= (state_q == ST_START) && !visit_abort;
      evt_noslot_q <= (state_q == ST_COUNT) && !visit_abort && (free_count == '0);
    end
  end

  // The start is checked once more in its own cycle. A CTRL or REGION_CFG write taken at the edge
  // that set auto_start_q came after the check in ST_START, and the register block refuses REGION_CFG
  // of the region only from this cycle on.
  assign table_wr   = table_wr_q;
  assign auto_start = auto_start_q && !visit_abort;
  assign evt_noslot = evt_noslot_q;

endmodule
