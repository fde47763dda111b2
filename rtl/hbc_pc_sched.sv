// Request queue and two-stage command selection of one pseudo-channel.
module hbc_pc_sched
  import hbc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  hbc_timing_t      cfg_timing,
    input  hbc_sched_cfg_t   cfg_sched,
    input  hbc_refresh_cfg_t cfg_refresh,
    input  logic             phy_ready,
    input  logic             ref_tick,
    input  logic             enq_valid,
    input  hbc_pc_req_t      enq_req,
    output logic             credit,
    output logic             rd_cand,
    output logic             wr_cand,
    input  logic             rd_grant,
    input  logic             wr_grant,
    input  logic             pool_near_full,
    output hbc_row_cmd_t     row_cmd,
    output hbc_col_cmd_t     col_cmd,
    output logic             evt_refpb,
    output logic             evt_refab
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned IDX_W = QIDX_W;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NUM_GROUPS = 1 << BG_W;
  localparam int unsigned AGE_W = 10;
  localparam int unsigned WATER_W = 6;
  localparam int unsigned STALL_W = 4;

  // age matrix request vectors
  localparam int unsigned SEL_VALID = 0;
  localparam int unsigned SEL_PICK = 1;
  localparam int unsigned NUM_SEL = 2;

  // QUEUE STATE
  hbc_pc_req_t [DEPTH-1:0] entry_q;  // payload, valid bit below
  logic [DEPTH-1:0] entry_valid_q;
  logic [DEPTH-1:0] entry_hit_q;  // bank open at the entry row
  logic [DEPTH-1:0] entry_wait_q;  // an older entry to the same line is queued
  logic [DEPTH-1:0][IDX_W-1:0] entry_wait_idx_q;
  logic [DEPTH-1:0] entry_tail_q;  // youngest queued entry of its line

  // STAGE 1 REGISTERS
  logic [DEPTH-1:0] s1_col_cand_q;
  logic [DEPTH-1:0] s1_row_cand_q;
  logic [DEPTH-1:0] s1_oldest_q;
  logic s1_aged_q;
  logic [AGE_W-1:0] s1_age_count_q;
  logic s1_rd_live_q;  // a read could take the next command
  logic s1_wr_live_q;
  logic s1_pre_block_q;

  // MODE REGISTERS
  logic mode_write_q;
  logic [COUNT_W-1:0] write_count_q;
  logic [STALL_W-1:0] write_stall_q;  // write mode with no live write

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
  logic refpb_spaced;
  logic prea_ready;
  logic refab_ready;
  logic col_go;
  hbc_pc_req_t pick_entry;

  hbc_pc_sched_timing u_timing (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_timing    (cfg_timing),
      .row_valid     (row_cmd.valid),
      .row_op        (row_cmd.op),
      .row_bank      (row_cmd.bank),
      .col_valid     (col_cmd.valid),
      .col_write     (col_cmd.is_write),
      .col_bank      (col_cmd.bank),
      .col_next_valid(col_go),
      .col_next_write(pick_entry.is_write),
      .bank_open     (bank_open),
      .bank_row_ready(bank_row_ready),
      .bank_col_ready(bank_col_ready),
      .act_ready     (act_ready),
      .rd_ready      (rd_ready),
      .wr_ready      (wr_ready),
      .rd_soon       (rd_soon),
      .wr_soon       (wr_soon),
      .refpb_ready   (refpb_ready),
      .refpb_spaced  (refpb_spaced),
      .prea_ready    (prea_ready),
      .refab_ready   (refab_ready)
  );

  // REFRESH SLICE
  logic                     ref_valid;
  hbc_row_op_e              ref_op;
  logic        [BANK_W-1:0] scan_bank;
  logic                     scan_busy;
  logic                     queue_idle;
  logic                     ref_block;
  logic                     ref_issue;

  hbc_refresh u_refresh (
      .clk           (clk),
      .rst_n         (rst_n),
      .ref_enable    (cfg_refresh.enable),
      .postpone_limit(cfg_refresh.postpone_limit),
      .pullin_limit  (cfg_refresh.pullin_limit),
      .ref_tick      (ref_tick),
      .scan_busy     (scan_busy),
      .queue_idle    (queue_idle),
      .bank_open     (bank_open),
      .bank_row_ready(bank_row_ready),
      .refpb_ready   (refpb_ready),
      .refpb_spaced  (refpb_spaced),
      .prea_ready    (prea_ready),
      .refab_ready   (refab_ready),
      .ref_issue     (ref_issue),
      .scan_bank     (scan_bank),
      .ref_valid     (ref_valid),
      .ref_op        (ref_op),
      .ref_block     (ref_block)
  );

  // ENTRY COMPARES
  logic [DEPTH-1:0] entry_write;
  logic [DEPTH-1:0] enq_row_match;
  logic [DEPTH-1:0] enq_line_match;
  logic [DEPTH-1:0] row_bank_match;
  logic [DEPTH-1:0] act_row_match;
  logic [DEPTH-1:0] col_bank_match;
  logic [DEPTH-1:0] scan_bank_match;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_write[i]     = entry_q[i].is_write;
      enq_row_match[i]   = (entry_q[i].bank == enq_req.bank) && (entry_q[i].row == enq_req.row);
      enq_line_match[i]  = enq_row_match[i] && (entry_q[i].col == enq_req.col);
      row_bank_match[i]  = (entry_q[i].bank == row_cmd.bank);
      act_row_match[i]   = row_bank_match[i] && (entry_q[i].row == row_cmd.row);
      col_bank_match[i]  = (entry_q[i].bank == col_cmd.bank);
      scan_bank_match[i] = (entry_q[i].bank == scan_bank);
    end
  end

  // A request arriving in this cycle already keeps its bank from a refresh.
  assign scan_busy = ((entry_valid_q & scan_bank_match) != '0)
                  || (enq_valid && (enq_req.bank == scan_bank));

  assign queue_idle = (entry_valid_q == '0) && !enq_valid;

  // HIT BITS
  // An ACT sets the hit bit of the entry that caused it at the decision, and of
  // every other queued entry of that row from the command register. A PRE or
  // PREA clears the hit bits of its banks from the command register.
  logic             row_all;
  logic [DEPTH-1:0] hit_clear;
  logic [DEPTH-1:0] hit_set;

  assign row_all = row_cmd.valid && ((row_cmd.op == ROW_PREA) || (row_cmd.op == ROW_REFAB));
  assign hit_clear = {DEPTH{row_cmd.valid && (row_cmd.op == ROW_PREA)}}
                   | ({DEPTH{row_cmd.valid && (row_cmd.op == ROW_PRE)}} & row_bank_match);
  assign hit_set = {DEPTH{row_cmd.valid && (row_cmd.op == ROW_ACT)}} & act_row_match;

  // ENQUEUE
  logic [DEPTH-1:0] free_slots;
  logic [DEPTH-1:0] alloc_onehot;
  logic [IDX_W-1:0] alloc_idx;
  logic             enq_fire;
  logic             enq_hit;
  logic [DEPTH-1:0] enq_wait_target;
  logic             enq_wait;
  logic [IDX_W-1:0] enq_wait_idx;
  logic [DEPTH-1:0] pick;
  logic             pick_col;
  logic             pick_act;
  logic [DEPTH-1:0] col_issue;
  logic [DEPTH-1:0] act_issue;
  logic [IDX_W-1:0] col_issue_idx;

  assign free_slots = ~entry_valid_q;
  assign alloc_onehot = free_slots & ~(free_slots - 1'b1);
  assign enq_fire = enq_valid && (free_slots != '0);

  assign enq_hit = ((entry_valid_q & enq_row_match & entry_hit_q & ~hit_clear) != '0)
                || ((act_issue & enq_row_match) != '0);

  // An entry issuing in this cycle is left out, because its slot may be reused
  // and the new entry would then wait on a younger one.
  assign enq_wait_target = entry_valid_q & enq_line_match & entry_tail_q & ~col_issue;
  assign enq_wait = (enq_wait_target != '0);

  always_comb begin
    alloc_idx     = '0;
    enq_wait_idx  = '0;
    col_issue_idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (alloc_onehot[i]) begin
        alloc_idx = alloc_idx | IDX_W'(i);
      end
      if (enq_wait_target[i]) begin
        enq_wait_idx = enq_wait_idx | IDX_W'(i);
      end
      if (col_issue[i]) begin
        col_issue_idx = col_issue_idx | IDX_W'(i);
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q    <= '0;
      entry_hit_q      <= '0;
      entry_wait_q     <= '0;
      entry_wait_idx_q <= '0;
      entry_tail_q     <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (enq_fire && alloc_onehot[i]) begin
          entry_valid_q[i]    <= 1'b1;
          entry_hit_q[i]      <= enq_hit;
          entry_wait_q[i]     <= enq_wait;
          entry_wait_idx_q[i] <= enq_wait_idx;
          entry_tail_q[i]     <= 1'b1;
        end else begin
          if (col_issue[i]) begin
            entry_valid_q[i] <= 1'b0;
          end
          entry_hit_q[i] <= (entry_hit_q[i] && !hit_clear[i]) || act_issue[i] || hit_set[i];
          if (col_go && (entry_wait_idx_q[i] == col_issue_idx)) begin
            entry_wait_q[i] <= 1'b0;
          end
          if (enq_fire && enq_line_match[i]) begin
            entry_tail_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (enq_fire && alloc_onehot[i]) begin
        entry_q[i] <= enq_req;
      end
    end
  end

  // AGE MATRIX
  logic [NUM_SEL-1:0][DEPTH-1:0] age_req;
  logic [NUM_SEL-1:0][DEPTH-1:0] age_oldest;
  logic [  DEPTH-1:0]            pick_req;

  assign age_req[SEL_VALID] = entry_valid_q;
  assign age_req[SEL_PICK]  = pick_req;

  hbc_age_matrix #(
      .N      (DEPTH),
      .NUM_REQ(NUM_SEL)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (enq_fire),
      .alloc_onehot(alloc_onehot),
      .req         (age_req),
      .oldest      (age_oldest)
  );

  // STAGE 1 CANDIDATES
  // A miss does not precharge while hits of the current direction wait, except
  // for the oldest entry once it has passed the age cap.
  logic [NUM_BANKS-1:0] bank_row_ok;
  logic [    DEPTH-1:0] s1_col_cand;
  logic [    DEPTH-1:0] s1_row_cand;
  logic [    DEPTH-1:0] s1_col_soon;
  logic [    DEPTH-1:0] cand_scope;
  logic [    DEPTH-1:0] mode_match;
  logic                 rd_cand_next;
  logic                 wr_cand_next;

  assign bank_row_ok = bank_row_ready & ~(bank_open &{NUM_BANKS{s1_pre_block_q}});
  assign mode_match  = mode_write_q ? entry_write : ~entry_write;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic                 ready_base;
      logic [NUM_BANKS-1:0] bank_onehot;
      logic [     BG_W-1:0] group;
      ready_base = entry_valid_q[i] && !entry_wait_q[i];
      bank_onehot = NUM_BANKS'(1) << entry_q[i].bank;
      group = entry_q[i].bank[BANK_W-1-:BG_W];
      s1_col_cand[i] = ready_base && entry_hit_q[i] && ((bank_onehot & bank_col_ready) != '0);
      s1_row_cand[i] = ready_base && !entry_hit_q[i] && ((bank_onehot & bank_row_ok) != '0);
      s1_col_soon[i] = s1_col_cand[i] && !col_issue[i] && (entry_write[i] ? wr_soon : rd_soon[group]);
    end
  end

  assign cand_scope = s1_aged_q ? s1_oldest_q : '1;
  assign rd_cand_next = ((s1_col_soon & ~entry_write & cand_scope) != '0)
                     && (s1_aged_q || !mode_write_q) && !ref_block;
  assign wr_cand_next = ((s1_col_soon & entry_write & cand_scope) != '0)
                     && (s1_aged_q || mode_write_q) && !ref_block;

  // AGE CAP
  // One counter serves the queue because only the oldest entry can reach the cap first.
  logic oldest_changed;
  logic oldest_issued;

  assign oldest_changed = (age_oldest[SEL_VALID] != s1_oldest_q);
  assign oldest_issued  = ((col_issue & s1_oldest_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_col_cand_q  <= '0;
      s1_row_cand_q  <= '0;
      s1_oldest_q    <= '0;
      s1_aged_q      <= 1'b0;
      s1_age_count_q <= '0;
      s1_rd_live_q   <= 1'b0;
      s1_wr_live_q   <= 1'b0;
      s1_pre_block_q <= 1'b0;
      rd_cand        <= 1'b0;
      wr_cand        <= 1'b0;
    end else begin
      s1_col_cand_q  <= s1_col_cand;
      s1_row_cand_q  <= s1_row_cand;
      s1_oldest_q    <= age_oldest[SEL_VALID];
      s1_rd_live_q   <= (((s1_col_cand | s1_row_cand) & ~entry_write) != '0);
      s1_wr_live_q   <= (((s1_col_cand | s1_row_cand) & entry_write) != '0);
      s1_pre_block_q <= ((s1_col_cand & mode_match) != '0) && !s1_aged_q;
      rd_cand        <= rd_cand_next;
      wr_cand        <= wr_cand_next;
      if (oldest_changed || oldest_issued) begin
        s1_age_count_q <= '0;
        s1_aged_q      <= 1'b0;
      end else begin
        if (s1_age_count_q != '1) begin
          s1_age_count_q <= s1_age_count_q + 1'b1;
        end
        s1_aged_q <= (s1_oldest_q != '0) && (s1_age_count_q >= cfg_sched.age_cap);
      end
    end
  end

  // STAGE 2 ELIGIBILITY
  // Stage 1 is a cycle old, so entries of banks commanded in the last cycle are
  // masked here. This also covers the entry issued in the last cycle.
  logic             issue_enable;
  logic [DEPTH-1:0] col_elig;
  logic [DEPTH-1:0] row_elig;

  assign issue_enable = phy_ready && !ref_block;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [BG_W-1:0] group;
      logic            live;
      logic            col_timing;
      group = entry_q[i].bank[BANK_W-1-:BG_W];
      live       = issue_enable && !(row_cmd.valid && (row_bank_match[i] || row_all))
                && !(col_cmd.valid && col_bank_match[i]);
      col_timing = entry_write[i] ? (wr_grant && wr_ready[group]) : (rd_grant && rd_ready[group]);
      col_elig[i] = s1_col_cand_q[i] && live && col_timing
                 && (s1_aged_q ? s1_oldest_q[i] : mode_match[i]);
      row_elig[i] = s1_row_cand_q[i] && live && act_ready[group] && (!s1_aged_q || s1_oldest_q[i]);
    end
  end

  // STAGE 2 PICK
  // The oldest eligible hit wins, else the oldest eligible miss.
  logic pick_row;
  logic pick_pre;

  assign pick_col = (col_elig != '0);
  assign pick_req = pick_col ? col_elig : row_elig;
  assign pick     = age_oldest[SEL_PICK];

  always_comb begin
    pick_entry = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pick[i]) begin
        pick_entry = pick_entry | entry_q[i];
      end
    end
  end

  assign pick_row  = !pick_col && (pick != '0);
  assign pick_pre  = bank_open[pick_entry.bank];
  assign col_issue = pick & {DEPTH{pick_col}};
  assign col_go    = pick_col;

  // ROW BUS
  // Refresh requests take the row bus first. A refresh command to the bank of
  // this cycle's column command is held back.
  hbc_row_cmd_t row_next;
  logic         ref_take;

  assign ref_take  = ref_valid && phy_ready && !(pick_col && (pick_entry.bank == scan_bank)
                                                  && ((ref_op == ROW_PRE) || (ref_op == ROW_REFPB)));
  assign ref_issue = ref_take;
  assign pick_act = pick_row && !ref_take && !pick_pre;
  assign act_issue = pick & {DEPTH{pick_act}};

  always_comb begin
    row_next = '0;
    if (ref_take) begin
      row_next.valid = 1'b1;
      row_next.op    = ref_op;
      row_next.bank  = scan_bank;
    end else if (pick_row) begin
      row_next.valid = 1'b1;
      row_next.op    = pick_pre ? ROW_PRE : ROW_ACT;
      row_next.bank  = pick_entry.bank;
      row_next.row   = pick_pre ? '0 : pick_entry.row;
    end
  end

  // COMMAND REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_cmd   <= '0;
      col_cmd   <= '0;
      credit    <= 1'b0;
      evt_refpb <= 1'b0;
      evt_refab <= 1'b0;
    end else begin
      row_cmd          <= row_next;
      col_cmd.valid    <= col_go;
      col_cmd.is_write <= pick_entry.is_write;
      col_cmd.bank     <= pick_entry.bank;
      col_cmd.col      <= pick_entry.col;
      col_cmd.tag      <= pick_entry.tag;
      credit           <= col_go;
      evt_refpb        <= ref_take && (ref_op == ROW_REFPB);
      evt_refab        <= ref_take && (ref_op == ROW_REFAB);
    end
  end

  // READ AND WRITE BATCHING
  // Write mode is left after 15 cycles with no live write, even with the pool
  // nearly full. A write can wait on a same-line read or a refreshing bank for
  // much longer than that, and the reads would idle meanwhile.
  logic               oldest_write;
  logic               aged_write;
  logic               aged_read;
  logic [WATER_W-1:0] write_level;
  logic               write_stalled;
  logic               to_write;
  logic               to_read;

  assign oldest_write = ((s1_oldest_q & entry_write) != '0);
  assign aged_write = s1_aged_q && oldest_write;
  assign aged_read = s1_aged_q && !oldest_write;
  assign write_level = WATER_W'(write_count_q);
  assign write_stalled = (write_stall_q == '1) && s1_rd_live_q;

  assign to_write = aged_write || (!aged_read && s1_wr_live_q
                 && ((write_level >= WATER_W'(cfg_sched.write_high)) || pool_near_full
                  || !s1_rd_live_q));
  assign to_read = aged_read || (!aged_write && ((write_level == '0) || write_stalled
                 || (!pool_near_full && ((write_level <= WATER_W'(cfg_sched.write_low))
                  || (!s1_wr_live_q && s1_rd_live_q)))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q  <= 1'b0;
      write_count_q <= '0;
      write_stall_q <= '0;
    end else begin
      mode_write_q <= mode_write_q ? !to_read : to_write;
      if ((enq_fire && enq_req.is_write) != (col_go && pick_entry.is_write)) begin
        write_count_q <= (enq_fire && enq_req.is_write) ? write_count_q + 1'b1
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
