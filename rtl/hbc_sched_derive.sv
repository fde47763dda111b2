// Spacings, age tick and reset recovery shared by every pseudo-channel scheduler.
module hbc_sched_derive
  import hbc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  hbc_timing_t                        cfg_timing,
    input  hbc_sched_cfg_t                     cfg_sched,
    input  logic              [NUM_STACKS-1:0] phy_ready,
    output hbc_sched_timing_t                  sched_timing,
    output logic                               age_tick,
    output logic              [NUM_STACKS-1:0] recovered
);

  localparam int unsigned WIDE_W = 9;
  localparam int unsigned RECOVER_W = 10;
  localparam int unsigned AGE_W = 10;
  localparam logic [SPACE_W-1:0] SPACE_MAX = '1;

  function automatic logic [SPACE_W-1:0] clamp(input logic [WIDE_W-1:0] value);
    return (value > WIDE_W'(SPACE_MAX)) ? SPACE_MAX : value[SPACE_W-1:0];
  endfunction

  function automatic logic [SPACE_W-1:0] larger(input logic [SPACE_W-1:0] a,
                                                input logic [SPACE_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [SPACE_W-1:0] less_two(input logic [SPACE_W-1:0] value);
    return (value > SPACE_W'(2)) ? value - SPACE_W'(2) : '0;
  endfunction

  // CLAMPED REGISTER VALUES
  logic [SPACE_W-1:0] rcd;
  logic [SPACE_W-1:0] rp;
  logic [SPACE_W-1:0] ras;
  logic [SPACE_W-1:0] rc;
  logic [SPACE_W-1:0] rc_less_rp;
  logic [SPACE_W-1:0] rrefd;
  logic [SPACE_W-1:0] wr_pre;
  logic [SPACE_W-1:0] wtr_s;
  logic [SPACE_W-1:0] wtr_l;
  logic [SPACE_W-1:0] ccd_s;
  logic [SPACE_W-1:0] ccd_l;
  logic [SPACE_W-1:0] rtw;

  assign rcd            = clamp(WIDE_W'(cfg_timing.rcd));
  assign rp             = clamp(WIDE_W'(cfg_timing.rp));
  assign ras            = clamp(WIDE_W'(cfg_timing.ras));
  assign rc             = clamp(WIDE_W'(cfg_timing.rc));
  assign rrefd          = clamp(WIDE_W'(cfg_timing.rrefd));
  assign rc_less_rp     = (rc > rp) ? rc - rp : '0;
  assign wr_pre         = clamp(WIDE_W'(WRITE_LATENCY + 2) + WIDE_W'(cfg_timing.wr));
  assign wtr_s          = clamp(WIDE_W'(WRITE_LATENCY + 2) + WIDE_W'(cfg_timing.wtr_s));
  assign wtr_l          = clamp(WIDE_W'(WRITE_LATENCY + 2) + WIDE_W'(cfg_timing.wtr_l));
  assign ccd_s          = clamp(WIDE_W'(cfg_timing.ccd_s));
  assign ccd_l          = clamp(WIDE_W'(cfg_timing.ccd_l));
  assign rtw            = clamp(WIDE_W'(cfg_timing.rtw));

  // REGISTERED SPACINGS
  // The reset value is the longest of every spacing, so nothing issues early in the first cycle.
  hbc_sched_timing_t derived;

  always_comb begin
    derived.act_pre = larger(larger(ras, rc_less_rp), rcd);
    derived.wr_pre = wr_pre;
    derived.rp = rp;
    derived.rtp = clamp(WIDE_W'(cfg_timing.rtp));
    derived.act_window = larger(
      larger(
        clamp(WIDE_W'(cfg_timing.faw)), rcd
      ),
      larger(
        clamp(WIDE_W'(cfg_timing.rrd_s)), clamp(WIDE_W'(cfg_timing.rrd_l)))
    );
    derived.rcd_pending = (rcd > SPACE_W'(3));
    derived.rcd_clear = less_two(rcd);
    derived.rrd_s = clamp(WIDE_W'(cfg_timing.rrd_s));
    derived.rrd_l = clamp(WIDE_W'(cfg_timing.rrd_l));
    derived.ccd_s = ccd_s;
    derived.ccd_l = ccd_l;
    derived.ccd_any = larger(ccd_s, ccd_l);
    derived.wtr_s = wtr_s;
    derived.wtr_l = wtr_l;
    derived.wtr_any = larger(wtr_s, wtr_l);
    derived.wtr_s_soon = less_two(wtr_s);
    derived.wtr_l_soon = less_two(wtr_l);
    derived.wtr_any_soon = less_two(larger(wtr_s, wtr_l));
    derived.rtw = rtw;
    derived.rtw_soon = less_two(rtw);
    derived.rfcpb = cfg_timing.rfcpb;
    derived.rrefd = rrefd;
    derived.rfcab = cfg_timing.rfcab;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_timing <= '1;
    end else begin
      sched_timing <= derived;
    end
  end

  // AGE TICK
  // An entry is aged at its second tick, so the tick period is half the cap and an entry is aged
  // no later than age_cap + 1 cycles after its enqueue.
  logic [AGE_W-1:0] age_count_q;
  logic [AGE_W-1:0] age_period;

  assign age_period = {1'b0, cfg_sched.age_cap[AGE_W-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count_q <= '0;
      age_tick    <= 1'b0;
    end else begin
      age_tick <= (age_count_q == '0);
      if ((age_count_q == '0) || (age_count_q >= age_period)) begin
        age_count_q <= (age_period != '0) ? age_period - 1'b1 : '0;
      end else begin
        age_count_q <= age_count_q - 1'b1;
      end
    end
  end

  // RESET RECOVERY
  // The HBM is not reset with the block, so the first command waits out the longest programmable
  // spacing (tRFCab and tRFCpb up to 1,023 cycles) from before the reset. Only cycles with the
  // stack's PHY ready count, which can only lengthen the wait and lets the testbench follow it.
  logic [NUM_STACKS-1:0][RECOVER_W-1:0] recover_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_count_q <= '0;
      recovered       <= '0;
    end else begin
      for (int s = 0; s < NUM_STACKS; s++) begin
        if (!recovered[s] && phy_ready[s]) begin
          recover_count_q[s] <= recover_count_q[s] + 1'b1;
          recovered[s]       <= (recover_count_q[s] == '1);
        end
      end
    end
  end

endmodule
