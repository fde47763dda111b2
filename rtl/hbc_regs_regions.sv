// Region and region stack registers of the register block.
module hbc_regs_regions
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
    input logic [REGION_W-1:0] mig_region,
    output logic [31:0] read_value,
    output hbc_region_cfg_t [NUM_REGIONS-1:0] cfg_region,
    output hbc_region_stack_t [NUM_REGIONS-1:0][NUM_STACKS-1:0] cfg_region_stack,
    output logic wr_region_enabled,  // region of the access phase
    output logic setup_enable_q,
    output logic setup_cfg_bad_q,
    output logic setup_disable,  // REGION_CFG write that disables an enabled region
    output logic [NUM_STACKS-1:0][BUDGET_W-1:0] table_budget,  // per stack, region of the setup phase
    output logic [NUM_STACKS-1:0][BUDGET_W-1:0] stage_budget  // per stack, migration region
);

  hbc_region_cfg_t   [NUM_REGIONS-1:0]                 region_q;
  hbc_region_stack_t [NUM_REGIONS-1:0][NUM_STACKS-1:0] region_stack_q;

  // READ MUX
  always_comb begin
    read_value = '0;
    case (decode.sel)
      REG_REGION_BASE: read_value = 32'(region_q[decode.region].base);
      REG_REGION_CFG: begin
        read_value = {
          19'd0, region_q[decode.region].size_log2, 7'd0, region_q[decode.region].enable
        };
      end
      REG_REGION_STACK_BASE: begin
        read_value = 32'(region_stack_q[decode.region][decode.stack_sel].base);
      end
      REG_REGION_SHARE: begin
        read_value = {
          17'd0,
          region_stack_q[decode.region][decode.stack_sel].home,
          region_stack_q[decode.region][decode.stack_sel].budget
        };
      end
      default: read_value = '0;
    endcase
  end

  // WRITE CHECKS
  // A REGION_CFG write is checked on the setup phase's PWDATA and the check is registered.
  logic [SIZE_LOG2_W-1:0] wr_size_log2;
  logic [ DEV_LINE_W-1:0] wr_size_mask;
  logic                   setup_enable;
  logic                   setup_cfg_bad;

  assign wr_size_log2 = apb_pwdata[12:8];
  assign wr_size_mask = ~({DEV_LINE_W{1'b1}} << wr_size_log2);
  assign setup_enable = apb_pwdata[0];
  assign setup_cfg_bad   = (wr_size_log2 < SIZE_LOG2_W'(REGION_MIN_LOG2)) ||
                           (wr_size_log2 > SIZE_LOG2_W'(DEV_LINE_W)) ||
                           ((region_q[decode.region].base & wr_size_mask) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_enable_q  <= 1'b0;
      setup_cfg_bad_q <= 1'b0;
    end else if (apb_setup && apb_pwrite) begin
      setup_enable_q  <= setup_enable;
      setup_cfg_bad_q <= setup_cfg_bad;
    end
  end

  // The table and staging writes pick the budget of their stack from these.
  always_comb begin
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      table_budget[s] = region_stack_q[decode.region][s].budget;
      stage_budget[s] = region_stack_q[mig_region][s].budget;
    end
  end

  assign wr_region_enabled = region_q[decode_q.region].enable;
  assign setup_disable = (decode.sel == REG_REGION_CFG) && !setup_enable &&
                         region_q[decode.region].enable;

  // REGIONS
  logic write_region_cfg;

  assign write_region_cfg = write_accept && (decode_q.sel == REG_REGION_CFG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        region_q[r].enable    <= 1'b0;
        region_q[r].size_log2 <= SIZE_LOG2_W'(REGION_MIN_LOG2);
        region_q[r].base      <= '0;
      end
    end else if (write_accept) begin
      if (decode_q.sel == REG_REGION_BASE) begin
        region_q[decode_q.region].base <= apb_pwdata[DEV_LINE_W-1:0];
      end
      if (write_region_cfg) begin
        region_q[decode_q.region].enable <= apb_pwdata[0];
        if (!region_q[decode_q.region].enable) begin
          region_q[decode_q.region].size_log2 <= wr_size_log2;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_stack_q <= '0;
    end else if (write_accept) begin
      if (decode_q.sel == REG_REGION_STACK_BASE) begin
        region_stack_q[decode_q.region][decode_q.stack_sel].base <= apb_pwdata[STACK_LINE_W-1:0];
      end
      if (decode_q.sel == REG_REGION_SHARE) begin
        region_stack_q[decode_q.region][decode_q.stack_sel].budget <= apb_pwdata[BUDGET_W-1:0];
        region_stack_q[decode_q.region][decode_q.stack_sel].home   <= apb_pwdata[14:8];
      end
    end
  end

  // OUTPUTS
  assign cfg_region = region_q;
  assign cfg_region_stack = region_stack_q;

endmodule
