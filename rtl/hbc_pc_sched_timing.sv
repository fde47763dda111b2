// Bank state and shared command spacing of one pseudo-channel.
module hbc_pc_sched_timing
  import hbc_pkg::*;
#(
    localparam int unsigned NUM_GROUPS = 1 << BG_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  hbc_timing_t                  cfg_timing,
    input  logic                         row_valid,
    input  hbc_row_op_e                  row_op,
    input  logic        [    BANK_W-1:0] row_bank,
    input  logic                         col_valid,
    input  logic                         col_write,
    input  logic        [    BANK_W-1:0] col_bank,
    input  logic                         col_next_valid,  // decided in this cycle
    input  logic                         col_next_write,
    output logic        [ NUM_BANKS-1:0] bank_open,
    output logic        [ NUM_BANKS-1:0] bank_row_ready,
    output logic        [ NUM_BANKS-1:0] bank_col_ready,
    output logic        [NUM_GROUPS-1:0] act_ready,
    output logic        [NUM_GROUPS-1:0] rd_ready,
    output logic        [NUM_GROUPS-1:0] wr_ready,
    output logic        [NUM_GROUPS-1:0] rd_soon,
    output logic                         wr_soon,
    output logic                         refpb_ready,
    output logic                         refpb_spaced,
    output logic                         prea_ready,
    output logic                         refab_ready
);

  localparam int unsigned WAIT_W = 10;
  localparam int unsigned SINCE_W = 8;
  localparam int unsigned WTR_W = 9;
  localparam int unsigned ACT_DEPTH = 4;

  // Every counter follows the command registers, one cycle after the decision.
  // A wait is therefore done at two rather than zero, an age starts at two, and
  // the command register itself blocks the cycle in between.
  function automatic logic wait_done(input logic [WAIT_W-1:0] count);
    return (count[WAIT_W-1:2] == '0) && !(count[1] && count[0]);
  endfunction

  function automatic logic [WAIT_W-1:0] count_down(input logic [WAIT_W-1:0] count);
    return (count != '0) ? count - 1'b1 : '0;
  endfunction

  function automatic logic [SINCE_W-1:0] age_up(input logic [SINCE_W-1:0] age);
    return (age != '1) ? age + 1'b1 : age;
  endfunction

  function automatic logic [WTR_W-1:0] wtr_age_up(input logic [WTR_W-1:0] age);
    return (age != '1) ? age + 1'b1 : age;
  endfunction

  function automatic logic [WAIT_W-1:0] larger(input logic [WAIT_W-1:0] a,
                                               input logic [WAIT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // SPACINGS FROM THE TIMING REGISTERS
  logic [ WAIT_W-1:0] spacing_rc_pre;
  logic [ WAIT_W-1:0] spacing_act_pre;
  logic [ WAIT_W-1:0] spacing_wr_pre;
  logic [SINCE_W-1:0] spacing_act_window;
  logic [SINCE_W-1:0] spacing_ccd_any;
  logic [  WTR_W-1:0] spacing_wtr_s;
  logic [  WTR_W-1:0] spacing_wtr_l;
  logic [  WTR_W-1:0] spacing_wtr_any;

  // tRC is folded into the PRE spacing, so an ACT after PRE only waits for tRP.
  assign spacing_rc_pre  = (cfg_timing.rc > cfg_timing.rp) ? WAIT_W'(cfg_timing.rc - cfg_timing.rp)
                                                           : '0;
  assign spacing_act_pre = larger(WAIT_W'(cfg_timing.ras), spacing_rc_pre);
  assign spacing_wr_pre = WAIT_W'(WRITE_LATENCY + 2) + WAIT_W'(cfg_timing.wr);
  assign spacing_wtr_s = WTR_W'(WRITE_LATENCY + 2) + WTR_W'(cfg_timing.wtr_s);
  assign spacing_wtr_l = WTR_W'(WRITE_LATENCY + 2) + WTR_W'(cfg_timing.wtr_l);
  assign spacing_wtr_any = (spacing_wtr_s > spacing_wtr_l) ? spacing_wtr_s : spacing_wtr_l;
  assign spacing_ccd_any = (cfg_timing.ccd_s > cfg_timing.ccd_l) ? cfg_timing.ccd_s
                                                                 : cfg_timing.ccd_l;

  // An ACT leaves the history only when it is older than every spacing the
  // history checks, so nothing older needs to be remembered.
  always_comb begin
    spacing_act_window = cfg_timing.faw;
    if (cfg_timing.rcd > spacing_act_window) begin
      spacing_act_window = cfg_timing.rcd;
    end
    if (cfg_timing.rrd_l > spacing_act_window) begin
      spacing_act_window = cfg_timing.rrd_l;
    end
    if (cfg_timing.rrd_s > spacing_act_window) begin
      spacing_act_window = cfg_timing.rrd_s;
    end
  end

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
  assign row_single = row_valid && ((row_op == ROW_ACT) || (row_op == ROW_PRE)
                                 || (row_op == ROW_REFPB));
  assign col_group = col_bank[BANK_W-1-:BG_W];

  // PER-BANK STATE
  // bank_wait_q counts to ACT or REFpb while the bank is closed and to PRE while it is open.
  logic [NUM_BANKS-1:0]             bank_open_q;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] bank_wait_q;
  logic [   WAIT_W-1:0]             row_wait_load;
  logic [   WAIT_W-1:0]             col_wait_load;

  always_comb begin
    unique case (row_op)
      ROW_ACT:   row_wait_load = spacing_act_pre;
      ROW_REFPB: row_wait_load = cfg_timing.rfcpb;
      default:   row_wait_load = WAIT_W'(cfg_timing.rp);
    endcase
  end

  // A column command only raises the PRE wait of its own bank.
  assign col_wait_load = larger(
      count_down(bank_wait_q[col_bank]), col_write ? spacing_wr_pre : WAIT_W'(cfg_timing.rtp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= '0;
      bank_wait_q <= '0;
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
      end
    end
  end

  assign bank_open = bank_open_q;

  // ACTIVATE HISTORY
  // The last four ACTs carry tFAW, tRRD_S, tRRD_L and tRCD for every bank.
  logic [ACT_DEPTH-1:0][SINCE_W-1:0] act_age_q;  // [0] is the latest ACT
  logic [ACT_DEPTH-1:0][ BANK_W-1:0] act_bank_q;
  logic [ACT_DEPTH-1:0]              act_rcd_met;
  logic [ACT_DEPTH-1:0]              act_rrd_met;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_age_q  <= '1;
      act_bank_q <= '0;
    end else if (row_act) begin
      act_age_q[0]  <= SINCE_W'(2);
      act_bank_q[0] <= row_bank;
      for (int k = 1; k < ACT_DEPTH; k++) begin
        act_age_q[k]  <= age_up(act_age_q[k-1]);
        act_bank_q[k] <= act_bank_q[k-1];
      end
    end else begin
      for (int k = 0; k < ACT_DEPTH; k++) begin
        act_age_q[k] <= age_up(act_age_q[k]);
      end
    end
  end

  // tRCD is tested one cycle ahead, because only the registered stage-1
  // candidates reach the RD or WR decision.
  always_comb begin
    for (int k = 0; k < ACT_DEPTH; k++) begin
      act_rcd_met[k] = ((SINCE_W + 1)'(act_age_q[k]) + (SINCE_W + 1)'(1)
                     >= (SINCE_W + 1)'(cfg_timing.rcd));
      act_rrd_met[k] = (act_age_q[k] >= cfg_timing.rrd_l);
    end
  end

  // COLUMN HISTORY
  // Two commands back are checked against the larger spacing; anything older
  // is older still, so the check stays exact for the usual S below L.
  logic [SINCE_W-1:0] col_age_q;
  logic [SINCE_W-1:0] col_prev_age_q;
  logic [BG_W-1:0]    col_group_q;
  logic [WTR_W-1:0]   wr_age_q;
  logic [WTR_W-1:0]   wr_prev_age_q;
  logic [BG_W-1:0]    wr_group_q;
  logic [SINCE_W-1:0] rd_age_q;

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
        col_age_q      <= SINCE_W'(2);
        col_prev_age_q <= age_up(col_age_q);
        col_group_q    <= col_group;
      end else begin
        col_age_q      <= age_up(col_age_q);
        col_prev_age_q <= age_up(col_prev_age_q);
      end
      if (col_valid && col_write) begin
        wr_age_q      <= WTR_W'(2);
        wr_prev_age_q <= wtr_age_up(wr_age_q);
        wr_group_q    <= col_group;
      end else begin
        wr_age_q      <= wtr_age_up(wr_age_q);
        wr_prev_age_q <= wtr_age_up(wr_prev_age_q);
      end
      if (col_valid && !col_write) begin
        rd_age_q <= SINCE_W'(2);
      end else begin
        rd_age_q <= age_up(rd_age_q);
      end
    end
  end

  // REFRESH SPACING
  logic [SINCE_W-1:0] refpb_age_q;
  logic [ WAIT_W-1:0] rfcab_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refpb_age_q  <= '1;
      rfcab_wait_q <= '0;
    end else begin
      refpb_age_q  <= row_refpb ? SINCE_W'(2) : age_up(refpb_age_q);
      rfcab_wait_q <= row_refab ? cfg_timing.rfcab : count_down(rfcab_wait_q);
    end
  end

  assign rfc_busy = !wait_done(rfcab_wait_q) || row_refab;

  // BANK READINESS
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic touched;
      logic rcd_met;
      touched = (row_valid && ((row_bank == BANK_W'(b)) || row_prea || row_refab))
             || (col_valid && (col_bank == BANK_W'(b)));
      rcd_met = 1'b1;
      for (int k = 0; k < ACT_DEPTH; k++) begin
        if (act_bank_q[k] == BANK_W'(b)) begin
          rcd_met = rcd_met && act_rcd_met[k];
        end
      end
      bank_row_ready[b] = wait_done(bank_wait_q[b]) && !touched && !rfc_busy;
      bank_col_ready[b] = bank_open_q[b] && rcd_met && !touched && !rfc_busy;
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

  assign ccd_any_met = (col_prev_age_q >= spacing_ccd_any);
  assign ccd_s_met = (col_age_q >= cfg_timing.ccd_s);
  assign ccd_l_met = (col_age_q >= cfg_timing.ccd_l);
  assign wtr_any_met = (wr_prev_age_q >= spacing_wtr_any);
  assign wtr_s_met = (wr_age_q >= spacing_wtr_s);
  assign wtr_l_met = (wr_age_q >= spacing_wtr_l);
  assign act_common  = (act_age_q[ACT_DEPTH-1] >= spacing_act_window)
                    && (act_age_q[0] >= cfg_timing.rrd_s) && !row_act && !rfc_busy;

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
      wr_ready[g] = col_common && (rd_age_q >= cfg_timing.rtw);
    end
  end

  // TURNAROUND TWO CYCLES AHEAD
  // A candidate flag becomes a lane grant two cycles later, so the flags test
  // the turnaround ages of that cycle. A WR decided now or on the bus rules out
  // a RD then, because every WR to RD spacing is at least WL + 2.
  logic [  WTR_W:0] wr_age_ahead;
  logic [  WTR_W:0] wr_prev_age_ahead;
  logic [SINCE_W:0] rd_age_ahead;
  logic             wr_close;

  assign wr_age_ahead = (WTR_W + 1)'(wr_age_q) + (WTR_W + 1)'(2);
  assign wr_prev_age_ahead = (WTR_W + 1)'(wr_prev_age_q) + (WTR_W + 1)'(2);
  assign wr_close = (col_next_valid && col_next_write) || (col_valid && col_write);

  always_comb begin
    if (col_next_valid && !col_next_write) begin
      rd_age_ahead = (SINCE_W + 1)'(2);
    end else if (col_valid && !col_write) begin
      rd_age_ahead = (SINCE_W + 1)'(3);
    end else begin
      rd_age_ahead = (SINCE_W + 1)'(rd_age_q) + (SINCE_W + 1)'(2);
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      rd_soon[g] = !wr_close && (wr_age_ahead >= (WTR_W + 1)'(spacing_wtr_s))
                && (wr_prev_age_ahead >= (WTR_W + 1)'(spacing_wtr_any))
                && ((wr_group_q != BG_W'(g)) || (wr_age_ahead >= (WTR_W + 1)'(spacing_wtr_l)));
    end
  end

  assign wr_soon = (rd_age_ahead >= (SINCE_W + 1)'(cfg_timing.rtw));

  always_comb begin
    logic all_pre_ready;
    logic all_waits_done;
    all_pre_ready  = 1'b1;
    all_waits_done = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      all_pre_ready  = all_pre_ready && (!bank_open_q[b] || wait_done(bank_wait_q[b]));
      all_waits_done = all_waits_done && wait_done(bank_wait_q[b]);
    end
    prea_ready = all_pre_ready && !row_valid && !col_valid && !rfc_busy;
    // Closed banks count down tRP after PRE and tRFCpb after REFpb, which are
    // exactly the two spacings REFab needs.
    refab_ready = (bank_open_q == '0) && all_waits_done && !row_valid && !col_valid && !rfc_busy;
    refpb_ready = (refpb_age_q >= cfg_timing.rrefd) && !row_refpb && !rfc_busy;
    refpb_spaced = (refpb_age_q == '1) || ((SINCE_W + 2)'(refpb_age_q)
                                          >= (SINCE_W + 2)'(cfg_timing.rfcpb[9:1]));
  end

endmodule
