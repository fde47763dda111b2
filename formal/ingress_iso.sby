[tasks]
safety
cover

[options]
safety: mode bmc
safety: depth 16
cover: mode cover
cover: depth 12

[engines]
safety: smtbmc --keep-going bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL --top hbc_ingress_fv hbc_cfg_pkg.sv hbc_pkg.sv hbc_ingress_pkg.sv hbc_fifo.sv hbc_ram_1r1w.sv hbc_rr_arb.sv hbc_ingress_dec.sv hbc_ingress_rd.sv hbc_ingress_wr.sv hbc_ingress.sv hbc_ingress_prop_chk.sv hbc_ingress_fv.sv
prep -top hbc_ingress_fv

[files]
hbc_cfg_pkg.sv
../rtl/hbc_pkg.sv
../rtl/hbc_ingress_pkg.sv
../rtl/prim/hbc_fifo.sv
../rtl/prim/hbc_ram_1r1w.sv
../rtl/prim/hbc_rr_arb.sv
../rtl/hbc_ingress_dec.sv
../rtl/hbc_ingress_rd.sv
../rtl/hbc_ingress_wr.sv
../rtl/hbc_ingress.sv
../rtl/chk/hbc_ingress_prop_chk.sv
hbc_ingress_fv.sv
