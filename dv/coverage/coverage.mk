# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COV_TOP_MAKEFILE := $(firstword $(MAKEFILE_LIST))
COV_DIR          := $(BUILD_DIR)/coverage
COV_REPORT       := scripts/coverage_report.py
COV_EXCLUSIONS   := dv/coverage/exclusions.txt
COV_TIMEOUT      ?= 1200
COV_BUILD_JOBS   ?= 3
COV_TARGET       ?= 90
COV_ERROR_LIMIT  := +verilator+error+limit+20

COV_SOURCES      := $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \
                      -o -name '*.f' -o -name '*.cpp' -o -name '*.h' \) 2> /dev/null)

# =============================================================================
# Builds: file list, top, extra sources and defines
# =============================================================================

# One Verilator model serves every run of the same testbench and size,
# because the runs differ only in seed and plusargs.
COV_BUILDS       := top_ax_layout top_rx_layout fft_full fft_layout \
                    comb_full comb_layout comb_space_full comb_space_layout ram

top_ax_layout.cov := dv/tb/tb_ax.f     tb       $(TOP_TB_MODEL) SBK_LAYOUT_SIZE
top_rx_layout.cov := dv/tb/tb_rx.f     tb       $(TOP_TB_MODEL) SBK_LAYOUT_SIZE
fft_full.cov      := dv/fft/tb_fft.f   tb_fft   $(FFT_MODEL)
fft_layout.cov    := dv/fft/tb_fft.f   tb_fft   $(FFT_MODEL)    SBK_LAYOUT_SIZE
comb_full.cov     := dv/comb/tb_comb.f tb_comb  $(COMB_MODEL)
comb_layout.cov   := dv/comb/tb_comb.f tb_comb  $(COMB_MODEL)   SBK_LAYOUT_SIZE
comb_space_full.cov   := dv/comb_full/tb_comb_full.f tb_comb_full $(FULL_SPACE_MODEL)
comb_space_layout.cov := dv/comb_full/tb_comb_full.f tb_comb_full $(FULL_SPACE_MODEL) SBK_LAYOUT_SIZE
ram.cov           := dv/macros/ram_tb.f sbk_ram_tb

cov_files         = $(word 1,$($(1).cov))
cov_top           = $(word 2,$($(1).cov))
cov_extra         = $(filter %.cpp,$($(1).cov))
cov_defines       = $(filter SBK_%,$($(1).cov))

# =============================================================================
# Runs: build, seed and plusargs, as in the test fragments
# =============================================================================

COV_RUNS         :=

# $(call cov_run,NAME,BUILD,SEED,PLUSARGS)
define cov_run
COV_RUNS += $(1)
$(1).run := $(2) $(3) $(4)
endef

# $(call cov_top_run,NAME,BUILD,TEST,SEED)
cov_top_run = $(call cov_run,top_$(2)_$(1),top_$(2)_layout,$(4),+SBK_TEST=$(3) +SBK_SEED=$(4))

# RAM wrappers on every macro kind
$(eval $(call cov_run,ram_wrappers_s1,ram,1,))
$(eval $(call cov_run,ram_wrappers_s2,ram,2,))

# Top level, per-landing set
$(eval $(call cov_top_run,dual_short,ax,dual_short,11))
$(eval $(call cov_top_run,random_jobs,ax,random_jobs,12))
$(eval $(call cov_top_run,e5a_pilot,ax,e5a_pilot,24))
$(eval $(call cov_top_run,e5a_dual,ax,e5a_dual,25))
$(eval $(call cov_top_run,sec_boundary,ax,sec_boundary,13))
$(eval $(call cov_top_run,code_slip,ax,code_slip,14))
$(eval $(call cov_top_run,window_wrap,ax,window_wrap,15))
$(eval $(call cov_top_run,overflow_retry,ax,overflow_retry,16))
$(eval $(call cov_top_run,submit_refusals,ax,submit_refusals,17))
$(eval $(call cov_top_run,axi_error,ax,axi_error,18))
$(eval $(call cov_top_run,bin_interval_short,ax,bin_interval,19))
$(eval $(call cov_top_run,reset_midjob,ax,reset_midjob,20))
$(eval $(call cov_top_run,dual_short,rx,dual_short,21))
$(eval $(call cov_top_run,reset_capture,rx,reset_capture,22))
$(eval $(call cov_top_run,joined_capture,rx,joined_capture,26))
$(eval $(call cov_top_run,submit_refusals,rx,submit_refusals,23))
$(eval $(call cov_top_run,rewrite_while_queued,ax,rewrite_while_queued,27))
$(eval $(call cov_top_run,rewrite_while_queued,rx,rewrite_while_queued,28))
$(eval $(call cov_top_run,retry_order,ax,retry_order,29))
$(eval $(call cov_top_run,exponent_change,ax,exponent_change,36))
$(eval $(call cov_top_run,reset_outstanding,ax,reset_outstanding,30))
$(eval $(call cov_top_run,rewrite_while_queued_s101,rx,rewrite_while_queued,101))
$(eval $(call cov_top_run,regs_map,ax,regs_map,40))
$(eval $(call cov_top_run,regs_map,rx,regs_map,41))
$(eval $(call cov_top_run,regs_rings,rx,regs_rings,42))
$(eval $(call cov_top_run,regs_ring_error,ax,regs_ring_error,43))
$(eval $(call cov_top_run,full_space_long,ax,full_space_long,48))
$(eval $(call cov_top_run,full_space_joined,rx,full_space_joined,49))
$(eval $(call cov_top_run,full_space_retry,ax,full_space_retry,50))
$(eval $(call cov_top_run,full_space_mixed,ax,full_space_mixed,53))

# FFT unit
$(eval $(call cov_run,fft_full_s1,fft_full,1,+frames=16))
$(eval $(call cov_run,fft_full_s2,fft_full,2,+frames=16 +stall=60 +gap=20))
$(eval $(call cov_run,fft_layout_s3,fft_layout,3,+frames=40))
$(eval $(call cov_run,fft_layout_s4,fft_layout,4,+frames=40 +stall=0 +gap=0))
$(eval $(call cov_run,fft_reset_layout_s5,fft_layout,5,+frames=12 +reset_at=5))
$(eval $(call cov_run,fft_reset_full_s6,fft_full,6,+frames=8 +reset_at=2))
$(eval $(call cov_run,fft_saturate_layout_s8,fft_layout,8,+frames=8 +lone_sum))

# Combiner unit
$(eval $(call cov_run,comb_layout_s1,comb_layout,1,+cases=l5))
$(eval $(call cov_run,comb_layout_s2,comb_layout,2,+cases=l5 +stall=60 +gap=30))
$(eval $(call cov_run,comb_full_s3,comb_full,3,+cases=l5))
$(eval $(call cov_run,comb_rate_s4,comb_full,4,+rate=1))
$(eval $(call cov_run,comb_directed_full_s1,comb_full,1,+cases=directed))
$(eval $(call cov_run,comb_reset_layout_s7,comb_layout,7,+cases=l5 +reset_item=2))
$(eval $(call cov_run,comb_all_layout_s5,comb_layout,5,))
$(eval $(call cov_run,comb_all_full_s6,comb_full,6,))
$(eval $(call cov_run,comb_all_full_s19,comb_full,19,))
$(eval $(call cov_run,comb_all_layout_s10,comb_layout,10,))
$(eval $(call cov_run,comb_all_layout_s17,comb_layout,17,))

# Full-code-space path of the combiner
$(eval $(call cov_run,comb_full_space_layout_s41,comb_space_layout,41,))
$(eval $(call cov_run,comb_full_space_stall_s42,comb_space_layout,42,+gap=40 +stall=70))
$(eval $(call cov_run,comb_full_space_full_s43,comb_space_full,43,))

# Every simulation test of the suite must have its run here. Script checks
# and formal proofs record no coverage, so they are left out by name.
COV_SCRIPT_TESTS := %_numpy formal_%
COV_UNLISTED      = $(filter-out $(COV_RUNS) $(COV_SCRIPT_TESTS),$(TESTS))

run_build         = $(word 1,$($(1).run))
run_seed          = $(word 2,$($(1).run))
run_plusargs      = $(wordlist 3,$(words $($(1).run)),$($(1).run))

# =============================================================================
# Targets
# =============================================================================

.PHONY: coverage coverage-build coverage-run coverage-report coverage-annotate

# Few models are built at once, because each compiles on every core and the
# top-level models take several gigabytes. The runs then go in parallel. A
# run is repeated only when its model is rebuilt.
coverage:
	@$(MAKE) -f $(COV_TOP_MAKEFILE) --no-print-directory -j$(COV_BUILD_JOBS) coverage-build
	@$(MAKE) -f $(COV_TOP_MAKEFILE) --no-print-directory -j$(NPROC) coverage-run
	@$(MAKE) -f $(COV_TOP_MAKEFILE) --no-print-directory coverage-report

coverage-build: $(foreach b,$(COV_BUILDS),$(COV_DIR)/$(b)/verilator/sim)

coverage-run: $(foreach r,$(COV_RUNS),$(COV_DIR)/runs/$(r)/status)

# The report fails on a run whose coverage file is missing, so it can be
# started alone only after every run has finished.
coverage-report:
	@mkdir -p $(COV_DIR)
	@test -z "$(strip $(COV_UNLISTED))" || \
	  { echo "COVERAGE FAIL tests without a coverage run: $(strip $(COV_UNLISTED))"; exit 1; }
	python3 $(COV_REPORT) \
	  --rtl rtl \
	  --exclusions $(COV_EXCLUSIONS) \
	  --target $(COV_TARGET) \
	  --merged $(COV_DIR)/merged.dat \
	  --missed $(COV_DIR)/missed.txt \
	  $(foreach r,$(COV_RUNS),--run $(r)=$(COV_DIR)/runs/$(r)) \
	  | tee $(COV_DIR)/report.txt

# Sources with the merged count on every line, for finding the missed code
coverage-annotate:
	@test -f $(COV_DIR)/merged.dat || { echo "coverage-annotate: no merged.dat, run the report first"; exit 1; }
	rm -rf $(COV_DIR)/annotated
	$(VERILATOR)_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat

# The model takes the time at which the build started. Verilator leaves an
# unchanged model alone, and a source edited while the build runs must still
# be newer than the model.
# $(call cov_build_rule,BUILD)
define cov_build_rule
$(COV_DIR)/$(1)/verilator/sim: $(COV_SOURCES)
	@$(call work_dir,$(COV_DIR)/$(1))
	@touch $(COV_DIR)/$(1)/build.start
	cd $(COV_DIR)/$(1) && \
	  $(call vlt_build_cmd,$(call cov_files,$(1)),$(call cov_top,$(1)),$(call cov_extra,$(1)),$(call cov_defines,$(1)),.) \
	  > build.log 2>&1 || { tail -n 30 $(COV_DIR)/$(1)/build.log; exit 1; }
	@touch -r $(COV_DIR)/$(1)/build.start $$@
endef

# A failing run still counts, because its lines did execute. Verilator
# writes no coverage file when it stops at the first $error, so the runs get
# the same error limit as the simulator of record. The status is kept beside
# the coverage file and printed by the report.
# $(call cov_run_rule,RUN)
define cov_run_rule
$(COV_DIR)/runs/$(1)/status: $(COV_DIR)/$(call run_build,$(1))/verilator/sim
	@rm -rf $(COV_DIR)/runs/$(1)
	@$(call work_dir,$(COV_DIR)/runs/$(1))
	@ln -sfn ../../$(call run_build,$(1))/verilator $(COV_DIR)/runs/$(1)/verilator
	@status=0; \
	cd $(COV_DIR)/runs/$(1) && \
	timeout $(COV_TIMEOUT) $(call vlt_run_cmd,$(call run_seed,$(1)),$(call run_plusargs,$(1)) $(COV_ERROR_LIMIT)) \
	  > vsim.log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then \
	  echo "FAIL timed out after $(COV_TIMEOUT) s" > status; \
	elif [ $$$$status -ne 0 ]; then \
	  echo "FAIL simulator exit $$$$status" > status; \
	elif ! grep -q '^$(SIM_PASS_MARK)' vsim.log; then \
	  echo "FAIL no '$(SIM_PASS_MARK)' line in the log" > status; \
	else \
	  echo "PASS" > status; \
	fi; \
	echo "$(1): $$$$(cat status)"
endef

$(foreach b,$(COV_BUILDS),$(eval $(call cov_build_rule,$(b))))
$(foreach r,$(COV_RUNS),$(eval $(call cov_run_rule,$(r))))
