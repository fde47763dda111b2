// Bound assertions for the pseudo-channel scheduler.
module hbc_pc_sched_chk
  import hbc_pkg::*;
#(
    localparam int unsigned DEPTH = QUEUE_DEPTH,
    localparam int unsigned IDX_W = QIDX_W,
    localparam int unsigned CNT_W = $clog2(QUEUE_DEPTH + 1) + 1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          phy_ready,
    input hbc_sched_cfg_t                                cfg_sched,
    input logic                                          enq_valid,
    input hbc_pc_req_t                                   enq_req,
    input logic                                          enq_valid_q,
    input hbc_pc_req_t                                   enq_req_q,
    input logic                                          credit,
    input logic                                          rd_grant,
    input logic                                          wr_grant,
    input hbc_row_cmd_t                                  row_cmd,
    input hbc_col_cmd_t                                  col_cmd,
    input logic                                          evt_refpb,
    input logic                                          evt_refab,
    input hbc_sched_entry_t [    DEPTH-1:0]              entry_q,
    input logic             [    DEPTH-1:0]              entry_valid_q,
    input logic             [    DEPTH-1:0]              entry_hit_q,
    input logic             [    DEPTH-1:0]              entry_wait_q,
    input logic             [    DEPTH-1:0]              entry_aged_q,
    input logic             [    DEPTH-1:0]              pick_q,
    input logic             [    IDX_W-1:0]              pick_idx,
    input logic             [    DEPTH-1:0]              alloc_onehot,
    input logic                                          enq_fire,
    input logic             [    DEPTH-1:0]              col_issue,
    input logic             [    DEPTH-1:0]              pick,
    input logic             [    DEPTH-1:0]              pick_req,
    input logic                                          ref_block,
    input logic                                          ref_valid,
    input logic                                          ref_issue,
    input logic                                          ref_take,
    input logic                                          queue_row,
    input logic                                          idle_take,
    input logic             [   BANK_W-1:0]              scan_bank,
    input logic             [   BANK_W-1:0]              pointer_q,
    input logic             [    DEPTH-1:0][  DEPTH-1:0] age_older,
    input logic             [NUM_BANKS-1:0]              bank_rcd_q,
    input logic             [          3:0][SPACE_W-1:0] act_age_q,
    input logic             [          3:0][ BANK_W-1:0] act_bank_q,
    input logic             [          3:0]              act_newest_q,
    input logic             [  SPACE_W-1:0]              rcd_clear,
    input logic                                          s1_any_aged_q,
    input logic             [    DEPTH-1:0]              oldest_entry,
    input logic                                          any_aged,
    input logic             [NUM_BANKS-1:0][  ROW_W-1:0] bank_row_q,
    input logic                                          rows_known_q,
    input logic                                          recover_q
);

  // REFERENCE STATE
  // Bank state and row are rebuilt from the command outputs alone.
  logic         [NUM_BANKS-1:0]            ref_open_q;
  logic         [NUM_BANKS-1:0][ROW_W-1:0] ref_row_q;
  logic         [    CNT_W-1:0]            held_q;  // entries the router has not had back
  logic         [    DEPTH-1:0]            issued_q;  // slot issued since its enqueue
  logic                                    phy_ready_q;
  logic                                    rd_grant_q;
  logic                                    wr_grant_q;
  hbc_col_cmd_t                            issued_col;
  hbc_col_cmd_t                            issued_col_q;

  always_comb begin
    issued_col = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (col_issue[i]) begin
        issued_col.valid    = 1'b1;
        issued_col.is_write = issued_col.is_write | entry_q[i].is_write;
        issued_col.bank     = issued_col.bank | entry_q[i].bank;
        issued_col.col      = issued_col.col | entry_q[i].col;
        issued_col.tag      = issued_col.tag | entry_q[i].tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    issued_col_q <= issued_col;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_open_q  <= '0;
      ref_row_q   <= '0;
      held_q      <= '0;
      issued_q    <= '0;
      phy_ready_q <= 1'b0;
      rd_grant_q  <= 1'b0;
      wr_grant_q  <= 1'b0;
    end else begin
      if (row_cmd.valid) begin
        unique case (row_cmd.op)
          ROW_ACT: begin
            ref_open_q[row_cmd.bank] <= 1'b1;
            ref_row_q[row_cmd.bank]  <= row_cmd.row;
          end
          ROW_PRE:  ref_open_q[row_cmd.bank] <= 1'b0;
          ROW_PREA: ref_open_q <= '0;
          default:  ;
        endcase
      end
      held_q      <= held_q + CNT_W'(enq_valid) - CNT_W'(credit);
      issued_q    <= (issued_q | col_issue) & ~(alloc_onehot &{DEPTH{enq_fire}});
      phy_ready_q <= phy_ready;
      rd_grant_q  <= rd_grant;
      wr_grant_q  <= wr_grant;
    end
  end

  // QUEUE AND CREDITS
  // The enqueue register holds one request that the router has already been charged for.
  a_enq_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !enq_valid_q || (entry_valid_q != '1));

  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_q == CNT_W'($countones(
      entry_valid_q
  )) + CNT_W'(credit) + CNT_W'(enq_valid_q));

  a_col_carries_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !col_cmd.valid || (col_cmd == issued_col_q));

  a_credit_follows_issue :
  assert property (@(posedge clk) disable iff (!rst_n) credit == col_cmd.valid);

  // COMMAND OUTPUTS
  a_hold_without_phy :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_ready_q || (!row_cmd.valid && !col_cmd.valid));

  a_rd_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(col_cmd.valid && !col_cmd.is_write) || rd_grant_q);

  a_wr_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(col_cmd.valid && col_cmd.is_write) || wr_grant_q);

  a_col_bank_open :
  assert property (@(posedge clk) disable iff (!rst_n) !col_cmd.valid || ref_open_q[col_cmd.bank]);

  a_act_bank_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(row_cmd.valid && (row_cmd.op == ROW_ACT)) || !ref_open_q[row_cmd.bank]);

  a_pre_bank_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(row_cmd.valid && (row_cmd.op == ROW_PRE)) || ref_open_q[row_cmd.bank]);

  a_refpb_bank_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(row_cmd.valid && (row_cmd.op == ROW_REFPB)) || !ref_open_q[row_cmd.bank]);

  a_refab_all_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(row_cmd.valid && (row_cmd.op == ROW_REFAB)) || (ref_open_q == '0));

  a_buses_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(row_cmd.valid && col_cmd.valid)
      || ((row_cmd.op != ROW_PREA) && (row_cmd.op != ROW_REFAB) && (row_cmd.bank != col_cmd.bank)));

  a_row_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !row_cmd.valid || ((row_cmd.op != ROW_NOP) && (row_cmd.op <= ROW_REFAB)));

  a_refpb_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_refpb == (row_cmd.valid && (row_cmd.op == ROW_REFPB)));

  a_refab_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_refab == (row_cmd.valid && (row_cmd.op == ROW_REFAB)));

  // Forced refresh holds every scheduler command and lets PREA through.
  logic ref_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_block_q <= 1'b0;
    end else begin
      ref_block_q <= ref_block;
    end
  end

  a_force_blocks_col :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_block_q || !col_cmd.valid);

  a_force_row_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ref_block_q || !row_cmd.valid || (row_cmd.op == ROW_PREA) || (row_cmd.op == ROW_REFAB));

  // RESET RECOVERY
  // The first command after a reset is the PREA that closes the banks the HBM kept open.
  a_recovery_prea_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recover_q || (!col_cmd.valid && (!row_cmd.valid || (row_cmd.op == ROW_PREA))));

  // IDLE ROW CLOSE
  // The decision is checked against the checker's own copy of the field and its own bank
  // compares, and the command register one cycle later.
  logic              idle_field_q;
  logic              idle_pre_q;
  logic [BANK_W-1:0] idle_bank_q;
  logic [BANK_W-1:0] pointer_last_q;
  logic              idle_bank_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_field_q   <= 1'b0;
      idle_pre_q     <= 1'b0;
      idle_bank_q    <= '0;
      pointer_last_q <= '0;
    end else begin
      idle_field_q   <= cfg_sched.idle_close;
      idle_pre_q     <= idle_take;
      idle_bank_q    <= scan_bank;
      pointer_last_q <= pointer_q;
    end
  end

  always_comb begin
    idle_bank_busy = (enq_valid && (enq_req.bank == scan_bank))
                  || (enq_valid_q && (enq_req_q.bank == scan_bank));
    for (int i = 0; i < DEPTH; i++) begin
      idle_bank_busy = idle_bank_busy || (entry_valid_q[i] && (entry_q[i].bank == scan_bank));
    end
  end

  a_idle_field_on :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_take || (IDLE_CLOSE && idle_field_q));

  a_idle_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_take || (phy_ready && !ref_block));

  a_idle_bank_unused :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_take || !idle_bank_busy);

  a_idle_row_bus_last :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_take || (!ref_take && !queue_row));

  // With nothing requested the refresh slice neither holds its scan nor ends its run.
  a_idle_no_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_take || (!ref_valid && !ref_issue));

  a_idle_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    !idle_pre_q || (row_cmd.valid && (row_cmd.op == ROW_PRE) && (row_cmd.bank == idle_bank_q)
                    && (col_cmd.valid || (pick_q == '0))));

  a_idle_pointer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_pre_q || (pointer_q == pointer_last_q));

  a_idle_scan_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    !idle_pre_q || (scan_bank == idle_bank_q + 1'b1));

  // tRCD PENDING BITS
  // A pending bit always has the ACT that clears it in the history, marked as the newest of its
  // bank and below the clearing age. A lowered TIM_RCD ends the bits already past the new age one
  // cycle later, so for that cycle the clearing age of the cycle before is taken as well.
  logic [SPACE_W-1:0] rcd_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcd_clear_q <= '0;
    end else begin
      rcd_clear_q <= rcd_clear;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rcd
    logic cleared_later;
    logic newest_marked;

    always_comb begin
      cleared_later = 1'b0;
      for (int k = 0; k < 4; k++) begin
        cleared_later = cleared_later || ((act_bank_q[k] == BANK_W'(b))
                     && ((act_age_q[k] <= rcd_clear) || (act_age_q[k] <= rcd_clear_q)));
      end
      newest_marked = 1'b0;
      for (int k = 3; k >= 0; k--) begin
        if (act_bank_q[k] == BANK_W'(b)) begin
          newest_marked = act_newest_q[k];
        end
      end
    end

    a_rcd_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      !bank_rcd_q[b] || cleared_later
      || (row_cmd.valid && (row_cmd.op == ROW_ACT) && (row_cmd.bank == BANK_W'(b))));

    a_rcd_newest_marked :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_rcd_q[b] || newest_marked);
  end

  // Only the newest ACT of a bank ends its tRCD, so no later entry of that bank may come before it.
  for (genvar k = 1; k < 4; k++) begin : g_newest
    logic later_same;

    always_comb begin
      later_same = 1'b0;
      for (int j = 0; j < k; j++) begin
        later_same = later_same || (act_bank_q[j] == act_bank_q[k]);
      end
    end

    a_rcd_newest :
    assert property (@(posedge clk) disable iff (!rst_n) !act_newest_q[k] || !later_same);
  end

  // OPEN-ROW STORE
  // The store holds the row of every open bank from the first PREA on.
  logic aged_scope_q;
  logic queue_pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_scope_q <= 1'b0;
    end else begin
      aged_scope_q <= s1_any_aged_q;
    end
  end

  assign queue_pre = row_cmd.valid && (row_cmd.op == ROW_PRE) && !col_cmd.valid && (pick_q != '0);

  a_rows_known :
  assert property (@(posedge clk) disable iff (!rst_n) rows_known_q || (ref_open_q == '0));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_store
    a_open_row_stored :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ref_open_q[b] || (bank_row_q[b] == ref_row_q[b]));
  end

  // PICK
  // Yosys has no $onehot0, so a one-hot check clears the lowest set bit.
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pick & (pick - 1'b1)) == '0) && ((pick & ~pick_req) == '0)
    && ((pick != '0) == (pick_req != '0)));

  // While any entry is aged only aged entries are picked.
  a_pick_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(s1_any_aged_q && (pick != '0)) || ((pick & ~entry_aged_q) == '0));

  // OLDEST AGED ENTRY
  // While any entry is aged the oldest is aged too. Stage 2 then issues no column command to the
  // bank of an oldest aged miss, and none of the other direction than an oldest aged hit, as
  // stage 1 saw the oldest a cycle earlier.
  logic              oldest_aged;
  logic              oldest_miss_now;
  logic              oldest_write_now;
  logic [BANK_W-1:0] oldest_bank_now;
  logic              aged_miss_q;
  logic              aged_read_hit_q;
  logic              aged_write_hit_q;
  logic [BANK_W-1:0] aged_bank_q;

  always_comb begin
    oldest_aged      = 1'b0;
    oldest_miss_now  = 1'b0;
    oldest_write_now = 1'b0;
    oldest_bank_now  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (oldest_entry[i]) begin
        oldest_aged      = oldest_aged | entry_aged_q[i];
        oldest_miss_now  = oldest_miss_now | !entry_hit_q[i];
        oldest_write_now = oldest_write_now | entry_q[i].is_write;
        oldest_bank_now  = oldest_bank_now | entry_q[i].bank;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_miss_q      <= 1'b0;
      aged_read_hit_q  <= 1'b0;
      aged_write_hit_q <= 1'b0;
      aged_bank_q      <= '0;
    end else begin
      aged_miss_q      <= any_aged && oldest_miss_now;
      aged_read_hit_q  <= any_aged && !oldest_miss_now && !oldest_write_now;
      aged_write_hit_q <= any_aged && !oldest_miss_now && oldest_write_now;
      aged_bank_q      <= oldest_bank_now;
    end
  end

  a_oldest_aged :
  assert property (@(posedge clk) disable iff (!rst_n) !any_aged || oldest_aged);

  a_oldest_miss_bank_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(issued_col.valid && aged_miss_q) || (issued_col.bank != aged_bank_q));

  a_oldest_hit_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
    !issued_col.valid || (issued_col.is_write ? !aged_read_hit_q : !aged_write_hit_q));

  a_pick_q_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pick_q & (pick_q - 1'b1)) == '0) && (!col_cmd.valid || (pick_q != '0)));

  a_issue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (col_issue & ~entry_valid_q) == '0);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry

    a_issue_once :
    assert property (@(posedge clk) disable iff (!rst_n) !col_issue[i] || !issued_q[i]);

    // A hit bit stands for the row that is open in its bank now, or that the
    // ACT in the command register is opening.
    a_hit_row_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_valid_q[i] && entry_hit_q[i])
      || (ref_open_q[entry_q[i].bank] && (ref_row_q[entry_q[i].bank] == entry_q[i].row))
      || (row_cmd.valid && (row_cmd.op == ROW_ACT) && (row_cmd.bank == entry_q[i].bank)
          && (row_cmd.row == entry_q[i].row)));

    logic new_entry_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        new_entry_q <= 1'b0;
      end else begin
        new_entry_q <= enq_fire && alloc_onehot[i];
      end
    end

    // Every entry of the open row of its bank is a hit, whatever the order of its enqueue and
    // the ACT.
    a_open_row_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_valid_q[i] && ref_open_q[entry_q[i].bank]
        && (ref_row_q[entry_q[i].bank] == entry_q[i].row))
      || entry_hit_q[i]);

    // A PRE from the queue spares every queued hit of its bank, and every older aged hit while
    // an entry is aged.
    logic pre_spared;

    always_comb begin
      pre_spared = !(entry_valid_q[i] && entry_hit_q[i] && (entry_q[i].bank == row_cmd.bank));
      if (aged_scope_q) begin
        pre_spared = pre_spared || !(entry_aged_q[i] && age_older[i][pick_idx]);
      end
    end

    a_pre_spares_hits :
    assert property (@(posedge clk) disable iff (!rst_n) !queue_pre || pre_spared);

    a_wait_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_valid_q[i] && entry_wait_q[i]
        && !(col_cmd.valid && (entry_q[i].wait_idx == pick_idx)))
      || (entry_valid_q[entry_q[i].wait_idx] && age_older[entry_q[i].wait_idx][i]
          && (entry_q[entry_q[i].wait_idx].bank == entry_q[i].bank)
          && (entry_q[entry_q[i].wait_idx].row == entry_q[i].row)
          && (entry_q[entry_q[i].wait_idx].col == entry_q[i].col)));

    // The bank code of an entry matches its bank.
    a_bank_code :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_valid_q[i]
      || ((entry_q[i].group_onehot == (NUM_GROUPS'(1) << entry_q[i].bank[BANK_W-1-:BG_W]))
          && (entry_q[i].member_onehot
              == (BANKS_PER_GROUP'(1) << entry_q[i].bank[BANK_W-BG_W-1:0]))));

    a_pick_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
      !pick[i] || ((pick_req & ~pick & ~age_older[i]) == '0));

    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      if (i != j) begin : g_other

        a_one_order :
        assert property (@(posedge clk) disable iff (!rst_n) age_older[i][j] != age_older[j][i]);

        // Of two queued entries to one line, the younger always waits.
        a_line_order :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_valid_q[i] && entry_valid_q[j] && age_older[i][j]
            && (entry_q[i].bank == entry_q[j].bank) && (entry_q[i].row == entry_q[j].row)
            && (entry_q[i].col == entry_q[j].col)) || entry_wait_q[j]);

        a_new_youngest :
        assert property (@(posedge clk) disable iff (!rst_n) !new_entry_q || age_older[j][i]);

      end
    end
  end

endmodule

bind hbc_pc_sched hbc_pc_sched_chk chk (
    .*,
    .age_older(u_age.older),
    .bank_rcd_q(u_timing.bank_rcd_q),
    .act_age_q(u_timing.act_age_q),
    .act_bank_q(u_timing.act_bank_q),
    .act_newest_q(u_timing.act_newest_q),
    .rcd_clear(sched_timing.rcd_clear),
    .recover_q(u_refresh.recover_q),
    .pointer_q(u_refresh.pointer_q)
);
