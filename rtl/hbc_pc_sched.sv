// Request queue and two-stage command selection of one pseudo-channel.
module hbc_pc_sched
  import hbc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  hbc_sched_timing_t sched_timing,
    input  hbc_sched_cfg_t    cfg_sched,
    input  hbc_refresh_cfg_t  cfg_refresh,
    input  logic              age_tick,
    input  logic              recovered,
    input  logic              phy_ready,
    input  logic              ref_tick,
    input  logic              ref_pace,
    input  logic              enq_valid,
    input  hbc_pc_req_t       enq_req,
    output logic              credit,
    output logic              rd_cand,
    output logic              wr_cand,
    input  logic              rd_grant,
    input  logic              wr_grant,
    input  logic              pool_near_full,
    output hbc_row_cmd_t      row_cmd,
    output hbc_col_cmd_t      col_cmd,
    output logic              evt_refpb,
    output logic              evt_refab
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned IDX_W = QIDX_W;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WATER_W = 6;
  localparam int unsigned STALL_W = 4;

  function automatic logic bank_select(input logic [NUM_BANKS-1:0] banks,
                                       input logic [NUM_GROUPS-1:0] group_onehot,
                                       input logic [BANKS_PER_GROUP-1:0] member_onehot);
    logic found;
    found = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      found = found || (group_onehot[g]
                     && ((banks[g*BANKS_PER_GROUP+:BANKS_PER_GROUP] & member_onehot) != '0));
    end
    return found;
  endfunction

  // ENQUEUE REGISTER
  // The request enters the queue one cycle after it arrives, so its compares and the payload load
  // start from a register. The router's credits already count the request held here.
  logic        enq_valid_q;
  hbc_pc_req_t enq_req_q;  // no reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid_q <= 1'b0;
    end else begin
      enq_valid_q <= enq_valid;
    end
  end

  always_ff @(posedge clk) begin
    enq_req_q <= enq_req;
  end

  // QUEUE STATE
  hbc_sched_entry_t [DEPTH-1:0] entry_q;  // payload, no reset
  logic [DEPTH-1:0] entry_valid_q;
  logic [DEPTH-1:0] entry_hit_q;  // bank open at the entry row
  logic [DEPTH-1:0] entry_wait_q;  // an older entry to the same line is queued
  logic [DEPTH-1:0] entry_tail_q;  // youngest queued entry of its line
  logic [DEPTH-1:0] entry_seen_q;  // an age tick has passed since enqueue
  logic [DEPTH-1:0] entry_aged_q;  // two age ticks have passed

  // STAGE 1 REGISTERS
  logic [DEPTH-1:0] s1_col_cand_q;
  logic [DEPTH-1:0] s1_row_cand_q;
  logic s1_rd_live_q;  // a read could take its next command
  logic s1_wr_live_q;  // a write could take its column command
  logic s1_any_aged_q;
  logic s1_aged_read_q;
  logic s1_aged_write_q;

  // MODE REGISTERS
  logic mode_write_q;
  logic [COUNT_W-1:0] write_count_q;
  logic [STALL_W-1:0] write_stall_q;  // write mode with no write able to issue

  // COMMAND REGISTERS
  logic [DEPTH-1:0] pick_q;  // entry of the queue command on either bus
  logic row_valid_q;
  hbc_row_op_e row_op_q;
  logic [BANK_W-1:0] row_bank_q;
  logic col_valid_q;
  logic col_write_q;
  logic [BANK_W-1:0] col_bank_q;

  // BANK AND TIMING STATE
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0] bank_row_ready;
  logic [NUM_BANKS-1:0] bank_col_ready;
  logic [NUM_GROUPS-1:0] act_ready;
  logic [NUM_GROUPS-1:0] rd_ready;
  logic [NUM_GROUPS-1:0] wr_ready;
  logic [NUM_GROUPS-1:0] rd_soon;
  logic wr_soon;
  logic refpb_ready;
  logic prea_ready;
  logic refab_ready;
  logic col_go;
  logic pick_write;

  hbc_pc_sched_timing u_timing (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_timing  (sched_timing),
      .row_valid     (row_cmd.valid),
      .row_op        (row_cmd.op),
      .row_bank      (row_cmd.bank),
      .col_valid     (col_cmd.valid),
      .col_write     (col_cmd.is_write),
      .col_bank      (col_cmd.bank),
      .col_next_valid(col_go),
      .col_next_write(pick_write),
      .bank_open     (bank_open),
      .bank_row_ready(bank_row_ready),
      .bank_col_ready(bank_col_ready),
      .act_ready     (act_ready),
      .rd_ready      (rd_ready),
      .wr_ready      (wr_ready),
      .rd_soon       (rd_soon),
      .wr_soon       (wr_soon),
      .refpb_ready   (refpb_ready),
      .prea_ready    (prea_ready),
      .refab_ready   (refab_ready)
  );

  // REFRESH SLICE
  logic                     ref_valid;
  hbc_row_op_e              ref_op;
  logic        [BANK_W-1:0] scan_bank;
  logic                     scan_busy;
  logic                     ref_block;
  logic                     ref_issue;

  hbc_refresh u_refresh (
      .clk           (clk),
      .rst_n         (rst_n),
      .ref_enable    (cfg_refresh.enable),
      .postpone_limit(cfg_refresh.postpone_limit),
      .pullin_limit  (cfg_refresh.pullin_limit),
      .ref_tick      (ref_tick),
      .ref_pace      (ref_pace),
      .recovered     (recovered),
      .scan_busy     (scan_busy),
      .bank_open     (bank_open),
      .bank_row_ready(bank_row_ready),
      .refpb_ready   (refpb_ready),
      .prea_ready    (prea_ready),
      .refab_ready   (refab_ready),
      .ref_issue     (ref_issue),
      .scan_bank     (scan_bank),
      .ref_valid     (ref_valid),
      .ref_op        (ref_op),
      .ref_block     (ref_block)
  );

  // COMMAND OUTPUTS
  // Row, column and tag are read from the entry behind the registered pick. A slot freed by a
  // column command is written again one cycle later at the earliest, so the read is safe.
  logic [IDX_W-1:0] pick_idx;

  always_comb begin
    row_cmd          = '0;
    col_cmd          = '0;
    pick_idx         = '0;
    row_cmd.valid    = row_valid_q;
    row_cmd.op       = row_op_q;
    row_cmd.bank     = row_bank_q;
    col_cmd.valid    = col_valid_q;
    col_cmd.is_write = col_write_q;
    col_cmd.bank     = col_bank_q;
    for (int i = 0; i < DEPTH; i++) begin
      if (pick_q[i]) begin
        row_cmd.row = row_cmd.row | entry_q[i].row;
        col_cmd.col = col_cmd.col | entry_q[i].col;
        col_cmd.tag = col_cmd.tag | entry_q[i].tag;
        pick_idx = pick_idx | IDX_W'(i);
      end
    end
  end

  // ENTRY COMPARES
  logic [DEPTH-1:0] entry_write;
  logic [DEPTH-1:0] enq_row_match;
  logic [DEPTH-1:0] enq_line_match;
  logic [DEPTH-1:0] row_bank_match;
  logic [DEPTH-1:0] col_bank_match;
  logic [DEPTH-1:0] scan_bank_match;
  logic [DEPTH-1:0] act_row_match;
  logic [DEPTH-1:0] wait_on_cmd;

  // The bank compares use the binary bank, which is cheaper than a one-hot select of a decoded
  // bank. The one-hot copies serve the selects of per-bank vectors in stage 1.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_write[i] = entry_q[i].is_write;
      enq_row_match[i] = (entry_q[i].bank == enq_req_q.bank) && (entry_q[i].row == enq_req_q.row);
      enq_line_match[i] = enq_row_match[i] && (entry_q[i].col == enq_req_q.col);
      row_bank_match[i] = (entry_q[i].bank == row_cmd.bank);
      col_bank_match[i] = (entry_q[i].bank == col_cmd.bank);
      scan_bank_match[i] = (entry_q[i].bank == scan_bank);
      act_row_match[i] = (entry_q[i].row == row_cmd.row);
      wait_on_cmd[i] = (entry_q[i].wait_idx == pick_idx);
    end
  end

  // A request arriving in this cycle or waiting in the enqueue register already keeps its bank
  // from a refresh and from an idle PRE.
  assign scan_busy = ((entry_valid_q & scan_bank_match) != '0)
                  || (enq_valid_q && (enq_req_q.bank == scan_bank))
                  || (enq_valid && (enq_req.bank == scan_bank));

  // HIT BITS
  // An ACT sets the hit bit of the entry that caused it at the decision, and of every other
  // entry of its bank and row from the command register. A PRE or PREA clears the hit bits of
  // its banks from the command register.
  logic             row_all;
  logic             row_act_cmd;
  logic [DEPTH-1:0] hit_clear;
  logic [DEPTH-1:0] hit_set;
  logic [DEPTH-1:0] wait_release;

  assign row_all = row_cmd.valid && ((row_cmd.op == ROW_PREA) || (row_cmd.op == ROW_REFAB));
  assign row_act_cmd = row_cmd.valid && (row_cmd.op == ROW_ACT);
  assign hit_clear = {DEPTH{row_cmd.valid && (row_cmd.op == ROW_PREA)}}
                   | ({DEPTH{row_cmd.valid && (row_cmd.op == ROW_PRE)}} & row_bank_match);
  assign hit_set = {DEPTH{row_act_cmd}} & row_bank_match & act_row_match;
  assign wait_release = {DEPTH{col_cmd.valid}} & wait_on_cmd;

  // OPEN ROWS
  // The row of a closed bank is never read, so the store has no reset. Its rows are unknown until
  // the recovery PREA, because the HBM keeps its banks across a reset.
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_q;
  logic                            rows_known_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_open_row
    hbc_gated_reg #(
        .WIDTH(ROW_W)
    ) u_row (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(row_act_cmd && (row_cmd.bank == BANK_W'(b))),
        .d     (row_cmd.row),
        .q     (bank_row_q[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_known_q <= 1'b0;
    end else if (row_cmd.valid && (row_cmd.op == ROW_PREA)) begin
      rows_known_q <= 1'b1;
    end
  end

  // ENQUEUE
  logic [DEPTH-1:0] free_slots;
  logic [DEPTH-1:0] alloc_onehot;
  logic             enq_fire;
  logic             enq_hit;
  logic             enq_open_hit;
  logic             enq_act_hit;
  logic             enq_closing;
  logic [DEPTH-1:0] enq_wait_target;
  logic [IDX_W-1:0] enq_wait_idx;
  logic [DEPTH-1:0] pick;
  logic             pick_col;
  logic             pick_act;
  logic [DEPTH-1:0] col_issue;
  logic [DEPTH-1:0] act_issue;

  assign free_slots = ~entry_valid_q;
  assign alloc_onehot = free_slots & ~(free_slots - 1'b1);
  assign enq_fire = enq_valid_q && (free_slots != '0);

  // A request is a hit when its row is open in its bank, when the ACT of its row is in the
  // command register, or when that ACT is decided in this cycle for a queued entry.
  assign enq_closing = row_cmd.valid && ((row_cmd.op == ROW_PREA)
                    || ((row_cmd.op == ROW_PRE) && (row_cmd.bank == enq_req_q.bank)));
  assign enq_open_hit = rows_known_q && bank_open[enq_req_q.bank] && !enq_closing
                     && (bank_row_q[enq_req_q.bank] == enq_req_q.row);
  assign enq_act_hit = row_act_cmd && (row_cmd.bank == enq_req_q.bank)
                    && (row_cmd.row == enq_req_q.row);
  assign enq_hit = enq_open_hit || enq_act_hit || ((act_issue & enq_row_match) != '0);

  // An entry issuing in this cycle is left out, because its slot may be reused
  // and the new entry would then wait on a younger one.
  assign enq_wait_target = entry_valid_q & enq_line_match & entry_tail_q & ~col_issue;

  always_comb begin
    enq_wait_idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (enq_wait_target[i]) begin
        enq_wait_idx = enq_wait_idx | IDX_W'(i);
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_hit_q   <= '0;
      entry_wait_q  <= '0;
      entry_tail_q  <= '0;
      entry_seen_q  <= '0;
      entry_aged_q  <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (enq_fire && alloc_onehot[i]) begin
          entry_valid_q[i] <= 1'b1;
          entry_hit_q[i]   <= enq_hit;
          entry_wait_q[i]  <= (enq_wait_target != '0);
          entry_tail_q[i]  <= 1'b1;
          entry_seen_q[i]  <= 1'b0;
          entry_aged_q[i]  <= 1'b0;
        end else begin
          if (col_issue[i]) begin
            entry_valid_q[i] <= 1'b0;
          end
          entry_hit_q[i] <= (entry_hit_q[i] && !hit_clear[i]) || act_issue[i] || hit_set[i];
          if (wait_release[i]) begin
            entry_wait_q[i] <= 1'b0;
          end
          if (enq_fire && enq_line_match[i]) begin
            entry_tail_q[i] <= 1'b0;
          end
          if (age_tick) begin
            entry_seen_q[i] <= 1'b1;
            entry_aged_q[i] <= entry_aged_q[i] || entry_seen_q[i];
          end
        end
      end
    end
  end

  // ENTRY PAYLOAD
  hbc_sched_entry_t enq_entry;

  always_comb begin
    enq_entry.is_write      = enq_req_q.is_write;
    enq_entry.bank          = enq_req_q.bank;
    enq_entry.group_onehot  = NUM_GROUPS'(1) << enq_req_q.bank[BANK_W-1-:BG_W];
    enq_entry.member_onehot = BANKS_PER_GROUP'(1) << enq_req_q.bank[BANK_W-BG_W-1:0];
    enq_entry.row           = enq_req_q.row;
    enq_entry.col           = enq_req_q.col;
    enq_entry.tag           = enq_req_q.tag;
    enq_entry.wait_idx      = enq_wait_idx;
  end

  // The payload changes only at enqueue, so each entry is written through its own clock gate.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    hbc_gated_reg #(
        .WIDTH($bits(hbc_sched_entry_t))
    ) u_payload (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(enq_fire && alloc_onehot[i]),
        .d     (enq_entry),
        .q     (entry_q[i])
    );
  end

  // AGE MATRIX
  // The second vector finds the oldest queued entry for the precharge guard.
  logic [DEPTH-1:0] pick_req;
  logic [DEPTH-1:0] oldest_entry;

  hbc_age_matrix #(
      .N      (DEPTH),
      .NUM_REQ(2)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (enq_fire),
      .alloc_onehot(alloc_onehot),
      .req         ({entry_valid_q, pick_req}),
      .oldest      ({oldest_entry, pick})
  );

  // STAGE 1 CANDIDATES
  // A queue PRE never closes a row that a queued hit still needs. While an entry is aged only
  // aged hits count, since the others cannot issue then. Hits that age at this tick count too,
  // because stage 2 may already see their younger misses aged. The bank of the oldest entry is
  // exempt while that entry is an aged miss, so the oldest is never held by younger aged hits.
  // Its PRE is then the oldest entry's own, because stage 2 prefers it to every other miss
  // of the bank.
  // Stage 2 prefers any column command to a row command, so the column commands of that bank
  // are dropped as well. Otherwise younger aged hits keep reloading tRTP or tWR and take the
  // cycle the PRE could go. Likewise an oldest aged hit drops the column commands of the other
  // direction, because a steady run of them would never let its turnaround open.
  logic [NUM_BANKS-1:0] bank_row_ok;
  logic [NUM_BANKS-1:0] bank_kept;
  logic [NUM_BANKS-1:0] bank_exempt;
  logic [NUM_BANKS-1:0] bank_col_ok;
  logic                 oldest_miss;
  logic                 oldest_write;
  logic                 drop_read;
  logic                 drop_write;
  logic [    DEPTH-1:0] col_drop;
  logic [    DEPTH-1:0] s1_col_cand;
  logic [    DEPTH-1:0] s1_row_cand;
  logic [    DEPTH-1:0] s1_col_soon;
  logic [    DEPTH-1:0] cand_scope;
  logic [    DEPTH-1:0] kept_hits;
  logic [    DEPTH-1:0] mode_match;
  logic [    DEPTH-1:0] aged_valid;
  logic                 any_aged;
  logic                 rd_cand_next;
  logic                 wr_cand_next;

  assign mode_match = mode_write_q ? entry_write : ~entry_write;
  assign aged_valid = entry_valid_q & entry_aged_q;
  assign any_aged = (aged_valid != '0);
  assign kept_hits  = entry_valid_q & entry_hit_q
                    & (any_aged ? (entry_aged_q | (entry_seen_q & {DEPTH{age_tick}})) : '1);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int m = 0; m < BANKS_PER_GROUP; m++) begin
        logic kept;
        kept = 1'b0;
        for (int i = 0; i < DEPTH; i++) begin
          kept = kept || (kept_hits[i] && entry_q[i].group_onehot[g]
                       && entry_q[i].member_onehot[m]);
        end
        bank_kept[g*BANKS_PER_GROUP+m] = kept;
      end
    end
  end

  always_comb begin
    logic [NUM_GROUPS-1:0] oldest_group;
    logic [BANKS_PER_GROUP-1:0] oldest_member;
    oldest_group  = '0;
    oldest_member = '0;
    oldest_miss   = 1'b0;
    oldest_write  = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (oldest_entry[i]) begin
        oldest_group  = oldest_group | entry_q[i].group_onehot;
        oldest_member = oldest_member | entry_q[i].member_onehot;
        oldest_miss   = oldest_miss | !entry_hit_q[i];
        oldest_write  = oldest_write | entry_q[i].is_write;
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int m = 0; m < BANKS_PER_GROUP; m++) begin
        bank_exempt[g*BANKS_PER_GROUP+m] = any_aged && oldest_miss && oldest_group[g]
                                        && oldest_member[m];
      end
    end
    drop_read  = any_aged && !oldest_miss && oldest_write;
    drop_write = any_aged && !oldest_miss && !oldest_write;
  end

  assign col_drop = (entry_write & {DEPTH{drop_write}}) | (~entry_write & {DEPTH{drop_read}});
  assign bank_col_ok = bank_col_ready & ~bank_exempt;

  // A kept bank is open or has its ACT in the command register, and is not row-ready in the
  // latter case, so the open bit is not needed here.
  assign bank_row_ok = bank_row_ready & ~(bank_kept & ~bank_exempt);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic ready_base;
      logic soon;
      ready_base = entry_valid_q[i] && !entry_wait_q[i];
      soon = entry_write[i] ? wr_soon : ((rd_soon & entry_q[i].group_onehot) != '0);
      s1_col_cand[i] = ready_base && entry_hit_q[i] &&
          bank_select(bank_col_ok, entry_q[i].group_onehot, entry_q[i].member_onehot);
      s1_row_cand[i] = ready_base && !entry_hit_q[i] &&
          bank_select(bank_row_ok, entry_q[i].group_onehot, entry_q[i].member_onehot);
      s1_col_soon[i] = s1_col_cand[i] && !col_drop[i] && !col_issue[i] && soon;
    end
  end

  assign cand_scope = s1_any_aged_q ? entry_aged_q : '1;
  assign rd_cand_next = ((s1_col_soon & ~entry_write & cand_scope) != '0)
                     && (s1_any_aged_q || !mode_write_q) && !ref_block;
  assign wr_cand_next = ((s1_col_soon & entry_write & cand_scope) != '0)
                     && (s1_any_aged_q || mode_write_q) && !ref_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_col_cand_q   <= '0;
      s1_row_cand_q   <= '0;
      s1_rd_live_q    <= 1'b0;
      s1_wr_live_q    <= 1'b0;
      s1_any_aged_q   <= 1'b0;
      s1_aged_read_q  <= 1'b0;
      s1_aged_write_q <= 1'b0;
      rd_cand         <= 1'b0;
      wr_cand         <= 1'b0;
    end else begin
      s1_col_cand_q   <= s1_col_cand & ~col_drop;
      s1_row_cand_q   <= s1_row_cand;
      s1_rd_live_q    <= (((s1_col_cand | s1_row_cand) & ~entry_write) != '0);
      s1_wr_live_q    <= ((s1_col_cand & entry_write) != '0);
      s1_any_aged_q   <= any_aged;
      s1_aged_read_q  <= ((aged_valid & ~entry_write) != '0);
      s1_aged_write_q <= ((aged_valid & entry_write) != '0);
      rd_cand         <= rd_cand_next;
      wr_cand         <= wr_cand_next;
    end
  end

  // STAGE 2 ELIGIBILITY
  // Stage 1 is a cycle old, so entries of banks commanded in the last cycle are
  // masked here. This also covers the entry issued in the last cycle.
  // While an entry is aged, a miss whose bank is open skips its group's ACT readiness, because
  // tRRD and tFAW hold only an ACT. Otherwise an aged PRE waited out tRRD_L while a younger aged
  // request of another group went first. Outside the age cap the order is free, and the PRE
  // keeps the ACT readiness there.
  logic             issue_enable;
  logic [DEPTH-1:0] col_elig;
  logic [DEPTH-1:0] row_elig;

  assign issue_enable = phy_ready && !ref_block;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic live;
      logic col_timing;
      logic group_rd;
      logic group_wr;
      logic group_act;
      logic bank_is_open;
      logic row_timing;
      group_rd = ((rd_ready & entry_q[i].group_onehot) != '0);
      group_wr = ((wr_ready & entry_q[i].group_onehot) != '0);
      group_act = ((act_ready & entry_q[i].group_onehot) != '0);
      bank_is_open = bank_select(bank_open, entry_q[i].group_onehot, entry_q[i].member_onehot);
      live = issue_enable && !(row_cmd.valid && (row_bank_match[i] || row_all))
          && !(col_cmd.valid && col_bank_match[i]);
      col_timing = entry_write[i] ? (wr_grant && group_wr) : (rd_grant && group_rd);
      col_elig[i] = s1_col_cand_q[i] && live && col_timing
                 && (s1_any_aged_q ? entry_aged_q[i] : mode_match[i]);
      row_timing = group_act || (s1_any_aged_q && bank_is_open);
      row_elig[i] = s1_row_cand_q[i] && live && row_timing && (!s1_any_aged_q || entry_aged_q[i]);
    end
  end

  // STAGE 2 PICK
  // The oldest eligible hit wins, else the oldest eligible miss.
  logic              pick_row;
  logic              pick_pre;
  logic [BANK_W-1:0] pick_bank;

  assign pick_col = (col_elig != '0);
  assign pick_req = pick_col ? col_elig : row_elig;

  always_comb begin
    pick_bank  = '0;
    pick_write = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pick[i]) begin
        pick_bank  = pick_bank | entry_q[i].bank;
        pick_write = pick_write | entry_q[i].is_write;
      end
    end
  end

  assign pick_row  = !pick_col && (pick != '0);
  assign pick_pre  = bank_open[pick_bank];
  assign col_issue = pick & {DEPTH{pick_col}};
  assign col_go    = pick_col;

  // ROW BUS
  // Refresh requests take the row bus first. A refresh command to the bank of
  // this cycle's column command is held back.
  logic              ref_take;
  logic              queue_row;

  // A hit enqueued in this or the last cycle was not seen by stage 1, so a PRE of its bank is held
  // back. Only the open-row term is used in this cycle, because the others follow the pick.
  logic              enq_kept_q;
  logic [BANK_W-1:0] enq_bank_q;
  logic              pre_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_kept_q <= 1'b0;
      enq_bank_q <= '0;
    end else begin
      enq_kept_q <= enq_fire && enq_hit;
      enq_bank_q <= enq_req_q.bank;
    end
  end

  assign pre_held  = pick_pre && ((enq_kept_q && (pick_bank == enq_bank_q))
                               || (enq_fire && enq_open_hit && (enq_req_q.bank == pick_bank)));
  assign ref_take  = ref_valid && phy_ready && !(pick_col && (pick_bank == scan_bank)
                                                  && ((ref_op == ROW_PRE) || (ref_op == ROW_REFPB)));
  assign ref_issue = ref_take;
  assign queue_row = pick_row && !ref_take && !pre_held;
  assign pick_act = queue_row && !pick_pre;
  assign act_issue = pick & {DEPTH{pick_act}};

  // IDLE ROW CLOSE
  // The bank under the refresh scan is precharged when nothing queued or arriving needs it and the
  // row bus is otherwise free. The request is made afresh every cycle and never reaches the
  // refresh slice, so it cannot hold the scan, end a run or move the pointer.
  // The field passes one register, so a new value acts from the same edge as a new TIM value.
  logic idle_close_q;
  logic idle_want;
  logic idle_take;

  if (IDLE_CLOSE) begin : g_idle_close
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_close_q <= 1'b0;
      end else begin
        idle_close_q <= cfg_sched.idle_close;
      end
    end

    assign idle_want = idle_close_q && phy_ready && !ref_block && bank_open[scan_bank]
                    && bank_row_ready[scan_bank] && !scan_busy;
    assign idle_take = idle_want && !ref_take && !queue_row;
  end else begin : g_no_idle_close
    assign idle_close_q = 1'b0;
    assign idle_want    = 1'b0;
    assign idle_take    = 1'b0;
  end

  // COMMAND REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q      <= '0;
      row_valid_q <= 1'b0;
      row_op_q    <= ROW_NOP;
      row_bank_q  <= '0;
      col_valid_q <= 1'b0;
      col_write_q <= 1'b0;
      col_bank_q  <= '0;
      credit      <= 1'b0;
      evt_refpb   <= 1'b0;
      evt_refab   <= 1'b0;
    end else begin
      pick_q      <= pick & {DEPTH{col_go || queue_row}};
      row_valid_q <= ref_take || queue_row || idle_take;
      if (ref_take) begin
        row_op_q   <= ref_op;
        row_bank_q <= scan_bank;
      end else if (IDLE_CLOSE && !queue_row) begin
        row_op_q   <= ROW_PRE;
        row_bank_q <= scan_bank;
      end else begin
        row_op_q   <= pick_pre ? ROW_PRE : ROW_ACT;
        row_bank_q <= pick_bank;
      end
      col_valid_q <= col_go;
      col_write_q <= pick_write;
      col_bank_q  <= pick_bank;
      credit      <= col_go;
      evt_refpb   <= ref_take && (ref_op == ROW_REFPB);
      evt_refab   <= ref_take && (ref_op == ROW_REFAB);
    end
  end

  // READ AND WRITE BATCHING
  // A read is eligible when it can take its next command, and a write can issue when it can take
  // its column command, both as stage 1 sees them. With aged reads and aged writes both queued the
  // mode holds, since both directions are then served.
  logic               aged_both;
  logic               aged_write;
  logic               aged_read;
  logic [WATER_W-1:0] write_level;
  logic               write_stalled;
  logic               to_write;
  logic               to_read;

  assign aged_both = s1_aged_read_q && s1_aged_write_q;
  assign aged_write = s1_aged_write_q && !s1_aged_read_q;
  assign aged_read = s1_aged_read_q && !s1_aged_write_q;
  assign write_level = WATER_W'(write_count_q);
  assign write_stalled = (write_stall_q == '1);

  assign to_write = !aged_both && s1_wr_live_q && (aged_write || (!aged_read
                 && ((write_level >= WATER_W'(cfg_sched.write_high)) || pool_near_full
                  || !s1_rd_live_q)));
  assign to_read = !aged_both && (aged_read || (!aged_write
                && ((write_level <= WATER_W'(cfg_sched.write_low)) || write_stalled)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q  <= 1'b0;
      write_count_q <= '0;
      write_stall_q <= '0;
    end else begin
      mode_write_q <= mode_write_q ? !to_read : to_write;
      if ((enq_fire && enq_req_q.is_write) != (col_go && pick_write)) begin
        write_count_q <= (enq_fire && enq_req_q.is_write) ? write_count_q + 1'b1
                                                        : write_count_q - 1'b1;
      end
      if (!mode_write_q || s1_wr_live_q) begin
        write_stall_q <= '0;
      end else if (write_stall_q != '1) begin
        write_stall_q <= write_stall_q + 1'b1;
      end
    end
  end

endmodule
