UNIT := est_fft
JOBS := 2

# NUM_CH of the three builds
SETS := 8 4 16
CASES_PER_SET := 24

RTL := rtl/tic_pkg.sv rtl/tic_est_tables_pkg.sv rtl/tic_ram_sp.sv rtl/tic_est_fft_cap.sv rtl/tic_est_fft_win.sv \
  rtl/tic_est_fft_bfly.sv rtl/tic_est_fft_split.sv rtl/tic_est_fft.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
PARAM_FLAGS = -GNUM_CH=$*
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit -DNUM_CH=$*
BENCH_SOURCES = $(ROOT)/dv/model/tic_model_spectral.cpp

include $(dir $(lastword $(MAKEFILE_LIST)))../unit.mk

# the macro tiling of the RAM wrapper under SYNTHESIS, with port stubs for the macros
MACRO_STUBS := $(ROOT)/dv/unit/est_fft/macro_stubs.sv
ELAB_DIR := $(BUILD_DIR)/elab
YOSYS := env -u TMPDIR yosys

.PHONY: elab

elab:
	@mkdir -p $(ELAB_DIR)
	@cd $(ROOT) && p=0; f=0; \
	check() { if "$$@" > $(ELAB_DIR)/last.log 2>&1; then p=$$((p + 1)); echo "PASS $$name"; \
	  else f=$$((f + 1)); echo "FAIL $$name"; tail -n 5 $(ELAB_DIR)/last.log; fi; }; \
	for n in $(SETS); do \
	  name=slang_fft_ch$$n; check slang -q -Werror -D SYNTHESIS $(RTL) $(MACRO_STUBS) --top tic_est_fft \
	    -G NUM_CH=$$n; \
	  name=verilator_fft_ch$$n; check verilator --lint-only -Wall -Wno-UNUSEDPARAM -DSYNTHESIS \
	    --Mdir $(ELAB_DIR)/lint $(RTL) $(MACRO_STUBS) --top-module tic_est_fft -GNUM_CH=$$n; \
	  name=yosys_fft_ch$$n; check $(YOSYS) -q -p "read_slang -D SYNTHESIS $(RTL) $(MACRO_STUBS) \
	    --top tic_est_fft -G NUM_CH=$$n; hierarchy -check -top tic_est_fft; flatten; \
	    select -assert-count 1 t:fakeram7_*; select -assert-count 1 t:fakeram7_64x256"; \
	done; \
	name=yosys_power; check $(YOSYS) -q -p "read_slang -D SYNTHESIS rtl/tic_ram_sp.sv $(MACRO_STUBS) \
	  --top tic_ram_sp -G DEPTH=256 -G WIDTH=48; hierarchy -check -top tic_ram_sp; \
	  select -assert-count 2 t:fakeram7_256x32"; \
	for tool in slang yosys; do \
	  name=$${tool}_unmapped; log=$(ELAB_DIR)/unmapped-$$tool.log; \
	  if [ $$tool = slang ]; then \
	    slang -q -D SYNTHESIS rtl/tic_ram_sp.sv $(MACRO_STUBS) --top tic_ram_sp -G DEPTH=100 -G WIDTH=50 \
	      > $$log 2>&1; rc=$$?; \
	  else \
	    $(YOSYS) -q -l $$log -p "read_slang -D SYNTHESIS rtl/tic_ram_sp.sv $(MACRO_STUBS) \
	      --top tic_ram_sp -G DEPTH=100 -G WIDTH=50" > /dev/null 2>&1; rc=$$?; \
	  fi; \
	  if [ $$rc -ne 0 ] && grep -q 'no macro tiling for DEPTH 100 and WIDTH 50' $$log; then \
	    p=$$((p + 1)); echo "PASS $$name"; else f=$$((f + 1)); echo "FAIL $$name"; fi; \
	done; \
	echo "$$p passed, $$f failed"; test $$f -eq 0
