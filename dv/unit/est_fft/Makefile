UNIT := est_fft
JOBS := 2

# one build, the transform has no parameters
SETS := base
CASES_PER_SET := 17

RTL := rtl/tic_pkg.sv rtl/tic_est_tables_pkg.sv rtl/tic_ram_sp.sv rtl/tic_est_fft_cap.sv rtl/tic_est_fft_win.sv \
  rtl/tic_est_fft_bfly.sv rtl/tic_est_fft.sv
VERILATOR_FLAGS := -Wno-UNUSEDPARAM
BENCH_FLAGS = -I$(ROOT)/dv/model -I$(ROOT)/dv/unit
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
	name=slang_fft; check slang -q -Werror -D SYNTHESIS $(RTL) $(MACRO_STUBS) --top tic_est_fft; \
	name=verilator_fft; check verilator --lint-only -Wall -Wno-UNUSEDPARAM -DSYNTHESIS \
	  --Mdir $(ELAB_DIR)/lint $(RTL) $(MACRO_STUBS) --top-module tic_est_fft; \
	name=yosys_fft; check $(YOSYS) -q -p "read_slang -D SYNTHESIS $(RTL) $(MACRO_STUBS) \
	  --top tic_est_fft; hierarchy -check -top tic_est_fft; flatten; \
	  select -assert-count 1 t:fakeram7_64x256; select -assert-count 2 t:fakeram7_128x64"; \
	name=yosys_power; check $(YOSYS) -q -p "read_slang -D SYNTHESIS rtl/tic_ram_sp.sv $(MACRO_STUBS) \
	  --top tic_ram_sp -G DEPTH=256 -G WIDTH=48; hierarchy -check -top tic_ram_sp; \
	  select -assert-count 2 t:fakeram7_256x32"; \
	for tool in slang yosys; do \
	  name=$${tool}_unmapped; log=$(ELAB_DIR)/unmapped-$$tool.log; \
	  if [ $$tool = slang ]; then \
	    slang -q -D SYNTHESIS rtl/tic_ram_sp.sv $(MACRO_STUBS) --top tic_ram_sp -G DEPTH=100 -G WIDTH=64 \
	      > $$log 2>&1; rc=$$?; \
	  else \
	    $(YOSYS) -q -l $$log -p "read_slang -D SYNTHESIS rtl/tic_ram_sp.sv $(MACRO_STUBS) \
	      --top tic_ram_sp -G DEPTH=100 -G WIDTH=64" > /dev/null 2>&1; rc=$$?; \
	  fi; \
	  if [ $$rc -ne 0 ] && grep -q 'no macro tiling for DEPTH 100 and WIDTH 64' $$log; then \
	    p=$$((p + 1)); echo "PASS $$name"; else f=$$((f + 1)); echo "FAIL $$name"; fi; \
	done; \
	echo "$$p passed, $$f failed"; test $$f -eq 0
