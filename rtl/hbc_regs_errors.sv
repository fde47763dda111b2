// Error status with first-error capture.
module hbc_regs_errors
  import hbc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hbc_err_event_t [NUM_PORTS-1:0] err_event,
    input logic clear_valid,  // ERR_STATUS write
    input logic [3:0] clear_mask,  // {overflow, protocol, region, isolation}
    output logic [3:0] err_status,  // same order as clear_mask
    output logic [PORT_W-1:0] err_port,
    output logic err_is_write,
    output hbc_err_e err_kind,
    output logic [AXI_ADDR_W-1:0] err_addr,
    output logic err_recorded  // some error arrived this cycle
);

  // NEW EVENTS
  logic     [           2:0] kind_set;
  logic                      any_event;
  logic                      many_events;
  logic     [    PORT_W-1:0] first_port;
  logic                      first_is_write;
  hbc_err_e                  first_kind;
  logic     [AXI_ADDR_W-1:0] first_addr;

  always_comb begin
    kind_set       = '0;
    any_event      = 1'b0;
    many_events    = 1'b0;
    first_port     = '0;
    first_is_write = 1'b0;
    first_kind     = ERR_NONE;
    first_addr     = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (err_event[p].valid && (err_event[p].kind != ERR_NONE)) begin
        if (!any_event) begin
          first_port     = PORT_W'(p);
          first_is_write = err_event[p].is_write;
          first_kind     = err_event[p].kind;
          first_addr     = err_event[p].addr;
        end
        many_events = many_events || any_event;
        any_event   = 1'b1;
        kind_set[0] = kind_set[0] || (err_event[p].kind == ERR_ISOLATION);
        kind_set[1] = kind_set[1] || (err_event[p].kind == ERR_REGION);
        kind_set[2] = kind_set[2] || (err_event[p].kind == ERR_PROTOCOL);
      end
    end
  end

  // STATUS
  // A clear and a new error in one cycle: the clear is applied first, so the
  // new error is taken as the first one when the clear empties the status.
  logic [3:0] status_kept;
  logic       capture_first;

  assign status_kept   = clear_valid ? (err_status & ~clear_mask) : err_status;
  assign capture_first = any_event && (status_kept == '0);
  assign err_recorded  = any_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status <= '0;
    end else begin
      err_status <= status_kept | {any_event && (many_events || (status_kept != '0)), kind_set};
    end
  end

  // FIRST ERROR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_port     <= '0;
      err_is_write <= 1'b0;
      err_kind     <= ERR_NONE;
      err_addr     <= '0;
    end else if (capture_first) begin
      err_port     <= first_port;
      err_is_write <= first_is_write;
      err_kind     <= first_kind;
      err_addr     <= first_addr;
    end
  end

endmodule
