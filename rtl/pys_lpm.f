+incdir+.
pys_lpm_pkg.sv
pys_lpm_ram_sp.sv
pys_lpm_top.sv
