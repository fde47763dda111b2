// Address map pipeline from a device line address to a stack, PC, bank, row and column.
module hbc_addr_map
  import hbc_pkg::*;
#(
    parameter bit MIGRATION = 1'b0,
    parameter bit HAS_DATA = 1'b1,
    localparam int unsigned OUT_CH = MIGRATION ? 2 : 1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     in_valid,
    output logic                                                     in_ready,
    input  hbc_line_req_t                                            in_req,
    input  hbc_wline_t                                               in_line,
    input  logic                                                     in_use_staging,
    input  hbc_region_cfg_t   [  NUM_REGIONS-1:0]                    cfg_region,
    input  hbc_region_stack_t [  NUM_REGIONS-1:0][   NUM_STACKS-1:0] cfg_region_stack,
    input  hbc_table_entry_t  [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    input  hbc_table_entry_t  [TABLE_ENTRIES-1:0]                    cfg_stage_table,
    input  logic              [     REGION_W-1:0]                    cfg_mig_region,
    input  hbc_mig_state_t                                           mig_state,
    output logic              [   NUM_STACKS-1:0][       OUT_CH-1:0] out_valid,
    input  logic              [   NUM_STACKS-1:0][       OUT_CH-1:0] out_ready,
    output hbc_mem_req_t                                             out_req,
    output hbc_wline_t                                               out_line,
    output logic                                                     err_valid,
    output logic              [        TAG_W-1:0]                    err_tag,
    output logic              [              1:0]                    epoch_busy
);

  localparam int unsigned BANK_LSB = COL_W + PC_W;
  localparam int unsigned ROW_LSB = COL_W + PC_W + BANK_W;

  typedef struct packed {
    logic                is_write;
    logic [TAG_W-1:0]    tag;
    logic [REGION_W-1:0] region;
    logic [BUCKET_W-1:0] bucket;
    logic [BOFF_W-1:0]   offset;
    logic                use_staging;  // migration pipeline only
  } split_t;

  typedef struct packed {
    split_t           split;
    hbc_table_entry_t cur_entry;
    hbc_table_entry_t stage_entry;
  } lookup_t;

  typedef struct packed {
    logic                    is_write;
    logic [TAG_W-1:0]        tag;
    logic                    epoch;
    logic [STACK_W-1:0]      target_stack;
    logic [STACK_LINE_W-1:0] base;
    logic [STACK_LINE_W-1:0] offset;
  } place_t;

  function automatic logic [DEV_LINE_W-1:0] region_low_mask(
      input logic [SIZE_LOG2_W-1:0] size_log2);
    logic [DEV_LINE_W-1:0] mask;
    for (int i = 0; i < DEV_LINE_W; i++) begin
      mask[i] = (i < int'(size_log2));
    end
    return mask;
  endfunction

  // STAGE 2 REGION MATCH AND BUCKET SPLIT
  logic   [NUM_REGIONS-1:0] region_hit;
  logic   [NUM_REGIONS-1:0] region_first;
  logic                     region_found;
  logic   [   REGION_W-1:0] region_index;
  logic   [ DEV_LINE_W-1:0] region_offset;
  split_t                   split_in;
  logic                     in_fire;
  logic                     in_accept;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_hit[r] = cfg_region[r].enable &&
          ((in_req.line & ~region_low_mask(cfg_region[r].size_log2)) == cfg_region[r].base);
    end
  end

  // Select the offset one-hot to keep the masks off the priority encode path.
  always_comb begin
    region_first  = region_hit & ~(region_hit - 1'b1);
    region_found  = (region_hit != '0);
    region_index  = '0;
    region_offset = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (region_first[r]) begin
        region_index  = region_index | REGION_W'(r);
        region_offset = region_offset | (in_req.line & region_low_mask(cfg_region[r].size_log2));
      end
    end
  end

  always_comb begin
    split_in.is_write    = in_req.is_write;
    split_in.tag         = in_req.tag;
    split_in.region      = region_index;
    split_in.offset      = region_offset[DEV_LINE_W-1:LINE_OFFSET_W];
    split_in.bucket      = region_offset[BUCKET_W-1:0] ^ hbc_fold_offset(split_in.offset);
    split_in.use_staging = MIGRATION ? in_use_staging : 1'b0;
  end

  // STAGE 2 REGISTER AND SKID
  // The skid entry keeps in_ready a pure flop output. A stall at stage 4 or at
  // the router therefore never reaches the ingress combinationally.
  split_t split_s2_q;
  split_t split_skid_q;
  logic   valid_s2_q;
  logic   valid_skid_q;
  logic   s2_load;
  logic   s2_fill;
  logic   s2_advance;
  logic   skid_load;
  logic   s3_free;

  assign in_ready   = !valid_skid_q;
  assign in_fire    = in_valid && in_ready;
  assign in_accept  = in_fire && region_found;
  assign s2_advance = valid_s2_q && s3_free;
  assign s2_load    = !valid_s2_q || s3_free;
  assign s2_fill    = s2_load && (valid_skid_q || in_accept);
  assign skid_load  = in_accept && valid_s2_q && !s3_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q   <= 1'b0;
      valid_skid_q <= 1'b0;
    end else begin
      if (s2_load) begin
        valid_s2_q <= valid_skid_q || in_accept;
      end
      if (skid_load || (valid_skid_q && s2_load)) begin
        valid_skid_q <= skid_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_fill) begin
      split_s2_q <= valid_skid_q ? split_skid_q : split_in;
    end
    if (skid_load) begin
      split_skid_q <= split_in;
    end
  end

  // NO-REGION COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_tag   <= '0;
    end else begin
      err_valid <= in_fire && !region_found;
      if (in_fire && !region_found) begin
        err_tag <= in_req.tag;
      end
    end
  end

  // STAGE 3 TABLE READ
  // A request kept in stage 4 by the router rereads both entries every cycle,
  // so it never leaves with a current entry read before the table swap. A held
  // request skips the reread, which is safe because the swap cannot happen
  // while any bucket is still held, and the read address then never depends
  // on the migration state.
  lookup_t                lookup_s3_q;
  logic                   valid_s3_q;
  logic                   s3_leave;
  logic                   s4_free;
  logic                   stage4_hold;
  logic                   reread_s3;
  logic    [REGION_W-1:0] read_region;
  logic    [BUCKET_W-1:0] read_bucket;

  assign s3_leave    = valid_s3_q && !stage4_hold && s4_free;
  assign s3_free     = !valid_s3_q || s3_leave;
  assign reread_s3   = valid_s3_q && !s4_free;
  assign read_region = reread_s3 ? lookup_s3_q.split.region : split_s2_q.region;
  assign read_bucket = reread_s3 ? lookup_s3_q.split.bucket : split_s2_q.bucket;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else if (s3_free) begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      lookup_s3_q.split <= split_s2_q;
    end
    if (s2_advance || reread_s3) begin
      lookup_s3_q.cur_entry <= cfg_cur_table[read_region][read_bucket];
      lookup_s3_q.stage_entry <= (read_region == cfg_mig_region) ?
          cfg_stage_table[read_bucket] : cfg_cur_table[read_region][read_bucket];
    end
  end

  // STAGE 4 HOLD CHECK AND CHOICE
  logic                               mig_region_match;
  logic                               bucket_done;
  logic                               bucket_current;
  logic                               below_ptr;
  logic                               inside_hold;
  logic                               choose_staging;
  hbc_table_entry_t                   chosen_entry;
  logic             [    STACK_W-1:0] chosen_stack;
  logic             [SIZE_LOG2_W-1:0] slot_shift;
  place_t                             place_s4_in;

  assign mig_region_match = mig_state.active && (lookup_s3_q.split.region == mig_state.region);
  assign bucket_done = mig_state.done[lookup_s3_q.split.bucket];
  assign bucket_current = (lookup_s3_q.split.bucket == mig_state.bucket);
  assign below_ptr = (lookup_s3_q.split.offset < mig_state.ptr);
  assign inside_hold      = mig_state.hold_valid && !below_ptr &&
      (lookup_s3_q.split.offset <= mig_state.hold_top);

  if (MIGRATION) begin : g_choice_engine
    logic unused_mig_fields;
    assign unused_mig_fields = ^{mig_region_match, bucket_done, bucket_current, inside_hold};
    assign choose_staging = lookup_s3_q.split.use_staging;
    assign stage4_hold    = 1'b0;
  end else begin : g_choice_host
    assign choose_staging = mig_region_match && (bucket_done || (bucket_current && below_ptr));
    assign stage4_hold    = mig_region_match && !bucket_done && bucket_current && inside_hold;
  end

  assign chosen_entry = choose_staging ? lookup_s3_q.stage_entry : lookup_s3_q.cur_entry;
  assign chosen_stack = (NUM_STACKS > 1) ? chosen_entry.stack : '0;
  assign slot_shift   = cfg_region[lookup_s3_q.split.region].size_log2 - SIZE_LOG2_W'(BUCKET_W);

  // The OR equals the sum because slot and bucket offset bits never overlap.
  always_comb begin
    place_s4_in.is_write = lookup_s3_q.split.is_write;
    place_s4_in.tag = lookup_s3_q.split.tag;
    place_s4_in.epoch = mig_state.epoch;
    place_s4_in.target_stack = chosen_stack;
    place_s4_in.base = cfg_region_stack[lookup_s3_q.split.region][chosen_stack].base;
    place_s4_in.offset   = (STACK_LINE_W'(chosen_entry.slot) << slot_shift) |
        STACK_LINE_W'(lookup_s3_q.split.offset);
  end

  // STAGE 4 REGISTER
  place_t place_s4_q;
  logic   valid_s4_q;
  logic   out_free;

  assign s4_free = !valid_s4_q || out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
    end else if (s4_free) begin
      valid_s4_q <= s3_leave;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_leave) begin
      place_s4_q <= place_s4_in;
    end
  end

  // STAGE 5 LOCATION AND HASH
  logic         [STACK_LINE_W-1:0] stack_line;
  logic         [       ROW_W-1:0] stack_row;
  hbc_mem_req_t                    out_req_in;
  logic         [      OUT_CH-1:0] out_channel;

  assign stack_line = place_s4_q.base + place_s4_q.offset;
  assign stack_row  = stack_line[ROW_LSB+:ROW_W];

  always_comb begin
    out_req_in.is_write = place_s4_q.is_write;
    out_req_in.pc       = stack_line[COL_W+:PC_W] ^ hbc_fold_row_pc(stack_row);
    out_req_in.bank     = stack_line[BANK_LSB+:BANK_W] ^ hbc_fold_row_bank(stack_row);
    out_req_in.row      = stack_row;
    out_req_in.col      = stack_line[COL_W-1:0];
    out_req_in.tag      = place_s4_q.tag;
    out_req_in.epoch    = place_s4_q.epoch;
  end

  if (MIGRATION) begin : g_channel_split
    assign out_channel = {place_s4_q.is_write, !place_s4_q.is_write};
  end else begin : g_channel_single
    assign out_channel = 1'b1;
  end

  // OUTPUT REGISTER
  logic out_busy;
  logic out_fire;

  assign out_busy = |out_valid;
  assign out_fire = |(out_valid & out_ready);
  assign out_free = !out_busy || out_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else if (out_free) begin
      for (int s = 0; s < NUM_STACKS; s++) begin
        out_valid[s] <= (valid_s4_q && (int'(place_s4_q.target_stack) == s)) ? out_channel : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q && out_free) begin
      out_req <= out_req_in;
    end
  end

  // LINE DATA
  if (HAS_DATA) begin : g_data
    hbc_wline_t line_s2_q;
    hbc_wline_t line_skid_q;
    hbc_wline_t line_s3_q;
    hbc_wline_t line_s4_q;

    always_ff @(posedge clk) begin
      if (s2_fill) begin
        line_s2_q <= valid_skid_q ? line_skid_q : in_line;
      end
      if (skid_load) begin
        line_skid_q <= in_line;
      end
      if (s2_advance) begin
        line_s3_q <= line_s2_q;
      end
      if (s3_leave) begin
        line_s4_q <= line_s3_q;
      end
      if (valid_s4_q && out_free) begin
        out_line <= line_s4_q;
      end
    end
  end else begin : g_no_data
    logic unused_line;
    assign unused_line = ^in_line;
    assign out_line    = '0;
  end

  // EPOCH OCCUPANCY
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      epoch_busy[e] = (valid_s4_q && (place_s4_q.epoch == 1'(e))) ||
          (out_busy && (out_req.epoch == 1'(e)));
    end
  end

endmodule
