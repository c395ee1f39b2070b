# =============================================================================
# tests.mk : RAM wrapper tests
# =============================================================================

$(eval $(call sim_test,ram_wrappers_s1,dv/macros/ram_tb.f,sbk_ram_tb,1,sbk_ram_sp sbk_ram_tp))
$(eval $(call sim_test,ram_wrappers_s2,dv/macros/ram_tb.f,sbk_ram_tb,2,sbk_ram_sp sbk_ram_tp))
