// Comparison of the refresh tick generator against its own netlist on the generated cell models.
`timescale 1ns / 10ps
module hbc_gate_tick_tb;
  import hbc_pkg::*;

  localparam int CYCLES = 200000;

  logic              clk = 1'b0;
  logic              rst_n;
  hbc_refresh_cfg_t  cfg_refresh;
  logic              phy_ready;
  logic              hot;
  logic              rtl_tick, gate_tick;
  logic [PCS_PER_STACK-1:0] rtl_pace, gate_pace;

  int unsigned mismatches = 0;
  int unsigned ticks = 0;
  int unsigned paces = 0;
  int unsigned resets = 0;

  always #5 clk = ~clk;

  hbc_refresh_tick u_rtl (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_refresh(cfg_refresh),
      .phy_ready  (phy_ready),
      .hot        (hot),
      .tick       (rtl_tick),
      .pace       (rtl_pace)
  );

  hbc_refresh_tick_gate u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_refresh(cfg_refresh),
      .phy_ready  (phy_ready),
      .hot        (hot),
      .tick       (gate_tick),
      .pace       (gate_pace)
  );

  // COMPARE
  task automatic compare(string where);
    if (rtl_tick !== gate_tick || rtl_pace !== gate_pace) begin
      mismatches++;
      if (mismatches <= 10) begin
        $display("mismatch %s at %0t: tick %b/%b pace %h/%h", where, $time, rtl_tick, gate_tick, rtl_pace,
                 gate_pace);
      end
    end
  endtask

  // STIMULUS
  // Short refresh periods make the counters wrap often, and reset is asserted in either clock phase
  // at random so the asynchronous clear is exercised mid-count. It never changes on a clock edge,
  // where the order of the two is a race in both models.
  initial begin
    rst_n = 1'b0;
    cfg_refresh = '0;
    phy_ready = 1'b0;
    hot = 1'b0;
    #23 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      compare("after edge");
      if ($urandom_range(999) == 0) begin
        #($urandom_range(3) + 1 + 5 * $urandom_range(1)) rst_n = 1'b0;
        resets++;
        #0.5 compare("in reset");
        repeat ($urandom_range(2) + 1) @(negedge clk);
        #2 rst_n = 1'b1;
        @(negedge clk);
      end
      if ($urandom_range(499) == 0) begin
        cfg_refresh.trefi = 16'($urandom_range(200, 16));
        cfg_refresh.postpone_limit = 4'($urandom);
        cfg_refresh.pullin_limit = 4'($urandom);
      end
      cfg_refresh.enable = $urandom_range(99) != 0;
      if ($urandom_range(19) == 0) phy_ready = $urandom_range(9) != 0;
      if ($urandom_range(199) == 0) hot = ~hot;
      if ($urandom_range(9999) == 0) cfg_refresh.trefi = 16'($urandom);
      #4 compare("before edge");
      ticks += int'(rtl_tick);
      paces += int'(|rtl_pace);
    end
    if (mismatches == 0 && ticks > 100 && paces > 100 && resets > 50) begin
      $display("PASS gate.tick_compare ticks=%0d paces=%0d resets=%0d", ticks, paces, resets);
    end else begin
      $display("FAIL gate.tick_compare mismatches=%0d ticks=%0d paces=%0d resets=%0d", mismatches, ticks, paces,
               resets);
    end
    $finish;
  end

endmodule
