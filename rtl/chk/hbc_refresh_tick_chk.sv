// Bound assertions for the refresh tick generator of one stack.
module hbc_refresh_tick_chk
  import hbc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input hbc_refresh_cfg_t cfg_refresh,
    input logic             phy_ready,
    input logic             hot,
    input logic             tick
);

  logic        running;
  logic        period_legal;
  logic [16:0] since_q;  // cycles since the last tick or the start
  logic [16:0] cold_last;
  logic [16:0] hot_last;
  logic [16:0] period_last;

  assign running      = cfg_refresh.enable && phy_ready;
  assign period_legal = cfg_refresh.trefi >= 16'd2;
  assign cold_last    = {1'b0, cfg_refresh.trefi} - 17'd1;
  assign hot_last     = {2'b0, cfg_refresh.trefi[15:1]} - 17'd1;
  assign period_last  = hot ? hot_last : cold_last;

  // CYCLES SINCE THE LAST TICK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (!running || tick) begin
      since_q <= '0;
    end else if (since_q != '1) begin
      since_q <= since_q + 17'd1;
    end
  end

  a_config_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cfg_refresh
  ) && !$isunknown(
      hot
  ));

  a_tick_running :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> running);

  a_tick_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) tick && period_legal |-> since_q >= period_last);

  a_cold_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && period_legal && !hot && (since_q >= cold_last) |-> tick);

  // A stack that turns hot with more than a hot period gone ticks in its first hot cycle.
  a_hot_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && period_legal && hot && (since_q >= hot_last) |-> tick);

endmodule

bind hbc_refresh_tick hbc_refresh_tick_chk chk (.*);
