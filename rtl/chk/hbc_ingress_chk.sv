// Handshake and response order checks on the ports of hbc_ingress.
module hbc_ingress_chk
  import hbc_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned ID_W    = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               axi_awvalid,
    input logic                               axi_awready,
    input logic           [         ID_W-1:0] axi_awid,
    input logic           [   AXI_ADDR_W-1:0] axi_awaddr,
    input logic           [              7:0] axi_awlen,
    input logic           [              2:0] axi_awsize,
    input logic           [              1:0] axi_awburst,
    input logic                               axi_wvalid,
    input logic                               axi_wready,
    input logic           [   AXI_DATA_W-1:0] axi_wdata,
    input logic           [   AXI_STRB_W-1:0] axi_wstrb,
    input logic                               axi_wlast,
    input logic                               axi_bvalid,
    input logic                               axi_bready,
    input logic           [         ID_W-1:0] axi_bid,
    input logic           [              1:0] axi_bresp,
    input logic                               axi_arvalid,
    input logic                               axi_arready,
    input logic           [         ID_W-1:0] axi_arid,
    input logic           [   AXI_ADDR_W-1:0] axi_araddr,
    input logic           [              7:0] axi_arlen,
    input logic           [              2:0] axi_arsize,
    input logic           [              1:0] axi_arburst,
    input logic                               axi_rvalid,
    input logic                               axi_rready,
    input logic           [         ID_W-1:0] axi_rid,
    input logic           [   AXI_DATA_W-1:0] axi_rdata,
    input logic           [              1:0] axi_rresp,
    input logic                               axi_rlast,
    input hbc_extent_t    [HOST_GRANULES-1:0] cfg_extent,
    input hbc_owner_t     [ DEV_GRANULES-1:0] cfg_owner,
    input logic                               iso_hold,
    input logic                               iso_busy,
    input logic                               rd_line_exit,
    input logic                               wr_line_exit,
    input logic           [              5:0] flight_q,
    input logic                               map_rd_valid,
    input logic                               map_rd_ready,
    input hbc_line_req_t                      map_rd_req,
    input logic                               map_wr_valid,
    input logic                               map_wr_ready,
    input hbc_line_req_t                      map_wr_req,
    input hbc_wline_t                         map_wr_line,
    input logic                               evt_iso_err,
    input logic                               evt_region_err,
    input hbc_err_event_t                     err_event
);

  localparam int unsigned ORDER_DEPTH = 256;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
  localparam int unsigned IDS = 1 << ID_W;

  // MASTER HANDSHAKES
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  ar_held :
  assert property (held_until_ready(
      axi_arvalid, axi_arready, {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}
  ));
  aw_held :
  assert property (held_until_ready(
      axi_awvalid, axi_awready, {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}
  ));
  w_held :
  assert property (held_until_ready(axi_wvalid, axi_wready, {axi_wdata, axi_wstrb, axi_wlast}));

  // SLAVE HANDSHAKES
  r_held :
  assert property (held_until_ready(
      axi_rvalid, axi_rready, {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ));
  b_held :
  assert property (held_until_ready(axi_bvalid, axi_bready, {axi_bid, axi_bresp}));
  map_rd_held :
  assert property (held_until_ready(map_rd_valid, map_rd_ready, map_rd_req));
  map_wr_held :
  assert property (held_until_ready(map_wr_valid, map_wr_ready, {map_wr_req, map_wr_line}));

  map_rd_kind :
  assert property (@(posedge clk) disable iff (!rst_n) map_rd_valid |-> !map_rd_req.is_write);
  map_wr_kind :
  assert property (@(posedge clk) disable iff (!rst_n) map_wr_valid |-> map_wr_req.is_write);

  // ISOLATION AT THE EXIT
  // A line offered to the address map must belong to this port in the tables of the same cycle.
  // Each property is one expression so that it can also be proved as it stands.
  function automatic logic line_owned(input logic [DEV_LINE_W-1:0] line);
    logic [DEV_GRAN_W-1:0] granule;
    logic                  mapped;
    granule = line[DEV_LINE_W-1-:DEV_GRAN_W];
    mapped  = 1'b0;
    for (int g = 0; g < HOST_GRANULES; g++) begin
      mapped = mapped || (cfg_extent[g].valid && cfg_extent[g].granule == granule);
    end
    return mapped && cfg_owner[granule].valid && (cfg_owner[granule].port == PORT_W'(PORT_ID));
  endfunction

  map_rd_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !map_rd_valid || line_owned(
      map_rd_req.line
  ));
  map_wr_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !map_wr_valid || line_owned(
      map_wr_req.line
  ));

  // Exits stay closed while an extent or owner write waits, and the count of lines past them
  // never wraps.
  exit_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !iso_hold || !(rd_line_exit || wr_line_exit));
  flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q < 6'd40);
  flight_busy :
  assert property (@(posedge clk) disable iff (!rst_n) iso_busy == (flight_q != '0));

  // ERROR EVENTS
  iso_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_iso_err == (err_event.valid && err_event.kind == ERR_ISOLATION));
  region_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_region_err == (err_event.valid && err_event.kind == ERR_REGION));
  event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_event.valid |-> err_event.kind != ERR_NONE);
  event_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !err_event.valid |-> err_event.kind == ERR_NONE && !err_event.is_write && err_event.addr == '0);

  // B ORDER
  // B must follow AW order across every ID, so the IDs of accepted AWs are
  // replayed in order against each B.
  logic [ORDER_DEPTH-1:0][ID_W-1:0] aw_order_q;
  logic [    ORDER_W-1:0]           aw_wr_ptr_q;
  logic [    ORDER_W-1:0]           aw_rd_ptr_q;
  logic [      ORDER_W:0]           aw_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_ptr_q <= '0;
      aw_rd_ptr_q <= '0;
      aw_count_q  <= '0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        aw_order_q[aw_wr_ptr_q] <= axi_awid;
        aw_wr_ptr_q             <= aw_wr_ptr_q + 1'b1;
      end
      if (axi_bvalid && axi_bready) begin
        aw_rd_ptr_q <= aw_rd_ptr_q + 1'b1;
      end
      aw_count_q <= aw_count_q + (ORDER_W + 1)'(axi_awvalid && axi_awready)
                  - (ORDER_W + 1)'(axi_bvalid && axi_bready);
    end
  end

  b_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> aw_count_q != '0);
  b_in_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid |-> axi_bid == aw_order_q[aw_rd_ptr_q]);
  aw_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count_q < (ORDER_W + 1)'(ORDER_DEPTH));

  // R BURSTS PER ID
  logic [IDS-1:0][8:0] ar_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_open_q <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        ar_open_q[i] <= ar_open_q[i]
                      + 9'(axi_arvalid && axi_arready && axi_arid == ID_W'(i))
                      - 9'(axi_rvalid && axi_rready && axi_rlast && axi_rid == ID_W'(i));
      end
    end
  end

  r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> ar_open_q[axi_rid] != '0);

endmodule

bind hbc_ingress hbc_ingress_chk #(
    .PORT_ID(PORT_ID),
    .ID_W   (ID_W)
) chk (.*);
