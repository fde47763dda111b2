`verilator_config

// The package keeps every geometry constant of both builds, and a build need not use them all.
lint_off -rule UNUSEDPARAM -file "*/hbc_pkg.sv"

// The table entry field named stack is a C++ word only inside Verilator's generated model.
lint_off -rule SYMRSVDWORD -file "*/hbc_pkg.sv"

// The reset synchronizer asserts asynchronously and releases through its own flops by design.
lint_off -rule SYNCASYNCNET -file "*/hbc_rst_sync.sv"

// Units receive whole configuration structs and read only the fields that concern them.
lint_off -rule UNUSEDSIGNAL -file "*/hbc_refresh_tick.sv" -match "*cfg_refresh*"
lint_off -rule UNUSEDSIGNAL -file "*/hbc_pc_sched.sv" -match "*cfg_refresh*"
lint_off -rule UNUSEDSIGNAL -file "*/hbc_pc_sched.sv" -match "*cfg_sched*"
lint_off -rule UNUSEDSIGNAL -file "*/hbc_sched_derive.sv" -match "*cfg_sched*"
lint_off -rule UNUSEDSIGNAL -file "*/hbc_rebalancer.sv" -match "*cfg_rebal*"

// The migration pipeline only carries lines of the region being migrated, which is never disabled
// while a migration runs, so its error completion has no consumer.
lint_off -rule UNUSEDSIGNAL -file "*/hbc_top.sv" -match "*map_err_*"

// Reserved bits of the APB write data carry no field. The sub-blocks of the register block take
// the whole write data and address decode, and read only the fields of their own registers.
lint_off -rule UNUSEDSIGNAL -file "*/hbc_regs_*.sv" -match "*apb_pwdata*"
lint_off -rule UNUSEDSIGNAL -file "*/hbc_regs_*.sv" -match "*decode*"

// Of a rebalancer table write, the control block takes the region and the tables take the entry.
lint_off -rule UNUSEDSIGNAL -file "*/hbc_regs_control.sv" -match "*rebal_table_wr*"
lint_off -rule UNUSEDSIGNAL -file "*/hbc_regs_tables.sv" -match "*rebal_table_wr*"

// A gated register built without reset leaves its reset input unconnected inside.
lint_off -rule UNUSEDSIGNAL -file "*/hbc_gated_reg.sv" -match "*rst_n*"
