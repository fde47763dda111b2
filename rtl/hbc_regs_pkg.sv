// Register selects and address decode fields of the register block.
package hbc_regs_pkg;

  import hbc_pkg::*;

  // REGISTER SELECTS
  localparam logic [5:0] REG_NONE = 6'd0;
  localparam logic [5:0] REG_ID = 6'd1;
  localparam logic [5:0] REG_BUILD = 6'd2;
  localparam logic [5:0] REG_CTRL = 6'd3;
  localparam logic [5:0] REG_TIM = 6'd4;
  localparam logic [5:0] REG_REF_TREFI = 6'd5;
  localparam logic [5:0] REG_REF_LIMITS = 6'd6;
  localparam logic [5:0] REG_SCHED_CTRL = 6'd7;
  localparam logic [5:0] REG_THERM_CTRL = 6'd8;
  localparam logic [5:0] REG_REBAL_CTRL = 6'd9;
  localparam logic [5:0] REG_REBAL_INTERVAL = 6'd10;
  localparam logic [5:0] REG_MIG_RATE = 6'd11;
  localparam logic [5:0] REG_THERM_STATUS = 6'd12;
  localparam logic [5:0] REG_MIG_CTRL = 6'd13;
  localparam logic [5:0] REG_MIG_STATUS = 6'd14;
  localparam logic [5:0] REG_MIG_PTR = 6'd15;
  localparam logic [5:0] REG_MIG_REGION = 6'd16;
  localparam logic [5:0] REG_ERR_STATUS = 6'd17;
  localparam logic [5:0] REG_ERR_INFO = 6'd18;
  localparam logic [5:0] REG_ERR_ADDR_LO = 6'd19;
  localparam logic [5:0] REG_ERR_ADDR_HI = 6'd20;
  localparam logic [5:0] REG_INT_ENABLE = 6'd21;
  localparam logic [5:0] REG_INT_STATUS = 6'd22;
  localparam logic [5:0] REG_CNT_RD_LINES = 6'd23;
  localparam logic [5:0] REG_CNT_WR_LINES = 6'd24;
  localparam logic [5:0] REG_CNT_ISO_ERR = 6'd25;
  localparam logic [5:0] REG_CNT_REGION_ERR = 6'd26;
  localparam logic [5:0] REG_CNT_REFPB = 6'd27;
  localparam logic [5:0] REG_CNT_REFAB = 6'd28;
  localparam logic [5:0] REG_CNT_MIG_LINES = 6'd29;
  localparam logic [5:0] REG_REGION_BASE = 6'd30;
  localparam logic [5:0] REG_REGION_CFG = 6'd31;
  localparam logic [5:0] REG_REGION_STACK_BASE = 6'd32;
  localparam logic [5:0] REG_REGION_SHARE = 6'd33;
  localparam logic [5:0] REG_EXTENT = 6'd34;
  localparam logic [5:0] REG_OWNER = 6'd35;
  localparam logic [5:0] REG_TABLE = 6'd36;
  localparam logic [5:0] REG_STAGING = 6'd37;

  typedef struct packed {
    logic [5:0]            sel;
    logic [4:0]            tim;
    logic [PORT_W-1:0]     port;
    logic [STACK_W-1:0]    stack_sel;
    logic [REGION_W-1:0]   region;
    logic [BUCKET_W-1:0]   index;      // host granule or table entry
    logic [DEV_GRAN_W-1:0] granule;
  } hbc_reg_decode_t;

endpackage
