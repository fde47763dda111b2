// APB phases, write refusal and read data of the register block.
module hbc_regs_apb
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    input hbc_reg_decode_t decode,
    output hbc_reg_decode_t decode_q,
    output logic apb_setup,
    output logic write_accept,
    input logic [NUM_STACKS-1:0] phy_ready,
    input logic iso_hold,
    input logic iso_busy,
    input logic mig_busy_seen,
    input logic auto_enable,
    input logic [REGION_W-1:0] mig_region,
    input logic wr_region_enabled,  // region of the access phase
    input logic setup_enable_q,
    input logic setup_cfg_bad_q,
    input logic setup_table_bad_q,
    input logic setup_stage_bad_q,
    input logic [31:0] control_read_value,
    input logic [31:0] region_read_value,
    input logic [31:0] isolation_read_value,
    input logic [31:0] table_read_value
);

  // READ MUX
  // Every sub-block gives zero for a select it does not own.
  logic [31:0] read_value;
  logic [31:0] read_data_q;

  assign read_value = control_read_value | region_read_value | isolation_read_value |
                      table_read_value;

  // APB PHASES
  // The address is decoded and read data is captured in the setup phase, so
  // the access phase only sees registered decode. A write is taken only in the
  // access cycle with PREADY high, so a held write changes nothing while it waits.
  logic apb_access;
  logic write_fire;
  logic write_refused;

  assign apb_setup    = apb_psel && !apb_penable;
  assign apb_access   = apb_psel && apb_penable;
  assign write_fire   = apb_access && apb_pwrite;
  assign write_accept = write_fire && apb_pready && !write_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q    <= '0;
      read_data_q <= '0;
    end else if (apb_setup) begin
      decode_q <= decode;
      if (!apb_pwrite) begin
        read_data_q <= read_value;
      end
    end
  end

  // OWNER PORT CHECK
  // Unlike the other data checks this one is kept here and not in the isolation block, which holds
  // OWNER. It needs only PWDATA[1:0] and the port count, and is registered in the setup phase like
  // the others. The compare is made at integer width, so in the large build it is never true.
  logic setup_port_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_port_bad_q <= 1'b0;
    end else if (apb_setup) begin
      setup_port_bad_q <= (32'(apb_pwdata[1:0]) >= NUM_PORTS);
    end
  end

  assign apb_prdata  = read_data_q;
  assign apb_pready  = !(iso_hold && iso_busy);
  assign apb_pslverr = apb_access && ((decode_q.sel == REG_NONE) || (apb_pwrite && write_refused));

  // WRITE CHECKS
  // The checks on the write data were made and registered in the setup phase by the sub-block
  // that owns the register. The access phase only adds the state that can change between the two
  // phases.
  logic any_phy_ready;
  logic config_locked;
  logic wr_region_migrating;

  assign any_phy_ready = |phy_ready;
  assign config_locked = mig_busy_seen || auto_enable;
  assign wr_region_migrating = mig_busy_seen && (decode_q.region == mig_region);

  always_comb begin
    case (decode_q.sel)
      REG_ID, REG_BUILD, REG_THERM_STATUS, REG_MIG_STATUS, REG_MIG_PTR, REG_ERR_INFO,
      REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_CNT_RD_LINES, REG_CNT_WR_LINES, REG_CNT_ISO_ERR,
      REG_CNT_REGION_ERR, REG_CNT_REFPB, REG_CNT_REFAB, REG_CNT_MIG_LINES, REG_NONE: begin
        write_refused = 1'b1;
      end
      REG_TIM, REG_REF_TREFI, REG_REF_LIMITS, REG_SCHED_CTRL: begin
        write_refused = any_phy_ready;
      end
      REG_MIG_CTRL, REG_MIG_REGION: begin
        write_refused = config_locked;
      end
      REG_REGION_BASE, REG_REGION_STACK_BASE, REG_REGION_SHARE: begin
        write_refused = wr_region_enabled;
      end
      REG_REGION_CFG: begin
        if (wr_region_migrating) begin
          write_refused = 1'b1;
        end else if (wr_region_enabled) begin
          write_refused = setup_enable_q;
        end else begin
          write_refused = setup_enable_q && setup_cfg_bad_q;
        end
      end
      REG_TABLE: begin
        write_refused = wr_region_enabled || wr_region_migrating || setup_table_bad_q;
      end
      REG_STAGING: begin
        write_refused = config_locked || setup_stage_bad_q;
      end
      REG_OWNER: begin
        write_refused = setup_port_bad_q;
      end
      default: write_refused = 1'b0;
    endcase
  end

endmodule
