// Flat-port wrapper around the rebalancer with automatic mode under bench control.
module hbc_rebal_tb
  import hbc_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [                           15:0] temperature,
    input  logic [                            7:0] hot_threshold,
    input  logic [                            7:0] hysteresis,
    input  logic                                   auto_enable,
    input  logic [                            6:0] step,
    input  logic [                            6:0] floor_share,
    input  logic [                           23:0] interval,
    input  logic [                NUM_REGIONS-1:0] region_enable,
    input  logic [             16*NUM_REGIONS-1:0] stack_budget,
    input  logic [             16*NUM_REGIONS-1:0] stack_home,
    input  logic [8*NUM_REGIONS*TABLE_ENTRIES-1:0] cur_table,
    input  logic                                   mig_busy,
    output logic [                            1:0] hot,
    output logic [                           15:0] temp_code,
    output logic                                   table_wr_valid,
    output logic                                   table_wr_to_staging,
    output logic [                   REGION_W-1:0] table_wr_region,
    output logic [                   BUCKET_W-1:0] table_wr_index,
    output logic                                   table_wr_stack,
    output logic [                     SLOT_W-1:0] table_wr_slot,
    output logic                                   auto_start,
    output logic                                   evt_noslot,
    output logic [                            3:0] build_num_stacks
);

  hbc_rebal_cfg_t                                         cfg_rebal;
  hbc_region_cfg_t   [NUM_REGIONS-1:0]                    cfg_region;
  hbc_region_stack_t [NUM_REGIONS-1:0][   NUM_STACKS-1:0] cfg_region_stack;
  hbc_table_entry_t  [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table;
  logic              [ NUM_STACKS-1:0][              7:0] temp_in;
  logic              [ NUM_STACKS-1:0][              7:0] temp_sync;
  logic              [ NUM_STACKS-1:0]                    stack_hot;
  hbc_table_wr_t                                          table_wr;

  // CONFIGURATION
  // Region geometry and stack bases are fixed, because the walk works in table entries and slots.
  always_comb begin
    cfg_rebal               = '0;
    cfg_rebal.hot_threshold = hot_threshold;
    cfg_rebal.hysteresis    = hysteresis;
    cfg_rebal.auto_enable   = auto_enable;
    cfg_rebal.step          = step;
    cfg_rebal.floor_share   = floor_share;
    cfg_rebal.interval      = interval;
    cfg_rebal.rate          = 10'd25;
    cfg_rebal.burst         = 4'd4;
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      cfg_region[r].enable    = region_enable[r];
      cfg_region[r].size_log2 = SIZE_LOG2_W'(12);
      cfg_region[r].base      = DEV_LINE_W'(r) << 12;
      for (int unsigned s = 0; s < NUM_STACKS; s++) begin
        cfg_region_stack[r][s].base   = STACK_LINE_W'(r) << 19;
        cfg_region_stack[r][s].budget = stack_budget[16*r+8*s+:8];
        cfg_region_stack[r][s].home   = stack_home[16*r+8*s+:SHARE_W];
      end
      for (int unsigned i = 0; i < TABLE_ENTRIES; i++) begin
        cfg_cur_table[r][i] = cur_table[8*(r*TABLE_ENTRIES+i)+:8];
      end
    end
  end

  // The ports are sized for two stacks in both builds, so one bench drives either.
  always_comb begin
    hot       = '0;
    temp_code = '0;
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      temp_in[s]        = temperature[8*s+:8];
      hot[s]            = stack_hot[s];
      temp_code[8*s+:8] = temp_sync[s];
    end
  end

  // REBALANCER
  hbc_rebalancer u_rebalancer (
      .clk             (clk),
      .rst_n           (rst_n),
      .temperature     (temp_in),
      .cfg_rebal       (cfg_rebal),
      .cfg_region      (cfg_region),
      .cfg_region_stack(cfg_region_stack),
      .cfg_cur_table   (cfg_cur_table),
      .mig_busy        (mig_busy),
      .hot             (stack_hot),
      .temp_sync       (temp_sync),
      .table_wr        (table_wr),
      .auto_start      (auto_start),
      .evt_noslot      (evt_noslot)
  );

  assign table_wr_valid      = table_wr.valid;
  assign table_wr_to_staging = table_wr.to_staging;
  assign table_wr_region     = table_wr.region;
  assign table_wr_index      = table_wr.index;
  assign table_wr_stack      = table_wr.entry.stack;
  assign table_wr_slot       = table_wr.entry.slot;
  assign build_num_stacks    = 4'(NUM_STACKS);

endmodule
