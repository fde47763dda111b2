// Isolation of every line that leaves a host ingress port.
module hbc_ingress_prop_chk
  import hbc_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input hbc_owner_t    [DEV_GRANULES-1:0] cfg_owner,
    input logic                             map_rd_valid,
    input logic                             map_rd_ready,
    input hbc_line_req_t                    map_rd_req,
    input logic                             map_wr_valid,
    input logic                             map_wr_ready,
    input hbc_line_req_t                    map_wr_req
);

  // OWNERSHIP AT THE EXIT
  // Ownership is taken from the owner table in the cycle of the map handshake,
  // because software may move a granule to another port at any time.
  logic [DEV_GRAN_W-1:0] rd_granule;
  logic [DEV_GRAN_W-1:0] wr_granule;
  logic                  rd_owned;
  logic                  wr_owned;
  logic                  rd_leak;
  logic                  wr_leak;

  assign rd_granule = map_rd_req.line[DEV_LINE_W-1-:DEV_GRAN_W];
  assign wr_granule = map_wr_req.line[DEV_LINE_W-1-:DEV_GRAN_W];
  assign rd_owned = cfg_owner[rd_granule].valid && (cfg_owner[rd_granule].port == PORT_W'(PORT_ID));
  assign wr_owned = cfg_owner[wr_granule].valid && (cfg_owner[wr_granule].port == PORT_W'(PORT_ID));
  assign rd_leak = map_rd_valid && map_rd_ready && !rd_owned;
  assign wr_leak = map_wr_valid && map_wr_ready && !wr_owned;

  logic unused_fields;

  assign unused_fields = ^{map_rd_req.is_write, map_rd_req.tag, map_rd_req.line[DEV_LINE_W-DEV_GRAN_W-1:0],
                           map_wr_req.is_write, map_wr_req.tag, map_wr_req.line[DEV_LINE_W-DEV_GRAN_W-1:0]};

  // PROPERTIES
  read_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_leak);
  write_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_leak);

endmodule

bind hbc_ingress hbc_ingress_prop_chk #(.PORT_ID(PORT_ID)) prop (.*);
