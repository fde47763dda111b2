// Bank state and shared command spacing of one pseudo-channel.
module hbc_pc_sched_timing
  import hbc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  hbc_sched_timing_t                  sched_timing,
    input  logic                               row_valid,
    input  hbc_row_op_e                        row_op,
    input  logic              [    BANK_W-1:0] row_bank,
    input  logic                               col_valid,
    input  logic                               col_write,
    input  logic              [    BANK_W-1:0] col_bank,
    input  logic                               col_next_valid,  // decided in this cycle
    input  logic                               col_next_write,
    output logic              [ NUM_BANKS-1:0] bank_open,
    output logic              [ NUM_BANKS-1:0] bank_row_ready,
    output logic              [ NUM_BANKS-1:0] bank_col_ready,
    output logic              [NUM_GROUPS-1:0] act_ready,
    output logic              [NUM_GROUPS-1:0] rd_ready,
    output logic              [NUM_GROUPS-1:0] wr_ready,
    output logic              [NUM_GROUPS-1:0] rd_soon,
    output logic                               wr_soon,
    output logic                               refpb_ready,
    output logic                               prea_ready,
    output logic                               refab_ready
);

  localparam int unsigned ACT_DEPTH = 4;
  localparam int unsigned NUM_TIMERS = 2;

  // Every counter follows the command registers, one cycle after the decision.
  // A wait is therefore done at two rather than zero, an age starts at two, and
  // the command register itself blocks the cycle in between.
  function automatic logic wait_done(input logic [SPACE_W-1:0] count);
    return (count[SPACE_W-1:2] == '0) && !(count[1] && count[0]);
  endfunction

  function automatic logic [SPACE_W-1:0] count_down(input logic [SPACE_W-1:0] count);
    return (count != '0) ? count - 1'b1 : '0;
  endfunction

  function automatic logic [SPACE_W-1:0] age_up(input logic [SPACE_W-1:0] age);
    return (age != '1) ? age + 1'b1 : age;
  endfunction

  function automatic logic [RFC_W-1:0] timer_up(input logic [RFC_W-1:0] age);
    return (age != '1) ? age + 1'b1 : age;
  endfunction

  // COMMAND DECODE
  logic            row_act;
  logic            row_prea;
  logic            row_refpb;
  logic            row_refab;
  logic            row_single;
  logic [BG_W-1:0] col_group;
  logic            rfc_busy;

  assign row_act = row_valid && (row_op == ROW_ACT);
  assign row_prea = row_valid && (row_op == ROW_PREA);
  assign row_refpb = row_valid && (row_op == ROW_REFPB);
  assign row_refab = row_valid && (row_op == ROW_REFAB);
  assign row_single = row_valid && ((row_op == ROW_ACT) || (row_op == ROW_PRE));
  assign col_group = col_bank[BANK_W-1-:BG_W];

  // PER-BANK STATE
  // bank_wait_q counts to ACT or REFpb while the bank is closed and to PRE while it is open.
  // After a reset every bank counts as open, so the recovery PREA closes banks the HBM kept open.
  logic [NUM_BANKS-1:0]              bank_open_q;
  logic [NUM_BANKS-1:0][SPACE_W-1:0] bank_wait_q;
  logic [NUM_BANKS-1:0]              bank_rcd_q;  // tRCD not yet met
  logic [  SPACE_W-1:0]              row_wait_load;
  logic [  SPACE_W-1:0]              col_wait_load;
  logic [  SPACE_W-1:0]              col_wait_now;
  logic [  SPACE_W-1:0]              col_wait_min;
  logic [NUM_BANKS-1:0]              rcd_clear;

  assign row_wait_load = (row_op == ROW_ACT) ? sched_timing.act_pre : sched_timing.rp;

  // A column command only raises the PRE wait of its own bank.
  assign col_wait_now  = count_down(bank_wait_q[col_bank]);
  assign col_wait_min  = col_write ? sched_timing.wr_pre : sched_timing.rtp;
  assign col_wait_load = (col_wait_now > col_wait_min) ? col_wait_now : col_wait_min;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= '1;
      bank_wait_q <= '0;
      bank_rcd_q  <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic row_here;
        row_here = (row_single && (row_bank == BANK_W'(b))) || (row_prea && bank_open_q[b]);
        if (row_here) begin
          bank_open_q[b] <= row_act;
          bank_wait_q[b] <= row_wait_load;
        end else if (col_valid && (col_bank == BANK_W'(b))) begin
          bank_wait_q[b] <= col_wait_load;
        end else begin
          bank_wait_q[b] <= count_down(bank_wait_q[b]);
        end
        if (row_act && (row_bank == BANK_W'(b))) begin
          bank_rcd_q[b] <= sched_timing.rcd_pending;
        end else if (rcd_clear[b]) begin
          bank_rcd_q[b] <= 1'b0;
        end
      end
    end
  end

  assign bank_open = bank_open_q;

  // ACTIVATE HISTORY
  // The last four ACTs carry tFAW, tRRD_S, tRRD_L and tRCD for every bank.
  logic [ACT_DEPTH-1:0][SPACE_W-1:0] act_age_q;  // [0] is the latest ACT
  logic [ACT_DEPTH-1:0][ BANK_W-1:0] act_bank_q;
  logic [ACT_DEPTH-1:0]              act_newest_q;  // no later ACT of its bank
  logic [ACT_DEPTH-1:0]              act_rrd_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_age_q    <= '1;
      act_bank_q   <= '0;
      act_newest_q <= '0;
    end else if (row_act) begin
      act_age_q[0]    <= SPACE_W'(2);
      act_bank_q[0]   <= row_bank;
      act_newest_q[0] <= 1'b1;
      for (int k = 1; k < ACT_DEPTH; k++) begin
        act_age_q[k]    <= age_up(act_age_q[k-1]);
        act_bank_q[k]   <= act_bank_q[k-1];
        act_newest_q[k] <= act_newest_q[k-1] && (act_bank_q[k-1] != row_bank);
      end
    end else begin
      for (int k = 0; k < ACT_DEPTH; k++) begin
        act_age_q[k] <= age_up(act_age_q[k]);
      end
    end
  end

  // tRCD ends for a bank once its newest ACT in the history is tRCD - 2 old. The stage-1 candidates
  // are a cycle old, so the column command then goes out exactly tRCD after the ACT. The age test is
  // at least rather than equal, because TIM_RCD can be lowered while a bank is within tRCD, and the
  // bank must then leave tRCD in the next cycle. Only the newest ACT of a bank counts, so an
  // older ACT never ends the tRCD of a later one. act_pre alone does not rule that out once TIM_RCD
  // has been raised, because the bank counter keeps the act_pre of the old value.
  always_comb begin
    rcd_clear = '0;
    for (int k = 0; k < ACT_DEPTH; k++) begin
      if (act_newest_q[k] && (act_age_q[k] >= sched_timing.rcd_clear)) begin
        rcd_clear[act_bank_q[k]] = 1'b1;
      end
      act_rrd_met[k] = (act_age_q[k] >= sched_timing.rrd_l);
    end
  end

  // COLUMN HISTORY
  // Two commands back are checked against the larger spacing; anything older
  // is older still, so the check stays exact for the usual S below L.
  logic [SPACE_W-1:0] col_age_q;
  logic [SPACE_W-1:0] col_prev_age_q;
  logic [   BG_W-1:0] col_group_q;
  logic [SPACE_W-1:0] wr_age_q;
  logic [SPACE_W-1:0] wr_prev_age_q;
  logic [   BG_W-1:0] wr_group_q;
  logic [SPACE_W-1:0] rd_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_age_q      <= '1;
      col_prev_age_q <= '1;
      col_group_q    <= '0;
      wr_age_q       <= '1;
      wr_prev_age_q  <= '1;
      wr_group_q     <= '0;
      rd_age_q       <= '1;
    end else begin
      if (col_valid) begin
        col_age_q      <= SPACE_W'(2);
        col_prev_age_q <= age_up(col_age_q);
        col_group_q    <= col_group;
      end else begin
        col_age_q      <= age_up(col_age_q);
        col_prev_age_q <= age_up(col_prev_age_q);
      end
      if (col_valid && col_write) begin
        wr_age_q      <= SPACE_W'(2);
        wr_prev_age_q <= age_up(wr_age_q);
        wr_group_q    <= col_group;
      end else begin
        wr_age_q      <= age_up(wr_age_q);
        wr_prev_age_q <= age_up(wr_prev_age_q);
      end
      if (col_valid && !col_write) begin
        rd_age_q <= SPACE_W'(2);
      end else begin
        rd_age_q <= age_up(rd_age_q);
      end
    end
  end

  // REFRESH TIMERS
  // Each REFpb takes a free timer for its bank, and REFab takes timer 0 with both free. A timer
  // holds the age of its command and is compared with the spacings in force, so a timing write
  // ends a running spacing at the new value. An age saturates at 1,023, the largest tRFCpb and
  // tRFCab, so a raise can only bring back a timer whose command lies within the new value.
  // A REFpb takes timer 0 if it was free in the cycle the REFpb was decided. A raise that lands
  // in between can make both timers look busy, and the free test of this cycle would then take
  // timer 1 while its bank is still inside tRFCpb.
  logic [NUM_TIMERS-1:0][ RFC_W-1:0] timer_age_q;
  logic [NUM_TIMERS-1:0][BANK_W-1:0] timer_bank_q;
  logic                              timer_refab_q;
  logic [NUM_TIMERS-1:0]             timer_free;
  logic                              timer_first_free_q;  // timer 0 free a cycle ago
  logic [NUM_TIMERS-1:0]             timer_spaced;
  logic [NUM_TIMERS-1:0]             timer_bank_busy;

  always_comb begin
    for (int i = 0; i < NUM_TIMERS; i++) begin
      logic             refab_held;
      logic [RFC_W-1:0] rfc_limit;
      refab_held = (i == 0) && timer_refab_q;
      rfc_limit = refab_held ? sched_timing.rfcab : sched_timing.rfcpb;
      timer_bank_busy[i] = (timer_age_q[i] < rfc_limit);
      timer_spaced[i] = refab_held || (timer_age_q[i] >= RFC_W'(sched_timing.rrefd));
      timer_free[i] = timer_spaced[i] && !timer_bank_busy[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_age_q        <= '1;
      timer_bank_q       <= '0;
      timer_refab_q      <= 1'b0;
      timer_first_free_q <= 1'b1;
    end else begin
      timer_first_free_q <= timer_free[0];
      for (int i = 0; i < NUM_TIMERS; i++) begin
        timer_age_q[i] <= timer_up(timer_age_q[i]);
      end
      if (row_refab) begin
        timer_age_q[0] <= RFC_W'(2);
        timer_refab_q  <= 1'b1;
      end else if (row_refpb && timer_first_free_q) begin
        timer_age_q[0]  <= RFC_W'(2);
        timer_bank_q[0] <= row_bank;
        timer_refab_q   <= 1'b0;
      end else if (row_refpb) begin
        timer_age_q[1]  <= RFC_W'(2);
        timer_bank_q[1] <= row_bank;
      end
    end
  end

  assign rfc_busy = (timer_refab_q && !timer_free[0]) || row_refab;

  // BANK READINESS
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic touched;
      logic refreshing;
      touched = (row_valid && ((row_bank == BANK_W'(b)) || row_prea || row_refab))
             || (col_valid && (col_bank == BANK_W'(b)));
      refreshing = 1'b0;
      for (int i = 0; i < NUM_TIMERS; i++) begin
        refreshing = refreshing || (timer_bank_busy[i] && (timer_bank_q[i] == BANK_W'(b)));
      end
      bank_row_ready[b] = wait_done(bank_wait_q[b]) && !refreshing && !touched && !rfc_busy;
      bank_col_ready[b] = bank_open_q[b] && !bank_rcd_q[b] && !touched && !rfc_busy;
    end
  end

  // SHARED READINESS
  logic ccd_any_met;
  logic ccd_s_met;
  logic ccd_l_met;
  logic wtr_any_met;
  logic wtr_s_met;
  logic wtr_l_met;
  logic act_common;

  assign ccd_any_met = (col_prev_age_q >= sched_timing.ccd_any);
  assign ccd_s_met = (col_age_q >= sched_timing.ccd_s);
  assign ccd_l_met = (col_age_q >= sched_timing.ccd_l);
  assign wtr_any_met = (wr_prev_age_q >= sched_timing.wtr_any);
  assign wtr_s_met = (wr_age_q >= sched_timing.wtr_s);
  assign wtr_l_met = (wr_age_q >= sched_timing.wtr_l);
  assign act_common  = (act_age_q[ACT_DEPTH-1] >= sched_timing.act_window)
                    && (act_age_q[0] >= sched_timing.rrd_s) && !row_act && !rfc_busy;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic rrd_met;
      logic col_common;
      rrd_met = 1'b1;
      for (int k = 0; k < ACT_DEPTH; k++) begin
        if (act_bank_q[k][BANK_W-1-:BG_W] == BG_W'(g)) begin
          rrd_met = rrd_met && act_rrd_met[k];
        end
      end
      col_common = ccd_s_met && ccd_any_met && ((col_group_q != BG_W'(g)) || ccd_l_met)
                && !col_valid && !rfc_busy;
      act_ready[g] = act_common && rrd_met;
      rd_ready[g]  = col_common && wtr_s_met && wtr_any_met
                  && ((wr_group_q != BG_W'(g)) || wtr_l_met);
      wr_ready[g] = col_common && (rd_age_q >= sched_timing.rtw);
    end
  end

  // TURNAROUND TWO CYCLES AHEAD
  // A candidate flag becomes a lane grant two cycles later, so the flags test
  // the turnaround ages of that cycle. A WR decided now or on the bus rules out
  // a RD then, because every WR to RD spacing is at least WL + 2.
  logic wr_close;

  assign wr_close = (col_next_valid && col_next_write) || (col_valid && col_write);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      rd_soon[g] = !wr_close && (wr_age_q >= sched_timing.wtr_s_soon)
                && (wr_prev_age_q >= sched_timing.wtr_any_soon)
                && ((wr_group_q != BG_W'(g)) || (wr_age_q >= sched_timing.wtr_l_soon));
    end
    if (col_next_valid && !col_next_write) begin
      wr_soon = (sched_timing.rtw_soon == '0);
    end else if (col_valid && !col_write) begin
      wr_soon = (sched_timing.rtw_soon <= SPACE_W'(1));
    end else begin
      wr_soon = (rd_age_q >= sched_timing.rtw_soon);
    end
  end

  // ROW-WIDE READINESS
  // REFab needs tRP after every precharge and tRFCpb after every REFpb, which
  // the bank counters and the free timers give.
  always_comb begin
    logic all_pre_ready;
    logic all_waits_done;
    logic refpb_spaced;
    all_pre_ready  = 1'b1;
    all_waits_done = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      all_pre_ready  = all_pre_ready && (!bank_open_q[b] || wait_done(bank_wait_q[b]));
      all_waits_done = all_waits_done && wait_done(bank_wait_q[b]);
    end
    refpb_spaced = (timer_free != '0) && (timer_spaced == '1);
    prea_ready = all_pre_ready && !row_valid && !col_valid && !rfc_busy;
    refab_ready = (bank_open_q == '0) && all_waits_done && (timer_free == '1) && !row_valid
               && !col_valid && !rfc_busy;
    refpb_ready = refpb_spaced && !row_refpb && !rfc_busy;
  end

endmodule
