// Reduced sizes for the formal harnesses.
package hbc_cfg_pkg;

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned NUM_STACKS = 1;
  localparam int unsigned PCS_PER_STACK = 8;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned DEV_GRAN_W = 2;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned BG_W = 2;
  localparam bit IDLE_CLOSE = 1'b1;

endpackage
