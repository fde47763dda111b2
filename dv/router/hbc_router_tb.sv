// Flat-port wrapper around one stack router with its bound checker.
module hbc_router_tb
  import hbc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [              NUM_CH-1:0] in_valid,
    output logic [              NUM_CH-1:0] in_ready,
    input  logic [         NUM_CH*PC_W-1:0] in_pc,
    input  logic [        NUM_CH*TAG_W-1:0] in_tag,
    input  logic [       PCS_PER_STACK-1:0] pc_credit,
    input  logic [           NUM_LANES-1:0] pool_free_valid,
    input  logic [NUM_LANES*POOL_IDX_W-1:0] pool_free_idx,
    output logic [              NUM_CH-1:0] adm_valid,
    output logic [        NUM_CH*TAG_W-1:0] adm_tag,
    output logic [       PCS_PER_STACK-1:0] pc_enq_valid,
    output logic [       PCS_PER_STACK-1:0] pc_enq_write,
    output logic [PCS_PER_STACK*QTAG_W-1:0] pc_enq_tag,
    output logic [           NUM_LANES-1:0] pool_alloc,
    output logic [                     3:0] build_num_ports,
    output logic [                     5:0] build_pcs_per_stack,
    output logic [                     5:0] build_queue_depth
);

  hbc_mem_req_t [       NUM_CH-1:0]                 req;
  hbc_wline_t   [       NUM_CH-1:0]                 line;
  logic         [       NUM_CH-1:0][     TAG_W-1:0] tag_out;
  hbc_pc_req_t  [PCS_PER_STACK-1:0]                 enq_req;
  logic         [    NUM_LANES-1:0][POOL_IDX_W-1:0] free_idx;
  logic         [    NUM_LANES-1:0]                 pool_wr_valid;
  logic         [    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_wr_idx;
  hbc_wline_t   [    NUM_LANES-1:0]                 pool_wr_line;
  logic         [              1:0]                 epoch_busy;
  logic                                             rst_core_n;

  // RESET
  // The router takes its reset from the synchronizer, as in the top level, so the lint waiver of
  // the synchronizer covers the net that its flops and the checkers' disable terms both read.
  hbc_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_core_n)
  );

  assign build_num_ports     = 4'(NUM_PORTS);
  assign build_pcs_per_stack = 6'(PCS_PER_STACK);
  assign build_queue_depth   = 6'(QUEUE_DEPTH);

  // REQUESTS
  // Bank, row and column are taken from the tag and the channel, and every write line carries
  // its channel and tag, so the checker can match each admission and pool write to its request.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      req[c].is_write = 1'(c % 2);
      req[c].pc       = in_pc[c*PC_W+:PC_W];
      req[c].tag      = in_tag[c*TAG_W+:TAG_W];
      req[c].bank     = BANK_W'(req[c].tag);
      req[c].row      = ROW_W'({4'(c), req[c].tag});
      req[c].col      = COL_W'(req[c].tag >> 2);
      req[c].epoch    = 1'b0;
      line[c].data    = {(LINE_W / 16) {4'(c), 5'(req[c].pc), req[c].tag}};
      line[c].mask    = '1;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      free_idx[l] = pool_free_idx[l*POOL_IDX_W+:POOL_IDX_W];
    end
  end

  hbc_stack_router u_router (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_req         (req),
      .in_line        (line),
      .adm_valid      (adm_valid),
      .adm_tag        (tag_out),
      .pc_enq_valid   (pc_enq_valid),
      .pc_enq_req     (enq_req),
      .pc_credit      (pc_credit),
      .pool_free_valid(pool_free_valid),
      .pool_free_idx  (free_idx),
      .pool_alloc     (pool_alloc),
      .pool_wr_valid  (pool_wr_valid),
      .pool_wr_idx    (pool_wr_idx),
      .pool_wr_line   (pool_wr_line),
      .epoch_busy     (epoch_busy)
  );

  // OUTPUTS
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      adm_tag[c*TAG_W+:TAG_W] = tag_out[c];
    end
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      pc_enq_write[p]              = enq_req[p].is_write;
      pc_enq_tag[p*QTAG_W+:QTAG_W] = enq_req[p].tag;
    end
  end

  logic unused;
  assign unused = ^{pool_wr_valid, pool_wr_idx, pool_wr_line, epoch_busy};

endmodule
