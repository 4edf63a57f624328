[tasks]
bmc

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS --top pys_lpm_alloc_range_props pys_lpm_pkg.sv pys_lpm_assert.svh pys_lpm_alloc_range.sv pys_lpm_alloc_range_props.sv
prep -top pys_lpm_alloc_range_props

[files]
../rtl/pys_lpm_pkg.sv
../rtl/pys_lpm_assert.svh
../rtl/pys_lpm_alloc_range.sv
pys_lpm_alloc_range_props.sv
