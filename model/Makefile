BUILD   ?= $(abspath $(CURDIR)/../build/model)
CC      ?= cc
CFLAGS  := -O2 -mcx16
RUMUR   := rumur --deadlock-detection stuck
TIMEOUT := 300

# Fault 0 is the design. Every other fault must give a counterexample. A mix
# variant drops the one-commit window check to reach the data error behind it.
VARIANTS := publish.0 publish.1 publish.1.mix publish.2 publish.3 \
            pipeline.0 pipeline.1 pipeline.2 pipeline.2.mix pipeline.3 pipeline.4

.PHONY: run tools

tools:
	@command -v rumur >/dev/null || { echo "rumur not found, install the rumur package"; exit 1; }
	@command -v $(CC) >/dev/null || { echo "$(CC) not found"; exit 1; }
	@command -v timeout >/dev/null || { echo "timeout not found"; exit 1; }

run: tools
	@mkdir -p $(BUILD)
	@status=0; \
	for variant in $(VARIANTS); do \
	  model=$$(echo $$variant | cut -d. -f1); fault=$$(echo $$variant | cut -d. -f2); \
	  window=1; name=$(BUILD)/$$model-fault$$fault; \
	  case $$variant in *.mix) window=0; name=$$name-mix;; esac; \
	  sed -e "s/^  FAULT : 0;/  FAULT : $$fault;/" -e "s/^  WINDOW : 1;/  WINDOW : $$window;/" \
	    $$model.m > $$name.m; \
	  if ! grep -q "^  FAULT : $$fault;" $$name.m || ! grep -q "^  WINDOW : $$window;" $$name.m; then \
	    echo "$$variant: FAIL, constants not found"; status=1; continue; \
	  fi; \
	  if ! $(RUMUR) -o $$name.c $$name.m || ! $(CC) $(CFLAGS) -o $$name $$name.c -lpthread; then \
	    echo "$$variant: FAIL, does not build"; status=1; continue; \
	  fi; \
	  start=$$(date +%s); \
	  timeout $(TIMEOUT) $$name > $$name.log 2>&1; code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states' $$name.log | tail -n 1); \
	  found=$$(sed -n '/error trace for the error/{n;n;p;q}' $$name.log | sed 's/^[[:space:]]*//'); \
	  if [ $$code -eq 124 ]; then \
	    verdict="FAIL, past $(TIMEOUT) s"; status=1; \
	  elif [ $$fault = 0 ] && [ $$code -eq 0 ] && grep -q 'No error found' $$name.log; then \
	    verdict="pass"; \
	  elif [ $$fault != 0 ] && [ $$code -ne 0 ] && [ -n "$$found" ]; then \
	    verdict="pass, counterexample: $$found"; \
	  else \
	    verdict="FAIL, exit $$code $$found"; status=1; \
	  fi; \
	  echo "$$variant: $$states, $$seconds s, $$verdict"; \
	done; \
	exit $$status
