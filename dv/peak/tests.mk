# =============================================================================
# tests.mk : peak unit tests
# =============================================================================

# =============================================================================
# Random jobs, retries, kills, back-to-back results and interleaved contexts
# =============================================================================

$(eval $(call sim_test,peak_s1,dv/peak/tb_peak.f,tb_peak,1,sbk_peak,,,))
$(eval $(call sim_test,peak_s2,dv/peak/tb_peak.f,tb_peak,2,sbk_peak,,,+jobs=60 +stall=50 +noise_retry=20))
$(eval $(call sim_test,peak_layout_s3,dv/peak/tb_peak.f,tb_peak,3,sbk_peak,,SBK_LAYOUT_SIZE,+gap=0 +end_wait=8))

# =============================================================================
# Read failures right after the noise pass
# =============================================================================

$(eval $(call sim_test,peak_early_end_s4,dv/peak/tb_peak.f,tb_peak,4,sbk_peak,,,+error=100 +pair=0))
