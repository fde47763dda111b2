[tasks]
safety
cover
ready

[options]
safety: mode bmc
safety: depth 12
cover: mode cover
cover: depth 12
ready: mode prove

[engines]
safety: smtbmc yices
cover: smtbmc yices
ready: abc pdr

[script]
safety: read_slang -DFORMAL --top hbc_pc_sched_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_age_matrix.sv hbc_refresh.sv hbc_pc_sched_timing.sv hbc_pc_sched.sv hbc_pc_sched_prop_chk.sv hbc_pc_sched_fv.sv
cover: read_slang -DFORMAL --top hbc_pc_sched_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_age_matrix.sv hbc_refresh.sv hbc_pc_sched_timing.sv hbc_pc_sched.sv hbc_pc_sched_prop_chk.sv hbc_pc_sched_fv.sv
ready: read_slang -DFORMAL --top hbc_pc_sched_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_age_matrix.sv hbc_refresh.sv hbc_pc_sched_timing.sv hbc_pc_sched.sv hbc_pc_sched_prop_chk.sv hbc_pc_sched_fv.sv
prep -flatten -top hbc_pc_sched_fv
ready: delete c:*dram_timing c:*refresh_allowance c:*issue_once c:*issue_address c:*line_order c:*oldest_progress

[files]
hbc_cfg_pkg.sv
../rtl/hbc_pkg.sv
../rtl/prim/hbc_age_matrix.sv
../rtl/hbc_refresh.sv
../rtl/hbc_pc_sched_timing.sv
../rtl/hbc_pc_sched.sv
../rtl/chk/hbc_pc_sched_prop_chk.sv
hbc_pc_sched_fv.sv
