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
  assign tick        = running && (count_q == period_last);

  // PERIOD COUNTER
  // A count already past the end when the period halves restarts without a tick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!running || (count_q >= period_last)) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 16'd1;
    end
  end

endmodule
