# Included by dv/dv.mk, or run alone with make -f dv/model/model.mk model-selftest

MODEL_MK := $(lastword $(MAKEFILE_LIST))
MODEL_DIR := dv/model
MODEL_BUILD := $(or $(BUILD),build)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
MODEL_INC := -I$(MODEL_DIR)
MODEL_HEADERS := $(MODEL_DIR)/memc_model.h
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,\
  $(filter-out %selftest.cpp,$(wildcard $(MODEL_DIR)/*.cpp)))
MODEL_SELFTEST := $(MODEL_BUILD)/model_selftest

.PHONY: model-objs model-build model-selftest textures-check model-clean

model-objs: $(MODEL_OBJS)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INC) -c $< -o $@

$(MODEL_SELFTEST): $(MODEL_BUILD)/model_selftest.o $(MODEL_OBJS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

model-build: $(MODEL_SELFTEST)

# A build error is reported as a failure of the check.
model-selftest:
	@mkdir -p $(MODEL_BUILD)
	@if ! $(MAKE) --no-print-directory -f $(MODEL_MK) model-build >$(MODEL_BUILD)/build.log 2>&1; then \
	  tail -n 30 $(MODEL_BUILD)/build.log; echo "FAIL: model_selftest (build, log $(MODEL_BUILD)/build.log)"; exit 1; \
	fi
	@if $(MODEL_SELFTEST) >$(MODEL_BUILD)/model_selftest.log 2>&1; then \
	  grep -E '^(ok|INFO)' $(MODEL_BUILD)/model_selftest.log | tail -n 40; echo "PASS: model_selftest"; \
	else \
	  tail -n 30 $(MODEL_BUILD)/model_selftest.log; echo "FAIL: model_selftest (log $(MODEL_BUILD)/model_selftest.log)"; exit 1; \
	fi

textures-check:
	@mkdir -p $(MODEL_BUILD)
	@if python3 dv/scripts/textures.py --self-check >$(MODEL_BUILD)/textures_check.log 2>&1; then \
	  cat $(MODEL_BUILD)/textures_check.log; \
	else \
	  tail -n 30 $(MODEL_BUILD)/textures_check.log; echo "FAIL: textures_check (log $(MODEL_BUILD)/textures_check.log)"; exit 1; \
	fi

model-clean:
	rm -rf $(MODEL_BUILD)
