// Cover points of the pseudo-channel scheduler.
module hbc_pc_sched_cov
  import hbc_pkg::*;
#(
    localparam int unsigned DEPTH   = QUEUE_DEPTH,
    localparam int unsigned OWED_W  = 5,
    localparam int unsigned CMP_W   = OWED_W + 1,
    localparam int unsigned WATER_W = 6
) (
    input logic                             clk,
    input logic                             rst_n,
    input hbc_sched_cfg_t                   cfg_sched,
    input hbc_refresh_cfg_t                 cfg_refresh,
    input logic                             phy_ready,
    input logic                             enq_valid,
    input hbc_pc_req_t                      enq_req,
    input logic                             enq_valid_q,
    input hbc_pc_req_t                      enq_req_q,
    input logic             [   BANK_W-1:0] scan_bank,
    input logic             [    DEPTH-1:0] scan_bank_match,
    input logic             [NUM_BANKS-1:0] bank_open,
    input logic                             ref_block,
    input logic                             ref_take,
    input logic                             queue_row,
    input logic                             idle_close_q,
    input logic                             idle_take,
    input logic                             pool_near_full,
    input logic                             wr_cand,
    input hbc_row_cmd_t                     row_cmd,
    input hbc_col_cmd_t                     col_cmd,
    input logic                             evt_refab,
    input logic             [    DEPTH-1:0] entry_valid_q,
    input logic                             enq_fire,
    input logic                             enq_open_hit,
    input logic             [    DEPTH-1:0] enq_row_match,
    input logic             [    DEPTH-1:0] hit_set,
    input logic             [NUM_BANKS-1:0] bank_row_ready,
    input logic             [NUM_BANKS-1:0] bank_kept,
    input logic                             pre_held,
    input logic                             mode_write_q,
    input logic                             s1_any_aged_q,
    input logic                             s1_rd_live_q,
    input logic                             aged_write,
    input logic                             aged_read,
    input logic             [  WATER_W-1:0] write_level,
    input logic                             write_stalled,
    input logic                             to_write,
    input logic                             to_read,
    input logic             [   OWED_W-1:0] owed_base_q,
    input logic             [   OWED_W-1:0] paid_q         [NUM_BANKS]
);

  // ROW COMMANDS
  cov_row_act :
  cover property (@(posedge clk) disable iff (!rst_n) row_cmd.valid && (row_cmd.op == ROW_ACT));
  cov_row_pre :
  cover property (@(posedge clk) disable iff (!rst_n) row_cmd.valid && (row_cmd.op == ROW_PRE));
  cov_row_prea :
  cover property (@(posedge clk) disable iff (!rst_n) row_cmd.valid && (row_cmd.op == ROW_PREA));
  cov_row_refpb :
  cover property (@(posedge clk) disable iff (!rst_n) row_cmd.valid && (row_cmd.op == ROW_REFPB));
  cov_row_refab :
  cover property (@(posedge clk) disable iff (!rst_n) row_cmd.valid && (row_cmd.op == ROW_REFAB));

  // Every REFab is forced, so this one asks for requests left waiting behind it.
  cov_refab_forced_queued :
  cover property (@(posedge clk) disable iff (!rst_n) evt_refab && (entry_valid_q != '0));

  // QUEUE AND POOL
  cov_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid_q == '1);
  cov_write_pool_near_full :
  cover property (@(posedge clk) disable iff (!rst_n) pool_near_full && wr_cand);

  // MODE SWITCHES
  logic to_write_plain;
  logic to_read_plain;
  logic level_high;
  logic level_low;

  assign to_write_plain = !mode_write_q && to_write && !aged_write;
  assign to_read_plain  = mode_write_q && to_read && !aged_read;
  assign level_high     = (write_level >= WATER_W'(cfg_sched.write_high));
  assign level_low      = (write_level <= WATER_W'(cfg_sched.write_low));

  cov_to_write_high :
  cover property (@(posedge clk) disable iff (!rst_n) to_write_plain && level_high);
  cov_to_write_pool :
  cover property (@(posedge clk) disable iff (!rst_n) to_write_plain && !level_high && pool_near_full);
  cov_to_write_no_read :
  cover property (@(posedge clk) disable iff (!rst_n) to_write_plain && !level_high && !pool_near_full && !s1_rd_live_q);
  cov_to_write_aged :
  cover property (@(posedge clk) disable iff (!rst_n) !mode_write_q && aged_write);
  cov_to_read_empty :
  cover property (@(posedge clk) disable iff (!rst_n) to_read_plain && (write_level == '0));
  cov_to_read_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) to_read_plain && (write_level != '0) && write_stalled);
  cov_to_read_low :
  cover property (@(posedge clk) disable iff (!rst_n) to_read_plain && (write_level != '0) && !write_stalled
                                 && !pool_near_full && level_low);
  cov_to_read_aged :
  cover property (@(posedge clk) disable iff (!rst_n) mode_write_q && aged_read);

  // OPEN ROWS
  // A request to a row left open with nothing of that row queued, an ACT that turns queued
  // entries of its row into hits, and a PRE held for a hit enqueued in the cycle before.
  cov_enq_open_row_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
    enq_fire && enq_open_hit && ((entry_valid_q & enq_row_match) == '0));
  cov_act_sets_queued :
  cover property (@(posedge clk) disable iff (!rst_n) (hit_set & entry_valid_q) != '0);
  cov_row_kept :
  cover property (@(posedge clk) disable iff (!rst_n) (bank_row_ready & bank_kept) != '0);
  cov_pre_held :
  cover property (@(posedge clk) disable iff (!rst_n) pre_held);

  // IDLE ROW CLOSE
  // An idle PRE issued, one with refresh off, one that a request arriving in its cycle stops, and a
  // request arriving in the cycle in which an idle PRE is on the row bus.
  logic idle_free_bus;
  logic idle_bank_queued;
  logic idle_pre_q;

  assign idle_free_bus = idle_close_q && phy_ready && !ref_block && bank_open[scan_bank]
                      && bank_row_ready[scan_bank] && !ref_take && !queue_row;
  assign idle_bank_queued = ((entry_valid_q & scan_bank_match) != '0)
                         || (enq_valid_q && (enq_req_q.bank == scan_bank));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_pre_q <= 1'b0;
    end else begin
      idle_pre_q <= idle_take;
    end
  end

  cov_idle_pre :
  cover property (@(posedge clk) disable iff (!rst_n) idle_take);
  cov_idle_pre_refresh_off :
  cover property (@(posedge clk) disable iff (!rst_n) idle_take && !cfg_refresh.enable);
  cov_idle_pre_arrival_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    idle_free_bus && !idle_bank_queued && enq_valid && (enq_req.bank == scan_bank));
  cov_idle_pre_then_arrival :
  cover property (@(posedge clk) disable iff (!rst_n)
    idle_pre_q && enq_valid && (enq_req.bank == row_cmd.bank));

  // AGE CAP
  // While an entry is aged only aged entries are eligible, so this command is an aged one.
  cov_age_cap :
  cover property (@(posedge clk) disable iff (!rst_n) s1_any_aged_q && col_cmd.valid);

  // ROW HITS AGAINST A DUE REFRESH
  logic signed [ CMP_W-1:0] col_owed;
  logic        [BANK_W-1:0] streak_bank_q;
  logic        [       2:0] streak_q;
  logic                     col_due;

  assign col_owed = CMP_W'($signed(owed_base_q - paid_q[col_cmd.bank]));
  assign col_due  = col_cmd.valid && (col_owed > CMP_W'(signed'(0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streak_bank_q <= '0;
      streak_q      <= '0;
    end else if (col_cmd.valid) begin
      streak_bank_q <= col_cmd.bank;
      if (!col_due) begin
        streak_q <= '0;
      end else if (col_cmd.bank != streak_bank_q) begin
        streak_q <= 3'd1;
      end else if (streak_q != '1) begin
        streak_q <= streak_q + 3'd1;
      end
    end
  end

  cov_hit_stream_refresh_due :
  cover property (@(posedge clk) disable iff (!rst_n) col_due && (col_cmd.bank == streak_bank_q) && (streak_q >= 3'd3));

endmodule

bind hbc_pc_sched hbc_pc_sched_cov cov (
    .*,
    .owed_base_q(u_refresh.owed_base_q),
    .paid_q     (u_refresh.paid_q)
);
