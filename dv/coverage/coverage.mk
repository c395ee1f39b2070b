# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================

COV_TOP_MAKEFILE := $(firstword $(MAKEFILE_LIST))
COV_DIR          := $(BUILD_DIR)/coverage
COV_EXCLUSIONS   := dv/coverage/exclusions.txt
COV_CHECK        := scripts/coverage_check.sh
COV_TIMEOUT      ?= 1200
COV_LINE_TARGET  := 90
COV_BRANCH_TARGET := 90
COV_ERROR_LIMIT  := +verilator+error+limit+20
LCOV             := lcov --rc branch_coverage=1

# C++ files of a model
COV_GROUPS       ?= $(NPROC)

COV_SOURCES      := $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \
                      -o -name '*.f' -o -name '*.cpp' -o -name '*.h' -o -name '*.c' \) 2> /dev/null)

# =============================================================================
# Builds, one per testbench and size
# =============================================================================

# Every test added with sim_test gets a run. Its model is shared by all tests
# of the same file list and size, which differ only in seed and plusargs.
# Defines that only add code, such as the register header glue, are built
# into the shared model. Any other define gets a model of its own.
COV_SHARED_DEFINES := SBK_REG_HEADER
COV_RUNS           := $(SIM_TESTS)

# Cover points of the test plan, bound into the top level
COV_BINDS.tb       := dv/coverage/sbk_cover.sv

cov_own_defines    = $(sort $(filter-out $(COV_SHARED_DEFINES) SBK_LAYOUT_SIZE,$($(1).sim_defines)))
cov_size           = $(if $(filter SBK_LAYOUT_SIZE,$($(1).sim_defines)),layout,full)
cov_build_of       = $(basename $(notdir $($(1).sim_files)))-$(call cov_size,$(1))$(foreach d,$(call cov_own_defines,$(1)),-$(d))

$(foreach r,$(COV_RUNS),$(eval $(r).cov_build := $(call cov_build_of,$(r))))
COV_BUILDS         := $(sort $(foreach r,$(COV_RUNS),$($(r).cov_build)))

# $(call cov_build_vars,BUILD)
define cov_build_vars
$(1).cov_runs    := $(foreach r,$(COV_RUNS),$(if $(filter $(1),$($(r).cov_build)),$(r)))
$(1).cov_files   := $$($$(firstword $$($(1).cov_runs)).sim_files)
$(1).cov_top     := $$($$(firstword $$($(1).cov_runs)).sim_top)
$(1).cov_defines := $$(sort $$(foreach r,$$($(1).cov_runs),$$($$(r).sim_defines)))
$(1).cov_extra   := $$(sort $$(foreach r,$$($(1).cov_runs),$$($$(r).sim_extra))) $$(COV_BINDS.$$($(1).cov_top))
endef

$(foreach b,$(COV_BUILDS),$(eval $(call cov_build_vars,$(b))))

# Top level first, because its models and runs take longest, and the
# receiver before the offload build
COV_TOP_BUILDS     := $(sort $(foreach b,$(COV_BUILDS),$(if $(COV_BINDS.$($(b).cov_top)),$(b))))
COV_BUILD_ORDER    := $(filter tb_rx%,$(COV_TOP_BUILDS)) $(filter-out tb_rx%,$(COV_TOP_BUILDS)) \
                      $(filter-out $(COV_TOP_BUILDS),$(COV_BUILDS))
COV_RUN_ORDER      := $(call long_first,$(foreach b,$(COV_BUILD_ORDER),$($(b).cov_runs)))

COV_BUILD_TARGETS  := $(foreach b,$(COV_BUILD_ORDER),$(COV_DIR)/$(b)/verilator/sim)
COV_TOP_TARGETS    := $(foreach b,$(COV_TOP_BUILDS),$(COV_DIR)/$(b)/verilator/sim)
COV_RUN_TARGETS    := $(foreach r,$(COV_RUN_ORDER),$(COV_DIR)/runs/$(r)/status)

# =============================================================================
# Coverage runs of make ci by machine size
# =============================================================================

# make ci runs every coverage run on a machine of COV_CI_FULL_CORES cores or
# more. A smaller machine cannot end the full set within the 100 minutes of
# a landing, so its make ci runs only the top-level runs of COV_CI_TOP_RUNS
# and the unit runs of the models in COV_CI_UNIT_BUILDS, and checks the same
# targets on them. make coverage always runs every run. Six cores were set
# from an earlier 27,000 processor seconds of make ci. A later full run on
# eight cores took 13,210 s, so fewer cores might do, but no smaller
# machine has run the full set.
COV_CI_FULL_CORES  := 6

# The full-code-space checker's cover_read_held is hit only by the unit
# runs of this model. The other unit models cost about 860 processor
# seconds to compile for 270 seconds of runs and hit no cover point.
COV_CI_UNIT_BUILDS := tb_comb_full-layout
COV_CI_TOP_RUNS    := top_ax_dual_short top_ax_e5a_pilot top_ax_e5a_dual top_ax_l5_pilot_k20 \
                      top_ax_e5a_data top_ax_exhaustive top_ax_full_space_short \
                      top_ax_random_jobs top_ax_window_wrap top_ax_sec_boundary \
                      top_ax_code_slip top_ax_overflow_retry top_ax_reset_midjob \
                      top_ax_isolation_abort top_ax_abort_combiner top_ax_sched_abort \
                      top_ax_interlock_window top_ax_interlock_full_space \
                      top_ax_kill_header_cycle top_ax_priority top_ax_ring_full \
                      top_ax_ring_wrap top_ax_sched_ring_full top_ax_sched_mix \
                      top_rx_dual_short top_rx_reset_capture top_rx_capture_overlap \
                      top_rx_regs_rings

COV_TOP_RUNS       := $(foreach b,$(COV_TOP_BUILDS),$($(b).cov_runs))
$(if $(filter-out $(COV_TOP_RUNS),$(COV_CI_TOP_RUNS)),\
  $(error COV_CI_TOP_RUNS names no top-level coverage run: $(filter-out $(COV_TOP_RUNS),$(COV_CI_TOP_RUNS))))
$(if $(filter-out $(COV_BUILDS),$(COV_CI_UNIT_BUILDS)),\
  $(error COV_CI_UNIT_BUILDS names no coverage model: $(filter-out $(COV_BUILDS),$(COV_CI_UNIT_BUILDS))))

ifeq ($(shell test $(NPROC) -lt $(COV_CI_FULL_CORES) && echo small),small)
COV_CI_RUNS        := $(filter $(COV_CI_TOP_RUNS) $(foreach b,$(COV_CI_UNIT_BUILDS),$($(b).cov_runs)),$(COV_RUNS))
else
COV_CI_RUNS        := $(COV_RUNS)
endif
COV_CI_LEFT_OUT    := $(filter-out $(COV_CI_RUNS),$(COV_RUNS))
COV_CI_BUILDS      := $(foreach b,$(COV_BUILD_ORDER),$(if $(filter $($(b).cov_runs),$(COV_CI_RUNS)),$(b)))
COV_CI_BUILD_TARGETS := $(foreach b,$(COV_CI_BUILDS),$(COV_DIR)/$(b)/verilator/sim)
COV_CI_RUN_TARGETS := $(foreach r,$(filter $(COV_CI_RUNS),$(COV_RUN_ORDER)),$(COV_DIR)/runs/$(r)/status)

# Runs that the report merges and checks
COV_REPORT_RUNS    ?= $(COV_RUNS)

# Runs that fail under Verilator, each listed with its reason. Their data
# is merged when the run left any.
COV_KNOWN_FAILING := $(shell awk '$$1 == "failing" { print $$2 }' $(COV_EXCLUSIONS))
cov_data           = $(if $(filter $(1),$(COV_KNOWN_FAILING)),$$(ls $(COV_DIR)/runs/$(1)/coverage.dat 2> /dev/null),$(COV_DIR)/runs/$(1)/coverage.dat)

# Script checks and formal proofs record no coverage
COV_UNLISTED      = $(filter-out $(COV_RUNS) $(SCRIPT_TESTS) %_numpy,$(TESTS))

# =============================================================================
# Targets
# =============================================================================

.PHONY: coverage coverage-build coverage-run coverage-report coverage-annotate

# Builds and runs share one job server, so the runs of a small model start
# while a top-level model still compiles. A run is repeated only when its
# model is rebuilt.
coverage:
	@$(MAKE) -f $(COV_TOP_MAKEFILE) --no-print-directory -j$(NPROC) coverage-run
	@$(MAKE) -f $(COV_TOP_MAKEFILE) --no-print-directory coverage-report

coverage-build: $(COV_BUILD_TARGETS)

coverage-run: $(COV_BUILD_TARGETS) $(COV_RUN_TARGETS)

# Merge, keep rtl/, apply the exclusions, then the summary. The check fails
# on a run that failed or left no data, on a figure below its target and on
# a cover point never hit, unless the run or point is listed as known.
coverage-report:
	@test -z "$(strip $(COV_UNLISTED))" || \
	  { echo "COVERAGE FAIL tests without a coverage run: $(strip $(COV_UNLISTED))"; exit 1; }
	@mkdir -p $(COV_DIR)
	@cat $(foreach r,$(COV_REPORT_RUNS),$(COV_DIR)/runs/$(r)/status) > /dev/null
	@grep -H . $(foreach r,$(COV_REPORT_RUNS),$(COV_DIR)/runs/$(r)/status) | sed 's|^$(COV_DIR)/runs/||; s|/status:|: |' \
	  > $(COV_DIR)/runs.txt
	@echo "coverage: $(words $(COV_REPORT_RUNS)) of $(words $(COV_RUNS)) runs merged"
	$(VERILATOR)_coverage --write $(COV_DIR)/merged.dat \
	  $(foreach r,$(COV_REPORT_RUNS),$(call cov_data,$(r)))
	$(VERILATOR)_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	$(LCOV) --quiet --extract $(COV_DIR)/merged.info 'rtl/*' -o $(COV_DIR)/rtl.info
	$(LCOV) --quiet --remove $(COV_DIR)/rtl.info \
	  $(shell awk '$$1 == "remove" { print $$2 }' $(COV_EXCLUSIONS)) -o $(COV_DIR)/figures.info
	$(LCOV) --summary $(COV_DIR)/figures.info 2>&1 | tee $(COV_DIR)/summary.txt
	$(VERILATOR)_coverage --filter-type user --report hier $(COV_DIR)/merged.dat > $(COV_DIR)/covers.txt
	$(COV_CHECK) $(COV_DIR) $(COV_EXCLUSIONS) $(COV_LINE_TARGET) $(COV_BRANCH_TARGET)

# Sources with the merged count on every line, for finding the missed code
coverage-annotate:
	@test -f $(COV_DIR)/merged.dat || { echo "coverage-annotate: no merged.dat, run the report first"; exit 1; }
	rm -rf $(COV_DIR)/annotated
	$(VERILATOR)_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat

# The model takes the time at which the build started. Verilator leaves an
# unchanged model alone, and a source edited while the build runs must still
# be newer than the model. The compile is a sub-make, marked with "+" so
# that its jobs share this make's slots.
# $(call cov_build_rule,BUILD)
define cov_build_rule
$(COV_DIR)/$(1)/verilator/sim: $(COV_SOURCES)
	@$(call work_dir,$(COV_DIR)/$(1))
	@touch $(COV_DIR)/$(1)/build.start
	+@start=$$$$(date +%s); \
	cd $(COV_DIR)/$(1) && \
	  $(call timed,time.txt,$(call vlt_build_cmd,$($(1).cov_files),$($(1).cov_top),$($(1).cov_extra),$($(1).cov_defines),.,$(call vlt_cov_flags,$(COV_GROUPS))) \
	  > build.log 2>&1 && \
	  $(call vlt_compile_cmd,.,$($(1).cov_top)) >> build.log 2>&1) || { tail -n 30 build.log; exit 1; }; \
	echo "coverage build $(1): $(words $($(1).cov_runs)) runs, $$$$(( $$$$(date +%s) - start )) s"
	@touch -r $(COV_DIR)/$(1)/build.start $$@
endef

# A failing run still counts, because its lines did execute, and the report
# lists it. Verilator writes no coverage file when it stops at the first
# $error, so the runs get the same error limit as the simulator of record.
# An $error under that limit leaves the exit status at 0, so the log is
# searched for it.
# $(call cov_run_rule,RUN)
define cov_run_rule
$(COV_DIR)/runs/$(1)/status: $(COV_DIR)/$($(1).cov_build)/verilator/sim
	@rm -rf $(COV_DIR)/runs/$(1)
	@$(call work_dir,$(COV_DIR)/runs/$(1))
	@ln -sfn ../../$($(1).cov_build)/verilator $(COV_DIR)/runs/$(1)/verilator
	@status=0; start=$$$$(date +%s); \
	cd $(COV_DIR)/runs/$(1) && \
	$(call timed,time.txt,timeout $(COV_TIMEOUT) $(call vlt_run_cmd,$($(1).sim_seed),$($(1).sim_plusargs) $(COV_ERROR_LIMIT)) \
	  > vsim.log 2>&1) || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then \
	  echo "FAIL timed out after $(COV_TIMEOUT) s" > status; \
	elif [ ! -s coverage.dat ]; then \
	  echo "FAIL no coverage file, simulator exit $$$$status" > status; \
	elif [ $$$$status -ne 0 ]; then \
	  echo "FAIL simulator exit $$$$status" > status; \
	elif ! grep -q '^$(SIM_PASS_MARK)' vsim.log; then \
	  echo "FAIL no '$(SIM_PASS_MARK)' line in the log" > status; \
	elif grep -q '%Error' vsim.log; then \
	  echo "FAIL $$$$(grep -c '%Error' vsim.log) errors in the log" > status; \
	else \
	  echo "PASS" > status; \
	fi; \
	echo "$(1): $$$$(cat status) in $$$$(( $$$$(date +%s) - start )) s"
endef

$(foreach b,$(COV_BUILDS),$(eval $(call cov_build_rule,$(b))))
$(foreach r,$(COV_RUNS),$(eval $(call cov_run_rule,$(r))))
