// Cover points across the host ports of the top level.
module hbc_top_cov
  import hbc_pkg::*;
(
    input logic clk
);

  logic rst_n;

  assign rst_n = hbc_top.rst_core_n;

  // SAME-CYCLE READ AND WRITE ON THE MOVING LINES
  logic [NUM_PORTS-1:0] rd_held;
  logic [NUM_PORTS-1:0] wr_held;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_held
    assign rd_held[port] = hbc_top.g_port[port].g_map[0].u_addr_map.valid_s3_q
                        && hbc_top.g_port[port].g_map[0].u_addr_map.stage4_hold;
    assign wr_held[port] = hbc_top.g_port[port].g_map[1].u_addr_map.valid_s3_q
                        && hbc_top.g_port[port].g_map[1].u_addr_map.stage4_hold;
  end

  cov_same_cycle_rw_hold :
  cover property (@(posedge clk) disable iff (!rst_n) (rd_held != '0) && (wr_held != '0));

endmodule

bind hbc_top hbc_top_cov cov (.*);
