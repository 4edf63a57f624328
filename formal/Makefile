BUILD ?= $(CURDIR)/../build/formal
SBY ?= sby

# Each entry is the proof file and its task.
PROOFS := fifo:prove upd_arb:prove reclaim:bmc cmd_in:prove node_bank:prove root_table:prove

# Equivalence proofs of surviving mutants, one eqy file each, named after the mutant
EQUIV ?= $(basename $(notdir $(wildcard eqy/M*.eqy)))

RUNS := $(subst :,.,$(PROOFS))

.PHONY: run equiv clean $(RUNS)

# A proof passes only on PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all fail the run.
# Proofs run side by side under make -j, and each writes a one-line result.
run: $(RUNS)
	@failed=0; \
	for run in $(subst .,_,$(RUNS)); do \
	  cat $(BUILD)/$$run.result 2>/dev/null || { echo "$$run no result"; failed=1; continue; }; \
	  [ "$$(awk '{print $$3}' $(BUILD)/$$run.result)" = PASS ] || failed=1; \
	done; \
	exit $$failed

$(RUNS):
	@mkdir -p $(BUILD)
	@name=$(basename $@); task=$(subst .,,$(suffix $@)); dir=$(BUILD)/$${name}_$$task; \
	rm -f $$dir.result; \
	start=$$(date +%s); \
	$(SBY) -f -d $$dir $$name.sby $$task > $$dir.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	status=$${status:-ERROR}; \
	if grep -q '^mode bmc' $$dir/config.sby 2>/dev/null; then \
	  scope="bounded to depth $$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby)"; \
	else \
	  scope="unbounded"; \
	fi; \
	printf '%-12s %-6s %-7s %-22s %4ss\n' $$name $$task $$status "$$scope" $$seconds > $$dir.result

# An equivalence proof passes only on PASS, like the proofs above
equiv:
	@mkdir -p $(BUILD)/eqy
	@failed=0; \
	for proof in $(EQUIV); do \
	  sh eqy/prove.sh $$proof $(BUILD)/eqy || failed=1; \
	done; \
	exit $$failed

clean:
	rm -rf $(BUILD)
