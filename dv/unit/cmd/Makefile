ROOT := $(abspath $(CURDIR)/../../..)
BUILD ?= $(ROOT)/build/unit/cmd
SEEDS ?= cmd-first cmd-second cmd-third cmd-fourth cmd-fifth cmd-sixth cmd-seventh cmd-eighth
CYCLES ?= 200000
JOBS ?= 2
include $(ROOT)/dv/verilator.mk

TOP := pys_lpm_cmd_tb
RTL := $(ROOT)/rtl/pys_lpm_pkg.sv \
       $(ROOT)/rtl/pys_lpm_fifo.sv \
       $(ROOT)/rtl/pys_lpm_cmd_in.sv \
       $(ROOT)/rtl/pys_lpm_cpl_out.sv \
       $(CURDIR)/$(TOP).sv

# The unit top uses only part of the shared package
VFLAGS := --cc --exe --verilate-jobs $(JOBS) $(SPLIT_FLAGS) \
          -Wall -Wno-UNUSEDPARAM \
          --assert --x-assign unique --x-initial unique \
          -I$(ROOT)/rtl --top-module $(TOP) \
          -CFLAGS "-std=c++17" \
          --Mdir $(BUILD)/obj -o $(BUILD)/V$(TOP)

.PHONY: all build run clean

all: run

build: $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(RTL) $(ROOT)/rtl/pys_lpm_assert.svh $(CURDIR)/cmd_tb.cpp $(CURDIR)/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(CURDIR)/cmd_tb.cpp
	$(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f V$(TOP).mk $(CXX_VARS)

# Seed names hash to a number the same way as in the top-level test list
run: build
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
