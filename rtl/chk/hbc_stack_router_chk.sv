// Assertions for the stack router.
module hbc_stack_router_chk
  import hbc_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic         [       NUM_CH-1:0]                 in_valid,
    input logic         [       NUM_CH-1:0]                 in_ready,
    input hbc_mem_req_t [       NUM_CH-1:0]                 in_req,
    input logic         [       NUM_CH-1:0]                 adm_valid,
    input logic         [       NUM_CH-1:0][     TAG_W-1:0] adm_tag,
    input logic         [PCS_PER_STACK-1:0]                 pc_enq_valid,
    input hbc_pc_req_t  [PCS_PER_STACK-1:0]                 pc_enq_req,
    input logic         [PCS_PER_STACK-1:0]                 pc_credit,
    input logic         [    NUM_LANES-1:0]                 pool_free_valid,
    input logic         [    NUM_LANES-1:0]                 pool_alloc,
    input logic         [    NUM_LANES-1:0]                 pool_wr_valid,
    input logic         [    NUM_LANES-1:0][POOL_IDX_W-1:0] pool_wr_idx,
    input logic         [              1:0]                 epoch_busy,
    input logic         [PCS_PER_STACK-1:0][  CREDIT_W-1:0] credit_cnt_q,
    input logic         [PCS_PER_STACK-1:0][    NUM_CH-1:0] pc_grant
);

  localparam int unsigned SHADOW_DEPTH = 4;  // head, spare and output registers, plus one
  localparam int unsigned SHADOW_PTR_W = 2;
  localparam int unsigned SHADOW_CNT_W = 3;
  localparam int unsigned EPOCH_CNT_W = 6;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             epoch;
    logic [PC_W-1:0]  pc;
  } shadow_t;

  // SHADOW CHANNEL ORDER
  shadow_t [NUM_CH-1:0][SHADOW_DEPTH-1:0] shadow_q;
  logic    [NUM_CH-1:0][SHADOW_PTR_W-1:0] shadow_wr_q;
  logic    [NUM_CH-1:0][SHADOW_PTR_W-1:0] shadow_rd_q;
  logic    [NUM_CH-1:0][SHADOW_CNT_W-1:0] shadow_cnt_q;
  shadow_t [NUM_CH-1:0]                   shadow_head;
  logic    [NUM_CH-1:0]                   in_fire;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_shadow
    assign in_fire[c]     = in_valid[c] && in_ready[c];
    assign shadow_head[c] = shadow_q[c][shadow_rd_q[c]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_wr_q[c]  <= '0;
        shadow_rd_q[c]  <= '0;
        shadow_cnt_q[c] <= '0;
      end else begin
        if (in_fire[c]) begin
          shadow_wr_q[c] <= shadow_wr_q[c] + 1'b1;
        end
        if (adm_valid[c]) begin
          shadow_rd_q[c] <= shadow_rd_q[c] + 1'b1;
        end
        shadow_cnt_q[c] <= shadow_cnt_q[c] + SHADOW_CNT_W'(in_fire[c]) -
            SHADOW_CNT_W'(adm_valid[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (in_fire[c]) begin
        shadow_q[c][shadow_wr_q[c]] <= '{
            tag: in_req[c].tag,
            epoch: in_req[c].epoch,
            pc: in_req[c].pc
        };
      end
    end

    a_channel_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[c] |-> (in_req[c].is_write == 1'(c % 2)));

    a_shadow_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_cnt_q[c] < SHADOW_CNT_W'(SHADOW_DEPTH));

    a_adm_known :
    assert property (@(posedge clk) disable iff (!rst_n) adm_valid[c] |-> (shadow_cnt_q[c] != '0));

    a_adm_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_valid[c] |-> (adm_tag[c] == shadow_head[c].tag));

    a_adm_pc :
    assert property (@(posedge clk) disable iff (!rst_n)
        adm_valid[c] |-> pc_enq_valid[shadow_head[c].pc]);

    a_adm_tag_form :
    assert property (@(posedge clk) disable iff (!rst_n)
        (adm_valid[c] && (c % 2 == 0)) |->
        (pc_enq_req[shadow_head[c].pc].tag == {DEST_W'(c / 2), shadow_head[c].tag}));
  end

  // ONE ADMISSION PER QUEUE
  logic [$clog2(NUM_CH+1)-1:0] adm_count;
  logic [$clog2(PCS_PER_STACK+1)-1:0] enq_count;

  always_comb begin
    adm_count = '0;
    enq_count = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      adm_count = adm_count + $bits(adm_count)'(adm_valid[c]);
    end
    for (int p = 0; p < PCS_PER_STACK; p++) begin
      enq_count = enq_count + $bits(enq_count)'(pc_enq_valid[p]);
    end
  end

  a_adm_matches_enq :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(adm_count) == 32'(enq_count));

  // CREDITS
  logic [PCS_PER_STACK-1:0][CREDIT_W:0] queue_room_q;

  for (genvar p = 0; p < PCS_PER_STACK; p++) begin : g_pc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_room_q[p] <= (CREDIT_W + 1)'(QUEUE_DEPTH);
      end else begin
        queue_room_q[p] <= queue_room_q[p] - (CREDIT_W + 1)'(pc_enq_valid[p]) +
            (CREDIT_W + 1)'(pc_credit[p]);
      end
    end

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pc_grant[p]));

    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit_cnt_q[p] <= CREDIT_W'(QUEUE_DEPTH));

    a_enq_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        pc_enq_valid[p] |-> (queue_room_q[p] != '0));

    a_room_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_room_q[p] <= (CREDIT_W + 1)'(QUEUE_DEPTH));
  end

  // POOL WRITES
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [PCS_PER_STACK/NUM_LANES-1:0] lane_write_enq;
    logic                               tag_match;

    always_comb begin
      tag_match = 1'b1;
      for (int k = 0; k < PCS_PER_STACK / NUM_LANES; k++) begin
        lane_write_enq[k] = pc_enq_valid[k*NUM_LANES+l] && pc_enq_req[k*NUM_LANES+l].is_write;
        if (lane_write_enq[k] && (pc_enq_req[k*NUM_LANES+l].tag != QTAG_W'(pool_wr_idx[l]))) begin
          tag_match = 1'b0;
        end
      end
    end

    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) pool_alloc[l] |-> pool_free_valid[l]);

    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_write_enq));

    a_write_pairs :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_wr_valid[l] == (lane_write_enq != '0));

    a_write_tag :
    assert property (@(posedge clk) disable iff (!rst_n) pool_wr_valid[l] |-> tag_match);

    a_write_follows_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) pool_alloc[l] |=> pool_wr_valid[l]);

    a_write_needs_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) !pool_alloc[l] |=> !pool_wr_valid[l]);
  end

  // EPOCHS
  logic [1:0][EPOCH_CNT_W-1:0] epoch_cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cnt_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        logic [EPOCH_CNT_W-1:0] count;
        count = epoch_cnt_q[e];
        for (int c = 0; c < NUM_CH; c++) begin
          count = count + EPOCH_CNT_W'(in_fire[c] && (in_req[c].epoch == 1'(e))) -
              EPOCH_CNT_W'(adm_valid[c] && (shadow_head[c].epoch == 1'(e)));
        end
        epoch_cnt_q[e] <= count;
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_epoch
    a_epoch_busy :
    assert property (@(posedge clk) disable iff (!rst_n) epoch_busy[e] == (epoch_cnt_q[e] != '0));
  end

endmodule

bind hbc_stack_router hbc_stack_router_chk chk (.*);
