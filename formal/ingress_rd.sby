[tasks]
order
free
cover

[options]
order: mode bmc
order: depth 13
free: mode bmc
free: depth 12
cover: mode cover
cover: depth 13

[engines]
smtbmc yices

[script]
order: read_slang -DFORMAL -DHBC_FV_LINE_MARK --top hbc_ingress_rd_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_ingress_pkg.sv hbc_fifo.sv hbc_ram_1r1w.sv hbc_ingress_dec.sv hbc_ingress_rd.sv hbc_ingress_rd_prop_chk.sv hbc_ingress_rd_fv.sv
cover: read_slang -DFORMAL -DHBC_FV_LINE_MARK --top hbc_ingress_rd_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_ingress_pkg.sv hbc_fifo.sv hbc_ram_1r1w.sv hbc_ingress_dec.sv hbc_ingress_rd.sv hbc_ingress_rd_prop_chk.sv hbc_ingress_rd_fv.sv
free: read_slang -DFORMAL --top hbc_ingress_rd_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_ingress_pkg.sv hbc_fifo.sv hbc_ram_1r1w.sv hbc_ingress_dec.sv hbc_ingress_rd.sv hbc_ingress_rd_prop_chk.sv hbc_ingress_rd_fv.sv
prep -top hbc_ingress_rd_fv

[files]
hbc_cfg_pkg.sv
../rtl/hbc_pkg.sv
../rtl/hbc_ingress_pkg.sv
../rtl/prim/hbc_fifo.sv
../rtl/prim/hbc_ram_1r1w.sv
../rtl/hbc_ingress_dec.sv
../rtl/hbc_ingress_rd.sv
../rtl/chk/hbc_ingress_rd_prop_chk.sv
hbc_ingress_rd_fv.sv
