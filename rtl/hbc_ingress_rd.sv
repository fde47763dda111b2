// Host ingress read path: burst split, read tracker, reorder RAM and R channel.
module hbc_ingress_rd
  import hbc_pkg::*;
  import hbc_ingress_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned ID_W    = 8
) (
    input logic clk,
    input logic rst_n,
    input logic axi_arvalid,
    output logic axi_arready,
    input logic [ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    output logic axi_rvalid,
    input logic axi_rready,
    output logic [ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [1:0] axi_rresp,
    output logic axi_rlast,
    input hbc_extent_t [HOST_GRANULES-1:0] cfg_extent,
    input hbc_owner_t [DEV_GRANULES-1:0] cfg_owner,
    input logic iso_hold,  // extent or owner write pending
    output logic map_rd_valid,
    input logic map_rd_ready,
    output hbc_line_req_t map_rd_req,
    input logic map_rd_err_valid,
    input logic [TAG_W-1:0] map_rd_err_tag,
    input logic ret_valid,
    input logic [TAG_W-1:0] ret_tag,
    input logic [LINE_W-1:0] ret_data,
    output hbc_err_event_t burst_err,  // protocol or isolation
    input logic burst_err_taken,
    output hbc_err_event_t line_err,  // revoked line or error completion
    input logic line_err_taken,
    output logic line_exit,
    output logic evt_line
);

  localparam int unsigned ENTRIES = TRACKER_DEPTH;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned AR_W = ID_W + AXI_ADDR_W + 8 + 3 + 2;
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_CREDIT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned R_W = ID_W + 2 + 1 + AXI_DATA_W;
  localparam int unsigned SEG_BEATS_W = 8;

  // AR QUEUE
  logic                  ar_pop_valid;
  logic                  ar_pop_ready;
  logic [      AR_W-1:0] ar_pop_data;
  logic [      ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [           7:0] ar_len;
  logic [           2:0] ar_size;
  logic [           1:0] ar_burst;
  logic [           1:0] ar_count_unused;

  hbc_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_arvalid),
      .push_ready(axi_arready),
      .push_data ({axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}),
      .pop_valid (ar_pop_valid),
      .pop_ready (ar_pop_ready),
      .pop_data  (ar_pop_data),
      .count     (ar_count_unused)
  );

  assign {ar_id, ar_addr, ar_len, ar_size, ar_burst} = ar_pop_data;

  // DECODE STAGE
  hbc_ingress_burst_t            dec_info;
  logic                          dec_valid_q;
  logic               [ID_W-1:0] dec_id_q;
  hbc_ingress_burst_t            dec_info_q;
  logic                          dec_take;

  hbc_ingress_dec #(
      .PORT_ID(PORT_ID)
  ) u_dec (
      .addr      (ar_addr),
      .len       (ar_len),
      .size      (ar_size),
      .burst     (ar_burst),
      .cfg_extent(cfg_extent),
      .cfg_owner (cfg_owner),
      .info      (dec_info)
  );

  assign ar_pop_ready = !dec_valid_q || dec_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      dec_id_q    <= '0;
      dec_info_q  <= '0;
    end else begin
      if (ar_pop_ready) begin
        dec_valid_q <= ar_pop_valid;
      end
      if (ar_pop_ready && ar_pop_valid) begin
        dec_id_q   <= ar_id;
        dec_info_q <= dec_info;
      end
    end
  end

  // SPLITTER
  logic spl_valid_q;
  logic [ID_W-1:0] spl_id_q;
  hbc_ingress_burst_t spl_info_q;
  logic [PAGE_OFF_W-1:0] spl_offset_q;  // current segment start within the 4 KB page
  logic [BEATS_W-1:0] spl_beats_q;  // beats left in the burst
  logic spl_error;
  logic [LINE_OFFSET_W-1:0] spl_size_mask;
  logic [LINE_OFFSET_W:0] line_room;
  logic [BEATS_W-1:0] seg_beats;
  logic seg_last;
  logic [BEATS_W-1:0] room_beats;
  logic seg_fire;
  logic spl_done;
  logic [PAGE_OFF_W-1:0] next_offset;
  logic out_free;
  logic [COUNT_W-1:0] free_count_q;
  logic entry_free;
  logic exit_owned;
  logic line_revoke;

  // The splitter keeps its own beat count, and lines were counted at the reservation.
  logic unused_spl_info;

  assign unused_spl_info = ^{spl_info_q.beats, spl_info_q.lines};

  assign spl_error = (spl_info_q.err != ERR_NONE);
  assign spl_size_mask = hbc_ingress_size_mask(spl_info_q.size) [LINE_OFFSET_W-1:0];
  assign line_room     = (LINE_OFFSET_W + 1)'(LINE_BYTES)
                       - {1'b0, spl_offset_q[LINE_OFFSET_W-1:0] & ~spl_size_mask};

  assign room_beats = BEATS_W'(line_room >> spl_info_q.size);
  assign seg_last = spl_info_q.single || (room_beats >= spl_beats_q);
  assign seg_beats = seg_last ? spl_beats_q : room_beats;
  assign out_free = !map_rd_valid || map_rd_ready;
  assign seg_fire = spl_valid_q && (spl_error || (out_free && !iso_hold));
  assign spl_done = seg_fire && seg_last;
  assign next_offset = (spl_offset_q & ~spl_info_q.wrap_mask)
                     | (({spl_offset_q[PAGE_OFF_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)}
                        + PAGE_OFF_W'(LINE_BYTES)) & spl_info_q.wrap_mask);

  assign dec_take = dec_valid_q && (!spl_valid_q || spl_done)
                  && (free_count_q >= COUNT_W'(dec_info_q.lines))
                  && (dec_info_q.err == ERR_NONE || !burst_err.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spl_valid_q  <= 1'b0;
      spl_id_q     <= '0;
      spl_info_q   <= '0;
      spl_offset_q <= '0;
      spl_beats_q  <= '0;
    end else begin
      if (dec_take) begin
        spl_valid_q  <= 1'b1;
        spl_id_q     <= dec_id_q;
        spl_info_q   <= dec_info_q;
        spl_offset_q <= dec_info_q.addr[PAGE_OFF_W-1:0];
        spl_beats_q  <= dec_info_q.beats;
      end else if (spl_done) begin
        spl_valid_q <= 1'b0;
      end else if (seg_fire) begin
        spl_offset_q <= next_offset;
        spl_beats_q  <= spl_beats_q - seg_beats;
      end
    end
  end

  // EXIT CHECK
  assign exit_owned = hbc_ingress_owned(
      cfg_extent[spl_info_q.addr[AXI_ADDR_W-1-:HOST_GRAN_W]],
      cfg_owner[spl_info_q.granule],
      spl_info_q.granule,
      PORT_W'(PORT_ID)
  );
  assign line_exit = seg_fire && !spl_error && exit_owned;
  assign line_revoke = seg_fire && !spl_error && !exit_owned;

  // BURST ERROR REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_err <= '0;
    end else begin
      if (dec_take && dec_info_q.err != ERR_NONE) begin
        burst_err.valid    <= 1'b1;
        burst_err.kind     <= dec_info_q.err;
        burst_err.is_write <= 1'b0;
        burst_err.addr     <= dec_info_q.addr;
      end else if (burst_err_taken) begin
        burst_err.valid <= 1'b0;
      end
    end
  end

  // TRACKER ENTRIES
  logic [ENTRIES-1:0]                  valid_q;
  logic [ENTRIES-1:0]                  landed_q;
  logic [ENTRIES-1:0]                  head_q;  // every same-ID predecessor has gone
  logic [ENTRIES-1:0]                  tail_q;  // youngest entry of its ID
  logic [ENTRIES-1:0]                  last_q;  // segment ends the burst
  logic [ENTRIES-1:0]                  rerr_q;  // error completion not yet reported
  logic [ENTRIES-1:0]                  riso_q;  // that error is a revoked line
  logic [ENTRIES-1:0][            1:0] resp_q;
  logic [ENTRIES-1:0][       ID_W-1:0] id_q;
  logic [ENTRIES-1:0][      TAG_W-1:0] next_q;
  logic [ENTRIES-1:0][SEG_BEATS_W-1:0] beats_q;  // beats left minus one
  logic [ENTRIES-1:0]                  alloc_above_q;  // entries past the last allocation

  // Prefix OR and lowest set bit are built as log-depth trees, since an
  // increment over 128 bits would synthesize as a ripple chain.
  function automatic logic [ENTRIES-1:0] prefix_or(input logic [ENTRIES-1:0] vec);
    logic [ENTRIES-1:0] span;
    span = vec;
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  function automatic logic [ENTRIES-1:0] lowest(input logic [ENTRIES-1:0] vec);
    return vec & ~(prefix_or(vec) << 1);
  endfunction

  // Entries at or above the first set bit of vec, searching from the lowest
  // bit of above and wrapping around to entry 0.
  function automatic logic [ENTRIES-1:0] first_span(input logic [ENTRIES-1:0] vec,
                                                    input logic [ENTRIES-1:0] above);
    logic [ENTRIES-1:0] upper;
    upper = vec & above;
    return (upper != '0) ? prefix_or(upper) : prefix_or(vec);
  endfunction

  function automatic logic [TAG_W-1:0] encode(input logic [ENTRIES-1:0] onehot);
    logic [  TAG_W-1:0] index;
    logic [ENTRIES-1:0] bit_set;
    for (int b = 0; b < TAG_W; b++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        bit_set[i] = onehot[i] && ((i >> b) & 1) == 1;
      end
      index[b] = |bit_set;
    end
    return index;
  endfunction

  // ALLOCATION
  logic               alloc_fire;
  logic [ENTRIES-1:0] alloc_onehot;
  logic [ENTRIES-1:0] alloc_span;
  logic [  TAG_W-1:0] alloc_idx;
  logic [ENTRIES-1:0] tail_hit;
  logic               alloc_head;

  assign alloc_fire   = seg_fire;
  assign alloc_span   = first_span(~valid_q, alloc_above_q);
  assign alloc_onehot = alloc_span & ~(alloc_span << 1);
  assign alloc_idx    = encode(alloc_onehot);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tail_hit[e] = valid_q[e] && tail_q[e] && (id_q[e] == spl_id_q);
    end
  end

  // LINE REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rd_valid <= 1'b0;
      map_rd_req   <= '0;
      evt_line     <= 1'b0;
    end else begin
      evt_line <= map_rd_valid && map_rd_ready;
      if (out_free) begin
        map_rd_valid <= line_exit;
      end
      if (line_exit) begin
        map_rd_req.is_write <= 1'b0;
        map_rd_req.line <= {
          spl_info_q.granule,
          spl_info_q.addr[GRAN_LINE_W+LINE_OFFSET_W-1:PAGE_OFF_W],
          spl_offset_q[PAGE_OFF_W-1:LINE_OFFSET_W]
        };
        map_rd_req.tag <= alloc_idx;
      end
    end
  end

  // R SELECTION
  // The scan starts at the last winner, which keeps it until its last beat, so
  // a ready entry is never passed. An entry that lands after the scan went by
  // waits for the round, even behind younger entries.
  logic [   ENTRIES-1:0] ready_vec;
  logic [   ENTRIES-1:0] sel_above;  // scan start and the entries above it
  logic [     TAG_W-1:0] s2_idx_q;  // last winner
  logic                  s2_end_q;  // last pick was the final beat of its entry
  logic [   ENTRIES-1:0] sel_onehot;
  logic [   ENTRIES-1:0] sel_span;
  logic [   ENTRIES-1:0] free_onehot;
  logic [R_CREDIT_W-1:0] r_credit_q;
  logic                  sel_fire;
  logic [     TAG_W-1:0] sel_idx;
  logic [      ID_W-1:0] sel_id;
  logic [           1:0] sel_resp;
  logic                  sel_end;
  logic                  sel_last;
  logic [     TAG_W-1:0] free_next;
  logic                  free_has_next;
  logic                  r_pop;
  logic [   ENTRIES-1:0] gone_q;  // last beat taken in the previous cycle
  logic                  succ_valid_q;
  logic [     TAG_W-1:0] succ_q;  // successor of the gone entry
  logic [   ENTRIES-1:0] succ_now;
  logic                  late_link;
  logic [     TAG_W-1:0] late_next;

  // An entry whose last beat was taken retires one cycle later, and its
  // successor is made ready from registered state in between. This keeps the
  // pointer chase out of the selection loop without a bubble between
  // same-ID entries.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      succ_now[e] = succ_valid_q && (succ_q == TAG_W'(e));
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      sel_above[e] = (TAG_W'(e) > s2_idx_q) || (TAG_W'(e) == s2_idx_q && !s2_end_q);
    end
  end

  assign ready_vec  = valid_q & landed_q & (head_q | succ_now) & ~rerr_q & ~gone_q;
  assign sel_span   = first_span(ready_vec, sel_above);
  assign sel_onehot = (r_credit_q != '0) ? (sel_span & ~(sel_span << 1)) : '0;
  assign sel_fire   = (sel_onehot != '0);
  assign sel_idx    = encode(sel_onehot);

  always_comb begin
    sel_id        = '0;
    sel_resp      = '0;
    sel_end       = 1'b0;
    sel_last      = 1'b0;
    free_next     = '0;
    free_has_next = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      free_onehot[e] = sel_onehot[e] && (beats_q[e] == '0);
      if (sel_onehot[e]) begin
        sel_id   = sel_id | id_q[e];
        sel_resp = sel_resp | resp_q[e];
        sel_end  = sel_end | (beats_q[e] == '0);
        sel_last = sel_last | (last_q[e] && beats_q[e] == '0);
      end
      if (free_onehot[e]) begin
        free_next     = free_next | next_q[e];
        free_has_next = free_has_next | !tail_q[e];
      end
    end
  end

  assign entry_free = sel_fire && sel_end;
  assign alloc_head = (tail_hit == '0) || ((tail_hit & gone_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gone_q       <= '0;
      succ_valid_q <= 1'b0;
      succ_q       <= '0;
    end else begin
      gone_q       <= free_onehot;
      succ_valid_q <= entry_free && free_has_next;
      if (entry_free) begin
        succ_q <= free_next;
      end
    end
  end

  // A tail linked in the cycle its last beat was taken left no successor in
  // succ_q, so the new entry takes its turn from the link a cycle later. It
  // has not landed yet unless it carries a burst error, so little is lost.
  always_comb begin
    late_next = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (gone_q[e]) begin
        late_next = late_next | next_q[e];
      end
    end
  end

  assign late_link = !succ_valid_q && ((gone_q & ~tail_q) != '0);

  // LINE ERROR REPORT
  logic                  rev_sel_valid_q;
  logic [     TAG_W-1:0] rev_sel_idx_q;
  logic                  rev_sel_iso_q;
  logic                  rev_read;
  logic                  rev_valid_q;
  logic                  rev_iso_q;
  logic [AXI_ADDR_W-1:0] rev_addr;
  logic [   ENTRIES-1:0] rev_pick;

  assign rev_read = rev_sel_valid_q && (!rev_valid_q || line_err_taken);
  assign rev_pick = lowest(rerr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rev_sel_valid_q <= 1'b0;
      rev_sel_idx_q   <= '0;
      rev_sel_iso_q   <= 1'b0;
      rev_valid_q     <= 1'b0;
      rev_iso_q       <= 1'b0;
    end else begin
      if (!rev_sel_valid_q && rerr_q != '0) begin
        rev_sel_valid_q <= 1'b1;
        rev_sel_idx_q   <= encode(rev_pick);
        rev_sel_iso_q   <= (rev_pick & riso_q) != '0;
      end else if (rev_read) begin
        rev_sel_valid_q <= 1'b0;
      end
      if (rev_read) begin
        rev_valid_q <= 1'b1;
        rev_iso_q   <= rev_sel_iso_q;
      end else if (line_err_taken) begin
        rev_valid_q <= 1'b0;
      end
    end
  end

  assign line_err.valid    = rev_valid_q;
  assign line_err.kind     = rev_iso_q ? ERR_ISOLATION : ERR_REGION;
  assign line_err.is_write = 1'b0;
  assign line_err.addr     = rev_addr;

  // Burst address per entry, read back only to report an error completion.
  hbc_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(AXI_ADDR_W)
  ) u_addr_ram (
      .clk    (clk),
      .wr_en  (alloc_fire),
      .wr_addr(alloc_idx),
      .wr_data(spl_info_q.addr),
      .rd_en  (rev_read),
      .rd_addr(rev_sel_idx_q),
      .rd_data(rev_addr)
  );

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      landed_q      <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      last_q        <= '0;
      rerr_q        <= '0;
      riso_q        <= '0;
      resp_q        <= '0;
      id_q          <= '0;
      next_q        <= '0;
      beats_q       <= '0;
      alloc_above_q <= '0;
    end else begin
      if (alloc_fire) begin
        alloc_above_q <= alloc_span << 1;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_fire && alloc_onehot[e]) begin
          valid_q[e]  <= 1'b1;
          landed_q[e] <= spl_error || line_revoke;
          head_q[e]   <= alloc_head;
          tail_q[e]   <= 1'b1;
          last_q[e]   <= seg_last;
          rerr_q[e]   <= line_revoke;
          riso_q[e]   <= line_revoke;
          resp_q[e]   <= line_revoke ? RESP_DECERR : hbc_ingress_resp(spl_info_q.err);
          id_q[e]     <= spl_id_q;
          beats_q[e]  <= SEG_BEATS_W'(seg_beats - 1'b1);
        end else begin
          if (sel_onehot[e] && beats_q[e] != '0) begin
            beats_q[e] <= beats_q[e] - 1'b1;
          end
          if (alloc_fire && tail_hit[e]) begin
            tail_q[e] <= 1'b0;
            next_q[e] <= alloc_idx;
          end
          if (succ_now[e] || (late_link && late_next == TAG_W'(e))) begin
            head_q[e] <= 1'b1;
          end
          if (gone_q[e]) begin
            valid_q[e] <= 1'b0;
            head_q[e]  <= 1'b0;
            tail_q[e]  <= 1'b0;
          end
          if (valid_q[e] && ret_valid && ret_tag == TAG_W'(e)) begin
            landed_q[e] <= 1'b1;
          end
          if (valid_q[e] && map_rd_err_valid && map_rd_err_tag == TAG_W'(e)) begin
            landed_q[e] <= 1'b1;
            resp_q[e]   <= RESP_DECERR;
            rerr_q[e]   <= 1'b1;
            riso_q[e]   <= 1'b0;
          end
          if (rev_read && rev_sel_idx_q == TAG_W'(e)) begin
            rerr_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // FREE ENTRY COUNT
  // Entries are reserved for a whole burst when it enters the splitter, so
  // allocation never waits once a burst has started. A freed entry is counted
  // a cycle late to keep the R selection out of this adder.
  logic               entry_free_q;
  logic [COUNT_W-1:0] free_count_returned;

  assign free_count_returned = free_count_q + COUNT_W'(entry_free_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_free_q <= 1'b0;
      free_count_q <= COUNT_W'(ENTRIES);
    end else begin
      entry_free_q <= entry_free;
      if (dec_take) begin
        free_count_q <= free_count_returned - COUNT_W'(dec_info_q.lines);
      end else if (entry_free_q) begin
        free_count_q <= free_count_returned;
      end
    end
  end

  // REORDER RAM AND R PIPELINE
  logic                  s2_valid_q;
  logic [      ID_W-1:0] s2_id_q;
  logic [           1:0] s2_resp_q;
  logic                  s2_last_q;
  logic                  s3_valid_q;
  logic [      ID_W-1:0] s3_id_q;
  logic [           1:0] s3_resp_q;
  logic                  s3_last_q;
  logic [    LINE_W-1:0] s3_data;
  logic                  r_push_ready;
  logic [       R_W-1:0] r_pop_data;
  logic [R_CREDIT_W-1:0] r_count_unused;
  logic [    LINE_W-1:0] r_data;

  hbc_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(LINE_W)
  ) u_reorder_ram (
      .clk    (clk),
      .wr_en  (ret_valid),
      .wr_addr(ret_tag),
      .wr_data(ret_data),
      .rd_en  (s2_valid_q),
      .rd_addr(s2_idx_q),
      .rd_data(s3_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_idx_q   <= '0;
      s2_end_q   <= 1'b1;
      s2_id_q    <= '0;
      s2_resp_q  <= '0;
      s2_last_q  <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_id_q    <= '0;
      s3_resp_q  <= '0;
      s3_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= sel_fire;
      if (sel_fire) begin
        s2_idx_q  <= sel_idx;
        s2_end_q  <= sel_end;
        s2_id_q   <= sel_id;
        s2_resp_q <= sel_resp;
        s2_last_q <= sel_last;
      end
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_id_q   <= s2_id_q;
        s3_resp_q <= s2_resp_q;
        s3_last_q <= s2_last_q;
      end
    end
  end

  // Lines that came back as error completions carry zero data.
  assign r_data = (s3_resp_q == RESP_OKAY) ? s3_data : LINE_W'(0);

  // R credits cover the beats in the two pipeline stages and the output queue.
  assign r_pop  = axi_rvalid && axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_credit_q <= R_CREDIT_W'(R_DEPTH);
    end else if (sel_fire != r_pop) begin
      r_credit_q <= sel_fire ? r_credit_q - 1'b1 : r_credit_q + 1'b1;
    end
  end

  hbc_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s3_valid_q),
      .push_ready(r_push_ready),
      .push_data ({s3_id_q, s3_resp_q, s3_last_q, r_data}),
      .pop_valid (axi_rvalid),
      .pop_ready (axi_rready),
      .pop_data  (r_pop_data),
      .count     (r_count_unused)
  );

  assign {axi_rid, axi_rresp, axi_rlast, axi_rdata} = r_pop_data;

  // The credits keep the queue from overflowing, so its ready is only checked.
  logic unused_r_push_ready;

  assign unused_r_push_ready = r_push_ready;

endmodule
