// Comparison of the gated register against its netlist, which clocks it through the clock gate cell.
`timescale 1ns / 10ps
module hbc_gate_gated_reg_tb;

  localparam int CYCLES = 100000;
  localparam int WIDTH = 4;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             enable;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] rtl_q, gate_q;

  int unsigned mismatches = 0;
  int unsigned writes = 0;
  int unsigned resets = 0;

  always #5 clk = ~clk;

  hbc_gated_reg #(
      .WIDTH      (WIDTH),
      .RESET      (1'b1),
      .RESET_VALUE(4'hA)
  ) u_rtl (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .d     (d),
      .q     (rtl_q)
  );

  hbc_gated_reg_gate u_gate (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .d     (d),
      .q     (gate_q)
  );

  // COMPARE
  task automatic compare(string where);
    if (rtl_q !== gate_q) begin
      mismatches++;
      if (mismatches <= 10) $display("mismatch %s at %0t: q %h/%h", where, $time, rtl_q, gate_q);
    end
  endtask

  // STIMULUS
  // Reset is asserted at random in either clock phase, also while the gate's latch is closed, but
  // never on a clock edge, where the order of the two is a race in both models.
  initial begin
    rst_n = 1'b0;
    enable = 1'b0;
    d = '0;
    #23 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      compare("after edge");
      if ($urandom_range(499) == 0) begin
        #($urandom_range(3) + 1 + 5 * $urandom_range(1)) rst_n = 1'b0;
        resets++;
        #0.5 compare("in reset");
        repeat ($urandom_range(2) + 1) @(negedge clk);
        #2 rst_n = 1'b1;
        @(negedge clk);
      end
      enable = $urandom_range(3) == 0;
      d = WIDTH'($urandom);
      writes += int'(enable && d != rtl_q);
      #4 compare("before edge");
    end
    if (mismatches == 0 && writes > 1000 && resets > 50) begin
      $display("PASS gate.gated_reg_compare writes=%0d resets=%0d", writes, resets);
    end else begin
      $display("FAIL gate.gated_reg_compare mismatches=%0d writes=%0d resets=%0d", mismatches, writes, resets);
    end
    $finish;
  end

endmodule
