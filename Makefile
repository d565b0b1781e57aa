SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

INFRA_BUILD := build/infra
SYN_BUILD := build/syn
PYTHON ?= python3
YOSYS := env -u TMPDIR yosys
RTL_SV := $(wildcard rtl/*.sv)

# parameter sets as NUM_CH-DATA_W-DIFF_TAPS
CI_SETS := 8-12-15 4-10-7 16-14-23
SWEEP_SETS := 8-10-15 8-11-15 8-12-15 8-13-15 8-14-15 8-12-7 8-12-23 4-12-15 16-12-15

param = $(word $(1),$(subst -, ,$*))
VERILATOR_PARAMS = -GNUM_CH=$(call param,1) -GDATA_W=$(call param,2) -GDIFF_TAPS=$(call param,3)
SLANG_WARN := -Werror -Wunassigned-variable -Winferred-latch
SLANG_PARAMS = -G NUM_CH=$(call param,1) -G DATA_W=$(call param,2) -G DIFF_TAPS=$(call param,3)

# equalizer parameter sets as NUM_CH-IN_W-EQ_SHAPES-BASIS_TAPS
EQ_CI_SETS := 8-16-3-15 4-10-2-7 16-16-3-23
EQ_VERILATOR_PARAMS = -GNUM_CH=$(call param,1) -GIN_W=$(call param,2) \
  -GEQ_SHAPES=$(call param,3) -GBASIS_TAPS=$(call param,4)
EQ_SLANG_PARAMS = -G NUM_CH=$(call param,1) -G IN_W=$(call param,2) \
  -G EQ_SHAPES=$(call param,3) -G BASIS_TAPS=$(call param,4)

.SECONDARY:

.PHONY: all lint lint-format lint-verible elab elab-illegal test coef sweep perf formal formal-full coverage mutants synth synth-eq pnr gates gates-rtl gates-sim study eq-study clean

all: lint elab test

# lint
lint: $(addprefix lint-set-,$(CI_SETS)) $(addprefix lint-eq-set-,$(EQ_CI_SETS)) lint-format lint-verible

lint-set-%:
	@mkdir -p $(INFRA_BUILD)/lint/$*
	verilator --lint-only --quiet -Wall --Mdir $(INFRA_BUILD)/lint/$* -f rtl/tic.f --top-module tic_top $(VERILATOR_PARAMS)
	slang -q $(SLANG_WARN) -f rtl/tic.f --top tic_top $(SLANG_PARAMS)

lint-eq-set-%:
	@mkdir -p $(INFRA_BUILD)/lint/eq-$*
	verilator --lint-only --quiet -Wall --Mdir $(INFRA_BUILD)/lint/eq-$* -f rtl/tic_eq.f --top-module tic_eq_top $(EQ_VERILATOR_PARAMS)
	slang -q $(SLANG_WARN) -f rtl/tic_eq.f --top tic_eq_top $(EQ_SLANG_PARAMS)

lint-format:
	@status=0; for f in $(RTL_SV); do \
	  verible-verilog-format --verify $$f || status=1; \
	done; exit $$status

lint-verible:
	verible-verilog-lint --rules_config=scripts/verible.rules $(RTL_SV)

# elaboration with latch, loop and driver checks
elab: $(addprefix elab-set-,$(CI_SETS)) elab-illegal $(addprefix elab-eq-set-,$(EQ_CI_SETS)) elab-eq-illegal

# each parameter value outside the requirements must stop elaboration with its own message
ILLEGAL := NUM_CH=6:NUM_CH NUM_CH=32:NUM_CH DATA_W=9:DATA_W DATA_W=15:DATA_W \
  DIFF_TAPS=5:DIFF_TAPS DIFF_TAPS=8:DIFF_TAPS DIFF_TAPS=25:DIFF_TAPS

elab-illegal:
	@mkdir -p $(INFRA_BUILD)/elab
	@for case in $(ILLEGAL); do \
	  set=$${case%%:*}; name=$${case##*:}; log=$(INFRA_BUILD)/elab/illegal-$$set.log; \
	  if slang -q -f rtl/tic.f --top tic_top -G $$set > $$log 2>&1; then \
	    echo "elab: $$set elaborated"; exit 1; fi; \
	  grep -q "encountered: $$name must be" $$log || \
	    { echo "elab: $$set stopped without the $$name message"; cat $$log; exit 1; }; \
	  echo "elab: $$set stopped: $$(grep -m1 -o "$$name must be.*" $$log)"; \
	done

# the RAM macros of the synthesis view are black boxes here
MACRO_STUBS := dv/unit/est_fft/macro_stubs.sv

elab-set-%:
	@mkdir -p $(INFRA_BUILD)/elab
	slang -q $(SLANG_WARN) -D SYNTHESIS -f rtl/tic.f $(MACRO_STUBS) --top tic_top $(SLANG_PARAMS)
	$(YOSYS) -q -l $(INFRA_BUILD)/elab/$*.log \
	  -p 'read_slang -D SYNTHESIS -f rtl/tic.f $(MACRO_STUBS) --top tic_top $(SLANG_PARAMS); script scripts/elab.ys'

EQ_ILLEGAL := NUM_CH=6:NUM_CH NUM_CH=32:NUM_CH IN_W=9:IN_W IN_W=17:IN_W \
  EQ_SHAPES=1:EQ_SHAPES EQ_SHAPES=4:EQ_SHAPES \
  BASIS_TAPS=5:BASIS_TAPS BASIS_TAPS=8:BASIS_TAPS BASIS_TAPS=25:BASIS_TAPS

elab-eq-illegal:
	@mkdir -p $(INFRA_BUILD)/elab
	@for case in $(EQ_ILLEGAL); do \
	  set=$${case%%:*}; name=$${case##*:}; log=$(INFRA_BUILD)/elab/eq-illegal-$$set.log; \
	  if slang -q -f rtl/tic_eq.f --top tic_eq_top -G $$set > $$log 2>&1; then \
	    echo "elab: tic_eq_top $$set elaborated"; exit 1; fi; \
	  grep -q "encountered: $$name must be" $$log || \
	    { echo "elab: tic_eq_top $$set stopped without the $$name message"; cat $$log; exit 1; }; \
	  echo "elab: tic_eq_top $$set stopped: $$(grep -m1 -o "$$name must be.*" $$log)"; \
	done

# the same checks as scripts/elab.ys, whose top is the engine's
elab-eq-set-%:
	@mkdir -p $(INFRA_BUILD)/elab
	slang -q $(SLANG_WARN) -D SYNTHESIS -f rtl/tic_eq.f --top tic_eq_top $(EQ_SLANG_PARAMS)
	$(YOSYS) -q -l $(INFRA_BUILD)/elab/eq-$*.log \
	  -p 'read_slang -D SYNTHESIS -f rtl/tic_eq.f --top tic_eq_top $(EQ_SLANG_PARAMS); hierarchy -check -top tic_eq_top; proc; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; flatten; opt_clean; check -assert'

# tests
test:
	@mkdir -p $(INFRA_BUILD)/test
	@bash scripts/test.sh $(INFRA_BUILD)/test $(PYTHON)

coef:
	$(PYTHON) scripts/gen_diff_coef.py
	$(PYTHON) scripts/gen_eq_basis.py

# double-precision closed loop of the spectral gain and skew estimator on the block timeline
study:
	$(MAKE) -C dv/study run

# double-precision closed loop of the equalizer's estimator and loop on the block timeline
eq-study:
	$(MAKE) -C dv/eq/study run BUILD_DIR=$(abspath $(or $(BUILD_DIR),build/eq-study))

sweep: $(addprefix sweep-set-,$(SWEEP_SETS))

sweep-set-%: lint-set-% elab-set-%
	$(MAKE) -C dv run CFG=custom NUM_CH=$(call param,1) DATA_W=$(call param,2) DIFF_TAPS=$(call param,3)

perf:
	@for cfg in default small large; do \
	  $(MAKE) -C dv run CFG=$$cfg PERF=1; \
	done

formal:
	$(MAKE) -C formal all

formal-full:
	$(MAKE) -C formal full

# coverage
COV_DIR := $(INFRA_BUILD)/coverage
COV_BUILD ?= build/dv
COV_ROOT = $(abspath $(COV_BUILD))
COV_CFGS := default small large

# the solve is not yet placed at the top and loop commits reach the banks only in the
# coefficient bench, so both benches run with the equalizer's cover points
EQ_COV_BENCHES := coef solve
EQ_COV_FLAGS := --coverage-line --coverage-user
EQ_COV_COEF_RTL := rtl/tic_eq_pkg.sv rtl/tic_eq_coef.sv formal/tic_fv_eq_swap_coef.sv \
  dv/eq/unit/coef/tb_eq_coef_bind.sv
COV_RUNS := $(COV_CFGS) $(addprefix eq-,$(COV_CFGS)) $(addprefix eq-unit-,$(EQ_COV_BENCHES))
COV_DATS = $(foreach cfg,$(COV_CFGS),$(COV_ROOT)/$(cfg)_cov/coverage.dat \
  $(COV_ROOT)/eq/$(cfg)_cov/coverage.dat) $(foreach unit,$(EQ_COV_BENCHES),$(COV_ROOT)/eq_unit_$(unit)_cov/coverage.dat)
COV_COVERS := dv/cover/tic_cover.sv dv/eq/cover/tic_eq_cover.sv

.PHONY: $(addprefix cov-,$(COV_RUNS))

coverage:
	@rm -rf $(COV_DIR); mkdir -p $(COV_DIR)
	@pids=(); \
	runs=($(COV_RUNS)); \
	for run in "$${runs[@]}"; do \
	  $(MAKE) --no-print-directory cov-$$run > $(COV_DIR)/$$run.log 2>&1 & pids+=($$!); \
	done; \
	status=0; \
	for i in "$${!runs[@]}"; do \
	  log=$(COV_DIR)/$${runs[$$i]}.log; \
	  wait $${pids[$$i]} || { status=1; cat $$log; }; \
	  echo "coverage $${runs[$$i]}: $$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1)"; \
	done; \
	exit $$status
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATS)
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat
	$(PYTHON) scripts/coverage.py --info $(COV_DIR)/merged.info --exclude scripts/coverage_exclude.txt --min 90 \
	  --covers $(COV_COVERS)

$(addprefix cov-,$(COV_CFGS)): cov-%:
	rm -f $(COV_ROOT)/$*_cov/coverage.dat
	$(MAKE) -C dv run CFG=$* COVERAGE=1 SHARDS=2 BUILD_DIR=$(COV_ROOT)/$*_cov

$(addprefix cov-eq-,$(COV_CFGS)): cov-eq-%:
	rm -f $(COV_ROOT)/eq/$*_cov/coverage.dat
	$(MAKE) -C dv/eq run CFG=$* COVERAGE=1 SHARDS=2 BUILD_DIR=$(COV_ROOT)/eq/$*_cov

# each model of a bench writes one file through the cover modules' final block
cov-eq-unit-coef:
	rm -f $(COV_ROOT)/eq_unit_coef_cov/coverage.dat*
	TIC_EQ_COVERAGE=$(COV_ROOT)/eq_unit_coef_cov/coverage.dat.part $(MAKE) -C dv/eq/unit/coef test \
	  BUILD_DIR=$(COV_ROOT)/eq_unit_coef_cov \
	  RTL="$(EQ_COV_COEF_RTL) $(EQ_COV_FLAGS) -f dv/eq/cover/tic_eq_cover_coef.f"
	verilator_coverage -write $(COV_ROOT)/eq_unit_coef_cov/coverage.dat $(COV_ROOT)/eq_unit_coef_cov/coverage.dat.part.*

cov-eq-unit-solve:
	rm -f $(COV_ROOT)/eq_unit_solve_cov/coverage.dat*
	TIC_EQ_COVERAGE=$(COV_ROOT)/eq_unit_solve_cov/coverage.dat.part $(MAKE) -C dv/eq/unit/solve test \
	  BUILD_DIR=$(COV_ROOT)/eq_unit_solve_cov \
	  VERILATOR_FLAGS="-Wno-UNUSEDPARAM $(EQ_COV_FLAGS) -f dv/eq/cover/tic_eq_cover_solve.f"
	verilator_coverage -write $(COV_ROOT)/eq_unit_solve_cov/coverage.dat $(COV_ROOT)/eq_unit_solve_cov/coverage.dat.part.*

# mutants
MUTANT_JOBS ?= 6

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) $(MUTANT_FLAGS)

# synthesis and layout
SYN_SETS := 8-12-15 16-14-23
UNIT ?= tic_ingest

# the whole block is too large to route, so layout runs one unit at a time, and
# tic_diff only at reduced sizes (UNIT_PARAMS=4-12-7)
UNIT_PARAMS ?= 8-12-15

synth: $(addprefix synth-set-,$(SYN_SETS))

synth-set-%:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	env -u TMPDIR $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(SYN_BUILD)/$* FLOW_VARIANT=$* \
	  SYN_NUM_CH=$(call param,1) SYN_DATA_W=$(call param,2) SYN_DIFF_TAPS=$(call param,3) \
	  synth
	bash syn/report.sh $(SYN_BUILD)/$* $*

# the equalizer at its default build, and its solver alone until it is wired with the estimator
EQ_SYN_SET := 8-16-3-15
EQ_SYN_TOPS := tic_eq_top tic_eq_solve

synth-eq: $(addprefix synth-eq-,$(EQ_SYN_TOPS))

synth-eq-%:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	env -u TMPDIR $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/eq.mk \
	  WORK_HOME=$(CURDIR)/$(SYN_BUILD)/$*-$(EQ_SYN_SET) FLOW_VARIANT=$(EQ_SYN_SET) \
	  EQ_TOP=$* EQ_PARAMS=$(EQ_SYN_SET) synth
	bash syn/report.sh $(SYN_BUILD)/$*-$(EQ_SYN_SET) $(EQ_SYN_SET) $*

PNR_WORK = $(SYN_BUILD)/pnr-$(UNIT)-$(UNIT_PARAMS)
PNR_FLOW = env -u TMPDIR $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/unit.mk \
  WORK_HOME=$(CURDIR)/$(PNR_WORK) FLOW_VARIANT=$(UNIT_PARAMS) SYN_UNIT=$(UNIT) SYN_PARAMS=$(UNIT_PARAMS)

# the reset report runs on the final database, in the flow's own environment
pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(PNR_FLOW)
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/reset_timing.tcl RUN_LOG_NAME_STEM=6_reset run
	$(PYTHON) syn/pnr_check.py $(PNR_WORK)/logs/asap7/$(UNIT)/$(UNIT_PARAMS)

# gate level: the synthesized default build against the model's vectors, from unknown state
GATE_BUILD := build/gate
GATE_NETLIST := $(SYN_BUILD)/8-12-15/results/asap7/tic_top/8-12-15/1_2_yosys.v
STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# the platform's own RAM models OR the write data into the stored word
GATE_MACROS := dv/gate/fakeram7_models.v

gates: synth-set-8-12-15
	$(MAKE) gates-rtl
	$(MAKE) gates-sim

$(GATE_BUILD)/vectors.txt: dv/gate/gen_vectors.cpp dv/model/tic_model_dp.cpp dv/model/tic_model_est.cpp dv/model/tic_model_spectral.cpp
	@mkdir -p $(GATE_BUILD)
	g++ -O2 -std=c++17 -Idv/tb -Idv/model -Iinclude -o $(GATE_BUILD)/gen_vectors \
	  dv/gate/gen_vectors.cpp dv/tb/adc_model.cpp dv/model/tic_model_dp.cpp dv/model/tic_model_est.cpp dv/model/tic_model_spectral.cpp
	cd $(GATE_BUILD) && { ./gen_vectors vectors.txt || { rm -f vectors.txt; exit 1; }; }

# the same vectors through the RTL first, a quick check of the vectors themselves
gates-rtl: $(GATE_BUILD)/vectors.txt
	verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --top-module tb_gate \
	  --Mdir $(GATE_BUILD)/rtl -o rtl_sim -f rtl/tic.f dv/gate/tb_gate.v
	cd $(GATE_BUILD) && rtl/rtl_sim | tee rtl.log
	! grep -q '^FAIL' $(GATE_BUILD)/rtl.log
	test "$$(grep -c '^PASS' $(GATE_BUILD)/rtl.log)" -eq 2

# the simulation alone, on a netlist already synthesized
gates-sim: $(GATE_BUILD)/vectors.txt
	iverilog -g2012 -o $(GATE_BUILD)/sim dv/gate/tb_gate.v $(GATE_NETLIST) $(GATE_MACROS) \
	  $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v
	cd $(GATE_BUILD) && vvp -n sim | tee sim.log
	! grep -q '^FAIL' $(GATE_BUILD)/sim.log
	test "$$(grep -c '^PASS' $(GATE_BUILD)/sim.log)" -eq 2

clean:
	rm -rf $(INFRA_BUILD) $(SYN_BUILD) build/mutants $(GATE_BUILD)
