BUILD ?= $(abspath $(CURDIR)/../build/syn)
NUM_CORES ?= 2
DESIGN_NAME ?= pys_lpm_top

FLOW_ARGS = -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk \
  DESIGN_NAME=$(DESIGN_NAME) \
  WORK_HOME=$(BUILD) \
  NUM_CORES=$(NUM_CORES)

.PHONY: synth check-report gate-reset gate-test check-flow clean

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

# GATE-LEVEL RESET CHECK
NETLIST ?= $(BUILD)/results/asap7/$(DESIGN_NAME)/base/1_2_yosys.v
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-reset: check-flow
	@test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run synth first" >&2; exit 1; }
	iverilog -g2012 -o $(BUILD)/gate_reset.vvp -s pys_lpm_gate_reset_tb \
	  $(CURDIR)/gate_reset_tb.v $(CURDIR)/models/fakeram7_2048x39.v $(CELL_MODELS) $(NETLIST)
	vvp -n $(BUILD)/gate_reset.vvp > $(BUILD)/gate_reset.log
	@cat $(BUILD)/gate_reset.log
	@grep -q '^PASS' $(BUILD)/gate_reset.log

# GATE-LEVEL TOP-LEVEL TEST
DV_DIR := $(abspath $(CURDIR)/../dv)
GATE_CASE ?= $(DV_DIR)/tests/cases/gate_netlist.txt

gate-test: check-flow
	@test -f $(NETLIST) || { echo "no netlist at $(NETLIST), run synth first" >&2; exit 1; }
	mkdir -p $(BUILD)/gate_test
	g++ -std=c++17 -O2 -I$(DV_DIR)/model -o $(BUILD)/gate_test/gate_vectors \
	  $(DV_DIR)/gate/gate_vectors.cpp $(DV_DIR)/model/lpm_model.cpp
	$(BUILD)/gate_test/gate_vectors $(GATE_CASE) $(BUILD)/gate_test/vectors.txt
	iverilog -g2012 -o $(BUILD)/gate_test/gate_test.vvp -s pys_lpm_gate_test_tb \
	  $(CURDIR)/gate_test_tb.v $(CURDIR)/models/fakeram7_2048x39.v $(CELL_MODELS) $(NETLIST)
	vvp -n $(BUILD)/gate_test/gate_test.vvp +vectors=$(BUILD)/gate_test/vectors.txt \
	  > $(BUILD)/gate_test/gate_test.log
	@grep -E '^(PASS|FAIL)' $(BUILD)/gate_test/gate_test.log | tail -n 20
	@grep -q '^PASS' $(BUILD)/gate_test/gate_test.log

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow directory of OpenROAD-flow-scripts" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no flow Makefile in $(FLOW_HOME)" >&2; exit 1; }

clean:
	rm -rf $(BUILD)
