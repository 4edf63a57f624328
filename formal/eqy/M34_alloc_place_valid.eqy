# Both designs start from the state that reset leaves, held in init values,
# because eqy otherwise starts unmatched registers from any value.

[gold]
read_slang -DSYNTHESIS --top pys_lpm_alloc_front_equiv gold/pys_lpm_pkg.sv gold/pys_lpm_assert.svh gold/pys_lpm_alloc_place.sv gold/pys_lpm_alloc_head_bits.sv gold/pys_lpm_alloc_front.sv pys_lpm_ram_sp_model.sv pys_lpm_alloc_front_equiv.sv
prep -top pys_lpm_alloc_front_equiv
flatten
memory_map
sim -clock clk_i -resetn rst_ni -n 1 -rstlen 2 -w
opt_clean

[gate]
read_slang -DSYNTHESIS --top pys_lpm_alloc_front_equiv gate/pys_lpm_pkg.sv gate/pys_lpm_assert.svh gate/pys_lpm_alloc_place.sv gate/pys_lpm_alloc_head_bits.sv gate/pys_lpm_alloc_front.sv pys_lpm_ram_sp_model.sv pys_lpm_alloc_front_equiv.sv
prep -top pys_lpm_alloc_front_equiv
flatten
memory_map
sim -clock clk_i -resetn rst_ni -n 1 -rstlen 2 -w
opt_clean

# A placement result in the first cycles after reset reaches a front end that
# cannot have taken a request, because the allocator opens only after the
# 2,048-cycle head-bit sweep. The valid flops, the front-end state and the
# sweep counter stay unmatched so that the proof can relate them. The choice
# and the head-bit RAM inputs are cut where they depend on matched registers
# only, or on the sweep counter alone, to keep the tournament and the RAM out
# of the partitions that need PDR.
[match *]
nodefault
gold-nomatch u_front.u_place.valid2_q
gold-nomatch u_front.u_place.valid3_q
gold-nomatch u_front.u_place.valid4_q
gold-nomatch u_front.u_place.valid5_q
gold-nomatch u_front.state_q
gold-nomatch u_head_bits.sweep_row_q
gold-nomatch u_head_bits.sweep_done_q
gold-match /[^.]*_[io]/
gold-match /u_front.place_(ok|legal|mem|order|need)/
gold-match /u_head_bits.ram_(req|we|addr|wdata)/
gold-match /.*_q(\[\d+\])?/

[strategy induction]
use sby
engine smtbmc yices
depth 2

[strategy pdr]
use sby
engine abc pdr
timeout 600
