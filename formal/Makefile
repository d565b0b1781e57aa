SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

BUILD ?= ../build/formal
TASKS := latency spacing swap swap_window regs

.PHONY: all $(TASKS)

all: $(TASKS)
	@for task in $(TASKS); do \
	  grep -q 'DONE (PASS, rc=0)' $(BUILD)/$$task/logfile.txt || { echo "formal: $$task did not pass"; exit 1; }; \
	  echo "formal: $$task $$(grep -o 'Elapsed clock time.*' $(BUILD)/$$task/logfile.txt)"; \
	done

# sby returns zero only for a proof that passed
$(TASKS):
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/$@
	sby -f tic_fv.sby -d $(BUILD)/$@ $@ > $(BUILD)/$@.log 2>&1 || { tail -20 $(BUILD)/$@.log; exit 1; }
