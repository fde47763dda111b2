// Assertions for the rebalancer.
module hbc_rebalancer_chk
  import hbc_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input hbc_rebal_cfg_t                       cfg_rebal,
    input logic                                 mig_busy,
    input logic           [NUM_STACKS-1:0]      hot,
    input logic           [NUM_STACKS-1:0][7:0] temp_sync,
    input logic           [NUM_STACKS-1:0][7:0] temp_sample,
    input logic           [NUM_STACKS-1:0]      temp_agree,
    input logic           [           7:0]      hot_low_mark,
    input hbc_table_wr_t                        table_wr,
    input logic                                 auto_start,
    input logic                                 evt_noslot
);

  // Index of the last staging write, to check that a visit writes every
  // entry once and in order.
  logic                last_valid_q;
  logic [BUCKET_W-1:0] last_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_index_q <= '0;
    end else if (table_wr.valid) begin
      last_valid_q <= 1'b1;
      last_index_q <= table_wr.index;
    end else if (auto_start || !cfg_rebal.auto_enable || mig_busy) begin
      last_valid_q <= 1'b0;
    end
  end

  a_config_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_rebal));

  // TEMPERATURE AND HOT FLAGS
  for (genvar s = 0; s < NUM_STACKS; s++) begin : g_stack
    a_code_seen_twice :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        temp_sync[s]
    ) |-> ($past(
        temp_sample[s]
    ) == $past(
        temp_sample[s], 2
    )) && (temp_sync[s] == $past(
        temp_sample[s]
    )));

    a_code_taken :
    assert property (@(posedge clk) disable iff (!rst_n) temp_agree[s] |=> temp_sync[s] == $past(
        temp_sample[s]
    ));

    a_hot_rise :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        hot[s]
    ) |-> $past(
        temp_agree[s] && (temp_sample[s] > cfg_rebal.hot_threshold)
    ));

    a_hot_fall :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        hot[s]
    ) |-> $past(
        temp_agree[s] && (temp_sample[s] < hot_low_mark)
    ));

    a_hot_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      temp_agree[s] && (temp_sample[s] > cfg_rebal.hot_threshold) |=> hot[s]);

    a_hot_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      temp_agree[s] && (temp_sample[s] < hot_low_mark) |=> !hot[s]);

    a_hot_held :
    assert property (@(posedge clk) disable iff (!rst_n) !temp_agree[s] |=> $stable(hot[s]));
  end

  // STAGING WRITES
  a_to_staging :
  assert property (@(posedge clk) disable iff (!rst_n) table_wr.valid |-> table_wr.to_staging);

  a_entry_stack :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_wr.valid |-> ({1'b0, table_wr.entry.stack} < 2'(NUM_STACKS)));

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_wr.valid |-> (table_wr.index == '0) ||
                       (last_valid_q && (table_wr.index == last_index_q + 1'b1)));

  a_write_idle_engine :
  assert property (@(posedge clk) disable iff (!rst_n) table_wr.valid |-> $past(
      !mig_busy && cfg_rebal.auto_enable
  ));

  a_region_stable :
  assert property (@(posedge clk) disable iff (!rst_n) table_wr.valid && $past(
      table_wr.valid
  ) |-> $stable(
      table_wr.region
  ));

  // START AND NO-SLOT PULSES
  a_start_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) auto_start |-> $past(
      table_wr.valid
  ) && ($past(
      table_wr.index
  ) == BUCKET_W'(TABLE_ENTRIES - 1)));

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) auto_start |=> !auto_start);

  a_noslot_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) evt_noslot |=> !evt_noslot);

  a_noslot_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_noslot |-> !table_wr.valid && !auto_start);

endmodule

bind hbc_rebalancer hbc_rebalancer_chk chk (.*);
