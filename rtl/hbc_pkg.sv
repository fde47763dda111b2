// Shared widths, packed structs and helper functions of the controller.
package hbc_pkg;

  // BUILD
  localparam int unsigned NUM_PORTS = hbc_cfg_pkg::NUM_PORTS;
  localparam int unsigned NUM_STACKS = hbc_cfg_pkg::NUM_STACKS;
  localparam int unsigned PCS_PER_STACK = hbc_cfg_pkg::PCS_PER_STACK;
  localparam int unsigned QUEUE_DEPTH = hbc_cfg_pkg::QUEUE_DEPTH;
  localparam int unsigned NUM_PCS = NUM_STACKS * PCS_PER_STACK;

  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned STACK_W = 1;
  localparam int unsigned PC_W = $clog2(PCS_PER_STACK);
  localparam int unsigned QIDX_W = $clog2(QUEUE_DEPTH);
  localparam bit IDLE_CLOSE = hbc_cfg_pkg::IDLE_CLOSE;

  // HOST SIDE
  localparam int unsigned AXI_ADDR_W = 34;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned MASK_W = LINE_BYTES;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned GRAN_LINE_W = 22;  // 256 MB granule in lines
  localparam int unsigned HOST_GRAN_W = AXI_ADDR_W - LINE_OFFSET_W - GRAN_LINE_W;
  localparam int unsigned HOST_GRANULES = 1 << HOST_GRAN_W;
  localparam int unsigned DEV_GRAN_W = hbc_cfg_pkg::DEV_GRAN_W;
  localparam int unsigned DEV_GRANULES = 1 << DEV_GRAN_W;
  localparam int unsigned DEV_LINE_W = DEV_GRAN_W + GRAN_LINE_W;
  localparam int unsigned TRACKER_DEPTH = 128;
  localparam int unsigned TAG_W = 7;  // tracker index or write burst id

  // REQUESTERS AND DESTINATIONS
  localparam int unsigned NUM_DEST = NUM_PORTS + 1;  // last destination is the migration engine
  localparam int unsigned DEST_W = $clog2(NUM_DEST);
  localparam int unsigned MIG_DEST = NUM_PORTS;
  localparam int unsigned NUM_CH = 2 * NUM_PORTS + 2;  // read and write per port, then migration
  localparam int unsigned MIG_RD_CH = 2 * NUM_PORTS;
  localparam int unsigned MIG_WR_CH = 2 * NUM_PORTS + 1;
  localparam int unsigned QTAG_W = DEST_W + TAG_W;

  // PSEUDO-CHANNEL GEOMETRY
  localparam int unsigned NUM_BANKS = hbc_cfg_pkg::NUM_BANKS;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BG_W = hbc_cfg_pkg::BG_W;  // bank group is the top BG_W bank bits
  localparam int unsigned ROW_W = 15;
  localparam int unsigned COL_W = 4;  // 16 lines per 1 KB row
  localparam int unsigned STACK_LINE_W = PC_W + BANK_W + ROW_W + COL_W;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_STRB_W = BEAT_W / 8;

  // DATA LANES
  localparam int unsigned NUM_LANES = 8;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned PCS_PER_LANE = PCS_PER_STACK / NUM_LANES;
  localparam int unsigned POOL_DEPTH = 16;
  localparam int unsigned POOL_IDX_W = 4;
  localparam int unsigned POOL_NEAR_FULL = 12;
  localparam int unsigned RET_DEPTH = 8;

  // DRAM LATENCY AT THE PC INTERFACE, CONTROLLER CYCLES
  localparam int unsigned READ_LATENCY = 12;
  localparam int unsigned WRITE_LATENCY = 4;

  // REGIONS AND TABLES
  localparam int unsigned NUM_REGIONS = 8;
  localparam int unsigned REGION_W = 3;
  localparam int unsigned TABLE_ENTRIES = 64;
  localparam int unsigned BUCKET_W = 6;
  localparam int unsigned SLOTS_PER_STACK = 128;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned SHARE_W = 7;  // 0 to 64 entries
  localparam int unsigned BUDGET_W = 8;  // 0 to 128 slots
  localparam int unsigned SIZE_LOG2_W = 5;
  localparam int unsigned REGION_MIN_LOG2 = 10;
  localparam int unsigned BOFF_W = DEV_LINE_W - BUCKET_W;

  // ROW AND COLUMN COMMANDS
  typedef enum logic [2:0] {
    ROW_NOP   = 3'd0,
    ROW_ACT   = 3'd1,
    ROW_PRE   = 3'd2,
    ROW_PREA  = 3'd3,
    ROW_REFPB = 3'd4,
    ROW_REFAB = 3'd5
  } hbc_row_op_e;

  typedef struct packed {
    logic              valid;
    hbc_row_op_e       op;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } hbc_row_cmd_t;

  typedef struct packed {
    logic              valid;
    logic              is_write;
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  col;
    logic [QTAG_W-1:0] tag;       // hbc_rd_tag_t for reads, pool index in the low bits for writes
  } hbc_col_cmd_t;

  // REQUESTS
  typedef struct packed {
    logic                  is_write;
    logic [DEV_LINE_W-1:0] line;
    logic [TAG_W-1:0]      tag;
  } hbc_line_req_t;

  typedef struct packed {
    logic              is_write;
    logic [PC_W-1:0]   pc;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [TAG_W-1:0]  tag;
    logic              epoch;
  } hbc_mem_req_t;

  typedef struct packed {
    logic              is_write;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [QTAG_W-1:0] tag;
  } hbc_pc_req_t;

  // Queue entry of a PC scheduler, written only at enqueue.
  localparam int unsigned NUM_GROUPS = 1 << BG_W;
  localparam int unsigned BANKS_PER_GROUP = NUM_BANKS / NUM_GROUPS;

  typedef struct packed {
    logic                       is_write;
    logic [BANK_W-1:0]          bank;
    logic [NUM_GROUPS-1:0]      group_onehot;
    logic [BANKS_PER_GROUP-1:0] member_onehot;  // bank within its group
    logic [ROW_W-1:0]           row;
    logic [COL_W-1:0]           col;
    logic [QTAG_W-1:0]          tag;
    logic [QIDX_W-1:0]          wait_idx;       // older entry of the same line
  } hbc_sched_entry_t;

  typedef struct packed {
    logic [DEST_W-1:0] dest;
    logic [TAG_W-1:0]  index;
  } hbc_rd_tag_t;

  typedef struct packed {
    logic [LINE_W-1:0] data;
    logic [MASK_W-1:0] mask;  // 1 writes the byte
  } hbc_wline_t;

  // CONFIGURATION FROM THE REGISTER BLOCK
  typedef struct packed {
    logic [7:0] rcd;
    logic [7:0] rp;
    logic [7:0] ras;
    logic [7:0] rc;
    logic [7:0] rrd_s;
    logic [7:0] rrd_l;
    logic [7:0] faw;
    logic [7:0] ccd_s;
    logic [7:0] ccd_l;
    logic [7:0] wtr_s;
    logic [7:0] wtr_l;
    logic [7:0] rtw;
    logic [7:0] wr;
    logic [7:0] rtp;
    logic [9:0] rfcpb;
    logic [9:0] rfcab;
    logic [7:0] rrefd;
  } hbc_timing_t;

  // Spacings derived once from the timing registers for every PC scheduler.
  localparam int unsigned SPACE_W = 6;
  localparam int unsigned RFC_W = 10;

  typedef struct packed {
    logic [SPACE_W-1:0] act_pre;       // max(tRAS, tRC - tRP, tRCD)
    logic [SPACE_W-1:0] wr_pre;        // WL + 2 + tWR
    logic [SPACE_W-1:0] rp;
    logic [SPACE_W-1:0] rtp;
    logic [SPACE_W-1:0] act_window;    // max(tFAW, tRCD, tRRD_S, tRRD_L)
    logic               rcd_pending;   // tRCD above 3
    logic [SPACE_W-1:0] rcd_clear;     // tRCD - 2
    logic [SPACE_W-1:0] rrd_s;
    logic [SPACE_W-1:0] rrd_l;
    logic [SPACE_W-1:0] ccd_s;
    logic [SPACE_W-1:0] ccd_l;
    logic [SPACE_W-1:0] ccd_any;
    logic [SPACE_W-1:0] wtr_s;         // WL + 2 + tWTR_S
    logic [SPACE_W-1:0] wtr_l;
    logic [SPACE_W-1:0] wtr_any;
    logic [SPACE_W-1:0] wtr_s_soon;    // less 2, at least 0
    logic [SPACE_W-1:0] wtr_l_soon;
    logic [SPACE_W-1:0] wtr_any_soon;
    logic [SPACE_W-1:0] rtw;
    logic [SPACE_W-1:0] rtw_soon;
    logic [RFC_W-1:0]   rfcpb;
    logic [SPACE_W-1:0] rrefd;
    logic [RFC_W-1:0]   rfcab;
  } hbc_sched_timing_t;

  typedef struct packed {
    logic        enable;
    logic [15:0] trefi;
    logic [3:0]  postpone_limit;
    logic [3:0]  pullin_limit;
  } hbc_refresh_cfg_t;

  typedef struct packed {
    logic       idle_close;
    logic [4:0] write_high;
    logic [4:0] write_low;
    logic [9:0] age_cap;
  } hbc_sched_cfg_t;

  typedef struct packed {
    logic [7:0]  hot_threshold;
    logic [7:0]  hysteresis;
    logic        auto_enable;
    logic [6:0]  step;
    logic [6:0]  floor_share;
    logic [23:0] interval;
    logic [9:0]  rate;           // 1/256 line per cycle
    logic [3:0]  burst;          // tokens
  } hbc_rebal_cfg_t;

  typedef struct packed {
    logic                   enable;
    logic [SIZE_LOG2_W-1:0] size_log2;  // region size in lines, log2
    logic [DEV_LINE_W-1:0]  base;       // device line address, size aligned
  } hbc_region_cfg_t;

  typedef struct packed {
    logic [STACK_LINE_W-1:0] base;    // stack line address, bucket aligned
    logic [BUDGET_W-1:0]     budget;  // slots reserved on this stack
    logic [SHARE_W-1:0]      home;    // home share in entries
  } hbc_region_stack_t;

  typedef struct packed {
    logic [STACK_W-1:0] stack;
    logic [SLOT_W-1:0]  slot;
  } hbc_table_entry_t;

  typedef struct packed {
    logic                  valid;
    logic [DEV_GRAN_W-1:0] granule;
  } hbc_extent_t;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
  } hbc_owner_t;

  // MIGRATION STATE SEEN BY EVERY MAP PIPELINE
  typedef struct packed {
    logic                     active;
    logic [REGION_W-1:0]      region;
    logic [BUCKET_W-1:0]      bucket;
    logic [TABLE_ENTRIES-1:0] done;
    logic [BOFF_W-1:0]        ptr;
    logic                     hold_valid;
    logic [BOFF_W-1:0]        hold_top;
    logic                     epoch;
  } hbc_mig_state_t;

  typedef struct packed {
    logic                valid;
    logic [REGION_W-1:0] region;      // current table to replace, or staging when to_staging
    logic                to_staging;
    logic [BUCKET_W-1:0] index;
    hbc_table_entry_t    entry;
  } hbc_table_wr_t;

  // ERROR REPORTS FROM THE INGRESS
  typedef enum logic [1:0] {
    ERR_NONE      = 2'd0,
    ERR_ISOLATION = 2'd1,
    ERR_REGION    = 2'd2,
    ERR_PROTOCOL  = 2'd3
  } hbc_err_e;

  typedef struct packed {
    logic                  valid;
    hbc_err_e              kind;
    logic                  is_write;
    logic [AXI_ADDR_W-1:0] addr;
  } hbc_err_event_t;

  // BUCKET SPLIT
  function automatic logic [BUCKET_W-1:0] hbc_fold_offset(input logic [BOFF_W-1:0] offset);
    logic [BUCKET_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < BOFF_W; i++) begin
      folded[i%BUCKET_W] = folded[i%BUCKET_W] ^ offset[i];
    end
    return folded;
  endfunction

  // Region line from bucket and bucket offset; the inverse of the split in the map.
  function automatic logic [DEV_LINE_W-1:0] hbc_region_line(input logic [BUCKET_W-1:0] bucket,
                                                            input logic [BOFF_W-1:0] offset);
    return {offset, bucket ^ hbc_fold_offset(offset)};
  endfunction

  // PC AND BANK HASH
  function automatic logic [PC_W-1:0] hbc_fold_row_pc(input logic [ROW_W-1:0] row);
    logic [PC_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < ROW_W; i++) begin
      folded[i%PC_W] = folded[i%PC_W] ^ row[i];
    end
    return folded;
  endfunction

  function automatic logic [BANK_W-1:0] hbc_fold_row_bank(input logic [ROW_W-1:0] row);
    logic [BANK_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < ROW_W; i++) begin
      folded[i%BANK_W] = folded[i%BANK_W] ^ row[(i+7)%ROW_W];
    end
    return folded;
  endfunction

endpackage
