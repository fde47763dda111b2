// AXI4 host port with extent check, read reorder and write merge.
module hbc_ingress
  import hbc_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned ID_W    = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          axi_awvalid,
    output logic                                          axi_awready,
    input  logic           [         ID_W-1:0]            axi_awid,
    input  logic           [   AXI_ADDR_W-1:0]            axi_awaddr,
    input  logic           [              7:0]            axi_awlen,
    input  logic           [              2:0]            axi_awsize,
    input  logic           [              1:0]            axi_awburst,
    input  logic                                          axi_awlock,
    input  logic           [              3:0]            axi_awcache,
    input  logic           [              2:0]            axi_awprot,
    input  logic                                          axi_wvalid,
    output logic                                          axi_wready,
    input  logic           [   AXI_DATA_W-1:0]            axi_wdata,
    input  logic           [   AXI_STRB_W-1:0]            axi_wstrb,
    input  logic                                          axi_wlast,
    output logic                                          axi_bvalid,
    input  logic                                          axi_bready,
    output logic           [         ID_W-1:0]            axi_bid,
    output logic           [              1:0]            axi_bresp,
    input  logic                                          axi_arvalid,
    output logic                                          axi_arready,
    input  logic           [         ID_W-1:0]            axi_arid,
    input  logic           [   AXI_ADDR_W-1:0]            axi_araddr,
    input  logic           [              7:0]            axi_arlen,
    input  logic           [              2:0]            axi_arsize,
    input  logic           [              1:0]            axi_arburst,
    input  logic                                          axi_arlock,
    input  logic           [              3:0]            axi_arcache,
    input  logic           [              2:0]            axi_arprot,
    output logic                                          axi_rvalid,
    input  logic                                          axi_rready,
    output logic           [         ID_W-1:0]            axi_rid,
    output logic           [   AXI_DATA_W-1:0]            axi_rdata,
    output logic           [              1:0]            axi_rresp,
    output logic                                          axi_rlast,
    input  hbc_extent_t    [HOST_GRANULES-1:0]            cfg_extent,
    input  hbc_owner_t     [ DEV_GRANULES-1:0]            cfg_owner,
    input  logic                                          iso_hold,
    output logic                                          iso_busy,
    output logic                                          map_rd_valid,
    input  logic                                          map_rd_ready,
    output hbc_line_req_t                                 map_rd_req,
    output logic                                          map_wr_valid,
    input  logic                                          map_wr_ready,
    output hbc_line_req_t                                 map_wr_req,
    output hbc_wline_t                                    map_wr_line,
    input  logic                                          map_rd_err_valid,
    input  logic           [        TAG_W-1:0]            map_rd_err_tag,
    input  logic                                          map_wr_err_valid,
    input  logic           [        TAG_W-1:0]            map_wr_err_tag,
    input  logic           [   NUM_STACKS-1:0]            adm_rd_valid,
    input  logic           [   NUM_STACKS-1:0]            adm_wr_valid,
    input  logic           [   NUM_STACKS-1:0][TAG_W-1:0] adm_wr_tag,
    input  logic                                          ret_valid,
    input  logic           [        TAG_W-1:0]            ret_tag,
    input  logic           [       LINE_W-1:0]            ret_data,
    output logic                                          evt_rd_line,
    output logic                                          evt_wr_line,
    output logic                                          evt_iso_err,
    output logic                                          evt_region_err,
    output hbc_err_event_t                                err_event
);

  localparam int unsigned ERR_SRCS = 4;
  localparam int unsigned FLIGHT_W = 6;  // lines between the exits and the PC queues
  localparam int unsigned RETIRE_W = $clog2(2 * NUM_STACKS + 3);

  // Exclusive accesses are answered as normal ones, and cache and protection
  // attributes have no effect. Write beats are counted from AWLEN, so WLAST
  // is not used.
  logic unused_attributes;

  assign unused_attributes = ^{axi_awlock, axi_awcache, axi_awprot, axi_arlock, axi_arcache,
                               axi_arprot, axi_wlast};

  // READ PATH
  hbc_err_event_t rd_burst_err;
  hbc_err_event_t rd_line_err;
  logic           rd_burst_err_taken;
  logic           rd_line_err_taken;
  logic           rd_line_exit;

  hbc_ingress_rd #(
      .PORT_ID(PORT_ID),
      .ID_W   (ID_W)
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
      .iso_hold        (iso_hold),
      .map_rd_valid    (map_rd_valid),
      .map_rd_ready    (map_rd_ready),
      .map_rd_req      (map_rd_req),
      .map_rd_err_valid(map_rd_err_valid),
      .map_rd_err_tag  (map_rd_err_tag),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_data        (ret_data),
      .burst_err       (rd_burst_err),
      .burst_err_taken (rd_burst_err_taken),
      .line_err        (rd_line_err),
      .line_err_taken  (rd_line_err_taken),
      .line_exit       (rd_line_exit),
      .evt_line        (evt_rd_line)
  );

  // WRITE PATH
  hbc_err_event_t wr_burst_err;
  hbc_err_event_t wr_line_err;
  logic           wr_burst_err_taken;
  logic           wr_line_err_taken;
  logic           wr_line_exit;

  hbc_ingress_wr #(
      .PORT_ID(PORT_ID),
      .ID_W   (ID_W)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (axi_awready),
      .axi_awid        (axi_awid),
      .axi_awaddr      (axi_awaddr),
      .axi_awlen       (axi_awlen),
      .axi_awsize      (axi_awsize),
      .axi_awburst     (axi_awburst),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (axi_wready),
      .axi_wdata       (axi_wdata),
      .axi_wstrb       (axi_wstrb),
      .axi_bvalid      (axi_bvalid),
      .axi_bready      (axi_bready),
      .axi_bid         (axi_bid),
      .axi_bresp       (axi_bresp),
      .cfg_extent      (cfg_extent),
      .cfg_owner       (cfg_owner),
      .iso_hold        (iso_hold),
      .map_wr_valid    (map_wr_valid),
      .map_wr_ready    (map_wr_ready),
      .map_wr_req      (map_wr_req),
      .map_wr_line     (map_wr_line),
      .map_wr_err_valid(map_wr_err_valid),
      .map_wr_err_tag  (map_wr_err_tag),
      .adm_wr_valid    (adm_wr_valid),
      .adm_wr_tag      (adm_wr_tag),
      .burst_err       (wr_burst_err),
      .burst_err_taken (wr_burst_err_taken),
      .line_err        (wr_line_err),
      .line_err_taken  (wr_line_err_taken),
      .line_exit       (wr_line_exit),
      .evt_line        (evt_wr_line)
  );

  // ERROR EVENTS
  // One event leaves per cycle, so sources that meet in a cycle wait in turn.
  logic           [ERR_SRCS-1:0] err_req;
  logic           [ERR_SRCS-1:0] err_grant;
  hbc_err_event_t [ERR_SRCS-1:0] err_src;
  hbc_err_event_t                err_pick;

  assign err_src = {wr_line_err, rd_line_err, wr_burst_err, rd_burst_err};

  always_comb begin
    for (int i = 0; i < ERR_SRCS; i++) begin
      err_req[i] = err_src[i].valid;
    end
  end

  hbc_rr_arb #(
      .N(ERR_SRCS)
  ) u_err_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (err_req),
      .advance(err_req != '0),
      .grant  (err_grant)
  );

  assign rd_burst_err_taken = err_grant[0];
  assign wr_burst_err_taken = err_grant[1];
  assign rd_line_err_taken  = err_grant[2];
  assign wr_line_err_taken  = err_grant[3];

  always_comb begin
    err_pick = '0;
    for (int i = 0; i < ERR_SRCS; i++) begin
      if (err_grant[i]) begin
        err_pick = err_pick | err_src[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_event      <= '0;
      evt_iso_err    <= 1'b0;
      evt_region_err <= 1'b0;
    end else begin
      err_event      <= err_pick;
      evt_iso_err    <= err_pick.valid && (err_pick.kind == ERR_ISOLATION);
      evt_region_err <= err_pick.valid && (err_pick.kind == ERR_REGION);
    end
  end

  // LINES IN FLIGHT
  // A line counts from its exit until its PC queue takes it or the map completes it outside every
  // region. An extent or owner write holds PREADY while any port has one.
  logic [FLIGHT_W-1:0] flight_q;
  logic [RETIRE_W-1:0] flight_retired;

  always_comb begin
    flight_retired = RETIRE_W'(map_rd_err_valid) + RETIRE_W'(map_wr_err_valid);
    for (int s = 0; s < NUM_STACKS; s++) begin
      flight_retired = flight_retired + RETIRE_W'(adm_rd_valid[s]) + RETIRE_W'(adm_wr_valid[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (rd_line_exit || wr_line_exit || (flight_retired != '0)) begin
      flight_q <= flight_q + FLIGHT_W'(rd_line_exit) + FLIGHT_W'(wr_line_exit)
                - FLIGHT_W'(flight_retired);
    end
  end

  assign iso_busy = (flight_q != '0);

endmodule
