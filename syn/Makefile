BUILD ?= $(abspath $(CURDIR)/../build/syn)
NUM_CORES ?= 2
DESIGN_NAME ?= pys_lpm_top

FLOW_ARGS = -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/config.mk \
  DESIGN_NAME=$(DESIGN_NAME) \
  WORK_HOME=$(BUILD) \
  NUM_CORES=$(NUM_CORES)

.PHONY: synth check-flow clean

synth: check-flow
	mkdir -p $(BUILD)
	cd $(BUILD) && $(MAKE) $(FLOW_ARGS) synth
	cd $(BUILD) && $(MAKE) $(FLOW_ARGS) run \
	  RUN_SCRIPT=$(CURDIR)/report_timing.tcl \
	  RUN_LOG_NAME_STEM=1_3_timing

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow directory of OpenROAD-flow-scripts" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no flow Makefile in $(FLOW_HOME)" >&2; exit 1; }

clean:
	rm -rf $(BUILD)
