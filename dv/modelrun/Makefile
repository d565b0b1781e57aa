ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= $(ROOT)/build/modelrun
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -I$(ROOT)/dv/tb -I$(ROOT)/dv/model -I$(ROOT)/include
SRCS := $(ROOT)/dv/modelrun/closed_loop.cpp $(ROOT)/dv/tb/adc_model.cpp \
  $(ROOT)/dv/model/tic_model_dp.cpp $(ROOT)/dv/model/tic_model_est.cpp \
  $(ROOT)/dv/model/tic_model_spectral.cpp
HDRS := $(wildcard $(ROOT)/dv/model/*.h) $(ROOT)/include/tic_regs.h

.PHONY: build clean

build: $(BUILD_DIR)/closed_loop

$(BUILD_DIR)/closed_loop: $(SRCS) $(HDRS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -o $@ $(SRCS)

clean:
	rm -rf $(BUILD_DIR)
