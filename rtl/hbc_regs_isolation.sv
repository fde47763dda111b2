// Extent and owner tables of the register block with their isolation hold.
module hbc_regs_isolation
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:0] apb_pwdata,
    input hbc_reg_decode_t decode,
    input hbc_reg_decode_t decode_q,
    input logic apb_setup,
    input logic apb_pwrite,
    input logic write_accept,
    input logic setup_disable,
    output logic [31:0] read_value,
    output hbc_extent_t [NUM_PORTS-1:0][HOST_GRANULES-1:0] cfg_extent,
    output hbc_owner_t [DEV_GRANULES-1:0] cfg_owner,
    output logic iso_hold,  // no line leaves an ingress
    input logic iso_busy  // lines past an ingress exit
);

  hbc_extent_t [   NUM_PORTS-1:0][HOST_GRANULES-1:0] extent_q;
  hbc_owner_t  [DEV_GRANULES-1:0]                    owner_q;
  logic                                              iso_hold_q;

  // READ MUX
  always_comb begin
    read_value = '0;
    case (decode.sel)
      REG_EXTENT: begin
        read_value = {
          extent_q[decode.port][decode.index].valid,
          31'(extent_q[decode.port][decode.index].granule)
        };
      end
      REG_OWNER: begin
        read_value = {owner_q[decode.granule].valid, 31'(owner_q[decode.granule].port)};
      end
      default: read_value = '0;
    endcase
  end

  // HOLD
  // The hold starts at the setup phase so that the ingress exits are closed for the whole access
  // phase. The write then waits for every line that left before, and takes effect with PREADY.
  // A REGION_CFG write that disables an enabled region is held the same way, so no line is still
  // being mapped with the region's values when software rewrites them. The hold ends with the
  // access phase even when the write is refused, as a disable of MIG_REGION can be.
  logic iso_write_setup;
  logic iso_release;
  logic iso_write_done;

  assign iso_write_setup = apb_setup && apb_pwrite &&
                           ((decode.sel == REG_EXTENT) || (decode.sel == REG_OWNER) || setup_disable);
  assign iso_release = iso_hold_q && !iso_busy;
  assign iso_write_done = write_accept && iso_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_hold_q <= 1'b0;
    end else if (iso_write_setup) begin
      iso_hold_q <= 1'b1;
    end else if (iso_release) begin
      iso_hold_q <= 1'b0;
    end
  end

  // EXTENTS AND OWNERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extent_q <= '0;
    end else if (iso_write_done && (decode_q.sel == REG_EXTENT)) begin
      extent_q[decode_q.port][decode_q.index].valid   <= apb_pwdata[31];
      extent_q[decode_q.port][decode_q.index].granule <= apb_pwdata[DEV_GRAN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (iso_write_done && (decode_q.sel == REG_OWNER)) begin
      owner_q[decode_q.granule].valid <= apb_pwdata[31];
      owner_q[decode_q.granule].port  <= apb_pwdata[PORT_W-1:0];
    end
  end

  // OUTPUTS
  assign cfg_extent = extent_q;
  assign cfg_owner  = owner_q;
  assign iso_hold   = iso_hold_q;

endmodule
