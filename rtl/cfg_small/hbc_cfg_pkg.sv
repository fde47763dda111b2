// Build sizes for the two-port, one-stack configuration.
package hbc_cfg_pkg;

  localparam int unsigned NUM_PORTS     = 2;
  localparam int unsigned NUM_STACKS    = 1;
  localparam int unsigned PCS_PER_STACK = 16;
  localparam int unsigned QUEUE_DEPTH   = 8;
  localparam int unsigned DEV_GRAN_W    = 5;  // 32 device granules of 256 MB
  localparam int unsigned NUM_BANKS     = 16;  // per PC
  localparam int unsigned BG_W          = 2;   // 4 bank groups
  localparam bit          IDLE_CLOSE    = 1'b1;  // idle row close logic built in

endpackage
