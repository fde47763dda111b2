// APB register block with configuration, tables, status and counters.
module hbc_regs
  import hbc_pkg::*;
  import hbc_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    input logic [NUM_STACKS-1:0] phy_ready,
    output hbc_timing_t cfg_timing,
    output hbc_refresh_cfg_t cfg_refresh,
    output hbc_sched_cfg_t cfg_sched,
    output hbc_rebal_cfg_t cfg_rebal,
    output hbc_extent_t [NUM_PORTS-1:0][HOST_GRANULES-1:0] cfg_extent,
    output hbc_owner_t [DEV_GRANULES-1:0] cfg_owner,
    output logic iso_hold,  // no line leaves an ingress
    input logic iso_busy,  // lines past an ingress exit
    output hbc_region_cfg_t [NUM_REGIONS-1:0] cfg_region,
    output hbc_region_stack_t [NUM_REGIONS-1:0][NUM_STACKS-1:0] cfg_region_stack,
    output hbc_table_entry_t [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cfg_cur_table,
    output hbc_table_entry_t [TABLE_ENTRIES-1:0] cfg_stage_table,
    output logic [REGION_W-1:0] cfg_mig_region,
    output logic sw_mig_start,
    input hbc_table_wr_t rebal_table_wr,
    input logic auto_start,
    input logic mig_busy,
    input logic mig_swap,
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

  // ADDRESS DECODE
  hbc_reg_decode_t decode;
  hbc_reg_decode_t decode_q;

  hbc_regs_decode u_decode (
      .apb_paddr(apb_paddr),
      .decode   (decode)
  );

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
  logic mig_busy_seen;
  logic irq_q;
  logic iso_hold_q;
  logic [31:0] read_data_q;

  hbc_region_cfg_t [NUM_REGIONS-1:0] region_q;
  hbc_region_stack_t [NUM_REGIONS-1:0][NUM_STACKS-1:0] region_stack_q;
  hbc_extent_t [NUM_PORTS-1:0][HOST_GRANULES-1:0] extent_q;
  hbc_owner_t [DEV_GRANULES-1:0] owner_q;
  hbc_table_entry_t [NUM_REGIONS-1:0][TABLE_ENTRIES-1:0] cur_table_q;
  hbc_table_entry_t [TABLE_ENTRIES-1:0] stage_table_q;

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
  logic [31:0] read_value;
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
      REG_SCHED_CTRL:     read_value = {6'd0, age_cap_q, 3'd0, write_low_q, 3'd0, write_high_q};
      REG_THERM_CTRL:     read_value = {16'd0, hysteresis_q, hot_threshold_q};
      REG_REBAL_CTRL:     read_value = {17'd0, floor_share_q, 1'b0, step_q};
      REG_REBAL_INTERVAL: read_value = 32'(interval_q);
      REG_MIG_RATE:       read_value = {12'd0, burst_q, 6'd0, rate_q};
      REG_THERM_STATUS:   read_value = {8'd0, temp_field, 6'd0, hot_field};
      REG_MIG_CTRL:       read_value = '0;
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
      REG_REGION_BASE:    read_value = 32'(region_q[decode.region].base);
      REG_REGION_CFG: begin
        read_value = {
          19'd0, region_q[decode.region].size_log2, 7'd0, region_q[decode.region].enable
        };
      end
      REG_REGION_STACK_BASE: begin
        read_value = 32'(region_stack_q[decode.region][decode.stack_sel].base);
      end
      REG_REGION_SHARE: begin
        read_value = {
          17'd0,
          region_stack_q[decode.region][decode.stack_sel].home,
          region_stack_q[decode.region][decode.stack_sel].budget
        };
      end
      REG_EXTENT: begin
        read_value = {
          extent_q[decode.port][decode.index].valid,
          31'(extent_q[decode.port][decode.index].granule)
        };
      end
      REG_OWNER: begin
        read_value = {owner_q[decode.granule].valid, 31'(owner_q[decode.granule].port)};
      end
      REG_TABLE: begin
        read_value = {
          23'd0,
          cur_table_q[decode.region][decode.index].stack,
          1'd0,
          cur_table_q[decode.region][decode.index].slot
        };
      end
      REG_STAGING: begin
        read_value = {
          23'd0, stage_table_q[decode.index].stack, 1'd0, stage_table_q[decode.index].slot
        };
      end
      default:            read_value = '0;
    endcase
  end

  // APB PHASES
  // The address is decoded and read data is captured in the setup phase, so
  // the access phase only sees registered decode.
  logic apb_setup;
  logic apb_access;
  logic write_fire;
  logic write_refused;
  logic write_accept;

  assign apb_setup    = apb_psel && !apb_penable;
  assign apb_access   = apb_psel && apb_penable;
  assign write_fire   = apb_access && apb_pwrite;
  assign write_accept = write_fire && !write_refused;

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

  assign apb_prdata  = read_data_q;
  assign apb_pready  = !(iso_hold_q && iso_busy);
  assign apb_pslverr = apb_access && ((decode_q.sel == REG_NONE) || (apb_pwrite && write_refused));

  // WRITE CHECKS
  // Checks on the write data are made in the setup phase, where PWDATA is
  // already valid, and registered. The access phase only adds the state that
  // can change between the two phases.
  logic                               any_phy_ready;
  logic                               config_locked;
  logic                               wr_region_enabled;
  logic                               wr_region_migrating;
  logic             [SIZE_LOG2_W-1:0] wr_size_log2;
  logic             [ DEV_LINE_W-1:0] wr_size_mask;
  hbc_table_entry_t                   wr_entry;
  logic                               wr_stack_bad;
  logic             [   BUDGET_W-1:0] wr_table_budget;
  logic             [   BUDGET_W-1:0] wr_stage_budget;
  logic                               setup_enable;
  logic                               setup_cfg_bad;
  logic                               setup_table_bad;
  logic                               setup_stage_bad;
  logic                               setup_enable_q;
  logic                               setup_cfg_bad_q;
  logic                               setup_table_bad_q;
  logic                               setup_stage_bad_q;

  assign wr_size_log2   = apb_pwdata[12:8];
  assign wr_size_mask   = ~({DEV_LINE_W{1'b1}} << wr_size_log2);
  assign wr_entry.stack = apb_pwdata[8];
  assign wr_entry.slot  = apb_pwdata[SLOT_W-1:0];
  assign wr_stack_bad   = {1'b0, apb_pwdata[8]} >= 2'(NUM_STACKS);

  always_comb begin
    wr_table_budget = '0;
    wr_stage_budget = '0;
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      if (wr_entry.stack == STACK_W'(s)) begin
        wr_table_budget = region_stack_q[decode.region][s].budget;
        wr_stage_budget = region_stack_q[mig_region_q][s].budget;
      end
    end
  end

  assign setup_enable = apb_pwdata[0];
  assign setup_cfg_bad   = (wr_size_log2 < SIZE_LOG2_W'(REGION_MIN_LOG2)) ||
                           (wr_size_log2 > SIZE_LOG2_W'(DEV_LINE_W)) ||
                           ((region_q[decode.region].base & wr_size_mask) != '0);
  assign setup_table_bad = wr_stack_bad || ({1'b0, wr_entry.slot} >= wr_table_budget);
  assign setup_stage_bad = wr_stack_bad || ({1'b0, wr_entry.slot} >= wr_stage_budget);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_enable_q    <= 1'b0;
      setup_cfg_bad_q   <= 1'b0;
      setup_table_bad_q <= 1'b0;
      setup_stage_bad_q <= 1'b0;
    end else if (apb_setup && apb_pwrite) begin
      setup_enable_q    <= setup_enable;
      setup_cfg_bad_q   <= setup_cfg_bad;
      setup_table_bad_q <= setup_table_bad;
      setup_stage_bad_q <= setup_stage_bad;
    end
  end

  assign any_phy_ready = |phy_ready;
  // The engine raises busy two cycles after an accepted software start and one cycle after the
  // rebalancer's start. Until then the start counts as busy, so a STAGING or region write in that gap
  // is refused and MIG_STATUS never reads idle. The rebalancer's start also counts in its own cycle,
  // because a REGION_CFG write taken at that edge would disable the region under the engine.
  assign mig_busy_seen = mig_busy || start_pending_q || auto_start;
  assign config_locked = mig_busy_seen || auto_enable_q;
  assign wr_region_enabled = region_q[decode_q.region].enable;
  assign wr_region_migrating = mig_busy_seen && (decode_q.region == mig_region_q);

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
      default: write_refused = 1'b0;
    endcase
  end

  // WRITE STROBES
  logic write_tim;
  logic write_region_cfg;
  logic write_table;
  logic write_staging;
  logic write_err_status;
  logic write_int_status;
  logic rebal_staging;

  assign write_tim        = write_accept && (decode_q.sel == REG_TIM);
  assign write_region_cfg = write_accept && (decode_q.sel == REG_REGION_CFG);
  assign write_table      = write_accept && (decode_q.sel == REG_TABLE);
  assign write_staging    = write_accept && (decode_q.sel == REG_STAGING);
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

  // REGIONS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        region_q[r].enable    <= 1'b0;
        region_q[r].size_log2 <= SIZE_LOG2_W'(REGION_MIN_LOG2);
        region_q[r].base      <= '0;
      end
    end else if (write_accept) begin
      if (decode_q.sel == REG_REGION_BASE) begin
        region_q[decode_q.region].base <= apb_pwdata[DEV_LINE_W-1:0];
      end
      if (write_region_cfg) begin
        region_q[decode_q.region].enable <= apb_pwdata[0];
        if (!region_q[decode_q.region].enable) begin
          region_q[decode_q.region].size_log2 <= wr_size_log2;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_stack_q <= '0;
    end else if (write_accept) begin
      if (decode_q.sel == REG_REGION_STACK_BASE) begin
        region_stack_q[decode_q.region][decode_q.stack_sel].base <= apb_pwdata[STACK_LINE_W-1:0];
      end
      if (decode_q.sel == REG_REGION_SHARE) begin
        region_stack_q[decode_q.region][decode_q.stack_sel].budget <= apb_pwdata[BUDGET_W-1:0];
        region_stack_q[decode_q.region][decode_q.stack_sel].home   <= apb_pwdata[14:8];
      end
    end
  end

  // EXTENTS AND OWNERS
  // The hold starts at the setup phase so that the ingress exits are closed for the whole access
  // phase. The write then waits for every line that left before, and takes effect with PREADY.
  logic iso_write_setup;
  logic iso_write_done;

  assign iso_write_setup = apb_setup && apb_pwrite &&
                           ((decode.sel == REG_EXTENT) || (decode.sel == REG_OWNER));
  assign iso_write_done = write_accept && iso_hold_q && !iso_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_hold_q <= 1'b0;
    end else if (iso_write_setup) begin
      iso_hold_q <= 1'b1;
    end else if (iso_write_done) begin
      iso_hold_q <= 1'b0;
    end
  end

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

  // TABLES
  // The swap is applied after a TABLE write to the same entry, and a
  // rebalancer write after a STAGING write, so the hardware source wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_table_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        for (int unsigned i = 0; i < TABLE_ENTRIES; i++) begin
          if (write_table && (decode_q.region == REGION_W'(r)) && (decode_q.index == BUCKET_W'(i))) begin
            cur_table_q[r][i] <= wr_entry;
          end
          if (mig_swap && (mig_region_q == REGION_W'(r))) begin
            cur_table_q[r][i] <= stage_table_q[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_table_q <= '0;
    end else begin
      if (write_staging) begin
        stage_table_q[decode_q.index] <= wr_entry;
      end
      if (rebal_staging) begin
        stage_table_q[rebal_table_wr.index] <= rebal_table_wr.entry;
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

  assign cfg_extent = extent_q;
  assign cfg_owner = owner_q;
  assign iso_hold = iso_hold_q;
  assign cfg_region = region_q;
  assign cfg_region_stack = region_stack_q;
  assign cfg_cur_table = cur_table_q;
  assign cfg_stage_table = stage_table_q;
  assign cfg_mig_region = mig_region_q;
  assign sw_mig_start = sw_mig_start_q;
  assign irq = irq_q;

endmodule
