// Reset check on the synthesized small build, started from unknown state.
`timescale 1ns / 10ps
module hbc_gate_reset_tb;
  import hbc_pkg::*;

  localparam time CLK_HALF     = 1.25ns;
  localparam int  RESET_CYCLES = 8;
  localparam int  IDLE_CYCLES  = 200;
  localparam int  AXI_ID_W     = 8;  // hbc_top default

  logic clk = 1'b0;
  logic rst_n;

  // CONTROL OUTPUTS
  logic [NUM_PORTS-1:0]                 s_axi_awready;
  logic [NUM_PORTS-1:0]                 s_axi_wready;
  logic [NUM_PORTS-1:0]                 s_axi_bvalid;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_bid;
  logic [NUM_PORTS-1:0][1:0]            s_axi_bresp;
  logic [NUM_PORTS-1:0]                 s_axi_arready;
  logic [NUM_PORTS-1:0]                 s_axi_rvalid;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_rid;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][1:0]            s_axi_rresp;
  logic [NUM_PORTS-1:0]                 s_axi_rlast;
  logic [31:0]                          apb_prdata;
  logic                                 apb_pready;
  logic                                 apb_pslverr;
  logic [NUM_PCS-1:0]                   hbm_row_valid;
  logic [NUM_PCS-1:0][2:0]              hbm_row_cmd;
  logic [NUM_PCS-1:0][BANK_W-1:0]       hbm_row_bank;
  logic [NUM_PCS-1:0][ROW_W-1:0]        hbm_row_addr;
  logic [NUM_PCS-1:0]                   hbm_col_valid;
  logic [NUM_PCS-1:0]                   hbm_col_write;
  logic [NUM_PCS-1:0][BANK_W-1:0]       hbm_col_bank;
  logic [NUM_PCS-1:0][COL_W-1:0]        hbm_col_addr;
  logic [NUM_PCS-1:0]                   hbm_wdata_valid;
  logic [NUM_PCS-1:0][BEAT_W-1:0]       hbm_wdata;
  logic [NUM_PCS-1:0][BEAT_STRB_W-1:0]  hbm_wdata_strb;
  logic                                 irq;

  always #CLK_HALF clk = ~clk;

  // IDLE INPUTS
  hbc_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awvalid  ('0),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awid     ('0),
      .s_axi_awaddr   ('0),
      .s_axi_awlen    ('0),
      .s_axi_awsize   ('0),
      .s_axi_awburst  ('0),
      .s_axi_awlock   ('0),
      .s_axi_awcache  ('0),
      .s_axi_awprot   ('0),
      .s_axi_wvalid   ('0),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    ('0),
      .s_axi_wstrb    ('0),
      .s_axi_wlast    ('0),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   ('1),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_arvalid  ('0),
      .s_axi_arready  (s_axi_arready),
      .s_axi_arid     ('0),
      .s_axi_araddr   ('0),
      .s_axi_arlen    ('0),
      .s_axi_arsize   ('0),
      .s_axi_arburst  ('0),
      .s_axi_arlock   ('0),
      .s_axi_arcache  ('0),
      .s_axi_arprot   ('0),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   ('1),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .apb_psel       (1'b0),
      .apb_penable    (1'b0),
      .apb_pwrite     (1'b0),
      .apb_paddr      ('0),
      .apb_pwdata     ('0),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .hbm_temp       ('0),
      .hbm_phy_ready  ('1),
      .hbm_row_valid  (hbm_row_valid),
      .hbm_row_cmd    (hbm_row_cmd),
      .hbm_row_bank   (hbm_row_bank),
      .hbm_row_addr   (hbm_row_addr),
      .hbm_col_valid  (hbm_col_valid),
      .hbm_col_write  (hbm_col_write),
      .hbm_col_bank   (hbm_col_bank),
      .hbm_col_addr   (hbm_col_addr),
      .hbm_wdata_valid(hbm_wdata_valid),
      .hbm_wdata      (hbm_wdata),
      .hbm_wdata_strb (hbm_wdata_strb),
      .hbm_rdata_valid('0),
      .hbm_rdata      ('0),
      .irq            (irq)
  );

  // KNOWN-VALUE CHECK
  int errors = 0;

  task automatic check_known(input string phase, input int cycle);
    string unknown = "";
    if ($isunknown(s_axi_awready)) unknown = {unknown, " s_axi_awready"};
    if ($isunknown(s_axi_wready)) unknown = {unknown, " s_axi_wready"};
    if ($isunknown(s_axi_bvalid)) unknown = {unknown, " s_axi_bvalid"};
    if ($isunknown(s_axi_arready)) unknown = {unknown, " s_axi_arready"};
    if ($isunknown(s_axi_rvalid)) unknown = {unknown, " s_axi_rvalid"};
    if ($isunknown(apb_pready)) unknown = {unknown, " apb_pready"};
    if ($isunknown(hbm_row_valid)) unknown = {unknown, " hbm_row_valid"};
    if ($isunknown(hbm_row_cmd)) unknown = {unknown, " hbm_row_cmd"};
    if ($isunknown(hbm_col_valid)) unknown = {unknown, " hbm_col_valid"};
    if ($isunknown(hbm_col_write)) unknown = {unknown, " hbm_col_write"};
    if ($isunknown(hbm_wdata_valid)) unknown = {unknown, " hbm_wdata_valid"};
    if ($isunknown(irq)) unknown = {unknown, " irq"};
    if (unknown != "") begin
      errors++;
      if (errors <= 10) $display("unknown %s cycle %0d:%s", phase, cycle, unknown);
    end
  endtask

  // Reset falls from unknown rather than starting low, so the cell models see an edge.
  initial begin
    #1ns rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("in reset", cycle);
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end
    if (errors == 0) begin
      $display("PASS gate.reset_known: control outputs known in reset and for %0d idle cycles",
               IDLE_CYCLES);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL gate.reset_known: %0d cycles with an unknown control output", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
