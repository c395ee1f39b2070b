# =============================================================================
# tests.mk : transaction model checks against NumPy
# =============================================================================

MODEL_SRC        := dv/model/sbk_model.cpp dv/model/sbk_model_main.cpp
MODEL_HDR        := dv/model/sbk_model.h
MODEL_CXXFLAGS   := -std=c++17 -O2 -Wall -Wextra

TESTS += model_numpy

$(BUILD_DIR)/model_numpy/sbk_model: $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_SRC)

$(BUILD_DIR)/model_numpy/result: $(BUILD_DIR)/model_numpy/sbk_model FORCE
	@rm -f $@
	@if python3 dv/model/check_model.py $< --seed 1 > $(@D)/sim.log 2>&1; then \
	  echo "PASS" > $@; \
	else \
	  echo "FAIL NumPy checks of the model" > $@; \
	fi

.PHONY: test-model_numpy

test-model_numpy: $(BUILD_DIR)/model_numpy/result
	@echo "model_numpy: $$(cat $<) ($(BUILD_DIR)/model_numpy/sim.log)"
	@grep -q '^PASS' $<
