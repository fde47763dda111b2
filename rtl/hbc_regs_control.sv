// Control, timing, migration, interrupt and status registers of the register block.
module hbc_regs_control
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:0] apb_pwdata,
    input hbc_reg_decode_t decode,
    input hbc_reg_decode_t decode_q,
    input logic write_accept,
    output logic [31:0] read_value,
    output hbc_timing_t cfg_timing,
    output hbc_refresh_cfg_t cfg_refresh,
    output hbc_sched_cfg_t cfg_sched,
    output hbc_rebal_cfg_t cfg_rebal,
    output logic [REGION_W-1:0] cfg_mig_region,
    output logic sw_mig_start,
    output logic mig_busy_seen,  // engine busy or a start on its way
    input hbc_table_wr_t rebal_table_wr,
    input logic auto_start,
    input logic mig_busy,
    input logic [1:0] mig_err_code,
    input logic [BUCKET_W-1:0] mig_bucket,
    input logic [BOFF_W-1:0] mig_ptr,
    input logic evt_mig_line,
    input logic evt_mig_done,
    input logic evt_mig_refused,
    input logic evt_rebal_noslot,
    input logic [NUM_STACKS-1:0] hot,
    input logic [NUM_STACKS-1:0][7:0] temp_sync,
    input logic [NUM_PORTS-1:0] evt_rd_line,
    input logic [NUM_PORTS-1:0] evt_wr_line,
    input logic [NUM_PORTS-1:0] evt_iso_err,
    input logic [NUM_PORTS-1:0] evt_region_err,
    input hbc_err_event_t [NUM_PORTS-1:0] err_event,
    input logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refpb,
    input logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refab,
    output logic irq
);

  localparam logic [31:0] ID_VALUE = 32'h4842_4331;
  localparam int unsigned TIM_REGS = 17;
  localparam int unsigned TIM_RFCPB = 14;
  localparam int unsigned TIM_RFCAB = 15;
  localparam logic [TIM_REGS-1:0][9:0] TIM_RESET = {
    10'd4,  // RREFD
    10'd140,  // RFCAB
    10'd64,  // RFCPB
    10'd3,  // RTP
    10'd7,  // WR
    10'd6,  // RTW
    10'd4,  // WTR_L
    10'd2,  // WTR_S
    10'd3,  // CCD_L
    10'd2,  // CCD_S
    10'd8,  // FAW
    10'd3,  // RRD_L
    10'd2,  // RRD_S
    10'd20,  // RC
    10'd14,  // RAS
    10'd6,  // RP
    10'd6  // RCD
  };

  // CONFIGURATION STATE
  logic refresh_enable_q;
  logic auto_enable_q;
  logic [TIM_REGS-1:0][9:0] timing_q;
  logic [15:0] trefi_q;
  logic [3:0] postpone_limit_q;
  logic [3:0] pullin_limit_q;
  logic [4:0] write_high_q;
  logic [4:0] write_low_q;
  logic [9:0] age_cap_q;
  logic idle_close_q;
  logic [7:0] hot_threshold_q;
  logic [7:0] hysteresis_q;
  logic [6:0] step_q;
  logic [6:0] floor_share_q;
  logic [23:0] interval_q;
  logic [9:0] rate_q;
  logic [3:0] burst_q;
  logic [REGION_W-1:0] mig_region_q;
  logic [3:0] int_enable_q;
  logic [3:0] int_status_q;
  logic sw_mig_start_q;
  logic start_pending_q;  // start accepted, engine not busy yet
  logic irq_q;

  // STATUS AND COUNTERS
  logic [3:0] err_status;
  logic [PORT_W-1:0] err_port;
  logic err_is_write;
  hbc_err_e err_kind;
  logic [AXI_ADDR_W-1:0] err_addr;
  logic err_recorded;
  logic [NUM_PORTS-1:0][31:0] cnt_rd_lines;
  logic [NUM_PORTS-1:0][31:0] cnt_wr_lines;
  logic [31:0] cnt_iso_err;
  logic [31:0] cnt_region_err;
  logic [NUM_STACKS-1:0][31:0] cnt_refpb;
  logic [NUM_STACKS-1:0][31:0] cnt_refab;
  logic [31:0] cnt_mig_lines;

  // READ MUX
  logic [1:0] hot_field;
  logic [15:0] temp_field;
  logic [1:0] err_port_field;

  always_comb begin
    err_port_field             = '0;
    err_port_field[PORT_W-1:0] = err_port;
    hot_field                  = '0;
    temp_field                 = '0;
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      hot_field[s]       = hot[s];
      temp_field[8*s+:8] = temp_sync[s];
    end
  end

  always_comb begin
    read_value = '0;
    case (decode.sel)
      REG_ID:             read_value = ID_VALUE;
      REG_BUILD: begin
        read_value = {8'd0, 8'(QUEUE_DEPTH), 8'(PCS_PER_STACK), 4'(NUM_STACKS), 4'(NUM_PORTS)};
      end
      REG_CTRL:           read_value = {30'd0, auto_enable_q, refresh_enable_q};
      REG_TIM:            read_value = 32'(timing_q[decode.tim]);
      REG_REF_TREFI:      read_value = 32'(trefi_q);
      REG_REF_LIMITS:     read_value = {20'd0, pullin_limit_q, 4'd0, postpone_limit_q};
      REG_SCHED_CTRL: begin
        read_value = {idle_close_q, 5'd0, age_cap_q, 3'd0, write_low_q, 3'd0, write_high_q};
      end
      REG_THERM_CTRL:     read_value = {16'd0, hysteresis_q, hot_threshold_q};
      REG_REBAL_CTRL:     read_value = {17'd0, floor_share_q, 1'b0, step_q};
      REG_REBAL_INTERVAL: read_value = 32'(interval_q);
      REG_MIG_RATE:       read_value = {12'd0, burst_q, 6'd0, rate_q};
      REG_THERM_STATUS:   read_value = {8'd0, temp_field, 6'd0, hot_field};
      REG_MIG_STATUS:     read_value = {18'd0, mig_bucket, 5'd0, mig_err_code, mig_busy_seen};
      REG_MIG_PTR:        read_value = 32'(mig_ptr);
      REG_MIG_REGION:     read_value = 32'(mig_region_q);
      REG_ERR_STATUS:     read_value = {23'd0, err_status[3], 5'd0, err_status[2:0]};
      REG_ERR_INFO: begin
        read_value = {22'd0, err_kind, 3'd0, err_is_write, 2'd0, err_port_field};
      end
      REG_ERR_ADDR_LO:    read_value = err_addr[31:0];
      REG_ERR_ADDR_HI:    read_value = {30'd0, err_addr[AXI_ADDR_W-1:32]};
      REG_INT_ENABLE:     read_value = 32'(int_enable_q);
      REG_INT_STATUS:     read_value = 32'(int_status_q);
      REG_CNT_RD_LINES:   read_value = cnt_rd_lines[decode.port];
      REG_CNT_WR_LINES:   read_value = cnt_wr_lines[decode.port];
      REG_CNT_ISO_ERR:    read_value = cnt_iso_err;
      REG_CNT_REGION_ERR: read_value = cnt_region_err;
      REG_CNT_REFPB:      read_value = cnt_refpb[decode.stack_sel];
      REG_CNT_REFAB:      read_value = cnt_refab[decode.stack_sel];
      REG_CNT_MIG_LINES:  read_value = cnt_mig_lines;
      default:            read_value = '0;
    endcase
  end

  // WRITE STROBES
  logic write_tim;
  logic write_err_status;
  logic write_int_status;
  logic rebal_staging;

  assign write_tim        = write_accept && (decode_q.sel == REG_TIM);
  assign write_err_status = write_accept && (decode_q.sel == REG_ERR_STATUS);
  assign write_int_status = write_accept && (decode_q.sel == REG_INT_STATUS);
  assign rebal_staging    = rebal_table_wr.valid && rebal_table_wr.to_staging;

  // CONTROL AND TIMING REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_enable_q <= 1'b1;
      auto_enable_q    <= 1'b0;
      trefi_q          <= 16'd1560;
      postpone_limit_q <= 4'd8;
      pullin_limit_q   <= 4'd8;
      write_high_q     <= 5'(QUEUE_DEPTH / 2);
      write_low_q      <= 5'(QUEUE_DEPTH / 8);
      age_cap_q        <= 10'd256;
      hot_threshold_q  <= 8'd192;
      hysteresis_q     <= 8'd16;
      step_q           <= 7'd4;
      floor_share_q    <= 7'd16;
      interval_q       <= 24'd4096;
      rate_q           <= 10'd25;
      burst_q          <= 4'd4;
      int_enable_q     <= '0;
    end else if (write_accept) begin
      case (decode_q.sel)
        REG_CTRL: begin
          refresh_enable_q <= apb_pwdata[0];
          auto_enable_q    <= apb_pwdata[1];
        end
        REG_REF_TREFI:      trefi_q <= apb_pwdata[15:0];
        REG_REF_LIMITS: begin
          postpone_limit_q <= apb_pwdata[3:0];
          pullin_limit_q   <= apb_pwdata[11:8];
        end
        REG_SCHED_CTRL: begin
          write_high_q <= apb_pwdata[4:0];
          write_low_q  <= apb_pwdata[12:8];
          age_cap_q    <= apb_pwdata[25:16];
        end
        REG_THERM_CTRL: begin
          hot_threshold_q <= apb_pwdata[7:0];
          hysteresis_q    <= apb_pwdata[15:8];
        end
        REG_REBAL_CTRL: begin
          step_q        <= apb_pwdata[6:0];
          floor_share_q <= apb_pwdata[14:8];
        end
        REG_REBAL_INTERVAL: interval_q <= apb_pwdata[23:0];
        REG_MIG_RATE: begin
          rate_q  <= apb_pwdata[9:0];
          burst_q <= apb_pwdata[19:16];
        end
        REG_INT_ENABLE:     int_enable_q <= apb_pwdata[3:0];
        default:            ;
      endcase
    end
  end

  // A build without idle close keeps the bit at 0, so it reads 0 and ignores writes.
  if (IDLE_CLOSE) begin : g_idle_close
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_close_q <= 1'b0;
      end else if (write_accept && (decode_q.sel == REG_SCHED_CTRL)) begin
        idle_close_q <= apb_pwdata[31];
      end
    end
  end else begin : g_no_idle_close
    assign idle_close_q = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= TIM_RESET;
    end else if (write_tim) begin
      if ((decode_q.tim == 5'(TIM_RFCPB)) || (decode_q.tim == 5'(TIM_RFCAB))) begin
        timing_q[decode_q.tim] <= apb_pwdata[9:0];
      end else begin
        timing_q[decode_q.tim] <= {2'd0, apb_pwdata[7:0]};
      end
    end
  end

  // MIGRATION CONTROL
  // The engine raises busy two cycles after an accepted software start and one cycle after the
  // rebalancer's start. Until then the start counts as busy, so a STAGING or region write in that gap
  // is refused and MIG_STATUS never reads idle. The rebalancer's start also counts in its own cycle,
  // because a REGION_CFG write taken at that edge would disable the region under the engine.
  assign mig_busy_seen = mig_busy || start_pending_q || auto_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mig_region_q    <= '0;
      sw_mig_start_q  <= 1'b0;
      start_pending_q <= 1'b0;
    end else begin
      sw_mig_start_q <= write_accept && (decode_q.sel == REG_MIG_CTRL) && apb_pwdata[0];
      if ((write_accept && (decode_q.sel == REG_MIG_CTRL) && apb_pwdata[0]) || auto_start) begin
        start_pending_q <= 1'b1;
      end else if (mig_busy) begin
        start_pending_q <= 1'b0;
      end
      if (write_accept && (decode_q.sel == REG_MIG_REGION)) begin
        mig_region_q <= apb_pwdata[REGION_W-1:0];
      end
      if (rebal_staging) begin
        mig_region_q <= rebal_table_wr.region;
      end
    end
  end

  // ERROR STATUS
  hbc_regs_errors u_errors (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_event   (err_event),
      .clear_valid (write_err_status),
      .clear_mask  ({apb_pwdata[8], apb_pwdata[2:0]}),
      .err_status  (err_status),
      .err_port    (err_port),
      .err_is_write(err_is_write),
      .err_kind    (err_kind),
      .err_addr    (err_addr),
      .err_recorded(err_recorded)
  );

  // INTERRUPTS
  logic [3:0] int_set;

  assign int_set = {evt_rebal_noslot, evt_mig_refused, evt_mig_done, err_recorded};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= (write_int_status ? (int_status_q & ~apb_pwdata[3:0]) : int_status_q) | int_set;
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  // COUNTERS
  hbc_regs_counters u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_rd_line   (evt_rd_line),
      .evt_wr_line   (evt_wr_line),
      .evt_iso_err   (evt_iso_err),
      .evt_region_err(evt_region_err),
      .evt_refpb     (evt_refpb),
      .evt_refab     (evt_refab),
      .evt_mig_line  (evt_mig_line),
      .cnt_rd_lines  (cnt_rd_lines),
      .cnt_wr_lines  (cnt_wr_lines),
      .cnt_iso_err   (cnt_iso_err),
      .cnt_region_err(cnt_region_err),
      .cnt_refpb     (cnt_refpb),
      .cnt_refab     (cnt_refab),
      .cnt_mig_lines (cnt_mig_lines)
  );

  // OUTPUTS
  assign cfg_timing = hbc_timing_t'{
          rcd: timing_q[0][7:0],
          rp: timing_q[1][7:0],
          ras: timing_q[2][7:0],
          rc: timing_q[3][7:0],
          rrd_s: timing_q[4][7:0],
          rrd_l: timing_q[5][7:0],
          faw: timing_q[6][7:0],
          ccd_s: timing_q[7][7:0],
          ccd_l: timing_q[8][7:0],
          wtr_s: timing_q[9][7:0],
          wtr_l: timing_q[10][7:0],
          rtw: timing_q[11][7:0],
          wr: timing_q[12][7:0],
          rtp: timing_q[13][7:0],
          rfcpb: timing_q[TIM_RFCPB],
          rfcab: timing_q[TIM_RFCAB],
          rrefd: timing_q[16][7:0]
      };

  assign cfg_refresh = hbc_refresh_cfg_t'{
          enable: refresh_enable_q,
          trefi: trefi_q,
          postpone_limit: postpone_limit_q,
          pullin_limit: pullin_limit_q
      };

  assign cfg_sched = hbc_sched_cfg_t'{
          idle_close: idle_close_q,
          write_high: write_high_q,
          write_low: write_low_q,
          age_cap: age_cap_q
      };

  assign cfg_rebal = hbc_rebal_cfg_t'{
          hot_threshold: hot_threshold_q,
          hysteresis: hysteresis_q,
          auto_enable: auto_enable_q,
          step: step_q,
          floor_share: floor_share_q,
          interval: interval_q,
          rate: rate_q,
          burst: burst_q
      };

  assign cfg_mig_region = mig_region_q;
  assign sw_mig_start = sw_mig_start_q;
  assign irq = irq_q;

endmodule
