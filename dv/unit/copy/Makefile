ROOT := $(abspath $(CURDIR)/../../..)
BUILD ?= $(ROOT)/build/unit/copy
SEEDS ?= copy-first copy-second copy-third copy-fourth
COPIES ?= 1000
JOBS ?= 2
include $(ROOT)/dv/verilator.mk

TOP := pys_lpm_copy_tb
RTL := $(ROOT)/rtl/pys_lpm_pkg.sv \
       $(ROOT)/rtl/pys_lpm_ram_sp.sv \
       $(ROOT)/rtl/pys_lpm_node_bank.sv \
       $(ROOT)/rtl/pys_lpm_root_table.sv \
       $(ROOT)/rtl/pys_lpm_result_mem.sv \
       $(ROOT)/rtl/pys_lpm_upd_arb.sv \
       $(ROOT)/rtl/pys_lpm_copy.sv \
       $(CURDIR)/$(TOP).sv

# Package parameters used only by other units show up as UNUSEDPARAM here.
VFLAGS := --cc --exe --verilate-jobs $(JOBS) $(SPLIT_FLAGS) \
          -Wall -Wno-UNUSEDPARAM \
          --assert --x-assign unique --x-initial unique \
          -DPYS_LPM_BACKDOOR \
          -I$(ROOT)/rtl --top-module $(TOP) \
          -CFLAGS "-std=c++17" \
          --Mdir $(BUILD)/obj -o $(BUILD)/V$(TOP)

.PHONY: all build run clean

all: run

build: $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(RTL) $(CURDIR)/copy_tb.cpp $(CURDIR)/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(CURDIR)/copy_tb.cpp
	$(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f V$(TOP).mk $(CXX_VARS)

# Seed names hash to a number the same way as in the top-level test list
run: build
	@status=0; \
	for name in $(SEEDS); do \
	  seed=$$(( $$(printf %s $$name | cksum | cut -d ' ' -f 1) % 2147483647 + 1 )); \
	  echo "seed $$name $$seed"; \
	  $(BUILD)/V$(TOP) +seed=$$seed +copies=$(COPIES) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
