ROOT := $(abspath $(CURDIR)/../../..)
BUILD ?= $(ROOT)/build/unit/lookup
SEEDS ?= 1 2 3
LOOKUPS ?= 40000
JOBS ?= 2
OPT_FAST ?= -O1
OPT_GLOBAL ?= -O1
include $(ROOT)/dv/verilator.mk

TOP := pys_lpm_lookup_pipe
RTL := $(ROOT)/rtl/pys_lpm_pkg.sv \
       $(ROOT)/rtl/pys_lpm_walk_pkg.sv \
       $(ROOT)/rtl/pys_lpm_intake.sv \
       $(ROOT)/rtl/pys_lpm_walk_stage.sv \
       $(ROOT)/rtl/pys_lpm_result_stage.sv \
       $(ROOT)/rtl/pys_lpm_lookup_pipe.sv
TB := $(CURDIR)/lookup_tb.cpp $(CURDIR)/lpm_table.h

# Assertions use rst_ni synchronously in disable iff, which Verilator reports
# as SYNCASYNCNET although the flops only use it asynchronously. The package
# holds parameters for every unit, so most are unused here.
VFLAGS := --cc --exe --verilate-jobs $(JOBS) $(SPLIT_FLAGS) \
          -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
          --assert --x-assign unique --x-initial unique \
          -I$(ROOT)/rtl --top-module $(TOP) \
          -CFLAGS "-std=c++17 -I$(CURDIR)" \
          --Mdir $(BUILD)/obj -o $(BUILD)/V$(TOP)

.PHONY: all build run clean

all: run

build: $(BUILD)/V$(TOP)

$(BUILD)/V$(TOP): $(RTL) $(TB) $(CURDIR)/Makefile
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(CURDIR)/lookup_tb.cpp
	$(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f V$(TOP).mk $(CXX_VARS)

run: build
	@status=0; \
	for seed in $(SEEDS); do \
	  $(BUILD)/V$(TOP) +seed=$$seed +lookups=$(LOOKUPS) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
