[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top pys_lpm_upd_arb_props pys_lpm_pkg.sv pys_lpm_assert.svh pys_lpm_upd_arb.sv pys_lpm_upd_arb_props.sv
prep -top pys_lpm_upd_arb_props

[files]
../rtl/pys_lpm_pkg.sv
../rtl/pys_lpm_assert.svh
../rtl/pys_lpm_upd_arb.sv
pys_lpm_upd_arb_props.sv
