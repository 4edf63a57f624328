ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
DV := $(ROOT)/dv
BUILD ?= $(abspath $(ROOT)/../build/dv)
FILELIST ?= $(ROOT)/rtl/pys_lpm.f
VERILATOR ?= verilator
TRACE ?= 0

SIM := $(BUILD)/Vpys_lpm_top
SOURCES := $(wildcard $(DV)/model/*.cpp $(DV)/tb/*.cpp $(DV)/tests/*.cpp)
HEADERS := $(wildcard $(DV)/model/*.h $(DV)/tb/*.h $(DV)/tests/*.h)

JOBS ?= 2
include $(DV)/verilator.mk

VFLAGS := --cc --exe --verilate-jobs $(JOBS)
VFLAGS += --top-module pys_lpm_top -F $(FILELIST) -I$(ROOT)/rtl
VFLAGS += --assert --x-assign unique --x-initial unique -DPYS_LPM_BACKDOOR
VFLAGS += -Wno-fatal -Wno-lint -Wno-style
VFLAGS += $(SPLIT_FLAGS)
VFLAGS += -CFLAGS "-std=c++17 -I$(DV)/model -I$(DV)/tb -I$(DV)/tests"
ifeq ($(TRACE),1)
VFLAGS += --trace-fst
endif

.PHONY: build run long capacity placement coverage clean

build: $(SIM)

$(SIM): $(SOURCES) $(HEADERS) $(wildcard $(dir $(FILELIST))*.sv $(dir $(FILELIST))*.svh) $(FILELIST)
	mkdir -p $(BUILD)
	{ $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj -o $(SIM) $(SOURCES) && \
	  $(MAKE) $(CXX_JOBS) -C $(BUILD)/obj -f Vpys_lpm_top.mk $(CXX_VARS); } > $(BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/build.log; exit 1; }

# Every listed test runs, a known failure does not fail the run
run: build
	mkdir -p $(BUILD)/logs
	+sh $(DV)/tests/run_list.sh $(SIM) $(DV)/tests/test_list.txt $(DV)/tests/known_failures.txt \
	  $(DV)/tests/cases $(BUILD)/logs

# Full sizes of the tests that CI runs reduced or on a shared fill, run for a release
LONG_TIMEOUT ?= 3600

long: build
	mkdir -p $(BUILD)/long_logs
	+TEST_TIMEOUT=$(LONG_TIMEOUT) sh $(DV)/tests/run_list.sh $(SIM) $(DV)/tests/long_list.txt \
	  $(DV)/tests/known_failures.txt $(DV)/tests/cases $(BUILD)/long_logs

# Long loads of the capacity tables, run outside CI. TEST_JOBS defaults to one job per core, fewer when the
# available memory cannot hold that many runs of CAPACITY_TEST_MB each.
CAPACITY_TIMEOUT ?= 21600
CAPACITY_TEST_MB ?= 1024
CAPACITY_JOBS = $(shell cores=$$(nproc); \
  memory=$$(awk '/^MemAvailable:/ { print int($$2 / 1024) }' /proc/meminfo); \
  jobs=$$(( $${memory:-0} / $(CAPACITY_TEST_MB) )); \
  [ $$jobs -gt $$cores ] && jobs=$$cores; [ $$jobs -lt 1 ] && jobs=1; echo $$jobs)

capacity: build
	mkdir -p $(BUILD)/capacity_logs
	+TEST_JOBS=$${TEST_JOBS:-$(CAPACITY_JOBS)} TEST_TIMEOUT=$(CAPACITY_TIMEOUT) \
	  sh $(DV)/tests/run_list.sh $(SIM) $(DV)/tests/capacity_list.txt \
	  $(DV)/tests/known_failures.txt $(DV)/tests/cases $(BUILD)/capacity_logs

# Placement model of the capacity loads, run outside CI
PLACEMENT_MODEL := $(BUILD)/placement_model
PLACEMENT_SOURCES := $(DV)/placement/placement_model.cpp $(DV)/tests/route_tables.cpp $(DV)/model/lpm_model.cpp

$(PLACEMENT_MODEL): $(PLACEMENT_SOURCES) $(HEADERS)
	mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -I$(DV)/model -I$(DV)/tests -o $@ $(PLACEMENT_SOURCES)

# The model exits non-zero when a required load is not placed in full under the specified rule
placement: $(PLACEMENT_MODEL)
	rm -f $(BUILD)/placement.status
	{ $(PLACEMENT_MODEL); echo $$? >> $(BUILD)/placement.status; } | tee $(BUILD)/placement.log
	{ $(PLACEMENT_MODEL) --old-formats; echo $$? >> $(BUILD)/placement.status; } | tee $(BUILD)/placement_old_formats.log
	{ $(PLACEMENT_MODEL) --list-heads --old-formats hosts hosts_reseeded customers aggregates; echo $$? >> $(BUILD)/placement.status; } | tee $(BUILD)/placement_list_heads.log
	{ $(PLACEMENT_MODEL) --list-heads hosts hosts_reseeded customers aggregates; echo $$? >> $(BUILD)/placement.status; } | tee -a $(BUILD)/placement_list_heads.log
	$(PLACEMENT_MODEL) --list-heads --old-formats ipv4 ipv4_vrfs early_bank mixed review | tee -a $(BUILD)/placement_list_heads.log
	$(PLACEMENT_MODEL) --list-heads ipv4 ipv4_vrfs early_bank mixed ipv6_pairs review | tee -a $(BUILD)/placement_list_heads.log
	$(PLACEMENT_MODEL) --list-heads hosts_sixth | tee -a $(BUILD)/placement_list_heads.log
	$(PLACEMENT_MODEL) --list-heads --narrow-leaf-gap --old-formats hosts hosts_reseeded | tee -a $(BUILD)/placement_list_heads.log
	$(PLACEMENT_MODEL) --list-heads --narrow-leaf-gap hosts hosts_reseeded | tee -a $(BUILD)/placement_list_heads.log
	$(PLACEMENT_MODEL) --today --old-formats | tee $(BUILD)/placement_today.log
	$(PLACEMENT_MODEL) --stages-21 --old-formats hosts customers aggregates mixed_sparse | tee $(BUILD)/placement_21.log
	$(PLACEMENT_MODEL) --stages-21 mixed_sparse ipv6_pairs | tee -a $(BUILD)/placement_21.log
	$(PLACEMENT_MODEL) --late-targets customers aggregates ipv6_pairs restart review | tee $(BUILD)/placement_late_targets.log
	! grep -qv '^0$$' $(BUILD)/placement.status

# COVERAGE
# Line and branch coverage of the unit testbenches and the top-level test list, outside CI. Each
# testbench is built again with --coverage-line and a bound module whose final block writes the counts.
COVERAGE_DATA := $(BUILD)/coverage_data
COVERAGE_SIM := $(BUILD)/coverage_top/Vpys_lpm_top
COVERAGE_HOOK := $(DV)/coverage/pys_lpm_cov_save.sv $(DV)/coverage/cov_save.cpp
UNIT_TESTS ?= lookup copy alloc cmd engine regs

$(COVERAGE_SIM): $(SOURCES) $(HEADERS) $(COVERAGE_HOOK) $(wildcard $(dir $(FILELIST))*.sv $(dir $(FILELIST))*.svh) $(FILELIST)
	mkdir -p $(BUILD)/coverage_top
	{ $(VERILATOR) $(VFLAGS) --coverage-line -DPYS_LPM_COVERAGE_TOP=pys_lpm_top $(COVERAGE_HOOK) \
	  --Mdir $(BUILD)/coverage_top/obj -o $(COVERAGE_SIM) $(SOURCES) && \
	  $(MAKE) $(CXX_JOBS) -C $(BUILD)/coverage_top/obj -f Vpys_lpm_top.mk $(CXX_VARS); } \
	  > $(BUILD)/coverage_top/build.log 2>&1 || { tail -n 40 $(BUILD)/coverage_top/build.log; exit 1; }

# Every run goes ahead after a failure, and the target fails at the end. The copier testbench
# writes its own coverage.dat into its folder, which is removed after its run.
coverage: $(COVERAGE_SIM)
	rm -rf $(COVERAGE_DATA) $(BUILD)/coverage_annotate
	mkdir -p $(COVERAGE_DATA) $(BUILD)/coverage_logs
	@status=0; \
	export PYS_COVERAGE_DIR=$(COVERAGE_DATA); \
	for unit in $(UNIT_TESTS); do \
	  $(MAKE) -C $(DV)/unit/$$unit -f Makefile -f $(DV)/coverage/unit.mk \
	    BUILD=$(BUILD)/coverage_unit_$$unit run > $(BUILD)/coverage_logs/unit_$$unit.log 2>&1 || \
	    { status=1; echo "FAIL unit testbench $$unit, see $(BUILD)/coverage_logs/unit_$$unit.log"; }; \
	done; \
	rm -f $(DV)/unit/copy/coverage.dat; \
	sh $(DV)/tests/run_list.sh $(COVERAGE_SIM) $(DV)/tests/test_list.txt $(DV)/tests/known_failures.txt \
	  $(DV)/tests/cases $(BUILD)/coverage_logs || status=1; \
	echo "$$(ls $(COVERAGE_DATA) | wc -l) coverage files"; \
	verilator_coverage --write $(BUILD)/coverage.dat $(COVERAGE_DATA)/*.dat && \
	verilator_coverage --write-info $(BUILD)/coverage.info $(BUILD)/coverage.dat && \
	verilator_coverage --annotate $(BUILD)/coverage_annotate --annotate-min 1 $(BUILD)/coverage.dat \
	  > $(BUILD)/coverage_annotate.log || { status=1; echo "FAIL merging the coverage files"; }; \
	python3 $(DV)/coverage/summary.py $(FILELIST) $(BUILD)/coverage.info $(BUILD)/coverage_uncovered.txt \
	  > $(BUILD)/coverage_summary.txt || status=1; \
	cat $(BUILD)/coverage_summary.txt; \
	exit $$status

clean:
	rm -rf $(BUILD)
