// Burst decode, protocol check and extent and owner lookup of one AXI address.
module hbc_ingress_dec
  import hbc_pkg::*;
  import hbc_ingress_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input  logic               [   AXI_ADDR_W-1:0] addr,
    input  logic               [              7:0] len,
    input  logic               [              2:0] size,
    input  logic               [              1:0] burst,
    input  hbc_extent_t        [HOST_GRANULES-1:0] cfg_extent,
    input  hbc_owner_t         [ DEV_GRANULES-1:0] cfg_owner,
    output hbc_ingress_burst_t                     info
);

  localparam int unsigned TOTAL_W = BEATS_W + 7;

  logic        [PAGE_OFF_W-1:0] size_mask;
  logic        [PAGE_OFF_W-1:0] page_offset;
  logic        [PAGE_OFF_W-1:0] aligned_offset;
  logic        [   BEATS_W-1:0] beats;
  logic        [   TOTAL_W-1:0] total_bytes;
  logic        [   TOTAL_W-1:0] end_offset;
  logic        [   TOTAL_W-1:0] last_offset;
  logic        [           2:0] wrap_log2;
  logic        [           3:0] container_log2;
  logic                         wrap_len_ok;
  logic                         wrap_big;
  logic                         protocol_err;
  hbc_extent_t                  extent;
  hbc_owner_t                   owner;
  logic                         owner_ok;
  logic        [   LINES_W-1:0] incr_lines;
  logic        [   LINES_W-1:0] wrap_lines;

  // SIZES
  assign size_mask      = hbc_ingress_size_mask(size);
  assign page_offset    = addr[PAGE_OFF_W-1:0];
  assign aligned_offset = page_offset & ~size_mask;
  assign beats          = BEATS_W'(len) + 1'b1;
  assign total_bytes    = TOTAL_W'(beats) << size;
  assign end_offset     = TOTAL_W'(aligned_offset) + total_bytes;
  assign last_offset    = end_offset - 1'b1;

  // WRAP CONTAINER
  always_comb begin
    wrap_len_ok = 1'b1;
    wrap_log2   = 3'd1;
    case (len)
      8'd1:    wrap_log2 = 3'd1;
      8'd3:    wrap_log2 = 3'd2;
      8'd7:    wrap_log2 = 3'd3;
      8'd15:   wrap_log2 = 3'd4;
      default: wrap_len_ok = 1'b0;
    endcase
  end

  assign container_log2 = {1'b0, size} + {1'b0, wrap_log2};
  assign wrap_big       = container_log2 > 4'(LINE_OFFSET_W);

  // PROTOCOL CHECK
  always_comb begin
    protocol_err = 1'b0;
    if (burst == 2'b11 || size > 3'd6) begin
      protocol_err = 1'b1;
    end
    if (burst == BURST_WRAP && (!wrap_len_ok || (page_offset & size_mask) != '0)) begin
      protocol_err = 1'b1;
    end
    if (burst == BURST_INCR && end_offset > TOTAL_W'(1 << PAGE_OFF_W)) begin
      protocol_err = 1'b1;
    end
  end

  // ISOLATION CHECK
  assign extent   = cfg_extent[addr[AXI_ADDR_W-1-:HOST_GRAN_W]];
  assign owner    = cfg_owner[extent.granule];
  assign owner_ok = extent.valid && owner.valid && (owner.port == PORT_W'(PORT_ID));

  // LINE SEGMENTS
  logic unused_last_offset;

  assign unused_last_offset = ^{last_offset[TOTAL_W-1:PAGE_OFF_W], last_offset[LINE_OFFSET_W-1:0]};

  assign incr_lines = LINES_W'(last_offset[PAGE_OFF_W-1:LINE_OFFSET_W])
                    - LINES_W'(page_offset[PAGE_OFF_W-1:LINE_OFFSET_W]) + 1'b1;
  assign wrap_lines = LINES_W'(1 << (container_log2 - 4'(LINE_OFFSET_W)))
                    + LINES_W'(page_offset[LINE_OFFSET_W-1:0] != '0);

  always_comb begin
    info         = '0;
    info.addr    = addr;
    info.size    = size;
    info.beats   = beats;
    info.granule = extent.granule;

    if (protocol_err) begin
      info.err = ERR_PROTOCOL;
    end else if (!owner_ok) begin
      info.err = ERR_ISOLATION;
    end else begin
      info.err = ERR_NONE;
    end

    case (burst)
      BURST_INCR: info.wrap_mask = '1;
      BURST_WRAP: info.wrap_mask = PAGE_OFF_W'((13'd1 << container_log2) - 13'd1);
      default:    info.wrap_mask = '0;
    endcase

    info.single = (burst == BURST_FIXED) || (burst == BURST_WRAP && !wrap_big)
                || (info.err != ERR_NONE);

    if (info.single) begin
      info.lines = LINES_W'(1);
    end else if (burst == BURST_WRAP) begin
      info.lines = wrap_lines;
    end else begin
      info.lines = incr_lines;
    end
  end

endmodule
