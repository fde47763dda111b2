[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top hbc_migrate_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_ram_1r1w.sv hbc_addr_map.sv hbc_migrate.sv hbc_migrate_prop_chk.sv hbc_migrate_fv.sv
prep -flatten -top hbc_migrate_fv

[files]
hbc_cfg_pkg.sv
../rtl/hbc_pkg.sv
../rtl/prim/hbc_ram_1r1w.sv
../rtl/hbc_addr_map.sv
../rtl/hbc_migrate.sv
../rtl/chk/hbc_migrate_prop_chk.sv
hbc_migrate_fv.sv
