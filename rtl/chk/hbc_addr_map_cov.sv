// Cover points of one address map pipeline.
module hbc_addr_map_cov
  import hbc_pkg::*;
#(
    parameter bit MIGRATION = 1'b0,
    parameter bit HAS_DATA = 1'b1,
    localparam int unsigned ENTRY_W = $bits(hbc_table_entry_t),
    localparam int unsigned LOOKUP_W = 1 + TAG_W + REGION_W + BUCKET_W + BOFF_W + 1 + 2 * ENTRY_W
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  valid_s3_q,
    input logic                                                  stage4_hold,
    input logic                                                  s2_advance,
    input logic                                                  reread_s3,
    input logic                                                  s3_leave,
    input logic                                                  choose_staging,
    input logic             [   REGION_W-1:0]                    read_region,
    input logic             [   BUCKET_W-1:0]                    read_bucket,
    input logic             [   LOOKUP_W-1:0]                    lookup_s3_q,
    input hbc_region_cfg_t  [NUM_REGIONS-1:0]                    cfg_region,
    input hbc_table_entry_t [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table
);

  // HOLD ON THE MOVING LINES
  if (!MIGRATION && HAS_DATA) begin : g_write
    cov_hold_stalls_write :
    cover property (@(posedge clk) disable iff (!rst_n) valid_s3_q && stage4_hold);
  end else if (!MIGRATION) begin : g_read
    cov_hold_stalls_read :
    cover property (@(posedge clk) disable iff (!rst_n) valid_s3_q && stage4_hold);
  end

  // REREAD ACROSS A TABLE SWAP
  // A waiting request whose reread finds a new current entry, and which then leaves with its
  // current entry, is the case in which a request without the reread would leave misplaced. The
  // point is disabled in reset because the flops start from random values.
  if (!MIGRATION) begin : g_reread
    hbc_table_entry_t held_cur_entry;
    logic             table_changed;
    logic             stale_seen_q;

    assign held_cur_entry = hbc_table_entry_t'(lookup_s3_q[2*ENTRY_W-1:ENTRY_W]);
    assign table_changed  = cfg_region[read_region].enable &&
        (cfg_cur_table[read_region][read_bucket] != held_cur_entry);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_seen_q <= 1'b0;
      end else if (s2_advance) begin
        stale_seen_q <= 1'b0;
      end else if (reread_s3 && table_changed) begin
        stale_seen_q <= 1'b1;
      end
    end

    cov_reread_at_swap :
    cover property (@(posedge clk) disable iff (!rst_n)
        s3_leave && stale_seen_q && !choose_staging);
  end

endmodule

bind hbc_addr_map hbc_addr_map_cov #(
    .MIGRATION(MIGRATION),
    .HAS_DATA (HAS_DATA)
) cov (.*);
