// Scheduler properties on every PC of the top, checked against the timing registers.
module hbc_pc_sched_prop_bind
  import hbc_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input hbc_timing_t                                          cfg_timing,
    input hbc_sched_cfg_t                                       cfg_sched,
    input hbc_refresh_cfg_t                                     cfg_refresh,
    input logic             [NUM_STACKS-1:0]                    recovered,
    input logic             [NUM_STACKS-1:0]                    phy_ready,
    input logic             [NUM_STACKS-1:0]                    ref_tick,
    input logic             [NUM_STACKS-1:0][PCS_PER_STACK-1:0] enq_valid,
    input hbc_pc_req_t      [NUM_STACKS-1:0][PCS_PER_STACK-1:0] enq_req,
    input logic             [NUM_STACKS-1:0][PCS_PER_STACK-1:0] credit,
    input logic             [NUM_STACKS-1:0][PCS_PER_STACK-1:0] rd_grant,
    input logic             [NUM_STACKS-1:0][PCS_PER_STACK-1:0] wr_grant,
    input hbc_row_cmd_t     [NUM_STACKS-1:0][PCS_PER_STACK-1:0] row_cmd,
    input hbc_col_cmd_t     [NUM_STACKS-1:0][PCS_PER_STACK-1:0] col_cmd
);

  for (genvar stack = 0; stack < NUM_STACKS; stack++) begin : g_stack
    for (genvar pc = 0; pc < PCS_PER_STACK; pc++) begin : g_pc
      hbc_pc_sched_prop_chk prop (
          .clk        (clk),
          .rst_n      (rst_n),
          .cfg_timing (cfg_timing),
          .cfg_sched  (cfg_sched),
          .cfg_refresh(cfg_refresh),
          .recovered  (recovered[stack]),
          .phy_ready  (phy_ready[stack]),
          .ref_tick   (ref_tick[stack]),
          .enq_valid  (enq_valid[stack][pc]),
          .enq_req    (enq_req[stack][pc]),
          .credit     (credit[stack][pc]),
          .rd_grant   (rd_grant[stack][pc]),
          .wr_grant   (wr_grant[stack][pc]),
          .row_cmd    (row_cmd[stack][pc]),
          .col_cmd    (col_cmd[stack][pc])
      );
    end
  end

endmodule

// The schedulers see only the derived spacings, so the checkers are placed at the top, where the
// register outputs are.
bind hbc_top hbc_pc_sched_prop_bind prop_sched (
    .clk        (clk),
    .rst_n      (rst_core_n),
    .cfg_timing (cfg_timing),
    .cfg_sched  (cfg_sched),
    .cfg_refresh(cfg_refresh),
    .recovered  (sched_recovered),
    .phy_ready  (hbm_phy_ready),
    .ref_tick   (tick_sched_tick),
    .enq_valid  (sched_enq_valid),
    .enq_req    (sched_enq_req),
    .credit     (sched_credit),
    .rd_grant   (lane_rd_grant),
    .wr_grant   (lane_wr_grant),
    .row_cmd    (sched_row_cmd),
    .col_cmd    (sched_col_cmd)
);
