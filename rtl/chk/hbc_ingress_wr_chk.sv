// Burst record invariants of hbc_ingress_wr.
module hbc_ingress_wr_chk
  import hbc_pkg::*;
  import hbc_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [WR_BURSTS-1:0] rec_wdone_q,
    input logic [WR_BURSTS-1:0][LINES_W-1:0] rec_left_q,
    input logic [WR_BURST_W-1:0] rec_head_q,
    input logic [WR_BURST_W-1:0] rec_tail_q,
    input logic [WR_BURST_W:0] rec_count_q,
    input logic [WR_BURSTS-1:0][$clog2(
NUM_STACKS+3
)-1:0] adm_count,  // stacks, error completion and revoke
    input logic dec_take,
    input logic b_load,
    input logic spl_valid_q,
    input logic [WR_BURST_W-1:0] spl_tag_q,
    input logic map_wr_valid,
    input hbc_line_req_t map_wr_req,
    input logic map_wr_err_valid,
    input logic [TAG_W-1:0] map_wr_err_tag,
    input logic [NUM_STACKS-1:0] adm_wr_valid,
    input logic [NUM_STACKS-1:0][TAG_W-1:0] adm_wr_tag
);

  localparam int unsigned BURSTS = WR_BURSTS;
  localparam int unsigned BURST_W = WR_BURST_W;

  logic [BURSTS-1:0] live;
  logic              unused_request;

  assign unused_request = ^{map_wr_req.line, map_wr_req.is_write};

  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      live[b] = (BURST_W + 1)'(BURST_W'(BURST_W'(b) - rec_head_q)) < rec_count_q
              || rec_count_q == (BURST_W + 1)'(BURSTS);
    end
  end

  // RECORD RING
  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rec_count_q <= (BURST_W + 1)'(BURSTS));
  ring_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      BURST_W'(rec_head_q + BURST_W'(rec_count_q)) == rec_tail_q);
  no_alloc_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_take |-> rec_count_q != (BURST_W + 1)'(BURSTS));
  b_only_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_load |-> rec_wdone_q[rec_head_q] && rec_left_q[rec_head_q] == '0 && rec_count_q != '0);
  splitter_record_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_valid_q |-> live[spl_tag_q] && !rec_wdone_q[spl_tag_q]);

  // MAP SIDE
  request_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_wr_valid |-> map_wr_req.tag < TAG_W'(BURSTS) && live[map_wr_req.tag[BURST_W-1:0]]);
  error_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_wr_err_valid |-> map_wr_err_tag < TAG_W'(BURSTS) && live[map_wr_err_tag[BURST_W-1:0]]);

  for (genvar s = 0; s < NUM_STACKS; s++) begin : g_stack
    admit_tag_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_wr_valid[s] |-> adm_wr_tag[s] < TAG_W'(BURSTS) && live[adm_wr_tag[s][BURST_W-1:0]]);
  end

  for (genvar b = 0; b < BURSTS; b++) begin : g_burst
    no_extra_admission :
    assert property (@(posedge clk) disable iff (!rst_n) LINES_W'(adm_count[b]) <= rec_left_q[b]);
  end

endmodule

bind hbc_ingress_wr hbc_ingress_wr_chk chk (.*);
