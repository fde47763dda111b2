// Assertions for the register block.
module hbc_regs_chk
  import hbc_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     apb_psel,
    input logic                                                     apb_penable,
    input logic                                                     apb_pwrite,
    input logic              [             15:0]                    apb_paddr,
    input logic              [             31:0]                    apb_pwdata,
    input logic              [             31:0]                    apb_prdata,
    input logic                                                     apb_pready,
    input logic                                                     apb_pslverr,
    input logic              [   NUM_STACKS-1:0]                    phy_ready,
    input hbc_timing_t                                              cfg_timing,
    input hbc_refresh_cfg_t                                         cfg_refresh,
    input hbc_sched_cfg_t                                           cfg_sched,
    input hbc_rebal_cfg_t                                           cfg_rebal,
    input hbc_extent_t       [    NUM_PORTS-1:0][HOST_GRANULES-1:0] cfg_extent,
    input hbc_owner_t        [ DEV_GRANULES-1:0]                    cfg_owner,
    input logic                                                     iso_hold,
    input logic                                                     iso_busy,
    input hbc_region_cfg_t   [  NUM_REGIONS-1:0]                    cfg_region,
    input hbc_region_stack_t [  NUM_REGIONS-1:0][   NUM_STACKS-1:0] cfg_region_stack,
    input hbc_table_entry_t  [  NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    input hbc_table_entry_t  [TABLE_ENTRIES-1:0]                    cfg_stage_table,
    input logic              [     REGION_W-1:0]                    cfg_mig_region,
    input logic                                                     sw_mig_start,
    input hbc_table_wr_t                                            rebal_table_wr,
    input logic                                                     auto_start,
    input logic                                                     mig_busy,
    input logic                                                     mig_busy_seen,
    input logic                                                     mig_swap,
    input logic              [              3:0]                    int_status_q,
    input logic              [              3:0]                    int_enable_q,
    input logic                                                     irq
);

  logic apb_access;
  logic apb_write_ok;
  logic apb_write_refused;

  assign apb_access        = apb_psel && apb_penable;
  assign apb_write_ok      = apb_access && apb_pwrite && !apb_pslverr;
  assign apb_write_refused = apb_access && apb_pwrite && apb_pslverr;

  // APB
  a_pready_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready |-> iso_hold && iso_busy);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |-> $past(
      apb_psel && (!apb_penable || !apb_pready)
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  // The stack and slot checks of a table write are made on the setup phase's PWDATA.
  a_pwdata_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pwrite |-> $stable(
      apb_pwdata
  ));

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_access);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pwrite |-> !$isunknown(
      {apb_paddr, apb_pwdata}
  ));

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ));

  a_unmapped_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_access && !apb_pwrite && apb_pslverr |-> (apb_prdata == '0));

  // ISOLATION FENCE
  a_hold_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) iso_hold |-> apb_access && apb_pwrite);

  a_tables_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) iso_busy || !iso_hold |=> $stable(
      cfg_extent
  ) && $stable(
      cfg_owner
  ));

  a_fence_waits :
  assert property (@(posedge clk) disable iff (!rst_n) iso_hold && iso_busy |-> !apb_pready);

  a_region_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) iso_hold && iso_busy |=> $stable(
      cfg_region
  ));

  // REGION DISABLE FENCE
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_disable
    logic cfg_write;

    assign cfg_write = apb_access && apb_pwrite && (apb_paddr == 16'(32'h1004 + 32 * r));

    a_disable_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_write && !apb_pwdata[0] && cfg_region[r].enable |-> iso_hold);

    a_enable_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_write && (apb_pwdata[0] || !cfg_region[r].enable) |-> !iso_hold);

    a_disable_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_region[r].enable && !(iso_hold && !iso_busy) |=> cfg_region[r].enable);
  end

  // REFUSED WRITES
  // Hardware sources (swap, rebalancer) are excluded because they may change
  // the tables in the same cycle.
  a_refused_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_refused && !mig_swap && !rebal_table_wr.valid |=>
      $stable(
      cfg_timing
  ) && $stable(
      cfg_refresh
  ) && $stable(
      cfg_sched
  ) && $stable(
      cfg_rebal
  ) && $stable(
      cfg_extent
  ) && $stable(
      cfg_owner
  ) && $stable(
      cfg_region
  ) && $stable(
      cfg_region_stack
  ) && $stable(
      cfg_cur_table
  ) && $stable(
      cfg_stage_table
  ) && $stable(
      cfg_mig_region
  ) && !sw_mig_start);

  a_timing_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (|phy_ready) |=> $stable(
      cfg_timing
  ) && $stable(
      cfg_sched
  ) && $stable(
      cfg_refresh.trefi
  ) && $stable(
      cfg_refresh.postpone_limit
  ) && $stable(
      cfg_refresh.pullin_limit
  ));

  a_start_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) sw_mig_start |-> $past(
      apb_write_ok && (apb_paddr == 16'h0300) && apb_pwdata[0]
  ));

  a_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sw_mig_start |-> $past(
      !mig_busy && !cfg_rebal.auto_enable
  ));

  a_auto_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    auto_start |-> cfg_rebal.auto_enable && cfg_region[cfg_mig_region].enable);

  // The region of a migration keeps its enable from the cycle of the start on.
  logic                busy_seen_q;
  logic [REGION_W-1:0] busy_region_q;
  logic                busy_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_seen_q   <= 1'b0;
      busy_region_q <= '0;
      busy_enable_q <= 1'b0;
    end else begin
      busy_seen_q   <= mig_busy_seen;
      busy_region_q <= cfg_mig_region;
      busy_enable_q <= cfg_region[cfg_mig_region].enable;
    end
  end

  a_mig_region_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_seen_q |-> (cfg_region[busy_region_q].enable == busy_enable_q));

  a_staging_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    mig_busy && !rebal_table_wr.valid |=> $stable(
      cfg_stage_table
  ));

  // TABLE CONTENTS
  a_swap_copies :
  assert property (@(posedge clk) disable iff (!rst_n) mig_swap |=> cfg_cur_table[$past(
      cfg_mig_region
  )] == $past(
      cfg_stage_table
  ));

  a_rebal_sets_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    rebal_table_wr.valid && rebal_table_wr.to_staging |=>
      (cfg_mig_region == $past(
      rebal_table_wr.region
  )) && (cfg_stage_table[$past(
      rebal_table_wr.index
  )] == $past(
      rebal_table_wr.entry
  )));

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    a_region_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      cfg_region[r].enable |->
        (cfg_region[r].size_log2 >= SIZE_LOG2_W'(REGION_MIN_LOG2)) &&
        (cfg_region[r].size_log2 <= SIZE_LOG2_W'(DEV_LINE_W)) &&
        ((cfg_region[r].base & ~({DEV_LINE_W{1'b1}} << cfg_region[r].size_log2)) == '0));

    a_region_stack_locked :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        cfg_region[r].enable
    ) |-> $stable(
        cfg_region[r].base
    ) && $stable(
        cfg_region[r].size_log2
    ) && $stable(
        cfg_region_stack[r]
    ));

    for (genvar i = 0; i < TABLE_ENTRIES; i++) begin : g_entry
      a_table_stack :
      assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, cfg_cur_table[r][i].stack} < 2'(NUM_STACKS));
    end
  end

  for (genvar i = 0; i < TABLE_ENTRIES; i++) begin : g_stage
    a_stage_stack :
    assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, cfg_stage_table[i].stack} < 2'(NUM_STACKS));
  end

  // INTERRUPT
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(int_status_q & int_enable_q)
  ));

endmodule

// The interrupt registers sit in the control sub-block.
bind hbc_regs hbc_regs_chk chk (
    .*,
    .int_status_q(u_control.int_status_q),
    .int_enable_q(u_control.int_enable_q)
);
