# =============================================================================
# tests.mk : top-level tests of the receiver and offload builds
# =============================================================================

TOP_TB_AX_F   := dv/tb/tb_ax.f
TOP_TB_RX_F   := dv/tb/tb_rx.f
TOP_TB_MODEL  := dv/model/sbk_model.cpp dv/model/sbk_model_dpi.cpp

# $(call top_test,NAME,BUILD,TEST,SEED,DEFINES,PLUSARGS)
top_test = $(call sim_test,top_$(2)_$(1),$(if $(filter ax,$(2)),$(TOP_TB_AX_F),$(TOP_TB_RX_F)),tb,$(4),sbk_top_$(2),$(TOP_TB_MODEL),$(5),+SBK_TEST=$(3) +SBK_SEED=$(4) $(6))

# =============================================================================
# Per-landing tests at the layout size
# =============================================================================

$(eval $(call top_test,dual_short,ax,dual_short,11,SBK_LAYOUT_SIZE))
$(eval $(call top_test,random_jobs,ax,random_jobs,12,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5a_pilot,ax,e5a_pilot,24,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5a_dual,ax,e5a_dual,25,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sec_boundary,ax,sec_boundary,13,SBK_LAYOUT_SIZE))
$(eval $(call top_test,code_slip,ax,code_slip,14,SBK_LAYOUT_SIZE))
$(eval $(call top_test,window_wrap,ax,window_wrap,15,SBK_LAYOUT_SIZE))
$(eval $(call top_test,overflow_retry,ax,overflow_retry,16,SBK_LAYOUT_SIZE))
$(eval $(call top_test,submit_refusals,ax,submit_refusals,17,SBK_LAYOUT_SIZE))
$(eval $(call top_test,axi_error,ax,axi_error,18,SBK_LAYOUT_SIZE))
$(eval $(call top_test,bin_interval_short,ax,bin_interval,19,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reset_midjob,ax,reset_midjob,20,SBK_LAYOUT_SIZE))
$(eval $(call top_test,short_k,ax,short_k,27,SBK_LAYOUT_SIZE))
$(eval $(call top_test,tie_rule,ax,tie_rule,37,SBK_LAYOUT_SIZE))
$(eval $(call top_test,dual_short,rx,dual_short,21,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reset_capture,rx,reset_capture,22,SBK_LAYOUT_SIZE))
$(eval $(call top_test,joined_capture,rx,joined_capture,26,SBK_LAYOUT_SIZE))
$(eval $(call top_test,submit_refusals,rx,submit_refusals,23,SBK_LAYOUT_SIZE))
$(eval $(call top_test,rewrite_while_queued,ax,rewrite_while_queued,27,SBK_LAYOUT_SIZE))
$(eval $(call top_test,rewrite_while_queued,rx,rewrite_while_queued,28,SBK_LAYOUT_SIZE))
$(eval $(call top_test,retry_order,ax,retry_order,29,SBK_LAYOUT_SIZE))
$(eval $(call top_test,exponent_change,ax,exponent_change,36,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reset_outstanding,ax,reset_outstanding,30,SBK_LAYOUT_SIZE))
$(eval $(call top_test,rewrite_while_queued_s101,rx,rewrite_while_queued,101,SBK_LAYOUT_SIZE))
$(eval $(call top_test,regs_map,ax,regs_map,40,SBK_LAYOUT_SIZE))
$(eval $(call top_test,regs_map,rx,regs_map,41,SBK_LAYOUT_SIZE))
$(eval $(call top_test,regs_rings,rx,regs_rings,42,SBK_LAYOUT_SIZE))
$(eval $(call top_test,regs_ring_error,ax,regs_ring_error,43,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_shares,ax,sched_shares,50,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_priority,ax,sched_priority,51,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_abort,ax,sched_abort,52,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_timeout,ax,sched_timeout,53,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_partition,ax,sched_partition,54,SBK_LAYOUT_SIZE))

# The E5a pilot job on further seeds
E5A_PILOT_SEEDS := 41 42 43 44 45 46 47 48 49 50
$(foreach seed,$(E5A_PILOT_SEEDS),$(eval $(call top_test,e5a_pilot_s$(seed),ax,e5a_pilot,$(seed),SBK_LAYOUT_SIZE)))

# Seed 24: pilot alignment 53 wins at the injected phase and bin, where 77
# was injected. Their K = 8 windows, 10110100 and 01011011, differ in one
# chip up to sign, so the two are not equivalent and no tie is involved.
# Noise of 4.5 sigma against the signal in block 3, the differing chip,
# decides it. At the test's C/N0 such a swap has a probability of 1.3e-4 for
# this job and about 1e-3 averaged over seeds. The record matches the model.
KNOWN_FAILING += top_ax_e5a_pilot

# =============================================================================
# Single-channel, exhaustive and full-code-space jobs at the layout size
# =============================================================================

$(eval $(call top_test,l5_pilot_k20,ax,l5_pilot_k20,41,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5a_pilot_k20,ax,e5a_pilot_k20,42,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5a_data,ax,e5a_data,43,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5b_data,ax,e5b_data,44,SBK_LAYOUT_SIZE))
$(eval $(call top_test,exhaustive,ax,exhaustive,45,SBK_LAYOUT_SIZE))
$(eval $(call top_test,full_space_short,ax,full_space_short,46,SBK_LAYOUT_SIZE))
$(eval $(call top_test,cold_start_short,ax,cold_start,47,SBK_LAYOUT_SIZE,+SBK_TRIALS=4 +SBK_ENGINE_TRIALS=1 +SBK_BINS=5))
$(eval $(call top_test,full_space_long,ax,full_space_long,48,SBK_LAYOUT_SIZE))
$(eval $(call top_test,full_space_joined,rx,full_space_joined,49,SBK_LAYOUT_SIZE))

# False alarms of use case 2, four exhaustive K = 6 jobs of 16 bins on noise only
$(eval $(call top_test,false_alarm,ax,false_alarm,60,SBK_LAYOUT_SIZE))

# The scheduler does not yet accept mode 4 or pass B and the both bit in the
# slot command, so these jobs are refused with BAD_MODE.
KNOWN_FAILING += top_ax_full_space_long top_rx_full_space_joined


# =============================================================================
# Acceptance tests at full size, with SBK_ACCEPTANCE=1
# =============================================================================

# A full use-case-1 job takes millions of core cycles, so these stay out of
# the per-landing run.
ifeq ($(SBK_ACCEPTANCE),1)
TEST_TIMEOUT := 14400
$(eval $(call top_test,dual_full,ax,dual_full,31,))
$(eval $(call top_test,bin_interval,ax,bin_interval,32,))
$(eval $(call top_test,sec_boundary_full,ax,sec_boundary,33,))
$(eval $(call top_test,code_slip_full,ax,code_slip,34,))
$(eval $(call top_test,dual_short_full,rx,dual_short,35,))
$(eval $(call top_test,cold_start_engine,ax,cold_start,51,,+SBK_TRIALS=4 +SBK_ENGINE_TRIALS=4))
$(eval $(call top_test,cold_start_model,ax,cold_start,52,,+SBK_TRIALS=100 +SBK_ENGINE_TRIALS=0))
$(eval $(call top_test,false_alarm_full,ax,false_alarm,61,,+SBK_JOBS=4 +SBK_BINS=8))
endif
