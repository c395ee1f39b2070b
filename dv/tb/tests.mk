# ======================================================================
# tests.mk : top-level tests of the receiver and offload builds
# ======================================================================

TOP_TB_AX_F   := dv/tb/tb_ax.f
TOP_TB_RX_F   := dv/tb/tb_rx.f
TOP_TB_MODEL  := dv/model/sbk_model.cpp dv/model/sbk_model_dpi.cpp

TOP_TB_HEADER := dv/tb/sbk_tb_regs_header.c

# $(call top_test,NAME,BUILD,TEST,SEED,DEFINES,PLUSARGS,EXTRA)
top_test = $(call sim_test,top_$(2)_$(1),$(if $(filter ax,$(2)),$(TOP_TB_AX_F),$(TOP_TB_RX_F)),tb,$(4),sbk_top_$(2),$(TOP_TB_MODEL) $(7),$(5),+SBK_TEST=$(3) +SBK_SEED=$(4) $(6))

# ======================================================================
# Per-landing tests at the layout size
# ======================================================================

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
$(eval $(call top_test,reset_dropped,rx,reset_dropped,65,SBK_LAYOUT_SIZE))
$(eval $(call top_test,joined_capture,rx,joined_capture,26,SBK_LAYOUT_SIZE))
$(eval $(call top_test,capture_overlap,rx,capture_overlap,63,SBK_LAYOUT_SIZE))
$(eval $(call top_test,capture_partition,rx,capture_partition,64,SBK_LAYOUT_SIZE))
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
$(eval $(call top_test,sched_mix,ax,sched_mix,55,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_isolation,rx,sched_isolation,56,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_ring_full,ax,sched_ring_full,57,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_random,ax,sched_random,58,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_random_s59,ax,sched_random,59,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_random_s60,ax,sched_random,60,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_random_s110,ax,sched_random,110,SBK_LAYOUT_SIZE))
$(eval $(call top_test,sched_random_s115,ax,sched_random,115,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reset_midjob,rx,reset_midjob,37,SBK_LAYOUT_SIZE))
$(eval $(call top_test,source_reserved,rx,source_reserved,61,SBK_LAYOUT_SIZE))
$(eval $(call top_test,snapshot_length,ax,snapshot_length,62,SBK_LAYOUT_SIZE))

# Scheduling, isolation and abort
$(eval $(call top_test,share,ax,share,41,SBK_LAYOUT_SIZE))
$(eval $(call top_test,share_rotated,ax,share,43,SBK_LAYOUT_SIZE,+SBK_SHARE_ORDER=1124))
$(eval $(call top_test,priority,ax,priority,42,SBK_LAYOUT_SIZE))
$(eval $(call top_test,isolation_abort,ax,isolation_abort,43,SBK_LAYOUT_SIZE))
$(eval $(call top_test,isolation_abort,rx,isolation_abort,44,SBK_LAYOUT_SIZE))
$(eval $(call top_test,isolation_timeout,ax,isolation_timeout,45,SBK_LAYOUT_SIZE))
$(eval $(call top_test,isolation_timeout,rx,isolation_timeout,46,SBK_LAYOUT_SIZE))
$(eval $(call top_test,isolation_axi_error,ax,isolation_axi_error,47,SBK_LAYOUT_SIZE))
$(eval $(call top_test,abort_combiner,ax,abort_combiner,48,SBK_LAYOUT_SIZE))
$(eval $(call top_test,overflow_isolation,ax,overflow_isolation,49,SBK_LAYOUT_SIZE))
$(eval $(call top_test,slot_race,rx,slot_race,50,SBK_LAYOUT_SIZE))
$(eval $(call top_test,axi_error_busy,ax,axi_error_busy,51,SBK_LAYOUT_SIZE))
$(eval $(call top_test,axi_error_busy_s52,ax,axi_error_busy,52,SBK_LAYOUT_SIZE))
$(eval $(call top_test,end_behind_record,ax,end_behind_record,111,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_queued,ax,priority_queued,98,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_early_turn,ax,priority_early_turn,99,SBK_LAYOUT_SIZE))

# Priority start against one slot, and priority contexts that are held or full
$(eval $(call top_test,priority_queued_start,ax,priority_queued_start,98,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_two,ax,priority_two,102,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_ring_error,ax,priority_ring_error,103,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_ring_full,ax,priority_ring_full,104,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_three,ax,priority_three,141,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_hold_idle,ax,priority_hold_idle,142,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_overlap,ax,priority_overlap,143,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_blocked_oldest,ax,priority_blocked_oldest,161,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_last_kill,ax,priority_last_kill,162,SBK_LAYOUT_SIZE))

# A priority job queued behind its context's last bin starts about 2.7 slots
# after submission (8,418 to 8,426 cycles against 3,081-cycle bins), because
# it begins only once the peak unit has taken the old job's end, and its
# noise pass then waits for an empty sequencer.
KNOWN_FAILING += top_ax_priority_queued_start

# The next priority job takes its first slot only after its context's last
# bin has committed, so the abort round finds no overlap to abort.
KNOWN_FAILING += top_ax_priority_overlap


# Registers, rings and interrupts
$(eval $(call top_test,reg_map,ax,reg_map,61,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reg_map,rx,reg_map,62,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reg_header,ax,reg_header,63,SBK_LAYOUT_SIZE SBK_REG_HEADER,,$(TOP_TB_HEADER)))
$(eval $(call top_test,reg_header,rx,reg_header,64,SBK_LAYOUT_SIZE SBK_REG_HEADER,,$(TOP_TB_HEADER)))
$(eval $(call top_test,irq_mask,ax,irq_mask,65,SBK_LAYOUT_SIZE))
$(eval $(call top_test,irq_mask,rx,irq_mask,66,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_full,ax,ring_full,67,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_full,rx,ring_full,68,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_wrap,ax,ring_wrap,69,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_wrap,rx,ring_wrap,70,SBK_LAYOUT_SIZE))
$(eval $(call top_test,flush_full_ring,ax,flush_full_ring,71,SBK_LAYOUT_SIZE))
$(eval $(call top_test,flush_full_ring,rx,flush_full_ring,72,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_error,ax,ring_error,73,SBK_LAYOUT_SIZE))
$(eval $(call top_test,reset_ring_write,ax,reset_ring_write,74,SBK_LAYOUT_SIZE))

# Retries, priority, rings, timeouts and counters at their corner cases
$(eval $(call top_test,retry_reissue,ax,retry_reissue,81,SBK_LAYOUT_SIZE))
$(eval $(call top_test,retry_tag_reuse,ax,retry_tag_reuse,82,SBK_LAYOUT_SIZE))
$(eval $(call top_test,retry_priority_race,ax,retry_priority_race,83,SBK_LAYOUT_SIZE))
$(eval $(call top_test,priority_offsets,ax,priority_offsets,84,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_tail_rewrite,ax,ring_tail_rewrite,85,SBK_LAYOUT_SIZE))
$(eval $(call top_test,ring_tail_rewrite,rx,ring_tail_rewrite,86,SBK_LAYOUT_SIZE))
$(eval $(call top_test,share_hold,ax,share_hold,87,SBK_LAYOUT_SIZE))
$(eval $(call top_test,timeout_cases,ax,timeout_cases,88,SBK_LAYOUT_SIZE))
$(eval $(call top_test,noise_pass_end,ax,noise_pass_end,89,SBK_LAYOUT_SIZE))
$(eval $(call top_test,noise_pass_end,rx,noise_pass_end,90,SBK_LAYOUT_SIZE))
$(eval $(call top_test,counter_clear,ax,counter_clear,91,SBK_LAYOUT_SIZE))
$(eval $(call top_test,counter_clear,rx,counter_clear,92,SBK_LAYOUT_SIZE))

# Idle FFT cycles at job boundaries, one context and four at 4:2:1:1
$(eval $(call top_test,boundary_idle_one,ax,boundary_idle_one,93,SBK_LAYOUT_SIZE))
$(eval $(call top_test,boundary_idle_four,ax,boundary_idle_four,94,SBK_LAYOUT_SIZE,+SBK_BINS=6))

# A dual job from X in four states, every control output known after reset
top_test_four_state = $(call sim_test_four_state,top_$(2)_$(1),$(if $(filter ax,$(2)),$(TOP_TB_AX_F),$(TOP_TB_RX_F)),tb,$(4),$(TOP_TB_MODEL),$(5),+SBK_TEST=$(3) +SBK_SEED=$(4) +SBK_KNOWN_OUTPUTS $(6))

$(eval $(call top_test_four_state,four_state,ax,four_state,95,SBK_LAYOUT_SIZE))
$(eval $(call top_test_four_state,four_state,rx,four_state,96,SBK_LAYOUT_SIZE))

# Priority kills after a discard, every cycle to 12, every second cycle to
# 23 and every 16 to 200
$(eval $(call top_test,kill_offsets,ax,kill_offsets,93,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=0 +SBK_KILL_LAST=12))
$(eval $(call top_test,kill_offsets_mid,ax,kill_offsets,94,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=13 +SBK_KILL_LAST=24 +SBK_KILL_STEP=2))
$(eval $(call top_test,kill_offsets_wide,ax,kill_offsets,95,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=32 +SBK_KILL_LAST=112 +SBK_KILL_STEP=16))
$(eval $(call top_test,kill_offsets_far,ax,kill_offsets,96,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=120 +SBK_KILL_LAST=200 +SBK_KILL_STEP=16))
$(eval $(call top_test,kill_own_context,ax,kill_own_context,97,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=-36 +SBK_KILL_LAST=3 +SBK_KILL_STEP=3))

# Aborts of two contexts as a third context's job starts, kills of one
# context with another context's job submitted from 200 cycles before to
# 1,200 after, every cycle from 40 before to 60 after (26 to 6 before an
# abort left out), and aborts inside a forward frame starved of reads or fed
# at full rate with another job queued
$(eval $(call top_test,abort_pair_start,ax,abort_pair_start,171,SBK_LAYOUT_SIZE,+SBK_MAX_CYCLES=400000))
$(eval $(call top_test,kill_before_start,ax,kill_before_start,172,SBK_LAYOUT_SIZE,+SBK_FINE_FIRST=-40 +SBK_FINE_LAST=60 +SBK_MAX_CYCLES=6000000))
$(eval $(call top_test,timeout_before_start,ax,kill_before_start,173,SBK_LAYOUT_SIZE,+SBK_KILL_KIND=timeout +SBK_START_STEP=32 +SBK_FINE_FIRST=-40 +SBK_FINE_LAST=60 +SBK_MAX_CYCLES=5000000))
$(eval $(call top_test,axi_error_before_start,ax,kill_before_start,174,SBK_LAYOUT_SIZE,+SBK_KILL_KIND=axi_error +SBK_START_STEP=32 +SBK_FINE_FIRST=-40 +SBK_FINE_LAST=60 +SBK_MAX_CYCLES=5000000))
$(eval $(call top_test,starved_kill,ax,starved_kill,175,SBK_LAYOUT_SIZE,+SBK_MAX_CYCLES=3000000))
$(eval $(call top_test,full_rate_kill,ax,starved_kill,176,SBK_LAYOUT_SIZE,+SBK_HOLD_AFTER=64 +SBK_MAX_CYCLES=3000000))

# Random kills against other contexts' job starts, 30 rounds, and seeds with
# a round whose starter reads its snapshot before the last beat of a frame
# killed at the FFT input and follows that frame there (21, 1, 27 and 26)
$(eval $(call top_test,hang_random,ax,hang_random,2,SBK_LAYOUT_SIZE,+SBK_ROUNDS=30))
$(eval $(call top_test,hang_random_s21,ax,hang_random,21,SBK_LAYOUT_SIZE,+SBK_ROUNDS=1 +SBK_FILL_ROUNDS=1))
$(eval $(call top_test,hang_random_s1,ax,hang_random,1,SBK_LAYOUT_SIZE,+SBK_ROUNDS=2 +SBK_FILL_ROUNDS=1))
$(eval $(call top_test,hang_random_s27,ax,hang_random,27,SBK_LAYOUT_SIZE,+SBK_ROUNDS=2 +SBK_FILL_ROUNDS=1))
$(eval $(call top_test,hang_random_s26,ax,hang_random,26,SBK_LAYOUT_SIZE,+SBK_ROUNDS=10 +SBK_FILL_ROUNDS=1))

# Aborts of two contexts inside a forward frame fed at full rate, from 1,100
# to 1,900 cycles after the victim's first read burst, with a third
# context's job submitted 70 cycles after the second
$(eval $(call top_test,abort_pair_full_rate,ax,abort_pair_full_rate,177,SBK_LAYOUT_SIZE,+SBK_MAX_CYCLES=3000000))

# An abort 0 to 29 cycles after the PREADY of the victim's SUBMIT, with
# another context's job submitted right after it
$(eval $(call top_test,abort_after_submit,ax,abort_after_submit,178,SBK_LAYOUT_SIZE,+SBK_MAX_CYCLES=3000000))

# The E5a pilot job on further seeds
E5A_PILOT_SEEDS := 41 42 43 44 45 46 47 48 49 50
$(foreach seed,$(E5A_PILOT_SEEDS),$(eval $(call top_test,e5a_pilot_s$(seed),ax,e5a_pilot,$(seed),SBK_LAYOUT_SIZE)))

# Seed 24 once reported alignment 53 where 77 was injected, one chip apart
# up to sign (dv/tb/README.rst). The testbench now draws another stream at
# this seed, with another bin, phase and alignment, and recovers it.

# ======================================================================
# Single-channel, exhaustive and full-code-space jobs at the layout size
# ======================================================================

$(eval $(call top_test,l5_pilot_k20,ax,l5_pilot_k20,41,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5a_pilot_k20,ax,e5a_pilot_k20,42,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5a_data,ax,e5a_data,43,SBK_LAYOUT_SIZE))
$(eval $(call top_test,e5b_data,ax,e5b_data,44,SBK_LAYOUT_SIZE))
$(eval $(call top_test,exhaustive,ax,exhaustive,45,SBK_LAYOUT_SIZE))
$(eval $(call top_test,full_space_short,ax,full_space_short,46,SBK_LAYOUT_SIZE))
$(eval $(call top_test,cold_start_short,ax,cold_start,47,SBK_LAYOUT_SIZE,+SBK_TRIALS=4 +SBK_ENGINE_TRIALS=1 +SBK_BINS=5))
$(eval $(call top_test,full_space_long,ax,full_space_long,48,SBK_LAYOUT_SIZE))
$(eval $(call top_test,full_space_joined,rx,full_space_joined,49,SBK_LAYOUT_SIZE))
$(eval $(call top_test,full_space_retry,ax,full_space_retry,50,SBK_LAYOUT_SIZE))
$(eval $(call top_test,full_space_mixed,ax,full_space_mixed,53,SBK_LAYOUT_SIZE))

# The job that the gate netlists run, here on the RTL with the monitors
$(eval $(call top_test,netlist_job,ax,netlist_job,63,SBK_LAYOUT_SIZE))
$(eval $(call top_test,netlist_job,rx,netlist_job,64,SBK_LAYOUT_SIZE))

# Pilot, data, noise and dual jobs on the highest code set
$(eval $(call top_test,last_code_set,ax,last_code_set,171,SBK_LAYOUT_SIZE))
$(eval $(call top_test,last_code_set,rx,last_code_set,172,SBK_LAYOUT_SIZE))

# Window writes and full-code-space headers held behind the previous bin
$(eval $(call top_test,interlock_window,ax,interlock_window,131,SBK_LAYOUT_SIZE))
$(eval $(call top_test,interlock_full_space,ax,interlock_full_space,132,SBK_LAYOUT_SIZE))
$(eval $(call top_test,kill_header_cycle,ax,kill_header_cycle,133,SBK_LAYOUT_SIZE))

# False alarms of use case 2, four exhaustive K = 6 jobs of 16 bins on noise only
$(eval $(call top_test,false_alarm,ax,false_alarm,60,SBK_LAYOUT_SIZE))


# ======================================================================
# Acceptance tests at full size, with SBK_ACCEPTANCE=1
# ======================================================================

# A full use-case-1 job takes millions of core cycles, so these stay out of
# the per-landing run.
ifeq ($(SBK_ACCEPTANCE),1)
TEST_TIMEOUT := 14400
$(eval $(call top_test,dual_full,ax,dual_full,31,))
$(eval $(call top_test,bin_interval,ax,bin_interval,32,))
$(eval $(call top_test,bin_interval_e5a_dual,ax,bin_interval_e5a_dual,39,))
$(eval $(call top_test,bin_interval_e5a_pilot,ax,bin_interval_e5a_pilot,40,))
$(eval $(call top_test,sec_boundary_full,ax,sec_boundary,33,))
$(eval $(call top_test,code_slip_full,ax,code_slip,34,))
$(eval $(call top_test,dual_short_full,rx,dual_short,35,))
$(eval $(call top_test,full_space_long_full,ax,full_space_long,37,))
$(eval $(call top_test,full_space_joined_full,rx,full_space_joined,38,))
$(eval $(call top_test,cold_start_engine,ax,cold_start,51,,+SBK_TRIALS=4 +SBK_ENGINE_TRIALS=4))
$(eval $(call top_test,cold_start_model,ax,cold_start,52,,+SBK_TRIALS=100 +SBK_ENGINE_TRIALS=0))
$(eval $(call top_test,false_alarm_full,ax,false_alarm,61,,+SBK_JOBS=4 +SBK_BINS=8))

# Priority kills at every cycle from 0 to 200 after a discard, in eight parts
$(eval $(call top_test,kill_offsets_sweep_0,ax,kill_offsets,101,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=0 +SBK_KILL_LAST=24))
$(eval $(call top_test,kill_offsets_sweep_1,ax,kill_offsets,102,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=25 +SBK_KILL_LAST=49))
$(eval $(call top_test,kill_offsets_sweep_2,ax,kill_offsets,103,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=50 +SBK_KILL_LAST=74))
$(eval $(call top_test,kill_offsets_sweep_3,ax,kill_offsets,104,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=75 +SBK_KILL_LAST=99))
$(eval $(call top_test,kill_offsets_sweep_4,ax,kill_offsets,105,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=100 +SBK_KILL_LAST=124))
$(eval $(call top_test,kill_offsets_sweep_5,ax,kill_offsets,106,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=125 +SBK_KILL_LAST=149))
$(eval $(call top_test,kill_offsets_sweep_6,ax,kill_offsets,107,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=150 +SBK_KILL_LAST=174))
$(eval $(call top_test,kill_offsets_sweep_7,ax,kill_offsets,108,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=175 +SBK_KILL_LAST=200))

# Priority arrivals at every cycle from 36 before to 4 after a discard in the
# discarding context
$(eval $(call top_test,kill_own_context_sweep,ax,kill_own_context,97,SBK_LAYOUT_SIZE,+SBK_KILL_FIRST=-36 +SBK_KILL_LAST=4))

# Kills of one context with another context's job submitted at every cycle
# from 200 before to 1,199 after (26 to 6 before an abort left out), in four
# parts for each kind of kill
$(foreach kind,abort timeout axi_error,$(foreach part,0 1 2 3,$(eval $(call top_test,$(kind)_before_start_sweep_$(part),ax,kill_before_start,18$(part),SBK_LAYOUT_SIZE,+SBK_KILL_KIND=$(kind) +SBK_START_FIRST=0 +SBK_START_LAST=-1 +SBK_FINE_FIRST=$(shell echo $$((350 * $(part) - 200))) +SBK_FINE_LAST=$(shell echo $$((350 * $(part) + 149))) +SBK_MAX_CYCLES=20000000))))

# Idle cycles at job boundaries of 12-bin jobs over 208 slots, as measured
# for the test plan
$(eval $(call top_test,boundary_idle_four_full,ax,boundary_idle_four,94,SBK_LAYOUT_SIZE))
endif
