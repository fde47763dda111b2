// Port-level timing, refresh, issue and progress properties of one PC scheduler.
module hbc_pc_sched_prop_chk
  import hbc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input hbc_timing_t      cfg_timing,   // raw registers, not the derived spacings
    input hbc_sched_cfg_t   cfg_sched,
    input hbc_refresh_cfg_t cfg_refresh,
    input logic             recovered,
    input logic             phy_ready,
    input logic             ref_tick,
    input logic             enq_valid,
    input hbc_pc_req_t      enq_req,
    input logic             credit,
    input logic             rd_grant,
    input logic             wr_grant,
    input hbc_row_cmd_t     row_cmd,
    input hbc_col_cmd_t     col_cmd
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned OWED_W = 6;
  localparam int unsigned WAIT_W = 12;
  localparam int unsigned GAP_W = 16;
  localparam int unsigned BOUND_W = 12;

  // Elapsed-cycle counters saturate, and a saturated counter meets every rule.
  // The formal timing values all fit in six bits, which keeps the model small.
`ifdef FORMAL
  localparam int unsigned SINCE_W = 6;
`else
  localparam int unsigned SINCE_W = 11;
`endif

  typedef logic [SINCE_W-1:0] since_t;

  function automatic since_t advance(input since_t value, input logic restart);
    if (restart) begin
      return since_t'(1);
    end
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic elapsed(input since_t value, input logic [10:0] need);
    return (value == '1) || (11'(value) >= need);
  endfunction

  // COMMAND DECODE
  logic              act;
  logic              pre;
  logic              prea;
  logic              refpb;
  logic              refab;
  logic              rd;
  logic              wr;
  logic [BANK_W-1:0] row_bank;
  logic [BANK_W-1:0] col_bank;
  logic [  BG_W-1:0] row_group;
  logic [  BG_W-1:0] col_group;
  logic [      10:0] wr_to_pre;
  logic [      10:0] wr_to_rd_l;

  assign act        = row_cmd.valid && (row_cmd.op == ROW_ACT);
  assign pre        = row_cmd.valid && (row_cmd.op == ROW_PRE);
  assign prea       = row_cmd.valid && (row_cmd.op == ROW_PREA);
  assign refpb      = row_cmd.valid && (row_cmd.op == ROW_REFPB);
  assign refab      = row_cmd.valid && (row_cmd.op == ROW_REFAB);
  assign rd         = col_cmd.valid && !col_cmd.is_write;
  assign wr         = col_cmd.valid && col_cmd.is_write;
  assign row_bank   = row_cmd.bank;
  assign col_bank   = col_cmd.bank;
  assign row_group  = row_cmd.bank[BANK_W-1-:BG_W];
  assign col_group  = col_cmd.bank[BANK_W-1-:BG_W];
  assign wr_to_pre  = 11'(WRITE_LATENCY + 2) + 11'(cfg_timing.wr);
  assign wr_to_rd_l = 11'(WRITE_LATENCY + 2) + 11'(cfg_timing.wtr_l);

  // BANK MODEL
  logic   [ NUM_BANKS-1:0]            open_q;
  logic   [ NUM_BANKS-1:0][ROW_W-1:0] open_row_q;
  since_t [ NUM_BANKS-1:0]            act_q;
  since_t [ NUM_BANKS-1:0]            close_q;  // PRE or PREA that closed the bank
  since_t [ NUM_BANKS-1:0]            rd_q;
  since_t [ NUM_BANKS-1:0]            wr_q;
  since_t [ NUM_BANKS-1:0]            refpb_q;
  since_t [NUM_GROUPS-1:0]            group_act_q;
  since_t [NUM_GROUPS-1:0]            group_col_q;
  since_t [NUM_GROUPS-1:0]            group_wr_q;
  since_t [           3:0]            faw_q;  // last four ACTs, oldest in entry 3
  since_t                             any_rd_q;
  since_t                             any_pre_q;
  since_t                             any_refpb_q;
  since_t                             refab_q;
  logic                               phy_ready_q;
  logic                               rd_grant_q;
  logic                               wr_grant_q;

  // The HBM keeps its banks across a block reset, so every bank counts as open with an unknown
  // row until the recovery PREA. Spacings from before the reset are left to the recovery wait.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '1;
      open_row_q  <= '0;
      act_q       <= '1;
      close_q     <= '1;
      rd_q        <= '1;
      wr_q        <= '1;
      refpb_q     <= '1;
      group_act_q <= '1;
      group_col_q <= '1;
      group_wr_q  <= '1;
      faw_q       <= '1;
      any_rd_q    <= '1;
      any_pre_q   <= '1;
      any_refpb_q <= '1;
      refab_q     <= '1;
      phy_ready_q <= 1'b0;
      rd_grant_q  <= 1'b0;
      wr_grant_q  <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_q[b]   <= advance(act_q[b], act && row_bank == BANK_W'(b));
        close_q[b] <= advance(close_q[b], open_q[b] && (prea || (pre && row_bank == BANK_W'(b))));
        rd_q[b]    <= advance(rd_q[b], rd && col_bank == BANK_W'(b));
        wr_q[b]    <= advance(wr_q[b], wr && col_bank == BANK_W'(b));
        refpb_q[b] <= advance(refpb_q[b], refpb && row_bank == BANK_W'(b));
        if (act && row_bank == BANK_W'(b)) begin
          open_q[b]     <= 1'b1;
          open_row_q[b] <= row_cmd.row;
        end else if (prea || (pre && row_bank == BANK_W'(b))) begin
          open_q[b] <= 1'b0;
        end
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= advance(group_act_q[g], act && row_group == BG_W'(g));
        group_col_q[g] <= advance(group_col_q[g], col_cmd.valid && col_group == BG_W'(g));
        group_wr_q[g]  <= advance(group_wr_q[g], wr && col_group == BG_W'(g));
      end
      if (act) begin
        faw_q <= {
          advance(faw_q[2], 1'b0), advance(faw_q[1], 1'b0), advance(faw_q[0], 1'b0), since_t'(1)
        };
      end else begin
        for (int i = 0; i < 4; i++) begin
          faw_q[i] <= advance(faw_q[i], 1'b0);
        end
      end
      any_rd_q    <= advance(any_rd_q, rd);
      any_pre_q   <= advance(any_pre_q, pre || prea);
      any_refpb_q <= advance(any_refpb_q, refpb);
      refab_q     <= advance(refab_q, refab);
      phy_ready_q <= phy_ready;
      rd_grant_q  <= rd_grant;
      wr_grant_q  <= wr_grant;
    end
  end

  // TIMING IN FORCE
  // The checker sees a register write with the command of edge n, which still takes the old
  // value, and commands from edge n + 2 on take the new one. A spacing that starts before then
  // lasts at least the smaller value, so each spacing counter keeps the smallest value held since
  // its start. The formal harnesses hold the registers constant and use them as they are.
  typedef logic [9:0] span_t;

  span_t [ NUM_BANKS-1:0] need_rcd;
  span_t [ NUM_BANKS-1:0] need_ras;
  span_t [ NUM_BANKS-1:0] need_rc;
  span_t [ NUM_BANKS-1:0] need_rp;
  span_t [ NUM_BANKS-1:0] need_rtp;
  span_t [ NUM_BANKS-1:0] need_wr;
  span_t [ NUM_BANKS-1:0] need_rfcpb;
  span_t [NUM_GROUPS-1:0] need_rrd_s;
  span_t [NUM_GROUPS-1:0] need_rrd_l;
  span_t [NUM_GROUPS-1:0] need_ccd_s;
  span_t [NUM_GROUPS-1:0] need_ccd_l;
  span_t [NUM_GROUPS-1:0] need_wtr_s;
  span_t [NUM_GROUPS-1:0] need_wtr_l;
  span_t                  need_faw;
  span_t                  need_rtw;
  span_t                  need_any_rp;
  span_t                  need_rrefd;
  span_t                  need_any_rfcpb;
  span_t                  need_rfcab;

`ifdef FORMAL
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      need_rcd[b]   = span_t'(cfg_timing.rcd);
      need_ras[b]   = span_t'(cfg_timing.ras);
      need_rc[b]    = span_t'(cfg_timing.rc);
      need_rp[b]    = span_t'(cfg_timing.rp);
      need_rtp[b]   = span_t'(cfg_timing.rtp);
      need_wr[b]    = span_t'(cfg_timing.wr);
      need_rfcpb[b] = span_t'(cfg_timing.rfcpb);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      need_rrd_s[g] = span_t'(cfg_timing.rrd_s);
      need_rrd_l[g] = span_t'(cfg_timing.rrd_l);
      need_ccd_s[g] = span_t'(cfg_timing.ccd_s);
      need_ccd_l[g] = span_t'(cfg_timing.ccd_l);
      need_wtr_s[g] = span_t'(cfg_timing.wtr_s);
      need_wtr_l[g] = span_t'(cfg_timing.wtr_l);
    end
    need_faw       = span_t'(cfg_timing.faw);
    need_rtw       = span_t'(cfg_timing.rtw);
    need_any_rp    = span_t'(cfg_timing.rp);
    need_rrefd     = span_t'(cfg_timing.rrefd);
    need_any_rfcpb = span_t'(cfg_timing.rfcpb);
    need_rfcab     = span_t'(cfg_timing.rfcab);
  end
`else
  hbc_timing_t                  cfg_q;  // registers one cycle ago
  hbc_timing_t                  cfg_qq;  // and two cycles ago
  span_t       [ NUM_BANKS-1:0] act_rcd_q;
  span_t       [ NUM_BANKS-1:0] act_ras_q;
  span_t       [ NUM_BANKS-1:0] act_rc_q;
  span_t       [ NUM_BANKS-1:0] close_rp_q;
  span_t       [ NUM_BANKS-1:0] rd_rtp_q;
  span_t       [ NUM_BANKS-1:0] wr_wr_q;
  span_t       [ NUM_BANKS-1:0] refpb_rfcpb_q;
  span_t       [NUM_GROUPS-1:0] group_rrd_s_q;
  span_t       [NUM_GROUPS-1:0] group_rrd_l_q;
  span_t       [NUM_GROUPS-1:0] group_ccd_s_q;
  span_t       [NUM_GROUPS-1:0] group_ccd_l_q;
  span_t       [NUM_GROUPS-1:0] group_wtr_s_q;
  span_t       [NUM_GROUPS-1:0] group_wtr_l_q;
  span_t       [           3:0] faw_faw_q;
  span_t                        any_rtw_q;
  span_t                        any_rp_q;
  span_t                        any_rrefd_q;
  span_t                        any_rfcpb_q;
  span_t                        refab_rfcab_q;

  function automatic span_t lower(input span_t a, input span_t b);
    return (a < b) ? a : b;
  endfunction

  // The command that restarts a spacing may itself take either of the last two values.
  function automatic span_t floor_next(input span_t floor, input logic restart, input span_t newer,
                                       input span_t older);
    if (restart) begin
      return lower(newer, older);
    end
    return lower(floor, newer);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q         <= '1;
      cfg_qq        <= '1;
      act_rcd_q     <= '1;
      act_ras_q     <= '1;
      act_rc_q      <= '1;
      close_rp_q    <= '1;
      rd_rtp_q      <= '1;
      wr_wr_q       <= '1;
      refpb_rfcpb_q <= '1;
      group_rrd_s_q <= '1;
      group_rrd_l_q <= '1;
      group_ccd_s_q <= '1;
      group_ccd_l_q <= '1;
      group_wtr_s_q <= '1;
      group_wtr_l_q <= '1;
      faw_faw_q     <= '1;
      any_rtw_q     <= '1;
      any_rp_q      <= '1;
      any_rrefd_q   <= '1;
      any_rfcpb_q   <= '1;
      refab_rfcab_q <= '1;
    end else begin
      cfg_q  <= cfg_timing;
      cfg_qq <= cfg_q;
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_rcd_q[b] <= floor_next(
            act_rcd_q[b], act && row_bank == BANK_W'(b), span_t'(cfg_q.rcd), span_t'(cfg_qq.rcd)
        );
        act_ras_q[b] <= floor_next(
            act_ras_q[b], act && row_bank == BANK_W'(b), span_t'(cfg_q.ras), span_t'(cfg_qq.ras)
        );
        act_rc_q[b] <= floor_next(
            act_rc_q[b], act && row_bank == BANK_W'(b), span_t'(cfg_q.rc), span_t'(cfg_qq.rc)
        );
        close_rp_q[b] <= floor_next(
            close_rp_q[b],
            open_q[b] && (prea || (pre && row_bank == BANK_W'(b))),
            span_t'(cfg_q.rp),
            span_t'(cfg_qq.rp)
        );
        rd_rtp_q[b] <= floor_next(
            rd_rtp_q[b], rd && col_bank == BANK_W'(b), span_t'(cfg_q.rtp), span_t'(cfg_qq.rtp)
        );
        wr_wr_q[b] <= floor_next(
            wr_wr_q[b], wr && col_bank == BANK_W'(b), span_t'(cfg_q.wr), span_t'(cfg_qq.wr)
        );
        refpb_rfcpb_q[b] <= floor_next(
            refpb_rfcpb_q[b], refpb && row_bank == BANK_W'(b), cfg_q.rfcpb, cfg_qq.rfcpb
        );
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_rrd_s_q[g] <= floor_next(
            group_rrd_s_q[g],
            act && row_group == BG_W'(g),
            span_t'(cfg_q.rrd_s),
            span_t'(cfg_qq.rrd_s)
        );
        group_rrd_l_q[g] <= floor_next(
            group_rrd_l_q[g],
            act && row_group == BG_W'(g),
            span_t'(cfg_q.rrd_l),
            span_t'(cfg_qq.rrd_l)
        );
        group_ccd_s_q[g] <= floor_next(
            group_ccd_s_q[g],
            col_cmd.valid && col_group == BG_W'(g),
            span_t'(cfg_q.ccd_s),
            span_t'(cfg_qq.ccd_s)
        );
        group_ccd_l_q[g] <= floor_next(
            group_ccd_l_q[g],
            col_cmd.valid && col_group == BG_W'(g),
            span_t'(cfg_q.ccd_l),
            span_t'(cfg_qq.ccd_l)
        );
        group_wtr_s_q[g] <= floor_next(
            group_wtr_s_q[g],
            wr && col_group == BG_W'(g),
            span_t'(cfg_q.wtr_s),
            span_t'(cfg_qq.wtr_s)
        );
        group_wtr_l_q[g] <= floor_next(
            group_wtr_l_q[g],
            wr && col_group == BG_W'(g),
            span_t'(cfg_q.wtr_l),
            span_t'(cfg_qq.wtr_l)
        );
      end
      if (act) begin
        faw_faw_q <= {
          floor_next(faw_faw_q[2], 1'b0, span_t'(cfg_q.faw), span_t'(cfg_qq.faw)),
          floor_next(faw_faw_q[1], 1'b0, span_t'(cfg_q.faw), span_t'(cfg_qq.faw)),
          floor_next(faw_faw_q[0], 1'b0, span_t'(cfg_q.faw), span_t'(cfg_qq.faw)),
          floor_next(faw_faw_q[0], 1'b1, span_t'(cfg_q.faw), span_t'(cfg_qq.faw))
        };
      end else begin
        for (int i = 0; i < 4; i++) begin
          faw_faw_q[i] <= floor_next(faw_faw_q[i], 1'b0, span_t'(cfg_q.faw), span_t'(cfg_qq.faw));
        end
      end
      any_rtw_q <= floor_next(any_rtw_q, rd, span_t'(cfg_q.rtw), span_t'(cfg_qq.rtw));
      any_rp_q <= floor_next(any_rp_q, pre || prea, span_t'(cfg_q.rp), span_t'(cfg_qq.rp));
      any_rrefd_q <= floor_next(any_rrefd_q, refpb, span_t'(cfg_q.rrefd), span_t'(cfg_qq.rrefd));
      any_rfcpb_q <= floor_next(any_rfcpb_q, refpb, cfg_q.rfcpb, cfg_qq.rfcpb);
      refab_rfcab_q <= floor_next(refab_rfcab_q, refab, cfg_q.rfcab, cfg_qq.rfcab);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      need_rcd[b]   = lower(act_rcd_q[b], span_t'(cfg_q.rcd));
      need_ras[b]   = lower(act_ras_q[b], span_t'(cfg_q.ras));
      need_rc[b]    = lower(act_rc_q[b], span_t'(cfg_q.rc));
      need_rp[b]    = lower(close_rp_q[b], span_t'(cfg_q.rp));
      need_rtp[b]   = lower(rd_rtp_q[b], span_t'(cfg_q.rtp));
      need_wr[b]    = lower(wr_wr_q[b], span_t'(cfg_q.wr));
      need_rfcpb[b] = lower(refpb_rfcpb_q[b], cfg_q.rfcpb);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      need_rrd_s[g] = lower(group_rrd_s_q[g], span_t'(cfg_q.rrd_s));
      need_rrd_l[g] = lower(group_rrd_l_q[g], span_t'(cfg_q.rrd_l));
      need_ccd_s[g] = lower(group_ccd_s_q[g], span_t'(cfg_q.ccd_s));
      need_ccd_l[g] = lower(group_ccd_l_q[g], span_t'(cfg_q.ccd_l));
      need_wtr_s[g] = lower(group_wtr_s_q[g], span_t'(cfg_q.wtr_s));
      need_wtr_l[g] = lower(group_wtr_l_q[g], span_t'(cfg_q.wtr_l));
    end
    need_faw       = lower(faw_faw_q[3], span_t'(cfg_q.faw));
    need_rtw       = lower(any_rtw_q, span_t'(cfg_q.rtw));
    need_any_rp    = lower(any_rp_q, span_t'(cfg_q.rp));
    need_rrefd     = lower(any_rrefd_q, span_t'(cfg_q.rrefd));
    need_any_rfcpb = lower(any_rfcpb_q, cfg_q.rfcpb);
    need_rfcab     = lower(refab_rfcab_q, cfg_q.rfcab);
  end
`endif

  // TIMING RULES
  logic [NUM_BANKS-1:0] close_ok;
  logic                 act_ok;
  logic                 pre_ok;
  logic                 refpb_ok;
  logic                 refab_ok;
  logic                 col_ok;
  logic                 quiet_ok;
  logic                 other_groups_ok;
  logic                 timing_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      close_ok[b] = elapsed(act_q[b], 11'(need_ras[b])) && elapsed(
          wr_q[b], 11'(WRITE_LATENCY + 2) + 11'(need_wr[b])) && elapsed(rd_q[b], 11'(need_rtp[b]));
    end

    other_groups_ok = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (act && row_group != BG_W'(g)) begin
        other_groups_ok &= elapsed(group_act_q[g], 11'(need_rrd_s[g]));
      end
      if (col_cmd.valid && col_group != BG_W'(g)) begin
        other_groups_ok &= elapsed(group_col_q[g], 11'(need_ccd_s[g]));
      end
      if (rd && col_group != BG_W'(g)) begin
        other_groups_ok &= elapsed(group_wr_q[g], 11'(WRITE_LATENCY + 2) + 11'(need_wtr_s[g]));
      end
    end

    act_ok = !act || (!open_q[row_bank] && elapsed(close_q[row_bank], 11'(need_rp[row_bank])) &&
                      elapsed(act_q[row_bank], 11'(need_rc[row_bank])) &&
                      elapsed(refpb_q[row_bank], 11'(need_rfcpb[row_bank])) &&
                      elapsed(group_act_q[row_group], 11'(need_rrd_l[row_group])) &&
                      elapsed(faw_q[3], 11'(need_faw)));
    pre_ok = !pre || (open_q[row_bank] && close_ok[row_bank]);
    if (prea) begin
      pre_ok = ((open_q & ~close_ok) == '0);
    end
    refpb_ok = !refpb || (!open_q[row_bank] && elapsed(close_q[row_bank], 11'(need_rp[row_bank])) &&
                          elapsed(refpb_q[row_bank], 11'(need_rfcpb[row_bank])) &&
                          elapsed(any_refpb_q, 11'(need_rrefd)));
    refab_ok = !refab || ((open_q == '0) && elapsed(any_pre_q, 11'(need_any_rp)) &&
                          elapsed(any_refpb_q, 11'(need_any_rfcpb)));
    col_ok = !col_cmd.valid ||
        (open_q[col_bank] && elapsed(act_q[col_bank], 11'(need_rcd[col_bank])) &&
         elapsed(group_col_q[col_group], 11'(need_ccd_l[col_group])) && (
         !rd || elapsed(group_wr_q[col_group], 11'(WRITE_LATENCY + 2) + 11'(need_wtr_l[col_group])))
         && (!wr || elapsed(any_rd_q, 11'(need_rtw))) && !(prea || (pre && row_bank == col_bank)));
    quiet_ok = !(row_cmd.valid || col_cmd.valid) || elapsed(refab_q, 11'(need_rfcab));
    timing_ok = act_ok && pre_ok && refpb_ok && refab_ok && col_ok && quiet_ok && other_groups_ok;
  end

  // RESET RECOVERY
  logic recovering_q;  // no PREA yet since reset
  logic recovered_q;
  logic recovery_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovering_q <= 1'b1;
      recovered_q  <= 1'b0;
    end else begin
      if (prea) begin
        recovering_q <= 1'b0;
      end
      recovered_q <= recovered;
    end
  end

  assign recovery_ok = !recovering_q || !(row_cmd.valid || col_cmd.valid) || (prea && recovered_q);

  // REFRESH OWED PER BANK
  logic signed [NUM_BANKS-1:0][OWED_W-1:0] owed_q;
  logic                                    owed_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        owed_q[b] <= owed_q[b] + OWED_W'(ref_tick) - OWED_W'(refab)
                   - OWED_W'(refpb && row_bank == BANK_W'(b));
      end
    end
  end

  always_comb begin
    owed_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      owed_ok &= ($signed(owed_q[b]) <= $signed({2'b00, cfg_refresh.postpone_limit})) &&
          ($signed(owed_q[b]) >= -$signed({2'b00, cfg_refresh.pullin_limit}));
    end
  end

  // TICK SPACING
  logic [GAP_W-1:0] tick_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_gap_q <= '0;
    end else if (ref_tick) begin
      tick_gap_q <= '0;
    end else if (tick_gap_q != '1) begin
      tick_gap_q <= tick_gap_q + 1'b1;
    end
  end

  // SCOREBOARD OF QUEUED REQUESTS
  logic        [DEPTH-1:0]             sb_valid_q;
  hbc_pc_req_t [DEPTH-1:0]             sb_req_q;
  logic        [DEPTH-1:0][ DEPTH-1:0] sb_older_q;  // queued ahead of this slot
  logic        [DEPTH-1:0][ DEPTH-1:0] sb_line_q;  // queued ahead to the same line
  logic        [DEPTH-1:0][WAIT_W-1:0] sb_wait_q;  // cycles as the oldest
  logic        [DEPTH-1:0]             col_match;
  logic        [DEPTH-1:0]             enq_match;
  logic        [DEPTH-1:0]             line_match;
  logic        [DEPTH-1:0]             sb_free;
  logic        [DEPTH-1:0]             sb_alloc;
  logic        [DEPTH-1:0]             sb_oldest;
  logic                                fair;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      col_match[i]  = sb_valid_q[i] && (sb_req_q[i].is_write == col_cmd.is_write)
                   && (sb_req_q[i].tag == col_cmd.tag) && col_cmd.valid;
      enq_match[i]  = sb_valid_q[i] && (sb_req_q[i].is_write == enq_req.is_write)
                   && (sb_req_q[i].tag == enq_req.tag);
      line_match[i] = sb_valid_q[i] && !col_match[i] && (sb_req_q[i].bank == enq_req.bank)
                   && (sb_req_q[i].row == enq_req.row) && (sb_req_q[i].col == enq_req.col);
      sb_oldest[i] = sb_valid_q[i] && ((sb_older_q[i] & sb_valid_q) == '0);
    end
  end

  assign sb_free  = ~sb_valid_q | col_match;
  assign sb_alloc = sb_free & ~(sb_free - 1'b1);
  assign fair     = phy_ready && rd_grant && wr_grant && !recovering_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= '0;
      sb_req_q   <= '0;
      sb_older_q <= '0;
      sb_line_q  <= '0;
      sb_wait_q  <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (enq_valid && sb_alloc[i]) begin
          sb_valid_q[i] <= 1'b1;
          sb_req_q[i]   <= enq_req;
          sb_older_q[i] <= sb_valid_q & ~col_match;
          sb_line_q[i]  <= line_match;
          sb_wait_q[i]  <= '0;
        end else begin
          if (col_match[i]) begin
            sb_valid_q[i] <= 1'b0;
          end
          sb_older_q[i] <= sb_older_q[i] & ~col_match;
          sb_line_q[i]  <= sb_line_q[i] & ~col_match;
          if (sb_oldest[i] && fair && sb_wait_q[i] != '1) begin
            sb_wait_q[i] <= sb_wait_q[i] + 1'b1;
          end
        end
      end
    end
  end

  // SERVICE BOUND OF THE OLDEST REQUEST
  // Once aged, the oldest request may still wait for its bank to close, one
  // forced refresh, a REFpb already under way, the reopen of its row and one
  // turnaround, plus the two selection stages and the 15-cycle write stall.
  logic [BOUND_W-1:0] close_time;
  logic [BOUND_W-1:0] turn_time;
  logic [BOUND_W-1:0] service_bound;

  always_comb begin
    close_time = BOUND_W'(cfg_timing.ras);
    if (BOUND_W'(wr_to_pre) > close_time) begin
      close_time = BOUND_W'(wr_to_pre);
    end
    if (BOUND_W'(cfg_timing.rtp) > close_time) begin
      close_time = BOUND_W'(cfg_timing.rtp);
    end
    turn_time = BOUND_W'(cfg_timing.rtw) + BOUND_W'(wr_to_rd_l) + BOUND_W'(cfg_timing.ccd_l);
    service_bound = BOUND_W'(cfg_sched.age_cap) + 2 * close_time + 2 * BOUND_W'(cfg_timing.rp)
                  + BOUND_W'(cfg_timing.rfcab) + BOUND_W'(cfg_timing.rfcpb)
                  + BOUND_W'(cfg_timing.rcd) + BOUND_W'(cfg_timing.rc) + turn_time
                  + BOUND_W'(32);
  end

  logic progress_ok;
  logic unused_inputs;

  always_comb begin
    progress_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      progress_ok &= !(sb_oldest[i] && (BOUND_W'(sb_wait_q[i]) > service_bound));
    end
  end

  assign unused_inputs = ^{credit, cfg_sched.write_high, cfg_sched.write_low, cfg_sched.idle_close};

  // ISSUE CHECKS
  logic issue_known;
  logic issue_target;
  logic issue_order;

  always_comb begin
    issue_target = 1'b1;
    issue_order  = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (col_match[i]) begin
        issue_target &= (sb_req_q[i].bank == col_cmd.bank) && (sb_req_q[i].col == col_cmd.col)
                     && (open_row_q[col_cmd.bank] == sb_req_q[i].row);
        issue_order &= ((sb_line_q[i] & sb_valid_q) == '0);
      end
    end
  end

  assign issue_known = !col_cmd.valid || (col_match != '0);

  // ENVIRONMENT
  // The flag drops for good once the router, the lane or the tick breaks a rule,
  // so properties that rely on the scoreboard or the tick spacing stop there.
  logic env_ok;
  logic legal_q;

  assign env_ok = (!enq_valid || (sb_free != '0)) && (!enq_valid || ((enq_match & ~col_match) == '0))
               && (!ref_tick || ((GAP_W + 1)'(tick_gap_q) + 1'b1 >= (GAP_W + 1)'(cfg_refresh.trefi >> 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legal_q <= 1'b1;
    end else if (!env_ok) begin
      legal_q <= 1'b0;
    end
  end

`ifdef FORMAL
  legal_environment :
  assume property (@(posedge clk) disable iff (!rst_n) env_ok);
`endif

  // PROPERTIES
  dram_timing :
  assert property (@(posedge clk) disable iff (!rst_n) timing_ok);
  recovery_first :
  assert property (@(posedge clk) disable iff (!rst_n) recovery_ok);
  command_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(row_cmd.valid || col_cmd.valid) || phy_ready_q);
  column_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd && !rd_grant_q) && !(wr && !wr_grant_q));
  refresh_allowance :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_q || !cfg_refresh.enable || owed_ok);
  issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_q || issue_known);
  issue_address :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_q || issue_target);
  line_order :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_q || issue_order);
  oldest_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_q || progress_ok);

  // REACHABILITY
  logic [DEPTH-1:0] sb_chain_q;  // entered behind a same-line request
  logic             tick_seen_q;
  logic             refab_seen_q;  // REFab since the last tick

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_chain_q   <= '0;
      tick_seen_q  <= 1'b0;
      refab_seen_q <= 1'b0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (enq_valid && sb_alloc[i]) begin
          sb_chain_q[i] <= (line_match != '0);
        end
      end
      if (ref_tick) begin
        tick_seen_q <= 1'b1;
      end
      refab_seen_q <= !ref_tick && (refab_seen_q || refab);
    end
  end

  same_line_issue_seen :
  cover property (@(posedge clk) disable iff (!rst_n) (col_match & sb_chain_q) != '0);
  group_pair_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      col_cmd.valid && (group_col_q[col_group] != '1));
  reopen_seen :
  cover property (@(posedge clk) disable iff (!rst_n) act && (act_q[row_bank] != '1));
  read_after_write_seen :
  cover property (@(posedge clk) disable iff (!rst_n) rd && (group_wr_q[col_group] != '1));
  forced_prea_seen :
  cover property (@(posedge clk) disable iff (!rst_n) prea && !recovering_q);
  pullin_seen :
  cover property (@(posedge clk) disable iff (!rst_n) refpb && ($signed(owed_q[row_bank]) <= 0));
  tick_after_refab_seen :
  cover property (@(posedge clk) disable iff (!rst_n) ref_tick && tick_seen_q && refab_seen_q);

endmodule
