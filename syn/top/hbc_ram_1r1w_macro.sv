// Synthesis view of the RAM wrapper: the array becomes one memory macro per instance.
module hbc_ram_1r1w #(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned WIDTH = 512,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data
);

  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned MACRO_WIDTH  = 576;

  logic [MACRO_WIDTH-1:0] macro_rd_data;

  hbc_ram_macro u_macro (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(MACRO_ADDR_W'(wr_addr)),
    .wr_data(MACRO_WIDTH'(wr_data)),
    .rd_en  (rd_en),
    .rd_addr(MACRO_ADDR_W'(rd_addr)),
    .rd_data(macro_rd_data)
  );

  assign rd_data = macro_rd_data[WIDTH-1:0];

endmodule
