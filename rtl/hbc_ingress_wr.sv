// Host ingress write path: W join, line merge, burst records and B order.
module hbc_ingress_wr
  import hbc_pkg::*;
  import hbc_ingress_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned ID_W    = 8
) (
    input logic clk,
    input logic rst_n,
    input logic axi_awvalid,
    output logic axi_awready,
    input logic [ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_wvalid,
    output logic axi_wready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic axi_bvalid,
    input logic axi_bready,
    output logic [ID_W-1:0] axi_bid,
    output logic [1:0] axi_bresp,
    input hbc_extent_t [HOST_GRANULES-1:0] cfg_extent,
    input hbc_owner_t [DEV_GRANULES-1:0] cfg_owner,
    input logic iso_hold,  // extent or owner write pending
    output logic map_wr_valid,
    input logic map_wr_ready,
    output hbc_line_req_t map_wr_req,
    output hbc_wline_t map_wr_line,
    input logic map_wr_err_valid,
    input logic [TAG_W-1:0] map_wr_err_tag,
    input logic [NUM_STACKS-1:0] adm_wr_valid,
    input logic [NUM_STACKS-1:0][TAG_W-1:0] adm_wr_tag,
    output hbc_err_event_t burst_err,  // protocol or isolation
    input logic burst_err_taken,
    output hbc_err_event_t line_err,  // revoked line or error completion
    input logic line_err_taken,
    output logic line_exit,
    output logic evt_line
);

  localparam int unsigned BURSTS = WR_BURSTS;
  localparam int unsigned BURST_W = WR_BURST_W;
  localparam int unsigned BCOUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned AW_W = ID_W + AXI_ADDR_W + 8 + 3 + 2;
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned W_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned ADM_SRCS = NUM_STACKS + 2;
  localparam int unsigned ADM_W = $clog2(ADM_SRCS + 1);

  // AW AND W QUEUES
  logic                         aw_pop_valid;
  logic                         aw_pop_ready;
  logic [             AW_W-1:0] aw_pop_data;
  logic [             ID_W-1:0] aw_id;
  logic [       AXI_ADDR_W-1:0] aw_addr;
  logic [                  7:0] aw_len;
  logic [                  2:0] aw_size;
  logic [                  1:0] aw_burst;
  logic [                  1:0] aw_count_unused;
  logic                         w_pop_valid;
  logic                         w_pop_ready;
  logic [              W_W-1:0] w_pop_data;
  logic [       AXI_DATA_W-1:0] w_data;
  logic [       AXI_STRB_W-1:0] w_strb;
  logic [$clog2(W_DEPTH+1)-1:0] w_count_unused;

  hbc_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_awvalid),
      .push_ready(axi_awready),
      .push_data ({axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}),
      .pop_valid (aw_pop_valid),
      .pop_ready (aw_pop_ready),
      .pop_data  (aw_pop_data),
      .count     (aw_count_unused)
  );

  assign {aw_id, aw_addr, aw_len, aw_size, aw_burst} = aw_pop_data;

  // W beats are taken ahead of their AW until this queue is full.
  hbc_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_wvalid),
      .push_ready(axi_wready),
      .push_data ({axi_wdata, axi_wstrb}),
      .pop_valid (w_pop_valid),
      .pop_ready (w_pop_ready),
      .pop_data  (w_pop_data),
      .count     (w_count_unused)
  );

  assign {w_data, w_strb} = w_pop_data;

  // DECODE STAGE
  hbc_ingress_burst_t            dec_info;
  logic                          dec_valid_q;
  logic               [ID_W-1:0] dec_id_q;
  hbc_ingress_burst_t            dec_info_q;
  logic                          dec_take;

  hbc_ingress_dec #(
      .PORT_ID(PORT_ID)
  ) u_dec (
      .addr      (aw_addr),
      .len       (aw_len),
      .size      (aw_size),
      .burst     (aw_burst),
      .cfg_extent(cfg_extent),
      .cfg_owner (cfg_owner),
      .info      (dec_info)
  );

  assign aw_pop_ready = !dec_valid_q || dec_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      dec_id_q    <= '0;
      dec_info_q  <= '0;
    end else begin
      if (aw_pop_ready) begin
        dec_valid_q <= aw_pop_valid;
      end
      if (aw_pop_ready && aw_pop_valid) begin
        dec_id_q   <= aw_id;
        dec_info_q <= dec_info;
      end
    end
  end

  // BURST RECORDS
  logic [BURSTS-1:0] rec_wdone_q;  // every W beat consumed
  logic [BURSTS-1:0][LINES_W-1:0] rec_left_q;  // lines not yet admitted
  logic [BURSTS-1:0][LINES_W-1:0] rec_events_q;  // error completions not yet reported
  logic [BURSTS-1:0][LINES_W-1:0] rec_revoked_q;  // revoked lines not yet reported
  logic [BURSTS-1:0][1:0] rec_resp_q;
  logic [BURSTS-1:0][ID_W-1:0] rec_id_q;
  logic [BURSTS-1:0][AXI_ADDR_W-1:0] rec_addr_q;
  logic [BURST_W-1:0] rec_head_q;
  logic [BURST_W-1:0] rec_tail_q;
  logic [BCOUNT_W-1:0] rec_count_q;

  // SPLITTER AND MERGE
  logic spl_valid_q;
  logic [BURST_W-1:0] spl_tag_q;
  hbc_ingress_burst_t spl_info_q;
  logic [PAGE_OFF_W-1:0] spl_offset_q;  // address of the next beat within the 4 KB page
  logic [BEATS_W-1:0] spl_beats_q;  // beats left in the burst
  logic [LINE_W-1:0] acc_data_q;
  logic [MASK_W-1:0] acc_mask_q;
  logic spl_error;
  logic [PAGE_OFF_W-1:0] spl_size_mask;
  logic beat_last;
  logic seg_end;
  logic out_free;
  logic beat_fire;
  logic spl_done;
  logic [MASK_W-1:0] beat_mask;
  logic [LINE_W-1:0] merged_data;
  logic [MASK_W-1:0] merged_mask;
  logic [PAGE_OFF_W-1:0] next_offset;
  logic line_ready;
  logic exit_owned;
  logic line_revoke;

  logic unused_spl_info;

  assign unused_spl_info = ^{spl_info_q.beats, spl_info_q.lines};

  assign spl_error = (spl_info_q.err != ERR_NONE);
  assign spl_size_mask = hbc_ingress_size_mask(spl_info_q.size);
  assign beat_last = (spl_beats_q == BEATS_W'(1));
  assign seg_end       = beat_last
                       || (!spl_info_q.single && ((spl_offset_q[LINE_OFFSET_W-1:0]
                           | spl_size_mask[LINE_OFFSET_W-1:0]) == '1));
  assign out_free = !map_wr_valid || map_wr_ready;
  assign line_ready = spl_error || !seg_end || (out_free && !iso_hold);
  assign beat_fire = spl_valid_q && w_pop_valid && line_ready;
  assign spl_done = beat_fire && beat_last;
  assign w_pop_ready = spl_valid_q && line_ready;
  assign next_offset   = (spl_offset_q & ~spl_info_q.wrap_mask)
                       | (((spl_offset_q & ~spl_size_mask) + (spl_size_mask + 1'b1))
                          & spl_info_q.wrap_mask);

  // Bytes below an unaligned start address are not written, whatever their strobes.
  assign beat_mask = w_strb & hbc_ingress_lanes(spl_offset_q[LINE_OFFSET_W-1:0], spl_info_q.size);

  always_comb begin
    for (int i = 0; i < MASK_W; i++) begin
      merged_mask[i] = beat_mask[i] || acc_mask_q[i];
      merged_data[8*i+:8]     = beat_mask[i] ? w_data[8*i+:8]
                              : (acc_mask_q[i] ? acc_data_q[8*i+:8] : 8'h00);
    end
  end

  assign dec_take = dec_valid_q && (!spl_valid_q || spl_done)
                  && (rec_count_q != BCOUNT_W'(BURSTS))
                  && (dec_info_q.err == ERR_NONE || !burst_err.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spl_valid_q  <= 1'b0;
      spl_tag_q    <= '0;
      spl_info_q   <= '0;
      spl_offset_q <= '0;
      spl_beats_q  <= '0;
    end else begin
      if (dec_take) begin
        spl_valid_q  <= 1'b1;
        spl_tag_q    <= rec_tail_q;
        spl_info_q   <= dec_info_q;
        spl_offset_q <= dec_info_q.addr[PAGE_OFF_W-1:0];
        spl_beats_q  <= dec_info_q.beats;
      end else if (spl_done) begin
        spl_valid_q <= 1'b0;
      end else if (beat_fire) begin
        spl_offset_q <= next_offset;
        spl_beats_q  <= spl_beats_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_mask_q <= '0;
    end else if (beat_fire) begin
      acc_mask_q <= (seg_end || spl_error) ? '0 : merged_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && !seg_end) begin
      acc_data_q <= merged_data;
    end
  end

  // EXIT CHECK
  assign exit_owned = hbc_ingress_owned(
      cfg_extent[spl_info_q.addr[AXI_ADDR_W-1-:HOST_GRAN_W]],
      cfg_owner[spl_info_q.granule],
      spl_info_q.granule,
      PORT_W'(PORT_ID)
  );
  assign line_exit = beat_fire && seg_end && !spl_error && exit_owned;
  assign line_revoke = beat_fire && seg_end && !spl_error && !exit_owned;

  // BURST ERROR REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_err <= '0;
    end else begin
      if (dec_take && dec_info_q.err != ERR_NONE) begin
        burst_err.valid    <= 1'b1;
        burst_err.kind     <= dec_info_q.err;
        burst_err.is_write <= 1'b1;
        burst_err.addr     <= dec_info_q.addr;
      end else if (burst_err_taken) begin
        burst_err.valid <= 1'b0;
      end
    end
  end

  // LINE REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_wr_valid <= 1'b0;
      map_wr_req   <= '0;
      evt_line     <= 1'b0;
    end else begin
      evt_line <= map_wr_valid && map_wr_ready;
      if (out_free) begin
        map_wr_valid <= line_exit;
      end
      if (line_exit) begin
        map_wr_req.is_write <= 1'b1;
        map_wr_req.line <= {
          spl_info_q.granule,
          spl_info_q.addr[GRAN_LINE_W+LINE_OFFSET_W-1:PAGE_OFF_W],
          spl_offset_q[PAGE_OFF_W-1:LINE_OFFSET_W]
        };
        map_wr_req.tag <= TAG_W'(spl_tag_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_exit) begin
      map_wr_line.data <= merged_data;
      map_wr_line.mask <= merged_mask;
    end
  end

  // ADMISSION COUNT
  // A revoked line is counted a cycle late to keep the W handshake out of the record update. The
  // record cannot retire in between, because the line is still counted as not admitted.
  logic [ BURSTS-1:0][ADM_W-1:0] adm_count;
  logic [ BURSTS-1:0]            err_hit;
  logic [ BURSTS-1:0]            revoke_hit;
  logic                          revoke_q;
  logic [BURST_W-1:0]            revoke_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revoke_q     <= 1'b0;
      revoke_tag_q <= '0;
    end else begin
      revoke_q <= line_revoke;
      if (line_revoke) begin
        revoke_tag_q <= spl_tag_q;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      err_hit[b]    = map_wr_err_valid && (map_wr_err_tag == TAG_W'(b));
      revoke_hit[b] = revoke_q && (revoke_tag_q == BURST_W'(b));
      adm_count[b]  = ADM_W'(err_hit[b]) + ADM_W'(revoke_hit[b]);
      for (int s = 0; s < NUM_STACKS; s++) begin
        adm_count[b] = adm_count[b] + ADM_W'(adm_wr_valid[s] && (adm_wr_tag[s] == TAG_W'(b)));
      end
    end
  end

  // LINE ERROR REPORT
  // Revoked lines of a burst are reported ahead of its error completions.
  logic [    BURSTS-1:0] event_pending;
  logic [    BURSTS-1:0] revoked_pending;
  logic [    BURSTS-1:0] event_pick;
  logic [    BURSTS-1:0] event_seen;
  logic                  event_load;
  logic                  pick_revoked;
  logic                  rev_valid_q;
  logic                  rev_iso_q;
  logic [AXI_ADDR_W-1:0] rev_addr_q;

  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      revoked_pending[b] = (rec_revoked_q[b] != '0);
      event_pending[b]   = (rec_events_q[b] != '0) || revoked_pending[b];
    end
  end

  always_comb begin
    event_seen = event_pending;
    for (int step = 1; step < BURSTS; step = step * 2) begin
      event_seen = event_seen | (event_seen << step);
    end
  end

  assign event_pick   = event_pending & ~(event_seen << 1);
  assign event_load   = (event_pending != '0) && (!rev_valid_q || line_err_taken);
  assign pick_revoked = (event_pick & revoked_pending) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rev_valid_q <= 1'b0;
      rev_iso_q   <= 1'b0;
      rev_addr_q  <= '0;
    end else begin
      if (event_load) begin
        rev_valid_q <= 1'b1;
        rev_iso_q   <= pick_revoked;
        for (int b = 0; b < BURSTS; b++) begin
          if (event_pick[b]) begin
            rev_addr_q <= rec_addr_q[b];
          end
        end
      end else if (line_err_taken) begin
        rev_valid_q <= 1'b0;
      end
    end
  end

  assign line_err.valid    = rev_valid_q;
  assign line_err.kind     = rev_iso_q ? ERR_ISOLATION : ERR_REGION;
  assign line_err.is_write = 1'b1;
  assign line_err.addr     = rev_addr_q;

  // B RESPONSE
  logic head_done;
  logic b_load;

  assign head_done = (rec_count_q != '0) && rec_wdone_q[rec_head_q]
                   && (rec_left_q[rec_head_q] == '0) && !event_pending[rec_head_q];
  assign b_load = head_done && (!axi_bvalid || axi_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bvalid <= 1'b0;
      axi_bid    <= '0;
      axi_bresp  <= '0;
    end else begin
      if (b_load) begin
        axi_bvalid <= 1'b1;
        axi_bid    <= rec_id_q[rec_head_q];
        axi_bresp  <= rec_resp_q[rec_head_q];
      end else if (axi_bready) begin
        axi_bvalid <= 1'b0;
      end
    end
  end

  // RECORD STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wdone_q   <= '0;
      rec_left_q    <= '0;
      rec_events_q  <= '0;
      rec_revoked_q <= '0;
      rec_resp_q    <= '0;
      rec_id_q      <= '0;
      rec_addr_q    <= '0;
      rec_head_q    <= '0;
      rec_tail_q    <= '0;
      rec_count_q   <= '0;
    end else begin
      if (dec_take) begin
        rec_tail_q <= rec_tail_q + 1'b1;
      end
      if (b_load) begin
        rec_head_q <= rec_head_q + 1'b1;
      end
      if (dec_take != b_load) begin
        rec_count_q <= dec_take ? rec_count_q + 1'b1 : rec_count_q - 1'b1;
      end
      for (int b = 0; b < BURSTS; b++) begin
        if (dec_take && rec_tail_q == BURST_W'(b)) begin
          rec_wdone_q[b]   <= 1'b0;
          rec_left_q[b]    <= (dec_info_q.err == ERR_NONE) ? dec_info_q.lines : '0;
          rec_events_q[b]  <= '0;
          rec_revoked_q[b] <= '0;
          rec_resp_q[b]    <= hbc_ingress_resp(dec_info_q.err);
          rec_id_q[b]      <= dec_id_q;
          rec_addr_q[b]    <= dec_info_q.addr;
        end else begin
          if (spl_done && spl_tag_q == BURST_W'(b)) begin
            rec_wdone_q[b] <= 1'b1;
          end
          if (adm_count[b] != '0) begin
            rec_left_q[b] <= rec_left_q[b] - LINES_W'(adm_count[b]);
          end
          if (err_hit[b] || revoke_hit[b]) begin
            rec_resp_q[b] <= RESP_DECERR;
          end
          if (err_hit[b] != (event_load && event_pick[b] && !pick_revoked)) begin
            rec_events_q[b] <= err_hit[b] ? rec_events_q[b] + 1'b1 : rec_events_q[b] - 1'b1;
          end
          if (revoke_hit[b] != (event_load && event_pick[b] && pick_revoked)) begin
            rec_revoked_q[b] <= revoke_hit[b] ? rec_revoked_q[b] + 1'b1 : rec_revoked_q[b] - 1'b1;
          end
        end
      end
    end
  end

endmodule
