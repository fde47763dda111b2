// Layout view of the RAM wrapper, built from the ASAP7 platform's register-file macros.
module hbc_ram_1r1w #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // The flow refuses a flop array above this size, so larger arrays go to macros.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;

  localparam int unsigned DEEP_DEPTH = 128;
  localparam int unsigned DEEP_WIDTH = 64;
  localparam int unsigned DEEP_ADDR_W = 7;
  localparam int unsigned SHALLOW_DEPTH = 32;
  localparam int unsigned SHALLOW_WIDTH = 46;
  localparam int unsigned SHALLOW_ADDR_W = 5;

  if (USE_MACRO && DEPTH > DEEP_DEPTH) begin : g_no_macro
    $error("hbc_ram_1r1w: no macro holds %0d words", DEPTH);
  end

  if (USE_MACRO && DEPTH > SHALLOW_DEPTH) begin : g_deep
    // 128 x 64 MACRO COLUMNS
    localparam int unsigned COLUMNS = (WIDTH + DEEP_WIDTH - 1) / DEEP_WIDTH;

    logic [COLUMNS*DEEP_WIDTH-1:0] column_wr_data;
    logic [COLUMNS*DEEP_WIDTH-1:0] column_rd_data;

    assign column_wr_data = (COLUMNS * DEEP_WIDTH)'(wr_data);
    assign rd_data        = column_rd_data[WIDTH-1:0];

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (DEEP_ADDR_W'(rd_addr)),
          .rdata_out(column_rd_data[c*DEEP_WIDTH+:DEEP_WIDTH]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (DEEP_ADDR_W'(wr_addr)),
          .wdata_in (column_wr_data[c*DEEP_WIDTH+:DEEP_WIDTH]),
          .wmask_in ({DEEP_WIDTH{1'b1}})
      );
    end
  end else if (USE_MACRO) begin : g_shallow
    // 32 x 46 MACRO COLUMNS
    localparam int unsigned COLUMNS = (WIDTH + SHALLOW_WIDTH - 1) / SHALLOW_WIDTH;

    logic [COLUMNS*SHALLOW_WIDTH-1:0] column_wr_data;
    logic [COLUMNS*SHALLOW_WIDTH-1:0] column_rd_data;

    assign column_wr_data = (COLUMNS * SHALLOW_WIDTH)'(wr_data);
    assign rd_data        = column_rd_data[WIDTH-1:0];

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (SHALLOW_ADDR_W'(rd_addr)),
          .rdata_out(column_rd_data[c*SHALLOW_WIDTH+:SHALLOW_WIDTH]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (SHALLOW_ADDR_W'(wr_addr)),
          .wdata_in (column_wr_data[c*SHALLOW_WIDTH+:SHALLOW_WIDTH]),
          .wmask_in ({SHALLOW_WIDTH{1'b1}})
      );
    end
  end else begin : g_flops
    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

endmodule
