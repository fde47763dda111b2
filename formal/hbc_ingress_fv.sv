// Formal harness of one host ingress port behind a fenced register block.
module hbc_ingress_fv
  import hbc_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned ID_W    = 1
) (
    input logic clk,
    input logic axi_awvalid,
    input logic [ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_awlock,
    input logic [3:0] axi_awcache,
    input logic [2:0] axi_awprot,
    input logic axi_wvalid,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_bready,
    input logic axi_arvalid,
    input logic [ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    input logic axi_arlock,
    input logic [3:0] axi_arcache,
    input logic [2:0] axi_arprot,
    input logic axi_rready,
    input logic table_setup,
    input hbc_extent_t [HOST_GRANULES-1:0] next_extent,
    input hbc_owner_t [DEV_GRANULES-1:0] next_owner,
    input logic map_rd_ready,
    input logic map_wr_ready,
    input logic map_rd_err_valid,
    input logic [TAG_W-1:0] map_rd_err_tag,
    input logic map_wr_err_valid,
    input logic [TAG_W-1:0] map_wr_err_tag,
    input logic [NUM_STACKS-1:0] adm_rd_valid,
    input logic [NUM_STACKS-1:0] adm_wr_valid,
    input logic [NUM_STACKS-1:0][TAG_W-1:0] adm_wr_tag,
    input logic ret_valid,
    input logic [TAG_W-1:0] ret_tag,
    input logic [LINE_W-1:0] ret_data
);

  // RESET
  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // REGISTER BLOCK FENCE
  // An EXTENT or OWNER write raises the hold after its setup phase. Its access
  // phase lasts until the port has no line in flight, and the tables take the
  // written value at the edge that ends it. The tables have no reset, so they
  // start at any value and otherwise hold it.
  hbc_extent_t [HOST_GRANULES-1:0] cfg_extent;
  hbc_owner_t [DEV_GRANULES-1:0] cfg_owner;
  logic iso_hold;
  logic iso_busy;
  logic table_write_done;

  assign table_write_done = iso_hold && !iso_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_hold <= 1'b0;
    end else if (!iso_hold && table_setup) begin
      iso_hold <= 1'b1;
    end else if (table_write_done) begin
      iso_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && table_write_done) begin
      cfg_extent <= next_extent;
      cfg_owner  <= next_owner;
    end
  end

  // UNIT
  logic axi_awready;
  logic axi_wready;
  logic axi_bvalid;
  logic [ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arready;
  logic axi_rvalid;
  logic [ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic map_rd_valid;
  hbc_line_req_t map_rd_req;
  logic map_wr_valid;
  hbc_line_req_t map_wr_req;
  hbc_wline_t map_wr_line;
  logic evt_rd_line;
  logic evt_wr_line;
  logic evt_iso_err;
  logic evt_region_err;
  hbc_err_event_t err_event;

  hbc_ingress #(
      .PORT_ID(PORT_ID),
      .ID_W   (ID_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .cfg_extent(cfg_extent),
      .cfg_owner(cfg_owner),
      .iso_hold(iso_hold),
      .iso_busy(iso_busy),
      .map_rd_valid(map_rd_valid),
      .map_rd_ready(map_rd_ready),
      .map_rd_req(map_rd_req),
      .map_wr_valid(map_wr_valid),
      .map_wr_ready(map_wr_ready),
      .map_wr_req(map_wr_req),
      .map_wr_line(map_wr_line),
      .map_rd_err_valid(map_rd_err_valid),
      .map_rd_err_tag(map_rd_err_tag),
      .map_wr_err_valid(map_wr_err_valid),
      .map_wr_err_tag(map_wr_err_tag),
      .adm_rd_valid(adm_rd_valid),
      .adm_wr_valid(adm_wr_valid),
      .adm_wr_tag(adm_wr_tag),
      .ret_valid(ret_valid),
      .ret_tag(ret_tag),
      .ret_data(ret_data),
      .evt_rd_line(evt_rd_line),
      .evt_wr_line(evt_wr_line),
      .evt_iso_err(evt_iso_err),
      .evt_region_err(evt_region_err),
      .err_event(err_event)
  );

endmodule
