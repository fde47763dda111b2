// Port and read data assertions of one RAM wrapper, against a model of its words.
module hbc_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data
);

  // The wrapper has no reset, so the model starts empty and follows the ports from the first
  // edge, as the array does. Its ports are random at that edge, before the reset of their drivers
  // takes hold, so the port rule is checked from the second edge on.
  logic             started;
  logic [DEPTH-1:0] written;
  logic             expect_valid;
  logic             hold_valid;
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] last_data;
  logic [WIDTH-1:0] model        [DEPTH];
  logic             collision;

  assign collision = rd_en && wr_en && (rd_addr == wr_addr);

  // WORD MODEL
  initial begin
    started      = 1'b0;
    written      = '0;
    expect_valid = 1'b0;
    hold_valid   = 1'b0;
  end

  always @(posedge clk) begin
    started    <= 1'b1;
    hold_valid <= !rd_en;
    last_data  <= rd_data;
    if (rd_en) begin
      expect_valid <= written[rd_addr] && !collision;
      expect_data  <= model[rd_addr];
    end
    if (wr_en) begin
      written[wr_addr] <= 1'b1;
      model[wr_addr]   <= wr_data;
    end
  end

  // PORTS
  // The layout view's macros leave a read of the word written in the same cycle undefined.
  a_no_collision :
  assert property (@(posedge clk) disable iff (!started) !collision);

  // READ DATA
  a_read_data :
  assert property (@(posedge clk) !expect_valid || (rd_data == expect_data));

  a_read_held :
  assert property (@(posedge clk) !hold_valid || (rd_data == last_data));

endmodule

bind hbc_ram_1r1w hbc_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) chk (.*);
