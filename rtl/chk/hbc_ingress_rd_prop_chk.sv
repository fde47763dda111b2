// Port-level order and completion properties of the ingress read tracker.
module hbc_ingress_rd_prop_chk
  import hbc_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        axi_arvalid,
    input logic                                        axi_arready,
    input logic          [                   ID_W-1:0] axi_arid,
    input logic          [                        7:0] axi_arlen,
    input logic                                        axi_rvalid,
    input logic                                        axi_rready,
    input logic          [                   ID_W-1:0] axi_rid,
    input logic          [             AXI_DATA_W-1:0] axi_rdata,
    input logic          [                        1:0] axi_rresp,
    input logic                                        axi_rlast,
    input logic                                        map_rd_valid,
    input logic                                        map_rd_ready,
    input hbc_line_req_t                               map_rd_req,
    input logic                                        map_rd_err_valid,
    input logic          [                  TAG_W-1:0] map_rd_err_tag,
    input logic                                        ret_valid,
    input logic          [                  TAG_W-1:0] ret_tag,
    input logic          [                 LINE_W-1:0] ret_data,
    input logic          [$clog2(TRACKER_DEPTH+1)-1:0] free_count_q
);

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned OPEN_W = 8;  // 128 entries plus the bursts queued ahead of the tracker

  logic ar_fire;
  logic r_fire;
  logic req_fire;
  logic r_end;

  assign ar_fire  = axi_arvalid && axi_arready;
  assign r_fire   = axi_rvalid && axi_rready;
  assign req_fire = map_rd_valid && map_rd_ready;
  assign r_end    = r_fire && axi_rlast;

  // TAGS IN FLIGHT AT THE MAP
  logic [TRACKER_DEPTH-1:0] tag_busy_q;
  logic [TRACKER_DEPTH-1:0] tag_busy_next;

  always_comb begin
    tag_busy_next = tag_busy_q;
    if (ret_valid) begin
      tag_busy_next[ret_tag] = 1'b0;
    end
    if (map_rd_err_valid) begin
      tag_busy_next[map_rd_err_tag] = 1'b0;
    end
    if (req_fire) begin
      tag_busy_next[map_rd_req.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      tag_busy_q <= tag_busy_next;
    end
  end

  // OPEN BURSTS PER ID
  logic [NUM_IDS-1:0][OPEN_W-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if ((ar_fire && axi_arid == ID_W'(i)) != (r_end && axi_rid == ID_W'(i))) begin
          open_q[i] <= (ar_fire && axi_arid == ID_W'(i)) ? open_q[i] + 1'b1 : open_q[i] - 1'b1;
        end
      end
    end
  end

  // WATCH CHOICE
  // In formal the choice is left undriven, so the solver may watch any burst.
  logic pick;

`ifdef FORMAL
`else
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 16'hace1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  assign pick = lfsr_q[0];
`endif

  // WATCHED BURST
  logic              watch_q;
  logic [  ID_W-1:0] watch_id_q;
  logic [       7:0] watch_len_q;
  logic [OPEN_W-1:0] watch_ahead_q;  // same-ID bursts still open ahead of it
  logic [       7:0] watch_beats_q;
  logic              watch_start;
  logic              own_beat;
  logic              ahead_end;
  logic              waited_q;  // a same-ID burst ahead of the watched one has ended

  assign watch_start = ar_fire && !watch_q && pick;
  assign own_beat    = watch_q && r_fire && (axi_rid == watch_id_q) && (watch_ahead_q == '0);
  assign ahead_end   = watch_q && r_end && (axi_rid == watch_id_q) && (watch_ahead_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q       <= 1'b0;
      watch_id_q    <= '0;
      watch_len_q   <= '0;
      watch_ahead_q <= '0;
      watch_beats_q <= '0;
      waited_q      <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_q       <= 1'b1;
        watch_id_q    <= axi_arid;
        watch_len_q   <= axi_arlen;
        watch_ahead_q <= open_q[axi_arid] - OPEN_W'(r_end && axi_rid == axi_arid);
        watch_beats_q <= '0;
        waited_q      <= 1'b0;
      end else begin
        if (ahead_end) begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
          waited_q      <= 1'b1;
        end
        if (own_beat) begin
          watch_beats_q <= watch_beats_q + 1'b1;
          if (axi_rlast) begin
            watch_q <= 1'b0;
          end
        end
      end
    end
  end

  // LINE MARKER
  // With legal full-line bursts only, the lines of the watched burst are the
  // line requests numbered from the lines accepted before it. The formal
  // environment returns bit 0 of their data set and of every other line
  // clear, so a marked beat can be traced to the watched burst.
  logic marked_beat;
  logic marker_ok;
  logic marker_seen;

`ifdef HBC_FV_LINE_MARK
  localparam int unsigned LINE_COUNT_W = 16;

  logic [ LINE_COUNT_W-1:0] lines_in_q;
  logic [ LINE_COUNT_W-1:0] lines_out_q;
  logic [ LINE_COUNT_W-1:0] watch_first_q;
  logic [TRACKER_DEPTH-1:0] watch_tags_q;
  logic [ LINE_COUNT_W-1:0] line_rank;

  assign line_rank = lines_out_q - watch_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_in_q    <= '0;
      lines_out_q   <= '0;
      watch_first_q <= '0;
      watch_tags_q  <= '0;
    end else begin
      if (ar_fire) begin
        lines_in_q <= lines_in_q + LINE_COUNT_W'(axi_arlen) + 1'b1;
      end
      if (req_fire) begin
        lines_out_q <= lines_out_q + 1'b1;
      end
      if (watch_start) begin
        watch_first_q <= lines_in_q;
        watch_tags_q  <= '0;
      end else if (req_fire && watch_q && line_rank <= LINE_COUNT_W'(watch_len_q)) begin
        watch_tags_q[map_rd_req.tag] <= 1'b1;
      end
    end
  end

  line_marker :
  assume property (@(posedge clk) disable iff (!rst_n)
      !ret_valid || (ret_data[0] == watch_tags_q[ret_tag]));

  assign marked_beat = r_fire && axi_rdata[0] && (axi_rresp == 2'b00);
  assign marker_ok   = !marked_beat || (watch_q && axi_rid == watch_id_q && watch_ahead_q == '0);
  assign marker_seen = !(own_beat && axi_rresp == 2'b00) || axi_rdata[0];
`else
  logic unused_marker;

  assign unused_marker = ^{axi_rdata[0], ret_data[0], axi_rresp};
  assign marked_beat = 1'b0;
  assign marker_ok = 1'b1;
  assign marker_seen = 1'b1;
`endif

  logic unused_fields;

  assign unused_fields = ^{axi_rdata[AXI_DATA_W-1:1], ret_data[LINE_W-1:1], map_rd_req.is_write,
                           map_rd_req.line};

  // MAP SIDE ENVIRONMENT
  return_live :
  assume property (@(posedge clk) disable iff (!rst_n) !ret_valid || tag_busy_q[ret_tag]);
  error_live :
  assume property (@(posedge clk) disable iff (!rst_n)
      !map_rd_err_valid || tag_busy_q[map_rd_err_tag]);
  one_completion :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(ret_valid && map_rd_err_valid && ret_tag == map_rd_err_tag));

  // PROPERTIES
  tag_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !req_fire || !tag_busy_q[map_rd_req.tag]);
  no_invented_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !axi_rvalid || open_q[axi_rid] != '0);
  burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_beat || (axi_rlast == (watch_beats_q == watch_len_q)));
  id_order :
  assert property (@(posedge clk) disable iff (!rst_n) marker_ok);
  own_data :
  assert property (@(posedge clk) disable iff (!rst_n) marker_seen);
  free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q <= ($clog2(
      TRACKER_DEPTH + 1
  ))'(TRACKER_DEPTH));


  // REACHABILITY
  beat_after_same_id :
  cover property (@(posedge clk) disable iff (!rst_n) own_beat && waited_q && marked_beat);
  last_after_same_id :
  cover property (@(posedge clk) disable iff (!rst_n) own_beat && waited_q && axi_rlast);

endmodule

bind hbc_ingress_rd hbc_ingress_rd_prop_chk #(.ID_W(ID_W)) prop (.*);
