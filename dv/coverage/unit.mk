# Read after a unit testbench's own Makefile by make coverage, so that the unit keeps its flags.
# The coverage counters keep Verilator from merging some combinational blocks, which it then reports
# as UNOPTFLAT loops that the plain build does not have, so that warning is left out here.
VFLAGS += --coverage-line -Wno-UNOPTFLAT -DPYS_LPM_COVERAGE_TOP=$(TOP) \
          $(ROOT)/dv/coverage/pys_lpm_cov_save.sv $(ROOT)/dv/coverage/cov_save.cpp
