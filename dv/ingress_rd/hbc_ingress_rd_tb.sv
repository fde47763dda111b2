// Flat-port wrapper of the ingress read path for the C++ tracker bench.
module hbc_ingress_rd_tb
  import hbc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    input  logic [           7:0] axi_arid,
    input  logic [AXI_ADDR_W-1:0] axi_araddr,
    input  logic [           7:0] axi_arlen,
    input  logic [           2:0] axi_arsize,
    input  logic [           1:0] axi_arburst,
    output logic                  axi_rvalid,
    input  logic                  axi_rready,
    output logic [           7:0] axi_rid,
    output logic [          31:0] axi_rdata_low,
    output logic [           1:0] axi_rresp,
    output logic                  axi_rlast,
    output logic                  map_rd_valid,
    input  logic                  map_rd_ready,
    output logic [     TAG_W-1:0] map_rd_tag,
    output logic [DEV_LINE_W-1:0] map_rd_line,
    input  logic                  ret_valid,
    input  logic [     TAG_W-1:0] ret_tag,
    input  logic [          31:0] ret_data_low
);

  // TABLES
  // Every host granule maps to a device granule owned by this port.
  hbc_extent_t [HOST_GRANULES-1:0] cfg_extent;
  hbc_owner_t  [ DEV_GRANULES-1:0] cfg_owner;

  always_comb begin
    for (int g = 0; g < HOST_GRANULES; g++) begin
      cfg_extent[g].valid   = 1'b1;
      cfg_extent[g].granule = DEV_GRAN_W'(g);
    end
    for (int d = 0; d < DEV_GRANULES; d++) begin
      cfg_owner[d].valid = 1'b1;
      cfg_owner[d].port  = '0;
    end
  end

  // UNIT
  logic           [AXI_DATA_W-1:0] axi_rdata;
  hbc_line_req_t                   map_rd_req;
  hbc_err_event_t                  burst_err;
  hbc_err_event_t                  line_err;
  logic                            line_exit;
  logic                            evt_line;

  hbc_ingress_rd #(
      .PORT_ID(0),
      .ID_W   (8)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .cfg_extent      (cfg_extent),
      .cfg_owner       (cfg_owner),
      .iso_hold        (1'b0),
      .map_rd_valid    (map_rd_valid),
      .map_rd_ready    (map_rd_ready),
      .map_rd_req      (map_rd_req),
      .map_rd_err_valid(1'b0),
      .map_rd_err_tag  ('0),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_data        ({{(LINE_W - 32) {1'b0}}, ret_data_low}),
      .burst_err       (burst_err),
      .burst_err_taken (1'b1),
      .line_err        (line_err),
      .line_err_taken  (1'b1),
      .line_exit       (line_exit),
      .evt_line        (evt_line)
  );

  assign map_rd_tag    = map_rd_req.tag;
  assign map_rd_line   = map_rd_req.line;
  assign axi_rdata_low = axi_rdata[31:0];

  logic unused_outputs;

  assign unused_outputs = ^{axi_rdata[AXI_DATA_W-1:32], map_rd_req.is_write,
                            burst_err, line_err, line_exit, evt_line};

endmodule
