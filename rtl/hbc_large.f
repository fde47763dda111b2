rtl/cfg_large/hbc_cfg_pkg.sv
rtl/hbc_pkg.sv
rtl/hbc_ingress_pkg.sv
rtl/hbc_regs_pkg.sv
rtl/prim/hbc_ram_1r1w.sv
rtl/prim/hbc_rst_sync.sv
rtl/prim/hbc_sync.sv
rtl/prim/hbc_fifo.sv
rtl/prim/hbc_rr_arb.sv
rtl/prim/hbc_age_matrix.sv
rtl/prim/hbc_gated_reg.sv
rtl/hbc_refresh.sv
rtl/hbc_refresh_tick.sv
rtl/hbc_sched_derive.sv
rtl/hbc_pc_sched_timing.sv
rtl/hbc_pc_sched.sv
rtl/hbc_ingress_dec.sv
rtl/hbc_ingress_rd.sv
rtl/hbc_ingress_wr.sv
rtl/hbc_ingress.sv
rtl/hbc_addr_map.sv
rtl/hbc_stack_router.sv
rtl/hbc_data_lane.sv
rtl/hbc_data_buf.sv
rtl/hbc_drain.sv
rtl/hbc_regs_decode.sv
rtl/hbc_regs_errors.sv
rtl/hbc_regs_counters.sv
rtl/hbc_regs_apb.sv
rtl/hbc_regs_control.sv
rtl/hbc_regs_regions.sv
rtl/hbc_regs_isolation.sv
rtl/hbc_regs_tables.sv
rtl/hbc_regs.sv
rtl/hbc_rebalancer.sv
rtl/hbc_migrate.sv
rtl/hbc_top.sv
