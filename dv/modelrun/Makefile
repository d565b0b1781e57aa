ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/modelrun
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/include
SRCS := $(ROOT)/dv/modelrun/closed_loop.cpp $(ROOT)/dv/tb/adc_model.cpp \
  $(ROOT)/dv/model/tic_model_dp.cpp $(ROOT)/dv/model/tic_model_est.cpp \
  $(ROOT)/dv/model/tic_model_spectral.cpp
HDRS := $(wildcard $(ROOT)/dv/model/*.h) $(ROOT)/include/tic_regs.h

.PHONY: build bias clean

build: $(BUILD_DIR)/closed_loop

$(BUILD_DIR)/closed_loop: $(SRCS) $(HDRS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -o $@ $(SRCS)

# estimator bias on a coherent tone
bias: $(BUILD_DIR)/tone_bias

$(BUILD_DIR)/tone_bias: $(ROOT)/dv/modelrun/tone_bias.cpp $(ROOT)/dv/model/tic_model_spectral.cpp $(HDRS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -o $@ $(ROOT)/dv/modelrun/tone_bias.cpp $(ROOT)/dv/model/tic_model_spectral.cpp

clean:
	rm -rf $(BUILD_DIR)

# use case 2 at NUM_CH 8 with the register reset values, two runs at a time
GRID_CASES := \
  "wide_02_40 --noise 0.02,0.40" "wide_02_20 --noise 0.02,0.20" \
  "wide_20_40 --noise 0.20,0.40" "wide_10_30 --noise 0.10,0.30" \
  "fs16_05 --noise 0.01875,0.08125" "fs16_10 --noise 0.06875,0.13125" \
  "fs16_20 --noise 0.16875,0.23125" "fs16_30 --noise 0.26875,0.33125" \
  "fs16_37 --noise 0.33875,0.40125" "tone_a --tone 0.1430511475" "tone_b --tone 0.0773162842"
SEED ?= 1

.PHONY: grid
grid: $(BUILD_DIR)/closed_loop
	@printf '%s\n' $(GRID_CASES) | xargs -P 2 -I{} sh -c 'set -- {}; n=$$1; shift; \
	  $(BUILD_DIR)/closed_loop --name $$n --seed $(SEED) --out $(BUILD_DIR) \
	  --spur $(ROOT)/dv/scripts/spur.py --trace "$$@" > $(BUILD_DIR)/$$n.log 2>&1'
	@cat $(BUILD_DIR)/*.log | grep '^SPUR'

# the use case 2 grid rows of est_grid_wide, est_grid_fs16 and est_grid_fs64, with the
# register reset values unless ARGS gives other settings
UC2_CASES := \
  "wide_02_40 --noise 0.02,0.40" "wide_02_20 --noise 0.02,0.20" \
  "wide_20_40 --noise 0.20,0.40" "wide_10_30 --noise 0.10,0.30" \
  "fs16_05 --noise 0.01875,0.08125" "fs16_10 --noise 0.06875,0.13125" \
  "fs16_20 --noise 0.16875,0.23125" "fs16_30 --noise 0.26875,0.33125" \
  "fs16_37 --noise 0.33875,0.40125" \
  "fs64_05 --noise 0.0421875,0.0578125" "fs64_10 --noise 0.0921875,0.1078125" \
  "fs64_20 --noise 0.1921875,0.2078125" "fs64_30 --noise 0.2921875,0.3078125" \
  "fs64_37 --noise 0.3621875,0.3778125"
ARGS ?=
UC2_JOBS ?= 2

.PHONY: uc2
uc2: $(BUILD_DIR)/closed_loop
	@mkdir -p $(BUILD_DIR)/uc2
	@printf '%s\n' $(UC2_CASES) | xargs -P $(UC2_JOBS) -I{} sh -c 'set -- {}; n=$$1; shift; \
	  $(BUILD_DIR)/closed_loop --name $$n --seed $(SEED) --out $(BUILD_DIR)/uc2 \
	  --spur $(ROOT)/dv/scripts/spur.py "$$@" $(ARGS) > $(BUILD_DIR)/uc2/$$n.log 2>&1'
	@cat $(BUILD_DIR)/uc2/*.log | grep '^SPUR'

# tones within about 0.001 fs of an odd multiple of fs / (2 NUM_CH), judged on 16,384 output
# samples after 2^24 aggregate samples, at the default build or with CFG=large
CFG ?= default
ifeq ($(CFG),large)
  ODD_BUILD := --num-ch 16 --data-w 14 --taps 23
  ODD_TONES := 0.03067 0.03222 0.09479 0.15569 0.15571
else
  ODD_BUILD :=
  ODD_TONES := 0.06192 0.06347 0.18854 0.31194 0.31196 0.188309
endif
SEEDS ?= 1

.PHONY: odd
odd: $(BUILD_DIR)/closed_loop
	@mkdir -p $(BUILD_DIR)/odd
	@rm -f $(BUILD_DIR)/odd/$(CFG)_*.log
	@for s in $$(seq 1 $(SEEDS)); do for f in $(ODD_TONES); do echo "$$f $$s"; done; done | \
	  xargs -P 2 -L 1 sh -c '$(BUILD_DIR)/closed_loop --name $(CFG)_$$0_s$$1 --seed $$1 \
	  --out $(BUILD_DIR)/odd --spur $(ROOT)/dv/scripts/spur.py --tone $$0 --capture 16384 \
	  $(ODD_BUILD) $(ARGS) > $(BUILD_DIR)/odd/$(CFG)_$$0_s$$1.log 2>&1'
	@cat $(BUILD_DIR)/odd/$(CFG)_*.log | grep '^SPUR' | sort || { echo "no SPUR line"; exit 1; }
	@n=$$(cat $(BUILD_DIR)/odd/$(CFG)_*.log | grep -c '^SPUR'); \
	  if [ $$n -ne $$(( $(SEEDS) * $(words $(ODD_TONES)) )) ]; then echo "$$n SPUR lines"; exit 1; fi
