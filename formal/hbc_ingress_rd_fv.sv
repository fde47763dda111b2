// Formal harness of the ingress read path.
module hbc_ingress_rd_fv
  import hbc_pkg::*;
  import hbc_ingress_pkg::*;
#(
    parameter int unsigned ID_W = 2
) (
    input logic                            clk,
    input logic                            axi_arvalid,
    input logic        [         ID_W-1:0] axi_arid,
    input logic        [   AXI_ADDR_W-1:0] axi_araddr,
    input logic        [              7:0] axi_arlen,
    input logic        [              2:0] axi_arsize,
    input logic        [              1:0] axi_arburst,
    input logic                            axi_rready,
    input hbc_extent_t [HOST_GRANULES-1:0] cfg_extent,
    input hbc_owner_t  [ DEV_GRANULES-1:0] cfg_owner,
    input logic                            map_rd_ready,
    input logic                            map_rd_err_valid,
    input logic        [        TAG_W-1:0] map_rd_err_tag,
    input logic                            ret_valid,
    input logic        [        TAG_W-1:0] ret_tag,
    input logic        [       LINE_W-1:0] ret_data,
    input logic                            iso_hold,
    input logic                            burst_err_taken,
    input logic                            line_err_taken
);

  // RESET
  logic rst_n;
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // LEGAL FULL-LINE BURSTS
  // The line marker counts one line per beat, so this task keeps to
  // full-line INCR bursts inside their page and to a port that owns every
  // granule. The extent table also holds still, because a line revoked at the
  // exit never reaches the map and would shift the line numbering.
`ifdef HBC_FV_LINE_MARK
  hbc_extent_t [HOST_GRANULES-1:0] extent_q;

  always_ff @(posedge clk) begin
    extent_q <= cfg_extent;
  end

  always_comb begin
    if (rst_n) begin
      assume (cfg_extent == extent_q);
    end
    assume (axi_arburst == BURST_INCR);
    assume (axi_arsize == 3'd6);
    assume (axi_araddr[LINE_OFFSET_W-1:0] == '0);
    assume (9'(axi_araddr[PAGE_OFF_W-1:LINE_OFFSET_W]) + 9'(axi_arlen) < 9'd64);
    for (int g = 0; g < HOST_GRANULES; g++) begin
      assume (cfg_extent[g].valid);
    end
    for (int d = 0; d < DEV_GRANULES; d++) begin
      assume (cfg_owner[d].valid && cfg_owner[d].port == PORT_W'(0));
    end
  end
`endif

  // UNIT
  logic                            axi_arready;
  logic                            axi_rvalid;
  logic           [      ID_W-1:0] axi_rid;
  logic           [AXI_DATA_W-1:0] axi_rdata;
  logic           [           1:0] axi_rresp;
  logic                            axi_rlast;
  logic                            map_rd_valid;
  hbc_line_req_t                   map_rd_req;
  hbc_err_event_t                  burst_err;
  hbc_err_event_t                  line_err;
  logic                            line_exit;
  logic                            evt_line;

  hbc_ingress_rd #(
      .PORT_ID(0),
      .ID_W   (ID_W)
  ) dut (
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
      .iso_hold        (iso_hold),
      .map_rd_valid    (map_rd_valid),
      .map_rd_ready    (map_rd_ready),
      .map_rd_req      (map_rd_req),
      .map_rd_err_valid(map_rd_err_valid),
      .map_rd_err_tag  (map_rd_err_tag),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_data        (ret_data),
      .burst_err       (burst_err),
      .burst_err_taken (burst_err_taken),
      .line_err        (line_err),
      .line_err_taken  (line_err_taken),
      .line_exit       (line_exit),
      .evt_line        (evt_line)
  );

endmodule
