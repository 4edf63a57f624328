[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top pys_lpm_root_table_props pys_lpm_pkg.sv pys_lpm_assert.svh pys_lpm_ram_sp_model.sv pys_lpm_root_table.sv pys_lpm_root_table_props.sv
prep -top pys_lpm_root_table_props

[files]
../rtl/pys_lpm_pkg.sv
../rtl/pys_lpm_assert.svh
../rtl/pys_lpm_root_table.sv
pys_lpm_ram_sp_model.sv
pys_lpm_root_table_props.sv
