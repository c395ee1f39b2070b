# =============================================================================
# tests.mk : statistical acceptance on the transaction model
# =============================================================================

STATS_MODEL      := $(BUILD_DIR)/model_numpy/sbk_model
STATS_FALSE      := python3 dv/stats/false_alarm.py $(STATS_MODEL)
STATS_ERROR      := python3 dv/stats/statistic_error.py $(STATS_MODEL)
STATS_LAYOUT     := python3 dv/stats/layout_snr.py

# =============================================================================
# Short runs in every landing
# =============================================================================

$(eval $(call script_test,stats_false_alarm_short,$(STATS_FALSE) --seeds 4,$(STATS_MODEL)))
$(eval $(call script_test,stats_statistic_error_short,$(STATS_ERROR) --cn0 32 38 45 --seeds 1,$(STATS_MODEL)))

# The testbench's detection level at the layout size against 45 dB-Hz at the full size
$(eval $(call script_test,stats_layout_snr,$(STATS_LAYOUT) --full-cn0 45 --layout-cn0 57))

# =============================================================================
# Sweeps over seeds, with SBK_ACCEPTANCE=1
# =============================================================================

# The layout-size run measures the spread of the top-level test, four jobs
# of 16 bins and 256 phases.
ifeq ($(SBK_ACCEPTANCE),1)
STATS_TIMEOUT_SAVED := $(TEST_TIMEOUT)
TEST_TIMEOUT        := 14400
$(eval $(call script_test,stats_false_alarm,$(STATS_FALSE) --seeds 200,$(STATS_MODEL)))
$(eval $(call script_test,stats_false_alarm_layout,$(STATS_FALSE) --seeds 400 --first-seed 1001 --log2-n 12 --bins 16 --log2-w 8 --group 4,$(STATS_MODEL)))
$(eval $(call script_test,stats_statistic_error,$(STATS_ERROR) --seeds 5,$(STATS_MODEL)))
TEST_TIMEOUT        := $(STATS_TIMEOUT_SAVED)
endif
