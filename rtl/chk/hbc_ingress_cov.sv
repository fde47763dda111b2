// Cover points of one host port.
module hbc_ingress_cov
  import hbc_pkg::*;
  import hbc_ingress_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            axi_awvalid,
    input logic                            axi_awready,
    input logic           [AXI_ADDR_W-1:0] axi_awaddr,
    input logic           [           2:0] axi_awsize,
    input logic           [           1:0] axi_awburst,
    input logic                            axi_bvalid,
    input logic                            axi_bready,
    input logic           [           1:0] axi_bresp,
    input logic                            axi_arvalid,
    input logic                            axi_arready,
    input logic           [AXI_ADDR_W-1:0] axi_araddr,
    input logic           [           2:0] axi_arsize,
    input logic           [           1:0] axi_arburst,
    input logic                            axi_rvalid,
    input logic                            axi_rready,
    input logic           [           1:0] axi_rresp,
    input hbc_err_event_t                  err_event
);

  localparam logic [2:0] SIZE_LINE = 3'd6;

  logic ar_fire;
  logic ar_narrow;
  logic ar_unaligned;
  logic aw_fire;
  logic aw_narrow;
  logic aw_unaligned;

  assign ar_fire      = axi_arvalid && axi_arready;
  assign ar_narrow    = (axi_arsize < SIZE_LINE);
  assign ar_unaligned = (axi_araddr[5:0] != '0);
  assign aw_fire      = axi_awvalid && axi_awready;
  assign aw_narrow    = (axi_awsize < SIZE_LINE);
  assign aw_unaligned = (axi_awaddr[5:0] != '0);

  // READ BURSTS
  cov_ar_fixed_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (axi_arburst == BURST_FIXED) && ar_narrow);
  cov_ar_fixed_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (axi_arburst == BURST_FIXED) && ar_unaligned);
  cov_ar_incr_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (axi_arburst == BURST_INCR) && ar_narrow);
  cov_ar_incr_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (axi_arburst == BURST_INCR) && ar_unaligned);
  cov_ar_wrap_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (axi_arburst == BURST_WRAP) && ar_narrow);
  cov_ar_wrap_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (axi_arburst == BURST_WRAP) && ar_unaligned);

  // WRITE BURSTS
  cov_aw_fixed_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (axi_awburst == BURST_FIXED) && aw_narrow);
  cov_aw_fixed_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (axi_awburst == BURST_FIXED) && aw_unaligned);
  cov_aw_incr_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (axi_awburst == BURST_INCR) && aw_narrow);
  cov_aw_incr_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (axi_awburst == BURST_INCR) && aw_unaligned);
  cov_aw_wrap_narrow :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (axi_awburst == BURST_WRAP) && aw_narrow);
  cov_aw_wrap_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (axi_awburst == BURST_WRAP) && aw_unaligned);

  // ERRORS
  cov_err_protocol_rd :
  cover property (@(posedge clk) disable iff (!rst_n) err_event.valid && (err_event.kind == ERR_PROTOCOL) && !err_event.is_write);
  cov_err_protocol_wr :
  cover property (@(posedge clk) disable iff (!rst_n) err_event.valid && (err_event.kind == ERR_PROTOCOL) && err_event.is_write);
  cov_err_isolation_rd :
  cover property (@(posedge clk) disable iff (!rst_n) err_event.valid && (err_event.kind == ERR_ISOLATION) && !err_event.is_write);
  cov_err_isolation_wr :
  cover property (@(posedge clk) disable iff (!rst_n) err_event.valid && (err_event.kind == ERR_ISOLATION) && err_event.is_write);
  cov_err_region_rd :
  cover property (@(posedge clk) disable iff (!rst_n) err_event.valid && (err_event.kind == ERR_REGION) && !err_event.is_write);
  cov_err_region_wr :
  cover property (@(posedge clk) disable iff (!rst_n) err_event.valid && (err_event.kind == ERR_REGION) && err_event.is_write);

  // ERROR RESPONSES
  cov_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && axi_rready && (axi_rresp == RESP_SLVERR));
  cov_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && axi_rready && (axi_rresp == RESP_DECERR));
  cov_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready && (axi_bresp == RESP_SLVERR));
  cov_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready && (axi_bresp == RESP_DECERR));

endmodule

bind hbc_ingress hbc_ingress_cov #(.ID_W(ID_W)) cov (.*);
