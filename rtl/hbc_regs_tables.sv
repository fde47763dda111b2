// Current and staging interleave tables of the register block.
module hbc_regs_tables
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:0] apb_pwdata,
    input hbc_reg_decode_t decode,
    input hbc_reg_decode_t decode_q,
    input logic apb_setup,
    input logic apb_pwrite,
    input logic write_accept,
    input logic [NUM_STACKS-1:0][BUDGET_W-1:0] table_budget,
    input logic [NUM_STACKS-1:0][BUDGET_W-1:0] stage_budget,
    input logic [REGION_W-1:0] mig_region,
    input logic mig_swap,
    input hbc_table_wr_t rebal_table_wr,
    output logic [31:0] read_value,
    output hbc_table_entry_t [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    output hbc_table_entry_t [TABLE_ENTRIES-1:0] cfg_stage_table,
    output logic setup_table_bad_q,
    output logic setup_stage_bad_q
);

  hbc_table_entry_t [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cur_table_q;
  hbc_table_entry_t [TABLE_ENTRIES-1:0]                    stage_table_q;

  // READ MUX
  always_comb begin
    read_value = '0;
    case (decode.sel)
      REG_TABLE: begin
        read_value = {
          23'd0,
          cur_table_q[decode.region][decode.index].stack,
          1'd0,
          cur_table_q[decode.region][decode.index].slot
        };
      end
      REG_STAGING: begin
        read_value = {
          23'd0, stage_table_q[decode.index].stack, 1'd0, stage_table_q[decode.index].slot
        };
      end
      default: read_value = '0;
    endcase
  end

  // WRITE CHECKS
  // The stack and slot of a TABLE or STAGING write are checked on the setup phase's PWDATA, and
  // the checks are registered.
  hbc_table_entry_t                wr_entry;
  logic                            wr_stack_bad;
  logic             [BUDGET_W-1:0] wr_table_budget;
  logic             [BUDGET_W-1:0] wr_stage_budget;
  logic                            setup_table_bad;
  logic                            setup_stage_bad;

  assign wr_entry.stack = apb_pwdata[8];
  assign wr_entry.slot  = apb_pwdata[SLOT_W-1:0];
  assign wr_stack_bad   = {1'b0, apb_pwdata[8]} >= 2'(NUM_STACKS);

  always_comb begin
    wr_table_budget = '0;
    wr_stage_budget = '0;
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      if (wr_entry.stack == STACK_W'(s)) begin
        wr_table_budget = table_budget[s];
        wr_stage_budget = stage_budget[s];
      end
    end
  end

  assign setup_table_bad = wr_stack_bad || ({1'b0, wr_entry.slot} >= wr_table_budget);
  assign setup_stage_bad = wr_stack_bad || ({1'b0, wr_entry.slot} >= wr_stage_budget);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_table_bad_q <= 1'b0;
      setup_stage_bad_q <= 1'b0;
    end else if (apb_setup && apb_pwrite) begin
      setup_table_bad_q <= setup_table_bad;
      setup_stage_bad_q <= setup_stage_bad;
    end
  end

  // WRITE STROBES
  logic write_table;
  logic write_staging;
  logic rebal_staging;

  assign write_table   = write_accept && (decode_q.sel == REG_TABLE);
  assign write_staging = write_accept && (decode_q.sel == REG_STAGING);
  assign rebal_staging = rebal_table_wr.valid && rebal_table_wr.to_staging;

  // TABLES
  // The swap is applied after a TABLE write to the same entry, and a
  // rebalancer write after a STAGING write, so the hardware source wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_table_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        for (int unsigned i = 0; i < TABLE_ENTRIES; i++) begin
          if (write_table && (decode_q.region == REGION_W'(r)) && (decode_q.index == BUCKET_W'(i))) begin
            cur_table_q[r][i] <= wr_entry;
          end
          if (mig_swap && (mig_region == REGION_W'(r))) begin
            cur_table_q[r][i] <= stage_table_q[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_table_q <= '0;
    end else begin
      if (write_staging) begin
        stage_table_q[decode_q.index] <= wr_entry;
      end
      if (rebal_staging) begin
        stage_table_q[rebal_table_wr.index] <= rebal_table_wr.entry;
      end
    end
  end

  // OUTPUTS
  assign cfg_cur_table   = cur_table_q;
  assign cfg_stage_table = stage_table_q;

endmodule
