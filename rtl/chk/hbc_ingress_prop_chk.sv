// Isolation of every line that leaves a host ingress port.
module hbc_ingress_prop_chk
  import hbc_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic                               clk,
    input logic                               rst_n,
    input hbc_extent_t    [HOST_GRANULES-1:0] cfg_extent,
    input hbc_owner_t     [ DEV_GRANULES-1:0] cfg_owner,
    input logic                               iso_hold,
    input logic                               iso_busy,
    input logic                               map_rd_valid,
    input logic                               map_rd_ready,
    input hbc_line_req_t                      map_rd_req,
    input logic                               map_wr_valid,
    input logic                               map_wr_ready,
    input hbc_line_req_t                      map_wr_req,
    input logic                               map_rd_err_valid,
    input logic                               map_wr_err_valid,
    input logic           [   NUM_STACKS-1:0] adm_rd_valid,
    input logic           [   NUM_STACKS-1:0] adm_wr_valid,
    input hbc_err_event_t                     rd_line_err,
    input hbc_err_event_t                     wr_line_err
);

  localparam int unsigned COUNT_W = 8;  // wider than the unit's own flight count
  localparam int unsigned RETIRE_W = $clog2(NUM_STACKS + 2);

  // LAST CYCLE
  logic                            history_q;
  hbc_extent_t [HOST_GRANULES-1:0] extent_q;
  hbc_owner_t  [ DEV_GRANULES-1:0] owner_q;
  logic                            rd_valid_q;
  logic                            rd_ready_q;
  logic                            wr_valid_q;
  logic                            wr_ready_q;
  logic                            hold_q;
  logic                            busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q  <= 1'b0;
      extent_q   <= '0;
      owner_q    <= '0;
      rd_valid_q <= 1'b0;
      rd_ready_q <= 1'b0;
      wr_valid_q <= 1'b0;
      wr_ready_q <= 1'b0;
      hold_q     <= 1'b0;
      busy_q     <= 1'b0;
    end else begin
      history_q  <= 1'b1;
      extent_q   <= cfg_extent;
      owner_q    <= cfg_owner;
      rd_valid_q <= map_rd_valid;
      rd_ready_q <= map_rd_ready;
      wr_valid_q <= map_wr_valid;
      wr_ready_q <= map_wr_ready;
      hold_q     <= iso_hold;
      busy_q     <= iso_busy;
    end
  end

  // LINES LEAVING THE INGRESS
  // A request register that was empty or handed over in the last cycle and is
  // valid now took a new line at the last edge, so the line left the ingress
  // in the last cycle and is checked against the tables of that cycle.
  logic                  rd_placed;
  logic                  wr_placed;
  logic [DEV_GRAN_W-1:0] rd_granule;
  logic [DEV_GRAN_W-1:0] wr_granule;
  logic                  rd_exit_owned;
  logic                  wr_exit_owned;
  logic                  rd_handover_owned;
  logic                  wr_handover_owned;

  assign rd_placed = map_rd_valid && (!rd_valid_q || rd_ready_q);
  assign wr_placed = map_wr_valid && (!wr_valid_q || wr_ready_q);
  assign rd_granule = map_rd_req.line[DEV_LINE_W-1-:DEV_GRAN_W];
  assign wr_granule = map_wr_req.line[DEV_LINE_W-1-:DEV_GRAN_W];
  assign rd_exit_owned = owner_q[rd_granule].valid && (owner_q[rd_granule].port == PORT_W'(PORT_ID));
  assign wr_exit_owned = owner_q[wr_granule].valid && (owner_q[wr_granule].port == PORT_W'(PORT_ID));
  assign rd_handover_owned = cfg_owner[rd_granule].valid
                           && (cfg_owner[rd_granule].port == PORT_W'(PORT_ID));
  assign wr_handover_owned = cfg_owner[wr_granule].valid
                           && (cfg_owner[wr_granule].port == PORT_W'(PORT_ID));

  // LINES IN FLIGHT
  // Counted from the request registers, independently of iso_busy. A line
  // stops counting when its PC queue admits it or the map completes it
  // outside every region.
  logic [ COUNT_W-1:0] flight_q;
  logic [ COUNT_W-1:0] rd_at_map_q;
  logic [ COUNT_W-1:0] wr_at_map_q;
  logic [RETIRE_W-1:0] rd_retired;
  logic [RETIRE_W-1:0] wr_retired;

  always_comb begin
    rd_retired = RETIRE_W'(map_rd_err_valid);
    wr_retired = RETIRE_W'(map_wr_err_valid);
    for (int s = 0; s < NUM_STACKS; s++) begin
      rd_retired = rd_retired + RETIRE_W'(adm_rd_valid[s]);
      wr_retired = wr_retired + RETIRE_W'(adm_wr_valid[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q    <= '0;
      rd_at_map_q <= '0;
      wr_at_map_q <= '0;
    end else begin
      flight_q <= flight_q + COUNT_W'(rd_placed) + COUNT_W'(wr_placed)
                - COUNT_W'(rd_retired) - COUNT_W'(wr_retired);
      rd_at_map_q <= rd_at_map_q + COUNT_W'(map_rd_valid && map_rd_ready) - COUNT_W'(rd_retired);
      wr_at_map_q <= wr_at_map_q + COUNT_W'(map_wr_valid && map_wr_ready) - COUNT_W'(wr_retired);
    end
  end

  // TABLE CHANGES
  // A change seen now took effect at the last edge. Every line placed up to
  // that edge was checked against the old tables.
  logic table_change;
  logic fence_kept;
  logic old_lines_done;

  assign table_change = history_q && ((cfg_extent != extent_q) || (cfg_owner != owner_q));
  assign fence_kept = !table_change || (hold_q && !busy_q);
  assign old_lines_done = !table_change || ((flight_q == '0) && !rd_placed && !wr_placed);

  // REACHABILITY STATE
  logic waited_q;  // the current fenced write has waited for a line
  logic moved_q;  // a table change has taken effect after such a wait
  logic revoked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
      moved_q  <= 1'b0;
    end else begin
      if (iso_hold && iso_busy) begin
        waited_q <= 1'b1;
      end else if (!iso_hold) begin
        waited_q <= 1'b0;
      end
      if (table_change && waited_q) begin
        moved_q <= 1'b1;
      end
    end
  end

  assign revoked = (rd_line_err.valid && rd_line_err.kind == ERR_ISOLATION)
                 || (wr_line_err.valid && wr_line_err.kind == ERR_ISOLATION);

  logic unused_fields;

  assign unused_fields = ^{map_rd_req.is_write, map_rd_req.tag, map_rd_req.line[DEV_LINE_W-DEV_GRAN_W-1:0],
                           map_wr_req.is_write, map_wr_req.tag, map_wr_req.line[DEV_LINE_W-DEV_GRAN_W-1:0],
                           rd_line_err.is_write, rd_line_err.addr, wr_line_err.is_write,
                           wr_line_err.addr};

  // REGISTER BLOCK ENVIRONMENT
  table_fenced :
  assume property (@(posedge clk) disable iff (!rst_n) fence_kept);
  rd_retire_live :
  assume property (@(posedge clk) disable iff (!rst_n) COUNT_W'(rd_retired) <= rd_at_map_q);
  wr_retire_live :
  assume property (@(posedge clk) disable iff (!rst_n) COUNT_W'(wr_retired) <= wr_at_map_q);

  // PROPERTIES
  read_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_placed || rd_exit_owned);
  write_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_placed || wr_exit_owned);
  read_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(map_rd_valid && map_rd_ready) || rd_handover_owned);
  write_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(map_wr_valid && map_wr_ready) || wr_handover_owned);
  fence_drained :
  assert property (@(posedge clk) disable iff (!rst_n) old_lines_done);

  // REACHABILITY
  change_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) table_change && waited_q);
  line_after_change :
  cover property (@(posedge clk) disable iff (!rst_n) moved_q && (rd_placed || wr_placed));
  revoke_after_change :
  cover property (@(posedge clk) disable iff (!rst_n) moved_q && revoked);

endmodule

bind hbc_ingress hbc_ingress_prop_chk #(.PORT_ID(PORT_ID)) prop (.*);
