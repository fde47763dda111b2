// Refresh tick generator shared by the pseudo-channels of one stack.
module hbc_refresh_tick
  import hbc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  hbc_refresh_cfg_t cfg_refresh,
    input  logic             phy_ready,
    input  logic             hot,
    output logic             tick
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

endmodule
