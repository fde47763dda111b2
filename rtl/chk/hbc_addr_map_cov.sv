// Cover points of one address map pipeline.
module hbc_addr_map_cov
  import hbc_pkg::*;
#(
    parameter bit MIGRATION = 1'b0,
    parameter bit HAS_DATA  = 1'b1
) (
    input logic clk,
    input logic valid_s3_q,
    input logic stage4_hold
);

  // HOLD ON THE MOVING LINES
  if (!MIGRATION && HAS_DATA) begin : g_write
    cov_hold_stalls_write :
    cover property (@(posedge clk) valid_s3_q && stage4_hold);
  end else if (!MIGRATION) begin : g_read
    cov_hold_stalls_read :
    cover property (@(posedge clk) valid_s3_q && stage4_hold);
  end

endmodule

bind hbc_addr_map hbc_addr_map_cov #(
    .MIGRATION(MIGRATION),
    .HAS_DATA (HAS_DATA)
) cov (
    .*
);
