// Burst descriptor shared by the host ingress read and write paths.
package hbc_ingress_pkg;

  import hbc_pkg::*;

  localparam int unsigned BEATS_W = 9;  // 1 to 256 beats
  localparam int unsigned LINES_W = 7;  // 1 to 64 lines per legal burst
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned WR_BURSTS = 64;  // write bursts between AW and B
  localparam int unsigned WR_BURST_W = $clog2(WR_BURSTS);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;       // AxADDR as received
    logic [2:0]            size;
    logic [BEATS_W-1:0]    beats;
    hbc_err_e              err;        // ERR_NONE, ERR_PROTOCOL or ERR_ISOLATION
    logic [DEV_GRAN_W-1:0] granule;
    logic                  single;     // every beat falls in one line
    logic [PAGE_OFF_W-1:0] wrap_mask;  // address bits that advance; the rest stay
    logic [LINES_W-1:0]    lines;      // line segments, one tracker entry or line request each
  } hbc_ingress_burst_t;

  function automatic logic [1:0] hbc_ingress_resp(input hbc_err_e err);
    case (err)
      ERR_PROTOCOL:  return RESP_SLVERR;
      ERR_ISOLATION: return RESP_DECERR;
      ERR_REGION:    return RESP_DECERR;
      default:       return RESP_OKAY;
    endcase
  endfunction

  // A line may leave the ingress only while its extent entry still names the granule it was
  // decoded with and that granule still belongs to the port.
  function automatic logic hbc_ingress_owned(input hbc_extent_t extent, input hbc_owner_t owner,
                                             input logic [DEV_GRAN_W-1:0] granule,
                                             input logic [PORT_W-1:0] port);
    return extent.valid && (extent.granule == granule) && owner.valid && (owner.port == port);
  endfunction

  function automatic logic [PAGE_OFF_W-1:0] hbc_ingress_size_mask(input logic [2:0] size);
    return PAGE_OFF_W'((PAGE_OFF_W'(1) << size) - PAGE_OFF_W'(1));
  endfunction

  // Bytes of a beat at offset start within the line, up to the end of its size block.
  function automatic logic [MASK_W-1:0] hbc_ingress_lanes(input logic [LINE_OFFSET_W-1:0] start,
                                                          input logic [2:0] size);
    logic [LINE_OFFSET_W-1:0] last;
    logic [MASK_W-1:0] lanes;
    last = start | hbc_ingress_size_mask(size) [LINE_OFFSET_W-1:0];
    for (int i = 0; i < MASK_W; i++) begin
      lanes[i] = (LINE_OFFSET_W'(i) >= start) && (LINE_OFFSET_W'(i) <= last);
    end
    return lanes;
  endfunction

endpackage
