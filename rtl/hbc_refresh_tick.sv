// Refresh tick generator shared by the pseudo-channels of one stack.
module hbc_refresh_tick
  import hbc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  hbc_refresh_cfg_t                     cfg_refresh,
    input  logic                                 phy_ready,
    input  logic                                 hot,
    output logic                                 tick,
    output logic             [PCS_PER_STACK-1:0] pace
);

  logic [15:0] count_q;
  logic [15:0] period_last;
  logic        running;

  assign running     = cfg_refresh.enable && phy_ready;
  assign period_last = (hot ? {1'b0, cfg_refresh.trefi[15:1]} : cfg_refresh.trefi) - 16'd1;

  // A count already past the end when the period halves ticks at once. Restarting it instead would
  // leave the stack up to three hot periods without a tick just after it needs the hot rate.
  assign tick        = running && (count_q >= period_last);

  // PERIOD COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!running || tick) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 16'd1;
    end
  end

  // REFRESH PACE
  // One pace pulse every sixteenth of the refresh interval, passed down a delay line so that each
  // PC of the stack takes it PACE_STRIDE cycles after the one before.
  localparam int unsigned PACE_W = 12;
  localparam int unsigned PACE_STRIDE = 3;
  localparam int unsigned DELAY_LEN = PACE_STRIDE * (PCS_PER_STACK - 1);

  logic [   PACE_W-1:0] pace_count_q;
  logic [   PACE_W-1:0] pace_last;
  logic                 pace_fire;
  logic [DELAY_LEN-1:0] pace_delay_q;

  assign pace_last = (hot ? {1'b0, cfg_refresh.trefi[15:5]} : cfg_refresh.trefi[15:4]) - 12'd1;
  assign pace_fire = running && (pace_count_q >= pace_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_count_q <= '0;
      pace_delay_q <= '0;
    end else begin
      if (!running || (pace_count_q >= pace_last)) begin
        pace_count_q <= '0;
      end else begin
        pace_count_q <= pace_count_q + 12'd1;
      end
      pace_delay_q <= {pace_delay_q[DELAY_LEN-2:0], pace_fire};
    end
  end

  always_comb begin
    pace[0] = pace_fire;
    for (int unsigned pc = 1; pc < PCS_PER_STACK; pc++) begin
      pace[pc] = pace_delay_q[PACE_STRIDE*pc-1];
    end
  end

endmodule
