// Register written only when enabled, clocked through an integrated clock gate in synthesis.
module hbc_gated_reg #(
    parameter int unsigned WIDTH = 1,
    parameter bit RESET = 1'b0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

`ifdef HBC_ICG_CELL

  logic gated_clk;

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

  if (RESET) begin : g_reset
    always_ff @(posedge gated_clk or negedge rst_n) begin
      if (!rst_n) begin
        q <= RESET_VALUE;
      end else begin
        q <= d;
      end
    end
  end else begin : g_plain
    always_ff @(posedge gated_clk) begin
      q <= d;
    end
  end

`else

  // Simulation and elaboration see an enable flop on the ungated clock. A behavioural gate
  // needs a latch, which the elaboration check forbids, and a gate built from edge-triggered
  // logic misses the enable of the first cycle after reset and any reset with no falling edge.
  if (RESET) begin : g_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        q <= RESET_VALUE;
      end else if (enable) begin
        q <= d;
      end
    end
  end else begin : g_plain
    always_ff @(posedge clk) begin
      if (enable) begin
        q <= d;
      end
    end
  end

`endif

endmodule
