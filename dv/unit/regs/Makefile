ROOT := $(abspath $(CURDIR)/../../..)
BUILD ?= $(ROOT)/build/unit/regs
SEEDS ?= regs-first regs-second regs-third regs-fourth regs-fifth regs-sixth regs-seventh regs-eighth
CYCLES ?= 200000
JOBS ?= 2
include $(ROOT)/dv/verilator.mk

TOP := pys_lpm_regs
RTL := $(ROOT)/rtl/pys_lpm_pkg.sv \
       $(ROOT)/rtl/pys_lpm_reg_pkg.sv \
       $(ROOT)/rtl/pys_lpm_regs_counter.sv \
       $(ROOT)/rtl/pys_lpm_regs.sv

# The block uses only part of the shared package. Signals are public so that the
# testbench can start a counter just below a carry into its high word.
VFLAGS := --cc --exe --verilate-jobs $(JOBS) $(SPLIT_FLAGS) \
          -Wall -Wno-UNUSEDPARAM --public-flat-rw \
          --assert --x-assign unique --x-initial unique \
          -I$(ROOT)/rtl --top-module $(TOP) \
          -CFLAGS "-std=c++17 -I$(ROOT)/sw" \
          --Mdir $(BUILD)/obj -o $(BUILD)/V$(TOP)

.PHONY: all build run check-header clean

all: run

build: $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(RTL) $(ROOT)/rtl/pys_lpm_assert.svh $(ROOT)/sw/pys_lpm_regs.h $(CURDIR)/regs_tb.cpp $(CURDIR)/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(CURDIR)/regs_tb.cpp
	$(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f V$(TOP).mk $(CXX_VARS)

# The committed header and package must match what the register table generates
check-header:
	python3 $(ROOT)/sw/gen_regs.py --check

# Seed names hash to a number the same way as in the top-level test list
run: build check-header
	@status=0; \
	for name in $(SEEDS); do \
	  seed=$$(( $$(printf %s $$name | cksum | cut -d ' ' -f 1) % 2147483647 + 1 )); \
	  echo "seed $$name $$seed"; \
	  $(BUILD)/V$(TOP) +seed=$$seed +cycles=$(CYCLES) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
