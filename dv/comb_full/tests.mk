# =============================================================================
# tests.mk : full-code-space combiner path against its reference
# =============================================================================

FULL_SPACE_MODEL := dv/model/sbk_model.cpp dv/model/sbk_model_dpi.cpp

$(eval $(call sim_test,comb_full_space_layout_s41,dv/comb_full/tb_comb_full.f,tb_comb_full,41,sbk_comb,$(FULL_SPACE_MODEL),SBK_LAYOUT_SIZE,))
$(eval $(call sim_test,comb_full_space_stall_s42,dv/comb_full/tb_comb_full.f,tb_comb_full,42,sbk_comb,$(FULL_SPACE_MODEL),SBK_LAYOUT_SIZE,+gap=40 +stall=70))
$(eval $(call sim_test,comb_full_space_full_s43,dv/comb_full/tb_comb_full.f,tb_comb_full,43,sbk_comb,$(FULL_SPACE_MODEL),,))
