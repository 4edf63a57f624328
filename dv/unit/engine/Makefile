ROOT := $(abspath $(CURDIR)/../../..)
BUILD ?= $(ROOT)/build/unit/engine
JOBS ?= 2
include $(ROOT)/dv/verilator.mk
COMMANDS ?= 2000

TOP := pys_lpm_upd_engine
SIM := $(BUILD)/V$(TOP)
SOURCES := $(CURDIR)/engine_tb.cpp
HEADERS := $(wildcard $(CURDIR)/*.h)

# The engine is the top, so package parameters and helpers used only by other units show up as lint here.
VFLAGS := --cc --exe --verilate-jobs $(JOBS) $(SPLIT_FLAGS) \
          -F $(ROOT)/rtl/pys_lpm.f -I$(ROOT)/rtl --top-module $(TOP) \
          --assert --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-lint -Wno-style \
          -CFLAGS "-std=c++17 -I$(CURDIR)" \
          --Mdir $(BUILD)/obj -o $(SIM)

# Test and seed pairs, each run as its own process
TESTS := walkthrough:11 default_route:12 host_routes:13 stride_edges:14 replace_absent:15 \
         malformed:16 node_kinds:17 alloc_refused:18 bus_stall:19 big_node:20 reset:22 late_placement:23 \
         random:101 random:102 random:103 random:104 cost:21 collapse:24 collapse_refused:25 churn_small:28 \
         bitmap_shrink:29 shrink_refused:30 copy_move:26 bitmap_move:31 move_refused:32 \
         internal_errors:33 convert_move:35 split_removal_move:36 reserve_restore:34 \
         first_array_retry:37 unadmitted_move:38 frees_resv:39 split_both_move:40 \
         move_lead_restart:41 convert_removal_move:42 convert_leaf_move:43

# Tests that fail on the design as it stands, each with its reason. They run and are reported, and
# the run fails if one of them passes, so that it is moved to the list above.
KNOWN_FAILURES :=

# The full-size churn (16,384 routes and 10,000 inserts and deletes per family) takes about seven
# minutes, so it runs only from run-long and churn_small stands for it in run.
LONG_TESTS := churn:27

.PHONY: all build run run-long clean

all: run

build: $(SIM)

$(SIM): $(SOURCES) $(HEADERS) $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.svh) $(ROOT)/rtl/pys_lpm.f $(CURDIR)/Makefile
	mkdir -p $(BUILD)
	{ verilator $(VFLAGS) $(SOURCES) && $(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f V$(TOP).mk $(CXX_VARS); } \
	  > $(BUILD)/build.log 2>&1 || { tail -n 40 $(BUILD)/build.log; exit 1; }

run: build
	@status=0; \
	for pair in $(TESTS); do \
	  test=$${pair%%:*}; seed=$${pair##*:}; \
	  $(SIM) +test=$$test +seed=$$seed +commands=$(COMMANDS) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed || { status=1; echo "FAIL $$test seed $$seed (exit code)"; }; \
	done; \
	for pair in $(KNOWN_FAILURES); do \
	  test=$${pair%%:*}; seed=$${pair##*:}; \
	  if $(SIM) +test=$$test +seed=$$seed +commands=$(COMMANDS) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(BUILD)/$$test.log 2>&1; then \
	    status=1; echo "UNEXPECTED PASS $$test seed $$seed, listed as a known failure"; \
	  else \
	    echo "KNOWN FAIL $$test seed $$seed, see $(BUILD)/$$test.log"; \
	  fi; \
	done; \
	exit $$status

run-long: build
	@status=0; \
	for pair in $(LONG_TESTS); do \
	  test=$${pair%%:*}; seed=$${pair##*:}; \
	  $(SIM) +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || \
	    { status=1; echo "FAIL $$test seed $$seed (exit code)"; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
