ROOT := $(abspath $(CURDIR)/../../..)
BUILD ?= $(ROOT)/build/unit/alloc
SEEDS ?= 1 2 3
OPS ?= 1500
ROUNDS ?= 40
JOBS ?= 2
include $(ROOT)/dv/verilator.mk

TOP := pys_lpm_alloc_tb
RTL := $(ROOT)/rtl/pys_lpm_pkg.sv \
       $(ROOT)/rtl/pys_lpm_ram_sp.sv \
       $(ROOT)/rtl/pys_lpm_reclaim.sv \
       $(ROOT)/rtl/pys_lpm_alloc_place.sv \
       $(ROOT)/rtl/pys_lpm_alloc_head_bits.sv \
       $(ROOT)/rtl/pys_lpm_alloc_ready.sv \
       $(ROOT)/rtl/pys_lpm_alloc_range.sv \
       $(ROOT)/rtl/pys_lpm_alloc_port.sv \
       $(ROOT)/rtl/pys_lpm_alloc_counts.sv \
       $(ROOT)/rtl/pys_lpm_alloc_links.sv \
       $(ROOT)/rtl/pys_lpm_alloc_seq.sv \
       $(ROOT)/rtl/pys_lpm_alloc_front.sv \
       $(ROOT)/rtl/pys_lpm_alloc.sv \
       $(CURDIR)/$(TOP).sv

# Assertions use rst_ni synchronously in disable iff, which Verilator reports
# as SYNCASYNCNET although the flops only use it asynchronously.
VFLAGS := --cc --exe --verilate-jobs $(JOBS) $(SPLIT_FLAGS) \
          -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
          --assert --x-assign unique --x-initial unique \
          -DPYS_LPM_BACKDOOR \
          -I$(ROOT)/rtl --top-module $(TOP) \
          -CFLAGS "-std=c++17" \
          --Mdir $(BUILD)/obj -o $(BUILD)/V$(TOP)

.PHONY: all build run clean

all: run

build: $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(RTL) $(CURDIR)/alloc_tb.cpp $(wildcard $(CURDIR)/*.h) $(CURDIR)/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(CURDIR)/alloc_tb.cpp
	$(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f V$(TOP).mk $(CXX_VARS)

run: build
	@status=0; \
	for seed in $(SEEDS); do \
	  $(BUILD)/V$(TOP) +seed=$$seed +ops=$(OPS) +rounds=$(ROUNDS) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
