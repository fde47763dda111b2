// Assertions for the address map pipeline.
module hbc_addr_map_chk
  import hbc_pkg::*;
#(
    parameter bit MIGRATION = 1'b0,
    parameter bit HAS_DATA = 1'b1,
    localparam int unsigned OUT_CH = MIGRATION ? 2 : 1,
    localparam int unsigned SPLIT_W = 1 + TAG_W + REGION_W + BUCKET_W + BOFF_W + 1,
    localparam int unsigned LOOKUP_W = SPLIT_W + 2 * $bits(hbc_table_entry_t)
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    in_valid,
    input hbc_line_req_t                                           in_req,
    input logic                                                    in_ready,
    input hbc_region_cfg_t  [  NUM_REGIONS-1:0]                    cfg_region,
    input hbc_table_entry_t [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    input hbc_table_entry_t [TABLE_ENTRIES-1:0]                    cfg_stage_table,
    input hbc_mig_state_t                                          mig_state,
    input logic             [   NUM_STACKS-1:0][       OUT_CH-1:0] out_valid,
    input logic             [   NUM_STACKS-1:0][       OUT_CH-1:0] out_ready,
    input hbc_mem_req_t                                            out_req,
    input hbc_wline_t                                              out_line,
    input logic                                                    err_valid,
    input logic             [              1:0]                    epoch_busy,
    input logic                                                    in_fire,
    input logic                                                    in_accept,
    input logic                                                    valid_s3_q,
    input logic                                                    s3_leave,
    input logic                                                    stage4_hold,
    input logic                                                    choose_staging,
    input logic             [     LOOKUP_W-1:0]                    lookup_s3_q,
    input hbc_table_entry_t                                        chosen_entry,
    input logic                                                    out_fire
);

  localparam int unsigned MAX_INFLIGHT = 5;  // skid and four pipeline registers
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_PTR_W = 3;
  localparam int unsigned COUNT_W = 4;

  typedef struct packed {
    logic                is_write;
    logic [TAG_W-1:0]    tag;
    logic [REGION_W-1:0] region;
    logic [BUCKET_W-1:0] bucket;
    logic [BOFF_W-1:0]   offset;
    logic                use_staging;
  } split_view_t;

  split_view_t                            held;
  logic                                   ref_in_region;
  logic                                   ref_staging;
  logic                                   ref_hold;
  logic        [COUNT_W-1:0]              inflight_q;
  logic        [        1:0][COUNT_W-1:0] epoch_count_q;

  logic                                   unused_fields;

  assign held = split_view_t'(lookup_s3_q[LOOKUP_W-1-:SPLIT_W]);
  assign unused_fields = ^{
      lookup_s3_q[LOOKUP_W-SPLIT_W-1:0], held, in_req.line, valid_s3_q, ref_staging, ref_hold
  };

  // REFERENCE CHOICE
  always_comb begin
    ref_in_region = mig_state.active && (held.region == mig_state.region);
    ref_staging = 1'b0;
    ref_hold = 1'b0;
    if (ref_in_region) begin
      if (mig_state.done[held.bucket]) begin
        ref_staging = 1'b1;
      end else if ((held.bucket == mig_state.bucket) && (held.offset < mig_state.ptr)) begin
        ref_staging = 1'b1;
      end else if ((held.bucket == mig_state.bucket) && mig_state.hold_valid &&
                   (held.offset >= mig_state.ptr) && (held.offset <= mig_state.hold_top)) begin
        ref_hold = 1'b1;
      end
    end
  end

  // REFERENCE ENTRY
  // The entry is taken from the tables of the cycle in which the request leaves,
  // whatever cycle the pipeline read them in.
  hbc_table_entry_t ref_cur_entry;
  hbc_table_entry_t ref_stage_entry;
  hbc_table_entry_t ref_entry;
  logic             ref_use_staging;
  logic             region_enabled;

  assign ref_cur_entry = cfg_cur_table[held.region][held.bucket];
  assign ref_stage_entry = (mig_state.active && (held.region == mig_state.region)) ?
      cfg_stage_table[held.bucket] : ref_cur_entry;
  assign ref_use_staging = MIGRATION ? held.use_staging : ref_staging;
  assign ref_entry = ref_use_staging ? ref_stage_entry : ref_cur_entry;
  assign region_enabled = cfg_region[held.region].enable;

  // SHADOW COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q    <= '0;
      epoch_count_q <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(in_accept) - COUNT_W'(out_fire);
      for (int e = 0; e < 2; e++) begin
        epoch_count_q[e] <= epoch_count_q[e] +
            COUNT_W'(s3_leave && (mig_state.epoch == 1'(e))) -
            COUNT_W'(out_fire && (out_req.epoch == 1'(e)));
      end
    end
  end

  // ORDER
  logic [ORDER_DEPTH-1:0][TAG_W:0] order_q;
  logic [ORDER_PTR_W-1:0]          order_wr_q;
  logic [ORDER_PTR_W-1:0]          order_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (in_accept) begin
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (out_fire) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      order_q[order_wr_q] <= {in_req.is_write, in_req.tag};
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> ({out_req.is_write, out_req.tag} == order_q[order_rd_q]));

  // OUTPUT HANDSHAKE
  a_out_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_valid));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((out_valid != '0) && !out_fire) |=>
      ((out_valid == $past(
      out_valid
  )) && (out_req == $past(
      out_req
  )) && (out_line == $past(
      out_line
  ))));

  a_out_fire :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire == ((out_valid & out_ready) != '0));

  if (MIGRATION) begin : g_split
    for (genvar s = 0; s < NUM_STACKS; s++) begin : g_stack
      for (genvar c = 0; c < OUT_CH; c++) begin : g_channel
        a_out_channel :
        assert property (@(posedge clk) disable iff (!rst_n)
            out_valid[s][c] |-> (out_req.is_write == 1'(c)));
      end
    end
  end

  if (!HAS_DATA) begin : g_no_data
    a_no_data :
    assert property (@(posedge clk) disable iff (!rst_n) out_line == '0);
  end

  // ERROR COMPLETIONS
  a_err_follows :
  assert property (@(posedge clk) disable iff (!rst_n) (in_fire && !in_accept) |=> err_valid);

  a_err_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_fire && !in_accept) |=> !err_valid);

  a_in_fire :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire == (in_valid && in_ready));

  // HOLD AND CHOICE
  if (MIGRATION) begin : g_engine
    a_never_held :
    assert property (@(posedge clk) disable iff (!rst_n) !stage4_hold);

    a_choice_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        s3_leave |-> (choose_staging == held.use_staging));
  end else begin : g_host
    a_hold_matches :
    assert property (@(posedge clk) disable iff (!rst_n) valid_s3_q |-> (stage4_hold == ref_hold));

    a_held_stays :
    assert property (@(posedge clk) disable iff (!rst_n) (valid_s3_q && ref_hold) |-> !s3_leave);

    a_choice_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        s3_leave |-> (choose_staging == ref_staging));
  end

  // ENTRY OF THE LEAVING CYCLE
  // A TABLE write may change a disabled region under a request that matched it
  // earlier, so only enabled regions are checked. Their tables change only at
  // a table swap.
  a_entry_of_this_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3_leave && region_enabled) |-> (chosen_entry == ref_entry));

  // OCCUPANCY AND EPOCHS
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= COUNT_W'(MAX_INFLIGHT));

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inflight_q == COUNT_W'(MAX_INFLIGHT)) |-> !in_ready);

  for (genvar e = 0; e < 2; e++) begin : g_epoch
    a_epoch_busy :
    assert property (@(posedge clk) disable iff (!rst_n) epoch_busy[e] == (epoch_count_q[e] != '0));

    a_epoch_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
        (s3_leave && (mig_state.epoch == 1'(e))) |=> epoch_busy[e]);
  end

endmodule

bind hbc_addr_map hbc_addr_map_chk #(
    .MIGRATION(MIGRATION),
    .HAS_DATA (HAS_DATA)
) chk (.*);
