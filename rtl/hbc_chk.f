rtl/chk/hbc_addr_map_chk.sv
rtl/chk/hbc_addr_map_cov.sv
rtl/chk/hbc_age_matrix_chk.sv
rtl/chk/hbc_data_buf_chk.sv
rtl/chk/hbc_data_lane_chk.sv
rtl/chk/hbc_data_lane_cov.sv
rtl/chk/hbc_drain_chk.sv
rtl/chk/hbc_fifo_chk.sv
rtl/chk/hbc_gated_reg_chk.sv
rtl/chk/hbc_ingress_chk.sv
rtl/chk/hbc_ingress_cov.sv
rtl/chk/hbc_ingress_rd_chk.sv
rtl/chk/hbc_ingress_wr_chk.sv
rtl/chk/hbc_migrate_chk.sv
rtl/chk/hbc_migrate_cov.sv
rtl/chk/hbc_pc_sched_chk.sv
rtl/chk/hbc_pc_sched_cov.sv
rtl/chk/hbc_ram_1r1w_chk.sv
rtl/chk/hbc_rebalancer_chk.sv
rtl/chk/hbc_refresh_chk.sv
rtl/chk/hbc_refresh_cov.sv
rtl/chk/hbc_refresh_tick_chk.sv
rtl/chk/hbc_regs_chk.sv
rtl/chk/hbc_rr_arb_chk.sv
rtl/chk/hbc_rst_sync_chk.sv
rtl/chk/hbc_stack_router_chk.sv
rtl/chk/hbc_sync_chk.sv
rtl/chk/hbc_top_cov.sv
rtl/chk/hbc_ingress_prop_chk.sv
rtl/chk/hbc_ingress_rd_prop_chk.sv
rtl/chk/hbc_pc_sched_prop_chk.sv
rtl/chk/hbc_pc_sched_prop_bind.sv
rtl/chk/hbc_migrate_prop_chk.sv
rtl/chk/hbc_migrate_prop_bind.sv
