// Read tracker invariants of hbc_ingress_rd.
module hbc_ingress_rd_chk
  import hbc_pkg::*;
#(
    parameter int unsigned ID_W        = 8,
    parameter int unsigned ENTRY_BEATS = 256,
    parameter int unsigned R_DEPTH     = 4
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic          [          TRACKER_DEPTH-1:0]           valid_q,
    input logic          [          TRACKER_DEPTH-1:0]           landed_q,
    input logic          [          TRACKER_DEPTH-1:0]           head_q,
    input logic          [          TRACKER_DEPTH-1:0]           tail_q,
    input logic          [          TRACKER_DEPTH-1:0][ID_W-1:0] id_q,
    input logic          [$clog2(TRACKER_DEPTH+1)-1:0]           free_count_q,
    input logic                                                  alloc_fire,
    input logic          [          TRACKER_DEPTH-1:0]           alloc_onehot,
    input logic          [          TRACKER_DEPTH-1:0]           tail_hit,
    input logic          [          TRACKER_DEPTH-1:0]           sel_onehot,
    input logic          [          TRACKER_DEPTH-1:0]           ready_vec,
    input logic          [          TRACKER_DEPTH-1:0]           succ_now,
    input logic          [          TRACKER_DEPTH-1:0]           gone_q,
    input logic                                                  axi_rvalid,
    input logic                                                  axi_rready,
    input logic          [                   ID_W-1:0]           spl_id_q,
    input logic                                                  spl_valid_q,
    input logic                                                  s3_valid_q,
    input logic                                                  r_push_ready,
    input logic                                                  map_rd_valid,
    input hbc_line_req_t                                         map_rd_req,
    input logic                                                  ret_valid,
    input logic          [                  TAG_W-1:0]           ret_tag,
    input logic                                                  map_rd_err_valid,
    input logic          [                  TAG_W-1:0]           map_rd_err_tag
);

  localparam int unsigned COUNT_W = $clog2(TRACKER_DEPTH + 1);

  logic [COUNT_W-1:0] used;
  logic [COUNT_W-1:0] id_turns;
  logic               occupancy_ok;
  logic               select_ok;
  logic               ready_ok;
  logic               succ_ok;
  logic               unused_request;

  assign unused_request = ^{map_rd_req.line, map_rd_req.is_write};

  // An entry has its turn when it is head, or when its predecessor retires
  // in this cycle; the retiring entry itself no longer counts.
  always_comb begin
    used     = '0;
    id_turns = '0;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      used = used + COUNT_W'(valid_q[e]);
      id_turns = id_turns + COUNT_W'(valid_q[e] && !gone_q[e] && (head_q[e] || succ_now[e])
                                     && id_q[e] == spl_id_q);
    end
  end

  assign occupancy_ok = (COUNT_W + 1)'(free_count_q) + (COUNT_W + 1)'(used)
                      <= (COUNT_W + 1)'(TRACKER_DEPTH);
  assign select_ok = $onehot0(sel_onehot) && ((sel_onehot & ~ready_vec) == '0);
  assign ready_ok = (ready_vec & ~(valid_q & landed_q & (head_q | succ_now) & ~gone_q)) == '0;
  assign succ_ok = $onehot0(succ_now) && ((succ_now & (head_q | ~valid_q)) == '0);

  // OCCUPANCY
  occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_ok);
  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> $onehot(alloc_onehot));
  alloc_needs_burst :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> spl_valid_q);

  // SAME-ID CHAIN
  one_tail_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> $onehot0(tail_hit));
  one_turn_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> id_turns <= COUNT_W'(1));
  tail_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q & ~valid_q) == '0);
  head_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (head_q & ~valid_q) == '0);
  select_from_ready :
  assert property (@(posedge clk) disable iff (!rst_n) select_ok);
  ready_needs_turn :
  assert property (@(posedge clk) disable iff (!rst_n) ready_ok);
  one_successor :
  assert property (@(posedge clk) disable iff (!rst_n) succ_ok);

  // R QUEUE CREDITS
  r_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> r_push_ready);

  // R PICK WAIT
  // The scan start never passes a ready entry, so it waits for at most one run
  // of every other slot. The beat bound adds the R_DEPTH beats that were
  // picked before it became ready.
  localparam int unsigned RUN_BOUND = TRACKER_DEPTH - 1;
  localparam int unsigned BEAT_BOUND = (TRACKER_DEPTH - 1) * ENTRY_BEATS + R_DEPTH;
  localparam int unsigned RUN_W = $clog2(RUN_BOUND + 2);
  localparam int unsigned WAIT_W = $clog2(BEAT_BOUND + 2);

  logic                                 r_fire;
  logic                                 pick_fire;
  logic                                 run_start;
  logic [TRACKER_DEPTH-1:0]             last_pick_q;
  logic [TRACKER_DEPTH-1:0][ RUN_W-1:0] wait_runs_q;
  logic [TRACKER_DEPTH-1:0][WAIT_W-1:0] wait_beats_q;
  logic                                 runs_ok;
  logic                                 beats_ok;

  assign r_fire    = axi_rvalid && axi_rready;
  assign pick_fire = (sel_onehot != '0);
  assign run_start = pick_fire && (sel_onehot != last_pick_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q  <= '0;
      wait_runs_q  <= '0;
      wait_beats_q <= '0;
    end else begin
      if (pick_fire) begin
        last_pick_q <= sel_onehot;
      end
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        if (!ready_vec[e] || sel_onehot[e]) begin
          wait_runs_q[e]  <= '0;
          wait_beats_q[e] <= '0;
        end else begin
          if (run_start && wait_runs_q[e] <= RUN_W'(RUN_BOUND)) begin
            wait_runs_q[e] <= wait_runs_q[e] + 1'b1;
          end
          if (r_fire && wait_beats_q[e] <= WAIT_W'(BEAT_BOUND)) begin
            wait_beats_q[e] <= wait_beats_q[e] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    runs_ok  = 1'b1;
    beats_ok = 1'b1;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      runs_ok  = runs_ok && (wait_runs_q[e] <= RUN_W'(RUN_BOUND));
      beats_ok = beats_ok && (wait_beats_q[e] <= WAIT_W'(BEAT_BOUND));
    end
  end

  pick_wait_runs :
  assert property (@(posedge clk) disable iff (!rst_n) runs_ok);
  pick_wait_beats :
  assert property (@(posedge clk) disable iff (!rst_n) beats_ok);

  // AGE AT THE PICK
  // Allocation numbers exist only to show that a ready entry can lose the pick
  // to a younger one.
  logic [TRACKER_DEPTH-1:0][31:0] alloc_no_q;
  logic [             31:0]       alloc_count_q;
  logic [             31:0]       pick_no;
  logic                           older_waits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_no_q    <= '0;
      alloc_count_q <= '0;
    end else if (alloc_fire) begin
      alloc_count_q <= alloc_count_q + 1'b1;
      for (int e = 0; e < TRACKER_DEPTH; e++) begin
        if (alloc_onehot[e]) begin
          alloc_no_q[e] <= alloc_count_q;
        end
      end
    end
  end

  always_comb begin
    pick_no     = '0;
    older_waits = 1'b0;
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      if (sel_onehot[e]) begin
        pick_no = pick_no | alloc_no_q[e];
      end
    end
    for (int e = 0; e < TRACKER_DEPTH; e++) begin
      older_waits = older_waits || (ready_vec[e] && !sel_onehot[e] && alloc_no_q[e] < pick_no);
    end
  end

  cov_pick_past_older :
  cover property (@(posedge clk) disable iff (!rst_n) pick_fire && older_waits);

  // MAP SIDE
  request_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rd_valid |-> valid_q[map_rd_req.tag] && !landed_q[map_rd_req.tag]);
  return_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> valid_q[ret_tag] && !landed_q[ret_tag]);
  error_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rd_err_valid |-> valid_q[map_rd_err_tag] && !landed_q[map_rd_err_tag]);
  one_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && map_rd_err_valid |-> ret_tag != map_rd_err_tag);

endmodule

bind hbc_ingress_rd hbc_ingress_rd_chk #(
    .ID_W       (ID_W),
    .ENTRY_BEATS(1 << SEG_BEATS_W),
    .R_DEPTH    (R_DEPTH)
) chk (.*);
