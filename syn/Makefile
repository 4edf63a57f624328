BUILD ?= $(abspath $(CURDIR)/../build/syn)
NUM_CORES ?= 2
DESIGN_NAME ?= pys_lpm_top

FLOW_ARGS = -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk \
  DESIGN_NAME=$(DESIGN_NAME) \
  WORK_HOME=$(BUILD) \
  NUM_CORES=$(NUM_CORES)

.PHONY: synth check-report pnr layouts gate-checks gate-reset gate-vectors gate-test gate-rtl check-flow clean

synth: check-flow
	mkdir -p $(BUILD)
	cd $(BUILD) && $(MAKE) $(FLOW_ARGS) synth
	cd $(BUILD) && $(MAKE) $(FLOW_ARGS) run \
	  RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  RUN_LOG_NAME_STEM=1_3_timing
	@$(MAKE) --no-print-directory check-report

# A report that lacks a section or a slack figure fails the target.
REPORT = $(BUILD)/reports/asap7/$(DESIGN_NAME)/base/1_3_timing.rpt
REPORT_SECTIONS = 'as synthesized' 'after electrical repair' 'total negative slack' \
  'Setup violations' 'Worst setup paths' 'each top-level instance' 'Worst setup endpoints' \
  'Worst hold paths' 'area by top-level instance' 'Cell usage'

check-report:
	@test -f $(REPORT) || { echo "no timing report at $(REPORT)" >&2; exit 1; }
	@for section in $(REPORT_SECTIONS); do \
	  grep -q "^==== .*$$section" $(REPORT) || { echo "timing report lacks the section: $$section" >&2; exit 1; }; \
	done
	@test $$(grep -cE '^(WC|BC) (setup|hold) -?[0-9]+\.[0-9]$$' $(REPORT)) -eq 8 || \
	  { echo "timing report lacks a worst slack figure" >&2; exit 1; }
	@grep -qE '^total +[0-9]+ ' $(REPORT) || { echo "timing report lacks the area total" >&2; exit 1; }
	@echo "timing report complete: $(REPORT)"

# LAYOUT
# Every unit of layouts.txt goes from RTL through routing on its own, and the
# netlist of make synth runs the two gate-level checks. Each layout writes its
# status first, so one failure does not stop the others, and the summary fails
# the target.
LAYOUTS := $(shell awk '!/^\#/ && NF { print $$1 }' $(CURDIR)/layouts.txt)
PNR_BUILD = $(BUILD)/pnr
# The detailed router of a wide unit took 7 to 9.4 GB and gate-reset 11.3 GB,
# so two jobs at a time fit a 24 GB machine
PNR_JOBS ?= 2

STATUS_FILES = $(addsuffix /status,$(addprefix $(PNR_BUILD)/,$(LAYOUTS)))

pnr: check-flow
	@$(MAKE) -k -j$(PNR_JOBS) layouts gate-checks; status=$$?; \
	  cat $(STATUS_FILES); \
	  test $$status -eq 0 || { echo "a layout or a gate-level check did not run through" >&2; exit 1; }; \
	  ! grep -h '^FAIL' $(STATUS_FILES) /dev/null >&2 || exit 1
	@echo "every layout and both gate-level checks passed"

layouts: $(addprefix layout-,$(LAYOUTS))

# The two netlist simulations each take about 10 GB, so they run one after the other
gate-checks:
	@status=0; $(MAKE) gate-reset || status=1; $(MAKE) gate-test || status=1; exit $$status

layout-%: check-flow
	NUM_CORES=$(NUM_CORES) sh $(CURDIR)/pnr_unit.sh $* $(PNR_BUILD)
	@head -n 1 $(PNR_BUILD)/$*/status

# One layout alone, failing when it misses
pnr-%: layout-%
	@! grep -q '^FAIL' $(PNR_BUILD)/$*/status

# GATE-LEVEL RESET CHECK
NETLIST ?= $(BUILD)/results/asap7/$(DESIGN_NAME)/base/1_2_yosys.v
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-reset: check-flow
	@test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run synth first" >&2; exit 1; }
	mkdir -p $(BUILD)
	iverilog -g2012 -o $(BUILD)/gate_reset.vvp -s pys_lpm_gate_reset_tb \
	  $(CURDIR)/gate_reset_tb.v $(CURDIR)/models/fakeram7_2048x39.v $(CELL_MODELS) $(NETLIST)
	vvp -n $(BUILD)/gate_reset.vvp > $(BUILD)/gate_reset.log
	@cat $(BUILD)/gate_reset.log
	@grep -q '^PASS' $(BUILD)/gate_reset.log

# GATE-LEVEL TOP-LEVEL TEST
# The netlist runs in Verilator with every cell replaced by its Liberty
# function, two-state and from random flop and memory contents. The check
# from unknown values stays with gate-reset in Icarus.
DV_DIR := $(abspath $(CURDIR)/../dv)
RTL_DIR := $(abspath $(CURDIR)/../rtl)
GATE_CASE ?= $(DV_DIR)/tests/cases/gate_netlist.txt
GATE_DIR = $(BUILD)/gate_test
GATE_SEED ?= 1
GATE_TIMEOUT ?= 1200
LIBERTY = $(filter-out %FAKE.lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*))
GATE_VFLAGS = --cc --exe --main --timing --timescale 1ps/1ps --top-module pys_lpm_gate_test_tb \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --output-split 20000 --output-split-cfuncs 2000
GATE_OPT ?= -O0
GATE_JOBS ?= 2
GATE_CXX = -f Vpys_lpm_gate_test_tb.mk -j $(GATE_JOBS) OPT_FAST=$(GATE_OPT) OPT_SLOW=$(GATE_OPT) OPT_GLOBAL=$(GATE_OPT)
GATE_RUN = +vectors=$(GATE_DIR)/vectors.txt +verilator+seed+$(GATE_SEED) +verilator+rand+reset+2

gate-vectors:
	mkdir -p $(GATE_DIR)
	g++ -std=c++17 -O2 -I$(DV_DIR)/model -o $(GATE_DIR)/gate_vectors \
	  $(DV_DIR)/gate/gate_vectors.cpp $(DV_DIR)/model/lpm_model.cpp
	$(GATE_DIR)/gate_vectors $(GATE_CASE) $(GATE_DIR)/vectors.txt

# Verilator and the C++ build run as separate steps, so the Verilator
# process does not hold its 8 GB while the compiler runs.
gate-test: check-flow gate-vectors
	@test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run synth first" >&2; exit 1; }
	@test -n "$(LIBERTY)" || { echo "no RVT Liberty files under $(FLOW_HOME)" >&2; exit 1; }
	python3 $(CURDIR)/gate_netlist.py --netlist $(NETLIST) --output $(GATE_DIR)/netlist.v $(LIBERTY)
	rm -rf $(GATE_DIR)/obj
	verilator $(GATE_VFLAGS) --Mdir $(GATE_DIR)/obj \
	  $(CURDIR)/gate_test_tb.v $(CURDIR)/models/fakeram7_2048x39.v $(GATE_DIR)/netlist.v \
	  > $(GATE_DIR)/build.log 2>&1 || { tail -n 40 $(GATE_DIR)/build.log; exit 1; }
	$(MAKE) -C $(GATE_DIR)/obj $(GATE_CXX) >> $(GATE_DIR)/build.log 2>&1 || { tail -n 40 $(GATE_DIR)/build.log; exit 1; }
	timeout $(GATE_TIMEOUT) $(GATE_DIR)/obj/Vpys_lpm_gate_test_tb $(GATE_RUN) > $(GATE_DIR)/gate_test.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL)' $(GATE_DIR)/gate_test.log | tail -n 20; \
	  test $$status -eq 0 || { echo "gate-test exited with status $$status" >&2; exit 1; }
	@grep -q '^PASS' $(GATE_DIR)/gate_test.log

# The same testbench and vectors on the RTL with the macro model, to tell a
# netlist fault from a testbench fault.
gate-rtl: gate-vectors
	rm -rf $(GATE_DIR)/rtl_obj
	verilator $(GATE_VFLAGS) --assert -DPYS_LPM_ASAP7_MACROS -F $(RTL_DIR)/pys_lpm.f -I$(RTL_DIR) \
	  --Mdir $(GATE_DIR)/rtl_obj $(CURDIR)/gate_test_tb.v $(CURDIR)/models/fakeram7_2048x39.v \
	  > $(GATE_DIR)/rtl_build.log 2>&1 || { tail -n 40 $(GATE_DIR)/rtl_build.log; exit 1; }
	$(MAKE) -C $(GATE_DIR)/rtl_obj $(GATE_CXX) >> $(GATE_DIR)/rtl_build.log 2>&1 || { tail -n 40 $(GATE_DIR)/rtl_build.log; exit 1; }
	timeout $(GATE_TIMEOUT) $(GATE_DIR)/rtl_obj/Vpys_lpm_gate_test_tb $(GATE_RUN) > $(GATE_DIR)/gate_rtl.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL)' $(GATE_DIR)/gate_rtl.log | tail -n 20; \
	  test $$status -eq 0 || { echo "gate-rtl exited with status $$status" >&2; exit 1; }
	@grep -q '^PASS' $(GATE_DIR)/gate_rtl.log

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow directory of OpenROAD-flow-scripts" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no flow Makefile in $(FLOW_HOME)" >&2; exit 1; }

clean:
	rm -rf $(BUILD)
