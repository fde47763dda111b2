// APB address decode of the register block.
module hbc_regs_decode
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input  logic            [15:0] apb_paddr,
    output hbc_reg_decode_t        decode
);

  // OFFSET FIELDS
  logic [ 3:0] addr_page;
  logic [11:0] addr_offset;
  logic [ 4:0] region_sub;
  logic [ 1:0] sub_stack;  // (offset - 8) / 8 within a region block or the refresh counters

  assign addr_page   = apb_paddr[15:12];
  assign addr_offset = apb_paddr[11:0];
  assign region_sub  = apb_paddr[4:0];
  assign sub_stack   = apb_paddr[4:3] - 2'd1;

  // DECODE
  always_comb begin
    decode         = '0;
    decode.sel     = REG_NONE;
    decode.tim     = addr_offset[6:2];
    decode.region  = addr_offset[7:5];
    decode.index   = addr_offset[7:2];
    decode.granule = DEV_GRAN_W'(addr_offset[11:2]);

    if (apb_paddr[1:0] == 2'b00) begin
      case (addr_page)
        4'h0: begin
          if ((addr_offset >= 12'h100) && (addr_offset <= 12'h140)) begin
            decode.sel = REG_TIM;
          end else if ((addr_offset >= 12'h500) && (addr_offset < 12'h520)) begin
            decode.port = PORT_W'(addr_offset[4:3]);
            if ({1'b0, addr_offset[4:3]} < 3'(NUM_PORTS)) begin
              decode.sel = addr_offset[2] ? REG_CNT_WR_LINES : REG_CNT_RD_LINES;
            end
          end else if ((addr_offset >= 12'h528) && (addr_offset < 12'h538)) begin
            decode.stack_sel = STACK_W'(sub_stack);
            if (sub_stack < 2'(NUM_STACKS)) begin
              decode.sel = addr_offset[2] ? REG_CNT_REFAB : REG_CNT_REFPB;
            end
          end else begin
            case (addr_offset)
              12'h000: decode.sel = REG_ID;
              12'h004: decode.sel = REG_BUILD;
              12'h010: decode.sel = REG_CTRL;
              12'h180: decode.sel = REG_REF_TREFI;
              12'h184: decode.sel = REG_REF_LIMITS;
              12'h188: decode.sel = REG_SCHED_CTRL;
              12'h200: decode.sel = REG_THERM_CTRL;
              12'h204: decode.sel = REG_REBAL_CTRL;
              12'h208: decode.sel = REG_REBAL_INTERVAL;
              12'h20C: decode.sel = REG_MIG_RATE;
              12'h210: decode.sel = REG_THERM_STATUS;
              12'h300: decode.sel = REG_MIG_CTRL;
              12'h304: decode.sel = REG_MIG_STATUS;
              12'h308: decode.sel = REG_MIG_PTR;
              12'h30C: decode.sel = REG_MIG_REGION;
              12'h400: decode.sel = REG_ERR_STATUS;
              12'h404: decode.sel = REG_ERR_INFO;
              12'h408: decode.sel = REG_ERR_ADDR_LO;
              12'h40C: decode.sel = REG_ERR_ADDR_HI;
              12'h410: decode.sel = REG_INT_ENABLE;
              12'h414: decode.sel = REG_INT_STATUS;
              12'h520: decode.sel = REG_CNT_ISO_ERR;
              12'h524: decode.sel = REG_CNT_REGION_ERR;
              12'h538: decode.sel = REG_CNT_MIG_LINES;
              default: decode.sel = REG_NONE;
            endcase
          end
        end

        4'h1: begin
          decode.stack_sel = STACK_W'(sub_stack);
          if (addr_offset[11:8] == 4'h0) begin
            if (region_sub == 5'h00) begin
              decode.sel = REG_REGION_BASE;
            end else if (region_sub == 5'h04) begin
              decode.sel = REG_REGION_CFG;
            end else if ((region_sub >= 5'h08) && ({1'b0, sub_stack} < 3'(NUM_STACKS))) begin
              decode.sel = region_sub[2] ? REG_REGION_SHARE : REG_REGION_STACK_BASE;
            end
          end
        end

        4'h2: begin
          decode.port = PORT_W'(addr_offset[11:8]);
          if (addr_offset[11:8] < 4'(NUM_PORTS)) begin
            decode.sel = REG_EXTENT;
          end
        end

        4'h3: begin
          if (addr_offset[11:2] < 10'(DEV_GRANULES)) begin
            decode.sel = REG_OWNER;
          end
        end

        4'h4: begin
          decode.region = addr_offset[10:8];
          if (!addr_offset[11]) begin
            decode.sel = REG_TABLE;
          end else if (addr_offset[11:8] == 4'h8) begin
            decode.sel = REG_STAGING;
          end
        end

        default: decode.sel = REG_NONE;
      endcase
    end
  end

endmodule
