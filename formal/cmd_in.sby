[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top pys_lpm_cmd_in_props pys_lpm_pkg.sv pys_lpm_assert.svh pys_lpm_fifo.sv pys_lpm_cmd_in.sv pys_lpm_cmd_in_props.sv
prep -top pys_lpm_cmd_in_props

[files]
../rtl/pys_lpm_pkg.sv
../rtl/pys_lpm_assert.svh
../rtl/pys_lpm_fifo.sv
../rtl/pys_lpm_cmd_in.sv
pys_lpm_cmd_in_props.sv
