# Both designs start from the state that reset leaves, held in init values,
# because eqy otherwise starts unmatched registers from any value.

[gold]
read_slang -DSYNTHESIS --top pys_lpm_copy gold/pys_lpm_pkg.sv gold/pys_lpm_assert.svh gold/pys_lpm_copy.sv
prep -top pys_lpm_copy
memory_map
sim -clock clk_i -resetn rst_ni -n 1 -rstlen 2 -w
opt_clean

[gate]
read_slang -DSYNTHESIS --top pys_lpm_copy gate/pys_lpm_pkg.sv gate/pys_lpm_assert.svh gate/pys_lpm_copy.sv
prep -top pys_lpm_copy
memory_map
sim -clock clk_i -resetn rst_ni -n 1 -rstlen 2 -w
opt_clean

# The tail length is loaded by every accepted copy and read only while a copy
# runs, so it stays unmatched with the state and phase that gate its reads.
# Every other register is a cut point.
[match *]
nodefault
gold-nomatch tail_len_q
gold-nomatch state_q
gold-nomatch phase_q
gold-match /[^.]*_[io]/
gold-match /.*_q(\[\d+\])?/

[collect *]
group queue_*

[strategy induction]
use sby
engine smtbmc yices
depth 2

[strategy pdr]
use sby
engine abc pdr
