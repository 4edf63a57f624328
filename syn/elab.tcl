set filelist $::env(PYS_LPM_FILELIST)
set top $::env(PYS_LPM_TOP)

yosys read_slang -DSYNTHESIS -F $filelist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# No latch is intended anywhere in the design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys flatten
yosys opt_clean
yosys check -assert -noinit
