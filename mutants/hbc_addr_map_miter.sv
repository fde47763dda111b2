// Original and mutated address map side by side, on tables whose entries name a stack of the build.
module hbc_addr_map_miter
  import hbc_pkg::*;
(
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic              [              2:0]                         in_valid,
    input hbc_line_req_t     [              2:0]                         in_req,
    input hbc_wline_t        [              2:0]                         in_line,
    input logic                                                          in_use_staging,
    input hbc_region_cfg_t   [  NUM_REGIONS-1:0]                         cfg_region,
    input hbc_region_stack_t [  NUM_REGIONS-1:0][   NUM_STACKS-1:0]      cfg_region_stack,
    input hbc_table_entry_t  [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0]      cfg_cur_table,
    input hbc_table_entry_t  [TABLE_ENTRIES-1:0]                         cfg_stage_table,
    input logic              [     REGION_W-1:0]                         cfg_mig_region,
    input hbc_mig_state_t                                                mig_state,
    input logic              [              2:0][   NUM_STACKS-1:0][1:0] out_ready
);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // TABLES OF THE REGISTER BLOCK
  // The register block refuses a TABLE or STAGING entry whose stack is not below NUM_STACKS and
  // resets every entry to stack 0, and the rebalancer writes stacks of the build only.
  logic tables_in_build;

  always_comb begin
    tables_in_build = 1'b1;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        if ({1'b0, cfg_cur_table[r][i].stack} >= (STACK_W + 1)'(NUM_STACKS)) begin
          tables_in_build = 1'b0;
        end
      end
    end
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if ({1'b0, cfg_stage_table[i].stack} >= (STACK_W + 1)'(NUM_STACKS)) begin
        tables_in_build = 1'b0;
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (tables_in_build);
  end

  // THE THREE KINDS OF MAP IN THE BLOCK
  // Host read pipelines carry no line, host write pipelines do, and the migration pipeline has
  // a read and a write channel per stack.
  for (genvar k = 0; k < 3; k++) begin : g_kind
    localparam bit MIGRATION = (k == 2);
    localparam bit HAS_DATA = (k != 0);
    localparam int unsigned OUT_CH = MIGRATION ? 2 : 1;

    logic         [NUM_STACKS-1:0][OUT_CH-1:0] kind_out_ready;
    logic         [NUM_STACKS-1:0][OUT_CH-1:0] gold_out_valid;
    logic         [NUM_STACKS-1:0][OUT_CH-1:0] gate_out_valid;
    logic                                      gold_in_ready;
    logic                                      gate_in_ready;
    hbc_mem_req_t                              gold_out_req;
    hbc_mem_req_t                              gate_out_req;
    hbc_wline_t                                gold_out_line;
    hbc_wline_t                                gate_out_line;
    logic                                      gold_err_valid;
    logic                                      gate_err_valid;
    logic         [     TAG_W-1:0]             gold_err_tag;
    logic         [     TAG_W-1:0]             gate_err_tag;
    logic         [           1:0]             gold_epoch_busy;
    logic         [           1:0]             gate_epoch_busy;

    for (genvar s = 0; s < NUM_STACKS; s++) begin : g_ready
      assign kind_out_ready[s] = out_ready[k][s][OUT_CH-1:0];
    end

    hbc_addr_map_gold #(
        .MIGRATION(MIGRATION),
        .HAS_DATA (HAS_DATA)
    ) u_gold (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (in_valid[k]),
        .in_ready        (gold_in_ready),
        .in_req          (in_req[k]),
        .in_line         (in_line[k]),
        .in_use_staging  (in_use_staging),
        .cfg_region      (cfg_region),
        .cfg_region_stack(cfg_region_stack),
        .cfg_cur_table   (cfg_cur_table),
        .cfg_stage_table (cfg_stage_table),
        .cfg_mig_region  (cfg_mig_region),
        .mig_state       (mig_state),
        .out_valid       (gold_out_valid),
        .out_ready       (kind_out_ready),
        .out_req         (gold_out_req),
        .out_line        (gold_out_line),
        .err_valid       (gold_err_valid),
        .err_tag         (gold_err_tag),
        .epoch_busy      (gold_epoch_busy)
    );

    hbc_addr_map_gate #(
        .MIGRATION(MIGRATION),
        .HAS_DATA (HAS_DATA)
    ) u_gate (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (in_valid[k]),
        .in_ready        (gate_in_ready),
        .in_req          (in_req[k]),
        .in_line         (in_line[k]),
        .in_use_staging  (in_use_staging),
        .cfg_region      (cfg_region),
        .cfg_region_stack(cfg_region_stack),
        .cfg_cur_table   (cfg_cur_table),
        .cfg_stage_table (cfg_stage_table),
        .cfg_mig_region  (cfg_mig_region),
        .mig_state       (mig_state),
        .out_valid       (gate_out_valid),
        .out_ready       (kind_out_ready),
        .out_req         (gate_out_req),
        .out_line        (gate_out_line),
        .err_valid       (gate_err_valid),
        .err_tag         (gate_err_tag),
        .epoch_busy      (gate_epoch_busy)
    );

    // EQUAL OUTPUTS
    // The request and line outputs have no reset and hold power-up values in both versions
    // until the first request, so they are compared while a valid is set.
    always_comb begin
      assert (gold_in_ready == gate_in_ready);
      assert (gold_out_valid == gate_out_valid);
      assert (gold_err_valid == gate_err_valid);
      assert (gold_err_tag == gate_err_tag);
      assert (gold_epoch_busy == gate_epoch_busy);
      if (gold_out_valid != '0) begin
        assert (gold_out_req == gate_out_req);
        assert (gold_out_line == gate_out_line);
      end
    end

    // INDUCTION LEMMAS
    // Each stage of the two versions holds the same request while its valid is set, and a
    // looked-up entry names a stack of the build. With the outputs these hold in every step
    // that follows a step in which they hold, so k-induction closes at a small depth. An idle
    // stage is left free, because its registers have no reset.
    always_comb begin
      assert (u_gold.valid_s2_q == u_gate.valid_s2_q);
      assert (u_gold.valid_skid_q == u_gate.valid_skid_q);
      assert (u_gold.valid_s3_q == u_gate.valid_s3_q);
      assert (u_gold.valid_s4_q == u_gate.valid_s4_q);
      if (u_gold.valid_s2_q) begin
        assert (u_gold.split_s2_q == u_gate.split_s2_q);
      end
      if (u_gold.valid_skid_q) begin
        assert (u_gold.split_skid_q == u_gate.split_skid_q);
      end
      if (u_gold.valid_s3_q) begin
        assert (u_gold.lookup_s3_q == u_gate.lookup_s3_q);
        assert ({1'b0, u_gold.lookup_s3_q.cur_entry.stack} < (STACK_W + 1)'(NUM_STACKS));
        assert ({1'b0, u_gold.lookup_s3_q.stage_entry.stack} < (STACK_W + 1)'(NUM_STACKS));
      end
      if (u_gold.valid_s4_q) begin
        assert (u_gold.place_s4_q == u_gate.place_s4_q);
      end
    end

    if (HAS_DATA) begin : g_lines
      always_comb begin
        if (u_gold.valid_s2_q) begin
          assert (u_gold.g_data.line_s2_q == u_gate.g_data.line_s2_q);
        end
        if (u_gold.valid_skid_q) begin
          assert (u_gold.g_data.line_skid_q == u_gate.g_data.line_skid_q);
        end
        if (u_gold.valid_s3_q) begin
          assert (u_gold.g_data.line_s3_q == u_gate.g_data.line_s3_q);
        end
        if (u_gold.valid_s4_q) begin
          assert (u_gold.g_data.line_s4_q == u_gate.g_data.line_s4_q);
        end
      end
    end
  end

endmodule
