SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

BUILD ?= ../build/formal
# swap_window with spacing covers the uncut swap proof, whose pdr run time varies
# from 2 to more than 12 minutes, so the uncut proof runs only under full
TASKS := latency spacing swap_window regs eq_latency eq_swap eq_swap_coef eq_regs
FULL_TASKS := $(TASKS) swap

.PHONY: all full check $(FULL_TASKS)

full: $(FULL_TASKS)
	@$(MAKE) --no-print-directory check CHECKED="$(FULL_TASKS)"

all: $(TASKS)
	@$(MAKE) --no-print-directory check CHECKED="$(TASKS)"

CHECKED ?= $(TASKS)

check:
	@for task in $(CHECKED); do \
	  grep -q 'DONE (PASS, rc=0)' $(BUILD)/$$task/logfile.txt || { echo "formal: $$task did not pass"; exit 1; }; \
	  echo "formal: $$task $$(grep -o 'Elapsed clock time.*' $(BUILD)/$$task/logfile.txt)"; \
	done

# sby returns zero only for a proof that passed
$(FULL_TASKS):
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/$@
	sby -f tic_fv.sby -d $(BUILD)/$@ $@ > $(BUILD)/$@.log 2>&1 || { tail -20 $(BUILD)/$@.log; exit 1; }
