# =============================================================================
# tests.mk : FFT unit tests
# =============================================================================

FFT_MODEL        := dv/model/sbk_model.cpp dv/model/sbk_model_dpi.cpp
FFT_FRAMES       := +frames=16

# $(call fft_numpy_test,SIM_TEST,SCRIPT)
define fft_numpy_test
TESTS += $(1)_numpy

$(BUILD_DIR)/$(1)_numpy/result: $(BUILD_DIR)/$(1)/result
	@mkdir -p $$(@D)
	@if python3 dv/fft/$(or $(2),check_fft_numpy.py) $(BUILD_DIR)/$(1)/frames.txt > $$(@D)/sim.log 2>&1; then \
	  echo "PASS" > $$@; \
	else \
	  echo "FAIL NumPy comparison" > $$@; \
	fi

.PHONY: test-$(1)_numpy
test-$(1)_numpy: $(BUILD_DIR)/$(1)_numpy/result
	@echo "$(1)_numpy: $$$$(cat $$<) ($(BUILD_DIR)/$(1)_numpy/sim.log)"
	@grep -q '^PASS' $$<
endef

# =============================================================================
# Bit-exact runs at both sizes, then NumPy on their frames
# =============================================================================

$(eval $(call sim_test,fft_full_s1,dv/fft/tb_fft.f,tb_fft,1,sbk_fft,$(FFT_MODEL),,$(FFT_FRAMES) +dump=frames.txt))
$(eval $(call sim_test,fft_full_s2,dv/fft/tb_fft.f,tb_fft,2,sbk_fft,$(FFT_MODEL),,$(FFT_FRAMES) +stall=60 +gap=20 +dump=frames.txt))
$(eval $(call sim_test,fft_layout_s3,dv/fft/tb_fft.f,tb_fft,3,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE,+frames=40 +dump=frames.txt))
$(eval $(call sim_test,fft_layout_s4,dv/fft/tb_fft.f,tb_fft,4,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE,+frames=40 +stall=0 +gap=0 +dump=frames.txt))

$(eval $(call fft_numpy_test,fft_full_s1))
$(eval $(call fft_numpy_test,fft_layout_s3))

# =============================================================================
# Reset in the middle of a frame
# =============================================================================

$(eval $(call sim_test,fft_reset_layout_s5,dv/fft/tb_fft.f,tb_fft,5,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE,+frames=12 +reset_at=5))
$(eval $(call sim_test,fft_reset_full_s6,dv/fft/tb_fft.f,tb_fft,6,sbk_fft,$(FFT_MODEL),,+frames=8 +reset_at=2))

# =============================================================================
# One saturating butterfly sum component, overflow flag
# =============================================================================

$(eval $(call sim_test,fft_saturate_layout_s8,dv/fft/tb_fft.f,tb_fft,8,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE,+frames=8 +lone_sum))

# =============================================================================
# Forward then inverse round trip, rms error against its bound
# =============================================================================

$(eval $(call sim_test,fft_round_trip_layout_s9,dv/fft/tb_fft.f,tb_fft,9,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE,+frames=8 +round_trip +dump=frames.txt))
$(eval $(call sim_test,fft_round_trip_full_s10,dv/fft/tb_fft.f,tb_fft,10,sbk_fft,$(FFT_MODEL),,+frames=3 +round_trip +dump=frames.txt))

$(eval $(call fft_numpy_test,fft_round_trip_layout_s9,check_round_trip.py))
$(eval $(call fft_numpy_test,fft_round_trip_full_s10,check_round_trip.py))

# =============================================================================
# The 16-point size of the FFT layout
# =============================================================================

$(eval $(call sim_test,fft_small_s11,dv/fft/tb_fft.f,tb_fft,11,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE SBK_LAYOUT_SMALL_FFT,+frames=200 +dump=frames.txt))
$(eval $(call sim_test,fft_small_reset_s12,dv/fft/tb_fft.f,tb_fft,12,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE SBK_LAYOUT_SMALL_FFT,+frames=40 +reset_at=17))
$(eval $(call sim_test,fft_small_round_trip_s13,dv/fft/tb_fft.f,tb_fft,13,sbk_fft,$(FFT_MODEL),SBK_LAYOUT_SIZE SBK_LAYOUT_SMALL_FFT,+frames=40 +round_trip +dump=frames.txt))

$(eval $(call fft_numpy_test,fft_small_s11))
$(eval $(call fft_numpy_test,fft_small_round_trip_s13,check_round_trip.py))
