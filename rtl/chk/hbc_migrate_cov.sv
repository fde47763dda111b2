// Cover points of the migration engine.
module hbc_migrate_cov
  import hbc_pkg::*;
#(
    localparam int unsigned EPOCH_SRCS = 2 * NUM_PORTS + NUM_STACKS + 1,
    localparam int unsigned SLOT_MAP   = NUM_STACKS * SLOTS_PER_STACK,
    localparam int unsigned COUNT_W    = $clog2(SLOT_MAP + 1)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input hbc_region_stack_t [NUM_REGIONS-1:0][NUM_STACKS-1:0] cfg_region_stack,
    input logic                                                mig_busy,
    input logic                                                mig_swap,
    input logic                                                evt_mig_refused,
    input logic              [            1:0]                 mig_err_code,
    input logic              [   REGION_W-1:0]                 region_q,
    input logic                                                fence_busy_q,
    input logic              [ EPOCH_SRCS-1:0]                 old_epoch_busy,
    input logic              [   SLOT_MAP-1:0]                 cur_used_q,
    input logic              [   SLOT_MAP-1:0]                 stage_used_q
);

  // RESET DURING MIGRATION
  // Flops hold random values until the first reset, so only a reset after the first release counts.
  logic released = 1'b0;

  always @(posedge rst_n) begin
    released <= 1'b1;
  end

  cov_reset_during_migration :
  cover property (@(negedge rst_n) released && mig_busy);

  // EPOCH FENCE
  cov_epoch_fence_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fence_busy_q && (old_epoch_busy != '0));

  // TABLE SWAP WITH THE REGION FULL
  // Full means the old and new tables together leave at most one slot of the budget unused.
  logic [COUNT_W-1:0] slots_used;
  logic [COUNT_W-1:0] slots_budget;

  always_comb begin
    slots_used   = COUNT_W'($countones(cur_used_q | stage_used_q));
    slots_budget = '0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      slots_budget = slots_budget + COUNT_W'(cfg_region_stack[region_q][s].budget);
    end
  end

  cov_swap_region_full :
  cover property (@(posedge clk) disable iff (!rst_n) mig_swap && ((slots_used + COUNT_W'(1)) >= slots_budget));
  cov_migration_refused :
  cover property (@(posedge clk) disable iff (!rst_n) evt_mig_refused);
  cov_refused_past_budget :
  cover property (@(posedge clk) disable iff (!rst_n) evt_mig_refused && (mig_err_code == 2'd3));

endmodule

bind hbc_migrate hbc_migrate_cov cov (.*);
