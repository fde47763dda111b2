// Black box for a 1R1W memory macro of up to 128 words of 576 bits.
(* blackbox *)
module hbc_ram_macro (
  input  logic         clk,
  input  logic         wr_en,
  input  logic [6:0]   wr_addr,
  input  logic [575:0] wr_data,
  input  logic         rd_en,
  input  logic [6:0]   rd_addr,
  output logic [575:0] rd_data
);
endmodule
