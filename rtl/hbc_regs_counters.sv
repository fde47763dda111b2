// Event counters of the register block.
module hbc_regs_counters
  import hbc_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [ NUM_PORTS-1:0]                    evt_rd_line,
    input  logic [ NUM_PORTS-1:0]                    evt_wr_line,
    input  logic [ NUM_PORTS-1:0]                    evt_iso_err,
    input  logic [ NUM_PORTS-1:0]                    evt_region_err,
    input  logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refpb,
    input  logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] evt_refab,
    input  logic                                     evt_mig_line,
    output logic [ NUM_PORTS-1:0][             31:0] cnt_rd_lines,
    output logic [ NUM_PORTS-1:0][             31:0] cnt_wr_lines,
    output logic [          31:0]                    cnt_iso_err,
    output logic [          31:0]                    cnt_region_err,
    output logic [NUM_STACKS-1:0][             31:0] cnt_refpb,
    output logic [NUM_STACKS-1:0][             31:0] cnt_refab,
    output logic [          31:0]                    cnt_mig_lines
);

  localparam int unsigned PORT_SUM_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned PC_SUM_W = $clog2(PCS_PER_STACK + 1);

  // EVENT REGISTERS
  logic [ NUM_PORTS-1:0]                    rd_line_q;
  logic [ NUM_PORTS-1:0]                    wr_line_q;
  logic [ NUM_PORTS-1:0]                    iso_err_q;
  logic [ NUM_PORTS-1:0]                    region_err_q;
  logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] refpb_q;
  logic [NUM_STACKS-1:0][PCS_PER_STACK-1:0] refab_q;
  logic                                     mig_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line_q    <= '0;
      wr_line_q    <= '0;
      iso_err_q    <= '0;
      region_err_q <= '0;
      refpb_q      <= '0;
      refab_q      <= '0;
      mig_line_q   <= 1'b0;
    end else begin
      rd_line_q    <= evt_rd_line;
      wr_line_q    <= evt_wr_line;
      iso_err_q    <= evt_iso_err;
      region_err_q <= evt_region_err;
      refpb_q      <= evt_refpb;
      refab_q      <= evt_refab;
      mig_line_q   <= evt_mig_line;
    end
  end

  // POPULATION COUNTS
  logic [PORT_SUM_W-1:0]               iso_sum;
  logic [PORT_SUM_W-1:0]               region_sum;
  logic [NUM_STACKS-1:0][PC_SUM_W-1:0] refpb_sum;
  logic [NUM_STACKS-1:0][PC_SUM_W-1:0] refab_sum;
  logic [PORT_SUM_W-1:0]               iso_sum_q;
  logic [PORT_SUM_W-1:0]               region_sum_q;
  logic [NUM_STACKS-1:0][PC_SUM_W-1:0] refpb_sum_q;
  logic [NUM_STACKS-1:0][PC_SUM_W-1:0] refab_sum_q;

  always_comb begin
    iso_sum    = '0;
    region_sum = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      iso_sum    = iso_sum + PORT_SUM_W'(iso_err_q[p]);
      region_sum = region_sum + PORT_SUM_W'(region_err_q[p]);
    end
  end

  always_comb begin
    refpb_sum = '0;
    refab_sum = '0;
    for (int unsigned s = 0; s < NUM_STACKS; s++) begin
      for (int unsigned pc = 0; pc < PCS_PER_STACK; pc++) begin
        refpb_sum[s] = refpb_sum[s] + PC_SUM_W'(refpb_q[s][pc]);
        refab_sum[s] = refab_sum[s] + PC_SUM_W'(refab_q[s][pc]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_sum_q    <= '0;
      region_sum_q <= '0;
      refpb_sum_q  <= '0;
      refab_sum_q  <= '0;
    end else begin
      iso_sum_q    <= iso_sum;
      region_sum_q <= region_sum;
      refpb_sum_q  <= refpb_sum;
      refab_sum_q  <= refab_sum;
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_lines <= '0;
      cnt_wr_lines <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rd_line_q[p]) begin
          cnt_rd_lines[p] <= cnt_rd_lines[p] + 32'd1;
        end
        if (wr_line_q[p]) begin
          cnt_wr_lines[p] <= cnt_wr_lines[p] + 32'd1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_iso_err    <= '0;
      cnt_region_err <= '0;
      cnt_mig_lines  <= '0;
    end else begin
      if (iso_sum_q != '0) begin
        cnt_iso_err <= cnt_iso_err + 32'(iso_sum_q);
      end
      if (region_sum_q != '0) begin
        cnt_region_err <= cnt_region_err + 32'(region_sum_q);
      end
      if (mig_line_q) begin
        cnt_mig_lines <= cnt_mig_lines + 32'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_refpb <= '0;
      cnt_refab <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_STACKS; s++) begin
        if (refpb_sum_q[s] != '0) begin
          cnt_refpb[s] <= cnt_refpb[s] + 32'(refpb_sum_q[s]);
        end
        if (refab_sum_q[s] != '0) begin
          cnt_refab[s] <= cnt_refab[s] + 32'(refab_sum_q[s]);
        end
      end
    end
  end

endmodule
