# =============================================================================
# tests.mk : combiner unit tests
# =============================================================================

COMB_MODEL       := dv/model/sbk_model.cpp dv/model/sbk_model_dpi.cpp

# =============================================================================
# Bit-exact runs at both sizes, and the phase rate of dual L5 at K = 10
# =============================================================================

$(eval $(call sim_test,comb_layout_s1,dv/comb/tb_comb.f,tb_comb,1,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,+cases=l5))
$(eval $(call sim_test,comb_layout_s2,dv/comb/tb_comb.f,tb_comb,2,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,+cases=l5 +stall=60 +gap=30))
$(eval $(call sim_test,comb_full_s3,dv/comb/tb_comb.f,tb_comb,3,sbk_comb,$(COMB_MODEL),,+cases=l5))
$(eval $(call sim_test,comb_rate_s4,dv/comb/tb_comb.f,tb_comb,4,sbk_comb,$(COMB_MODEL),,+rate=1))
$(eval $(call sim_test,comb_directed_full_s1,dv/comb/tb_comb.f,tb_comb,1,sbk_comb,$(COMB_MODEL),,+cases=directed))

# =============================================================================
# Reset while two bins are open
# =============================================================================

$(eval $(call sim_test,comb_reset_layout_s7,dv/comb/tb_comb.f,tb_comb,7,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,+cases=l5 +reset_item=2))

# =============================================================================
# Every case, with E5a-like dual codes of N_d = 20 and N_p = 100
# =============================================================================

$(eval $(call sim_test,comb_all_layout_s5,dv/comb/tb_comb.f,tb_comb,5,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,))
$(eval $(call sim_test,comb_all_full_s6,dv/comb/tb_comb.f,tb_comb,6,sbk_comb,$(COMB_MODEL),,))
$(eval $(call sim_test,comb_all_full_s19,dv/comb/tb_comb.f,tb_comb,19,sbk_comb,$(COMB_MODEL),,))
$(eval $(call sim_test,comb_all_layout_s10,dv/comb/tb_comb.f,tb_comb,10,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,))
$(eval $(call sim_test,comb_all_layout_s17,dv/comb/tb_comb.f,tb_comb,17,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,))

# =============================================================================
# Data and exhaustive modes, and the phase rate of each mode at its largest K
# =============================================================================

$(eval $(call sim_test,comb_modes_layout_s21,dv/comb/tb_comb.f,tb_comb,21,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,+cases=modes))
$(eval $(call sim_test,comb_modes_full_s22,dv/comb/tb_comb.f,tb_comb,22,sbk_comb,$(COMB_MODEL),,+cases=modes))
$(eval $(call sim_test,comb_mode_rate_s23,dv/comb/tb_comb.f,tb_comb,23,sbk_comb,$(COMB_MODEL),,+rate=2))

# =============================================================================
# Data and exhaustive modes at their smallest and largest K, pilot K = 20 on a
# 100-chip code
# =============================================================================

$(eval $(call sim_test,comb_limits_layout_s41,dv/comb/tb_comb.f,tb_comb,41,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,+cases=limits))
$(eval $(call sim_test,comb_limits_layout_s42,dv/comb/tb_comb.f,tb_comb,42,sbk_comb,$(COMB_MODEL),SBK_LAYOUT_SIZE,+cases=limits +stall=60 +gap=30))
$(eval $(call sim_test,comb_limits_full_s43,dv/comb/tb_comb.f,tb_comb,43,sbk_comb,$(COMB_MODEL),,+cases=limits))

