ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
DV := $(ROOT)/dv
BUILD ?= $(abspath $(ROOT)/../build/dv)
FILELIST ?= $(ROOT)/rtl/pys_lpm.f
VERILATOR ?= verilator
TRACE ?= 0

SIM := $(BUILD)/Vpys_lpm_top
SOURCES := $(wildcard $(DV)/model/*.cpp $(DV)/tb/*.cpp $(DV)/tests/*.cpp)
HEADERS := $(wildcard $(DV)/model/*.h $(DV)/tb/*.h $(DV)/tests/*.h)

VFLAGS := --cc --exe --build --build-jobs 2 --verilate-jobs 2
VFLAGS += --top-module pys_lpm_top -F $(FILELIST) -I$(ROOT)/rtl
VFLAGS += --assert --x-assign unique --x-initial unique -DPYS_LPM_BACKDOOR
VFLAGS += -Wno-fatal -Wno-lint -Wno-style
VFLAGS += -CFLAGS "-std=c++17 -O2 -I$(DV)/model -I$(DV)/tb -I$(DV)/tests"
ifeq ($(TRACE),1)
VFLAGS += --trace-fst
endif

.PHONY: build run capacity clean

build: $(SIM)

$(SIM): $(SOURCES) $(HEADERS) $(wildcard $(dir $(FILELIST))*.sv $(dir $(FILELIST))*.svh) $(FILELIST)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj -o $(SIM) $(SOURCES) > $(BUILD)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/build.log; exit 1; }

# Every listed test runs, a known failure does not fail the run
run: build
	mkdir -p $(BUILD)/logs
	sh $(DV)/tests/run_list.sh $(SIM) $(DV)/tests/test_list.txt $(DV)/tests/known_failures.txt \
	  $(DV)/tests/cases $(BUILD)/logs

# Long loads of the capacity tables, run outside CI
CAPACITY_TIMEOUT ?= 21600

capacity: build
	mkdir -p $(BUILD)/capacity_logs
	TEST_TIMEOUT=$(CAPACITY_TIMEOUT) sh $(DV)/tests/run_list.sh $(SIM) $(DV)/tests/capacity_list.txt \
	  $(DV)/tests/known_failures.txt $(DV)/tests/cases $(BUILD)/capacity_logs

clean:
	rm -rf $(BUILD)
