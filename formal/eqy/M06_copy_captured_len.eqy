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

# The captured length is loaded with every captured piece and read only while
# the capture flag is set, so the two stay unmatched together. Every other
# register is a cut point.
[match *]
nodefault
gold-nomatch captured_len_q
gold-nomatch captured_valid_q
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
