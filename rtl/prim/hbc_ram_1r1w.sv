// One-read one-write RAM wrapper with a registered read port.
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

  // STORAGE
  // The array carries no reset, as a RAM macro would not; a read of an
  // address never written returns whatever the array holds.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  // READ PORT
  // A read and a write to one address in the same cycle return the old data.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_q[rd_addr];
    end
  end

endmodule
