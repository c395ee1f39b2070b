# =============================================================================
# Makefile : lint, elaboration, tests and synthesis of Springbok-ACQ
# =============================================================================

SHELL            := /bin/bash
.SHELLFLAGS      := -o pipefail -c
.DEFAULT_GOAL    := all
MAKEFLAGS        += --no-builtin-rules

include tools/tools.mk

# =============================================================================
# Shipped builds: name, file list and top
# =============================================================================

BUILDS           := rx ax
rx.files         := rtl/sbk_rx.f
rx.top           := sbk_top_rx
ax.files         := rtl/sbk_ax.f
ax.top           := sbk_top_ax

# Every build is checked at the full size and at the layout size.
SIZES            := full layout
full.defines     :=
layout.defines   := SBK_LAYOUT_SIZE

CHECKS           := $(foreach b,$(BUILDS),$(foreach s,$(SIZES),$(b)-$(s)))
check_build       = $(firstword $(subst -, ,$(1)))
check_size        = $(lastword $(subst -, ,$(1)))

# =============================================================================
# Test fragments
# =============================================================================

include $(sort $(wildcard dv/*/tests.mk))
include dv/coverage/coverage.mk

# =============================================================================
# Top targets
# =============================================================================

.PHONY: all tools lint elab test formal mutants acceptance clean FORCE

all: lint elab test formal

# =============================================================================
# Tool check
# =============================================================================

tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@for cmd in $(TOOL_VERSIONS); do \
	  echo "$$cmd: $$($$cmd 2>&1 | head -n 1)"; \
	done

# =============================================================================
# Lint
# =============================================================================

LINT_TARGETS     := $(foreach c,$(CHECKS),lint-verilator-$(c) lint-slang-$(c))

lint: $(LINT_TARGETS)

lint-verilator-%: FORCE
	@mkdir -p $(BUILD_DIR)/lint
	@test -f $($(call check_build,$*).files) || \
	  { echo "lint $*: file list $($(call check_build,$*).files) is missing"; exit 1; }
	$(call vlt_lint_cmd,$($(call check_build,$*).files),$($(call check_build,$*).top),$($(call check_size,$*).defines)) \
	  2>&1 | tee $(BUILD_DIR)/lint/verilator-$*.log

lint-slang-%: FORCE
	@mkdir -p $(BUILD_DIR)/lint
	@test -f $($(call check_build,$*).files) || \
	  { echo "lint $*: file list $($(call check_build,$*).files) is missing"; exit 1; }
	$(call slang_lint_cmd,$($(call check_build,$*).files),$($(call check_build,$*).top),$($(call check_size,$*).defines)) \
	  2>&1 | tee $(BUILD_DIR)/lint/slang-$*.log

# =============================================================================
# Elaboration
# =============================================================================

elab: $(foreach c,$(CHECKS),elab-$(c))

elab-%: FORCE
	@mkdir -p $(BUILD_DIR)/elab
	@test -f $($(call check_build,$*).files) || \
	  { echo "elab $*: file list $($(call check_build,$*).files) is missing"; exit 1; }
	$(call elab_cmd,$($(call check_build,$*).files),$($(call check_build,$*).top),$($(call check_size,$*).defines)) \
	  2>&1 | tee $(BUILD_DIR)/elab/$*.log

# =============================================================================
# Tests
# =============================================================================

# Every test runs, in parallel, and the summary decides the exit status.
test:
ifneq ($(strip $(TESTS)),)
	@$(MAKE) --no-print-directory -j$(NPROC) \
	  $(foreach t,$(TESTS),$(BUILD_DIR)/$(t)/result)
endif
	@scripts/summarize_tests.sh $(BUILD_DIR) "$(TESTS)" "$(KNOWN_FAILING)"

# Every proof, in parallel, each printing its result and time as it ends
formal:
ifneq ($(strip $(FORMAL_TESTS)),)
	@$(MAKE) --no-print-directory -j$(NPROC) \
	  $(foreach t,$(FORMAL_TESTS),$(BUILD_DIR)/$(t)/result)
endif
	@scripts/summarize_tests.sh $(BUILD_DIR) "$(FORMAL_TESTS)" "$(FORMAL_KNOWN_FAILING)"

# One-line RTL faults, each applied to a copy and run against its check
mutants:
	@scripts/run_mutants.sh

# Full-size jobs and long measurements, outside the per-landing run
acceptance:
	@$(MAKE) --no-print-directory SBK_ACCEPTANCE=1 test

# =============================================================================
# Synthesis
# =============================================================================

# ASAP7 slow corner from the OpenROAD flow's platform. The cell libraries
# come before the macro libraries, because the first library read sets the
# time unit.
ASAP7_LIB_DIR    ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_CELLS := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACROS     := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                    fakeram7_256x32 fakeram7_128x64 \
                    fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_LIBS       := $(addprefix $(ASAP7_LIB_DIR)/,$(ASAP7_SLOW_CELLS)) \
                    $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))

SYNTH_SDC        := syn/sbk.sdc
SYNTH_DIR        := $(BUILD_DIR)/synth

# Units by instance and module, kept apart for the area report
SYNTH_UNITS      := u_wipe:sbk_wipe u_fft:sbk_fft u_xmul:sbk_xmul \
                    u_comb:sbk_comb u_peak:sbk_peak u_sched:sbk_sched \
                    u_regs:sbk_regs
rx.units         := u_ingest:sbk_ingest_rx $(SYNTH_UNITS)
ax.units         := u_ingest:sbk_ingest_ax $(SYNTH_UNITS)
rx.resets        := core_rst_n fe_rst_n
ax.resets        := core_rst_n
rx.crossing      := yes
ax.crossing      :=

.PHONY: synth synth-report $(foreach b,$(BUILDS),synth-$(b) synth-report-$(b))

# Both builds at full size, then the report, which fails on any section that
# is missing or unparsed.
synth: $(foreach b,$(BUILDS),synth-$(b))
	@$(MAKE) --no-print-directory synth-report

synth-report: $(foreach b,$(BUILDS),synth-report-$(b))

$(foreach b,$(BUILDS),synth-$(b)): synth-%: FORCE
	@for lib in $(SYNTH_LIBS); do \
	  test -f $$lib || { echo "synth $*: library $$lib is missing"; exit 1; }; \
	done
	@test -f $($*.files) || { echo "synth $*: file list $($*.files) is missing"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	$(call synth_cmd,$($*.top),$($*.files),$(SYNTH_SDC),$(SYNTH_DIR)/$*,$($*.units),$($*.resets),$($*.crossing),$(SYNTH_LIBS)) || \
	  { tail -n 20 $(SYNTH_DIR)/$*/synth.log; exit 1; }

$(foreach b,$(BUILDS),synth-report-$(b)): synth-report-%: FORCE
	@$(call synth_report_cmd,$(SYNTH_DIR)/$*,$*,$($*.units),$($*.crossing)) | tee $(SYNTH_DIR)/$*/summary.txt

# =============================================================================
# Housekeeping
# =============================================================================

clean:
	rm -rf $(BUILD_DIR)

FORCE:
