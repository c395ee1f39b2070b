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
# Job times
# =============================================================================

# Wall, user and system seconds of a command, written to FILE, so that the
# longest jobs of a run can be listed (make ci-profile)
# $(call timed,FILE,COMMAND)
timed             = TIMEFORMAT='%R %U %S'; { time { $(2) ; } ; } 2> $(1)

# =============================================================================
# Test fragments
# =============================================================================

# Tests that run longest in both simulators. A parallel run starts them
# first, so that none is left running alone at the end.
LONG_TESTS       := top_ax_retry_tag_reuse top_ax_share_hold top_ax_share_rotated \
                    top_ax_share top_ax_kill_offsets top_rx_slot_race \
                    top_ax_kill_own_context top_rx_joined_capture top_ax_boundary_idle_four \
                    top_ax_kill_offsets_far top_ax_kill_offsets_wide top_ax_kill_offsets_mid
long_first        = $(filter $(1),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(1))

include $(sort $(wildcard dv/*/tests.mk))
include dv/coverage/coverage.mk

# =============================================================================
# Top targets
# =============================================================================

.PHONY: all ci ci-jobs ci-profile tools lint elab test formal mutants acceptance clean FORCE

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

ELAB_TARGETS     := $(foreach c,$(CHECKS),elab-$(c))

elab: $(ELAB_TARGETS)

elab-%: FORCE
	@mkdir -p $(BUILD_DIR)/elab
	@test -f $($(call check_build,$*).files) || \
	  { echo "elab $*: file list $($(call check_build,$*).files) is missing"; exit 1; }
	$(call elab_cmd,$($(call check_build,$*).files),$($(call check_build,$*).top),$($(call check_size,$*).defines)) \
	  2>&1 | tee $(BUILD_DIR)/elab/$*.log

# =============================================================================
# Tests
# =============================================================================

TEST_RESULTS     := $(foreach t,$(call long_first,$(TESTS)),$(BUILD_DIR)/$(t)/result)
FORMAL_RESULTS   := $(foreach t,$(FORMAL_TESTS),$(BUILD_DIR)/$(t)/result)

# Every test runs, in parallel, and the summary decides the exit status.
test:
ifneq ($(strip $(TESTS)),)
	@$(MAKE) --no-print-directory -j$(NPROC) $(TEST_RESULTS)
endif
	@scripts/summarize_tests.sh $(BUILD_DIR) "$(TESTS)" "$(KNOWN_FAILING)"

# Every proof, in parallel, each printing its result and time as it ends
formal:
ifneq ($(strip $(FORMAL_TESTS)),)
	@$(MAKE) --no-print-directory -j$(NPROC) $(FORMAL_RESULTS)
endif
	@scripts/summarize_tests.sh $(BUILD_DIR) "$(FORMAL_TESTS)" "$(FORMAL_KNOWN_FAILING)"

# =============================================================================
# Mutants
# =============================================================================

# One-line RTL faults, each applied to a copy and run against its check.
# Equivalence rows and rows checked by a receiver test take longest and
# start first.
MUTANT_TABLE     := dv/mutants/mutants.tsv
MUTANT_DIR       := $(BUILD_DIR)/mutants
mutant_rows       = $(shell awk -F '\t' 'NR > 1 && $$1 != "" && ($(1)) { print $$1 }' $(MUTANT_TABLE))
MUTANT_LONG_IDS  := $(call mutant_rows,$$6 == "eqy" || $$6 ~ /^top_rx/)
MUTANT_IDS       := $(MUTANT_LONG_IDS) $(filter-out $(MUTANT_LONG_IDS),$(call mutant_rows,1))
MUTANT_OUTCOMES  := $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id).outcome)

mutants:
	@$(MAKE) --no-print-directory -j$(NPROC) $(MUTANT_OUTCOMES)
	@MUTANT_DIR=$(MUTANT_DIR) scripts/run_mutants.sh --summary

$(MUTANT_OUTCOMES): $(MUTANT_DIR)/%.outcome: FORCE
	@mkdir -p $(MUTANT_DIR)
	@$(call timed,$(MUTANT_DIR)/$*.time,MUTANT_DIR=$(MUTANT_DIR) scripts/run_mutants.sh --row $*)

# =============================================================================
# CI
# =============================================================================

# Lint, elaboration, tests, proofs, coverage and mutants in one graph, so
# that every core stays busy until the last job. Make starts ready jobs in
# the order of the list, so the coverage models come first and the short
# jobs last. Every job runs even after a failure (-k), and then every
# summary is printed before the exit status is decided.
CI_JOBS          := $(COV_CI_BUILD_TARGETS) \
                    $(foreach id,$(MUTANT_LONG_IDS),$(MUTANT_DIR)/$(id).outcome) \
                    $(COV_CI_RUN_TARGETS) \
                    $(MUTANT_OUTCOMES) \
                    $(TEST_RESULTS) \
                    $(FORMAL_RESULTS) \
                    $(LINT_TARGETS) \
                    $(ELAB_TARGETS)

ci-jobs: $(CI_JOBS)

# Make queues every job that is ready on its first pass over the list, and
# starts that queue before any job that becomes ready later. In make ci the
# jobs without a model therefore wait for the top-level models, or the
# long top-level runs would be queued behind every test.
ifeq ($(CI_HOLD),1)
$(filter-out $(COV_BUILD_TARGETS) $(COV_RUN_TARGETS),$(CI_JOBS)): | $(filter $(COV_CI_BUILD_TARGETS),$(COV_TOP_TARGETS))
endif

# The coverage runs that a small machine leaves out are named at the start
# and again before the coverage summary.
ifneq ($(strip $(COV_CI_LEFT_OUT)),)
CI_LEFT_OUT_NOTE := ci: $(words $(COV_CI_LEFT_OUT)) coverage runs left out, because this \
                    machine has $(NPROC) cores, fewer than the $(COV_CI_FULL_CORES) that every \
                    coverage run needs within a landing (make coverage runs them): $(COV_CI_LEFT_OUT)
endif

ci:
	@start=$$(date +%s); status=0; \
	$(if $(CI_LEFT_OUT_NOTE),echo "$(CI_LEFT_OUT_NOTE)";) \
	$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target CI_HOLD=1 ci-jobs || status=1; \
	echo "ci: jobs took $$(( $$(date +%s) - start )) s"; \
	echo "ci: tests"; \
	scripts/summarize_tests.sh $(BUILD_DIR) "$(TESTS)" "$(KNOWN_FAILING)" || status=1; \
	echo "ci: proofs"; \
	scripts/summarize_tests.sh $(BUILD_DIR) "$(FORMAL_TESTS)" "$(FORMAL_KNOWN_FAILING)" || status=1; \
	echo "ci: coverage"; \
	$(if $(CI_LEFT_OUT_NOTE),echo "$(CI_LEFT_OUT_NOTE)";) \
	$(MAKE) --no-print-directory coverage-report COV_REPORT_RUNS="$(COV_CI_RUNS)" || status=1; \
	echo "ci: mutants"; \
	MUTANT_DIR=$(MUTANT_DIR) scripts/run_mutants.sh --summary || status=1; \
	echo "ci: $$(( $$(date +%s) - start )) s, exit $$status"; \
	exit $$status

# Processor and wall time of the longest jobs of the last run
ci-profile:
	@scripts/job_times.sh $(BUILD_DIR) 20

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

# Hold is timed at the fast corner (FF). The macros have one corner only.
ASAP7_FAST_CELLS := asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
HOLD_LIBS        := $(addprefix $(ASAP7_LIB_DIR)/,$(ASAP7_FAST_CELLS)) \
                    $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))

SYNTH_SDC        := syn/sbk.sdc
SYNTH_DIR        := $(BUILD_DIR)/synth

# Units by instance and module, kept apart for the area report
SYNTH_UNITS      := u_wipe:sbk_wipe u_fft:sbk_fft u_xmul:sbk_xmul \
                    u_comb:sbk_comb u_peak:sbk_peak u_sched:sbk_sched \
                    u_regs:sbk_regs
# Parts inside a unit, counted by instance but not timed apart
SYNTH_PARTS      := u_regs/u_park:sbk_regs_park
rx.units         := u_ingest:sbk_ingest_rx $(SYNTH_UNITS)
ax.units         := u_ingest:sbk_ingest_ax $(SYNTH_UNITS)
rx.resets        := core_rst_n fe_rst_n
ax.resets        := core_rst_n
rx.crossing      := yes
ax.crossing      :=

.PHONY: synth synth-hold synth-report
.PHONY: $(foreach b,$(BUILDS),synth-$(b) synth-hold-$(b) synth-report-$(b))

# Both builds at full size, hold at the fast corner on their netlists, then
# the report, which fails on any section that is missing or unparsed.
synth: $(foreach b,$(BUILDS),synth-$(b))
	@$(MAKE) --no-print-directory synth-hold
	@$(MAKE) --no-print-directory synth-report

synth-hold: $(foreach b,$(BUILDS),synth-hold-$(b))

synth-report: $(foreach b,$(BUILDS),synth-report-$(b))

$(foreach b,$(BUILDS),synth-$(b)): synth-%: FORCE
	@for lib in $(SYNTH_LIBS); do \
	  test -f $$lib || { echo "synth $*: library $$lib is missing"; exit 1; }; \
	done
	@test -f $($*.files) || { echo "synth $*: file list $($*.files) is missing"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	$(call synth_cmd,$($*.top),$($*.files),$(SYNTH_SDC),$(SYNTH_DIR)/$*,$($*.units),$($*.resets),$($*.crossing),$(SYNTH_LIBS),,,,$(SYNTH_PARTS)) || \
	  { tail -n 20 $(SYNTH_DIR)/$*/synth.log; exit 1; }

# Hold of the netlist that synth-BUILD left, without synthesizing again
$(foreach b,$(BUILDS),synth-hold-$(b)): synth-hold-%: FORCE
	@for lib in $(HOLD_LIBS); do \
	  test -f $$lib || { echo "hold $*: library $$lib is missing"; exit 1; }; \
	done
	@test -f $(SYNTH_DIR)/$*/netlist.v || { echo "hold $*: no netlist, run make synth-$* first"; exit 1; }
	@rm -f $(SYNTH_DIR)/$*/hold*.rpt $(SYNTH_DIR)/$*/hold.log
	$(call hold_cmd,$($*.top),$(SYNTH_DIR)/$*,$(SYNTH_SDC),$(HOLD_LIBS),$($*.resets)) || \
	  { tail -n 20 $(SYNTH_DIR)/$*/hold.log; exit 1; }

$(foreach b,$(BUILDS),synth-report-$(b)): synth-report-%: FORCE
	@$(call synth_report_cmd,$(SYNTH_DIR)/$*,$*,$($*.units),$($*.crossing),$(SYNTH_PARTS)) | tee $(SYNTH_DIR)/$*/summary.txt

# =============================================================================
# Layout
# =============================================================================

# Every layout is one unit at the layout size, synthesized alone with its
# interface ports flattened, then placed and routed by the OpenROAD flow
# with pnr/config.mk and syn/sbk.sdc. The data path units are the same RTL
# in both builds and are laid out once. The FFT is laid out by its modules
# at N = 4,096, a stage module once for each set of parameters that sbk_fft
# gives it. It is also laid out whole at 16 points, the only layout that
# times the paths between its stages. The spectrum multiplier and the
# combiner have no size below 40,000 cells, so their parts are laid out one
# by one. The stages of the combiner repeat a lane or group module: one
# instance of each is laid out as a block with an abstract, and each stage
# is laid out with those abstracts as macros. pnr leaves out the whole
# units and whole stages.

# STAGE and SPAN follow the generate loop of sbk_fft at N = 4,096. A
# rotation or twiddle layout is named by the stage that it follows.
FFT_LAYOUTS      := fft-stage0 fft-stage1 fft-stage2 fft-stage3 fft-stage4 \
                    fft-stage5 fft-stage6 fft-stage7 fft-stage8 fft-stage9 \
                    fft-stage10 fft-stage11 \
                    fft-rotate0 fft-rotate2 fft-rotate4 fft-rotate6 fft-rotate8 \
                    fft-rotate10 \
                    fft-twiddle1 fft-twiddle3 fft-twiddle5 fft-twiddle7 fft-twiddle9 \
                    fft-frames
PNR_LAYOUTS      := ax-ingest rx-ingest wipe peak \
                    rx-sched ax-sched rx-regs ax-regs \
                    fft $(FFT_LAYOUTS) \
                    xmul-feed xmul-spectrum xmul-code xmul-sequencer \
                    xmul-queue xmul-window xmul-interlock \
                    comb-control comb-full comb-operands comb-order \
                    comb-noise comb-planes comb-square comb-float \
                    comb-acc-lane comb-slot comb-trial-lane comb-group \
                    comb-stage1-rest comb-stage2-rest
LARGE_LAYOUTS    := xmul comb comb-stage1 comb-stage2
LAYOUTS          := $(PNR_LAYOUTS) $(LARGE_LAYOUTS)
ax-ingest.top    := sbk_ingest_ax
ax-ingest.files  := rtl/sbk_ax.f
rx-ingest.top    := sbk_ingest_rx
rx-ingest.files  := rtl/sbk_rx.f
rx-ingest.resets := rst_n fe_rst_n
rx-ingest.crossing := yes
wipe.top         := sbk_wipe
fft.top          := sbk_fft
fft.defines      := SBK_LAYOUT_SMALL_FFT
xmul.top         := sbk_xmul
comb.top         := sbk_comb
peak.top         := sbk_peak
rx-sched.top     := sbk_sched
rx-sched.params  := RECEIVER=1
ax-sched.top     := sbk_sched
ax-sched.params  := RECEIVER=0
rx-regs.top      := sbk_regs
rx-regs.files    := rtl/sbk_rx.f
rx-regs.params   := RECEIVER=1
ax-regs.top      := sbk_regs
ax-regs.params   := RECEIVER=0

# Stage modules of the FFT at N = 4,096
fft-frames.top      := sbk_fft_frames
fft-stage0.top      := sbk_fft_sdf
fft-stage0.params   := STAGE=0
fft-stage1.top      := sbk_fft_sdf
fft-stage1.params   := STAGE=1
fft-stage2.top      := sbk_fft_sdf
fft-stage2.params   := STAGE=2
fft-stage3.top      := sbk_fft_sdf
fft-stage3.params   := STAGE=3
fft-stage4.top      := sbk_fft_sdf
fft-stage4.params   := STAGE=4
fft-stage5.top      := sbk_fft_sdf
fft-stage5.params   := STAGE=5
fft-stage6.top      := sbk_fft_sdf
fft-stage6.params   := STAGE=6
fft-stage7.top      := sbk_fft_sdf
fft-stage7.params   := STAGE=7
fft-stage8.top      := sbk_fft_sdf
fft-stage8.params   := STAGE=8
fft-stage9.top      := sbk_fft_sdf
fft-stage9.params   := STAGE=9
fft-stage10.top     := sbk_fft_cross
fft-stage10.params  := STAGE=10
fft-stage11.top     := sbk_fft_cross
fft-stage11.params  := STAGE=11
fft-rotate0.top     := sbk_fft_rotate
fft-rotate0.params  := SPAN=4096
fft-rotate2.top     := sbk_fft_rotate
fft-rotate2.params  := SPAN=1024
fft-rotate4.top     := sbk_fft_rotate
fft-rotate4.params  := SPAN=256
fft-rotate6.top     := sbk_fft_rotate
fft-rotate6.params  := SPAN=64
fft-rotate8.top     := sbk_fft_rotate
fft-rotate8.params  := SPAN=16
fft-rotate10.top    := sbk_fft_rotate
fft-rotate10.params := SPAN=4
fft-twiddle1.top    := sbk_fft_twiddle
fft-twiddle1.params := SPAN=4096
fft-twiddle3.top    := sbk_fft_twiddle
fft-twiddle3.params := SPAN=1024
fft-twiddle5.top    := sbk_fft_twiddle
fft-twiddle5.params := SPAN=256
fft-twiddle7.top    := sbk_fft_twiddle
fft-twiddle7.params := SPAN=64
fft-twiddle9.top    := sbk_fft_twiddle
fft-twiddle9.params := SPAN=16

# Parts of the spectrum multiplier and the combiner
xmul-feed.top      := sbk_xmul_feed
xmul-spectrum.top  := sbk_xmul_spectrum_store
xmul-code.top      := sbk_xmul_code_store
xmul-sequencer.top := sbk_xmul_sequencer
xmul-queue.top     := sbk_xmul_frame_queue
xmul-window.top    := sbk_xmul_window
xmul-interlock.top := sbk_xmul_interlock
comb-control.top   := sbk_comb_control
comb-full.top      := sbk_comb_full
comb-operands.top  := sbk_comb_operands
comb-order.top     := sbk_comb_order
comb-noise.top     := sbk_comb_noise
comb-planes.top    := sbk_comb_planes
comb-stage1.top    := sbk_comb_stage1
comb-stage2.top    := sbk_comb_stage2
comb-square.top    := sbk_comb_square
comb-float.top     := sbk_comb_float
comb-acc-lane.top  := sbk_comb_acc_lane
comb-slot.top      := sbk_comb_slot
comb-trial-lane.top := sbk_comb_trial_lane
comb-group.top     := sbk_comb_group

# The stages hold their lanes and groups as blocks, from the abstracts of
# the layouts above, and synthesis and the equivalence check keep those
# modules as black boxes. A group holds an alignment slot and the four trial
# lanes that read it.
comb-stage1-rest.top    := sbk_comb_stage1
comb-stage1-rest.blocks := comb-acc-lane
comb-stage2-rest.top    := sbk_comb_stage2
comb-stage2-rest.blocks := comb-group
PNR_PARENTS      := $(foreach l,$(LAYOUTS),$(if $($(l).blocks),$(l)))
PNR_BLOCKS       := $(sort $(foreach l,$(PNR_PARENTS),$($(l).blocks)))
$(foreach l,$(PNR_PARENTS),$(eval $(l).boxes := $(foreach b,$($(l).blocks),$($(b).top))))
layout_block_stems = $(foreach b,$($(1).blocks),$(call pnr_abstract_stem,$($(b).top),$(PNR_DIR)/$(b)/flow))
$(foreach l,$(PNR_BLOCKS),$(eval pnr-flow-$(l): export SBK_BLOCK = 1))
$(foreach l,$(PNR_PARENTS),$(eval pnr-flow-$(l): export SBK_BLOCKS = $$(call layout_block_stems,$(l))))

# A layout's own value of SETTING reaches the flow as VARIABLE
# $(call layout_export,SETTING,VARIABLE)
layout_export = $(foreach l,$(LAYOUTS),$(if $($(l).$(1)),\
  $(eval pnr-flow-$(l): export $(2) = $($(l).$(1)))))

# The control part and the operand part have 4,273 and 4,832 pins, and
# the combiner stages 13,629 and 12,973, more than the edge of a die at
# 40 % utilization takes. The blocks of a stage have pins on every edge,
# which a halo of 4 um leaves room to reach.
comb-control.utilization     := 30
comb-operands.utilization    := 11
comb-stage1-rest.utilization := 20
comb-stage2-rest.utilization := 30
$(call layout_export,utilization,CORE_UTILIZATION)
$(foreach l,$(PNR_PARENTS),$(eval pnr-flow-$(l): export MACRO_PLACE_HALO = 4 4))

# Balanced against the trees inside its lane blocks, the tree of stage 1
# reached its own registers about 90 ps later, and the hold delay that this
# added behind every input cost the input paths their setup slack. The
# blocks' registers are timed through their models either way.
comb-stage1-rest.cts_args := -sink_clustering_enable -repair_clock_nets -no_insertion_delay
$(call layout_export,cts_args,CTS_ARGS)

# The macro placer lines the die edges with the 16 groups of stage 2, so
# the sums of an alignment crossed the die on their way to the tree. The
# groups are placed in a 4 by 4 array around a channel for the stage's own
# cells (pnr/block_array.tcl).
comb-stage2-rest.macro_tcl     := $(abspath pnr/block_array.tcl)
comb-stage2-rest.array_gap     := 12
comb-stage2-rest.array_channel := 40
$(call layout_export,macro_tcl,MACRO_PLACEMENT_TCL)
$(call layout_export,array_gap,SBK_ARRAY_GAP)
$(call layout_export,array_channel,SBK_ARRAY_CHANNEL)

# The 40 RAMs of the plane buffer take their address and write data
# straight from the inputs, so about 2,900 macro pins need hold delay, more
# than the flow's repair adds under its cap of buffers.
comb-planes.hold_buffers     := 50
$(call layout_export,hold_buffers,SBK_HOLD_BUFFERS)

layout_files      = $(or $($(1).files),rtl/sbk_ax.f)
layout_resets     = $(or $($(1).resets),rst_n)
layout_defines    = SBK_LAYOUT_SIZE $($(1).defines)

PNR_DIR          := $(BUILD_DIR)/pnr
PNR_SDC          := syn/sbk.sdc
PNR_CONFIG       := pnr/config.mk
PNR_CORES        ?= 4

.PHONY: pnr pnr-report pnr-eq pnr-netlist \
        $(foreach l,$(LAYOUTS),pnr-$(l) pnr-synth-$(l) pnr-flow-$(l) pnr-report-$(l) pnr-eq-$(l)) \
        $(foreach b,$(BUILDS),pnr-synth-top-$(b) pnr-sim-$(b))

# Every unit in turn, then the figures, the proofs and the netlist tests.
# All of these run, and pnr fails at the end if any of them failed.
pnr: $(foreach l,$(filter-out $(PNR_PARENTS),$(PNR_LAYOUTS)),pnr-$(l))
	@$(MAKE) --no-print-directory $(foreach l,$(filter $(PNR_PARENTS),$(PNR_LAYOUTS)),pnr-$(l))
	@status=0; \
	$(MAKE) --no-print-directory -k pnr-report pnr-eq || status=1; \
	$(MAKE) --no-print-directory pnr-netlist || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL, see the reports above"; fi; \
	exit $$status

pnr-report: $(foreach l,$(PNR_LAYOUTS),pnr-report-$(l))

pnr-eq: $(foreach l,$(PNR_LAYOUTS),pnr-eq-$(l))

$(foreach l,$(LAYOUTS),pnr-synth-$(l)): pnr-synth-%: FORCE
	@rm -rf $(PNR_DIR)/$*/synth && mkdir -p $(PNR_DIR)/$*/synth
	$(call synth_cmd,$($*.top),$(call layout_files,$*),$(SYNTH_SDC),$(PNR_DIR)/$*/synth,,$(call layout_resets,$*),$($*.crossing),$(SYNTH_LIBS),$(call layout_defines,$*),$($*.params),$(PNR_DIR)/$*/synth/stages,,$($*.boxes)) || \
	  { tail -n 20 $(PNR_DIR)/$*/synth/synth.log; exit 1; }

$(foreach l,$(LAYOUTS),pnr-$(l)): pnr-%: pnr-synth-%
	@$(MAKE) --no-print-directory pnr-flow-$*

# Layout alone, from the netlist of the last pnr-synth run
$(foreach l,$(LAYOUTS),pnr-flow-$(l)): pnr-flow-%: FORCE
	@test -f $(PNR_DIR)/$*/synth/netlist.v || { echo "pnr $*: no netlist, run pnr-synth-$*"; exit 1; }
	@for stem in $(call layout_block_stems,$*); do \
	  test -f $$stem.lef || { echo "pnr $*: no block abstract $$stem.lef, run pnr on $($*.blocks)"; exit 1; }; \
	done
	@rm -rf $(PNR_DIR)/$*/flow
	$(call pnr_cmd,$($*.top),$(PNR_DIR)/$*/synth/netlist.v,$(PNR_DIR)/$*/flow,$(PNR_CONFIG),$(PNR_SDC))
	$(if $(filter $*,$(PNR_BLOCKS)),$(call pnr_abstract_cmd,$($*.top),$(PNR_DIR)/$*/synth/netlist.v,$(PNR_DIR)/$*/flow,$(PNR_CONFIG),$(PNR_SDC)))

# Whole builds at the layout size, for the netlist simulation
$(foreach b,$(BUILDS),pnr-synth-top-$(b)): pnr-synth-top-%: FORCE
	@rm -rf $(PNR_DIR)/top-$*/synth && mkdir -p $(PNR_DIR)/top-$*/synth
	$(call synth_cmd,$($*.top),$($*.files),$(SYNTH_SDC),$(PNR_DIR)/top-$*/synth,$($*.units),$($*.resets),$($*.crossing),$(SYNTH_LIBS),SBK_LAYOUT_SIZE) || \
	  { tail -n 20 $(PNR_DIR)/top-$*/synth/synth.log; exit 1; }

# Netlist tests, run by the top-level testbench through the ports alone.
# The reset test starts from X in four states. The receiver build's job
# spends most of its cycles capturing a slot, which is too long for four
# states, so it runs in the compiled two-state mode (NETLIST_JOB_STATES).
NETLIST_TESTS       := reset job
NETLIST_MODEL       := $(TOP_TB_MODEL)
NETLIST_SEED        ?= 65
NETLIST_TIMEOUT     ?= 7200
NETLIST_TB_F        := dv/netlist/tb_netlist.f
rx.netlist_defines  := SBK_TB_RX
reset.netlist_test  := netlist_reset
job.netlist_test    := netlist_job
NETLIST_JOB_STATES  ?= ax:four rx:compiled
netlist_states       = $(if $(filter job,$(2)),$(patsubst $(1):%,%,$(filter $(1):%,$(NETLIST_JOB_STATES))),four)

.PHONY: pnr-sim $(foreach b,$(BUILDS),$(foreach t,$(NETLIST_TESTS),pnr-sim-$(t)-$(b)))

pnr-sim: $(foreach b,$(BUILDS),$(foreach t,$(NETLIST_TESTS),pnr-sim-$(t)-$(b)))

# Both builds synthesized at the layout size, then every netlist test
pnr-netlist: $(foreach b,$(BUILDS),pnr-synth-top-$(b))
	@$(MAKE) --no-print-directory pnr-sim

$(foreach b,$(BUILDS),pnr-sim-$(b)): pnr-sim-%: pnr-sim-reset-% pnr-sim-job-%

# $(1) build, $(2) test
define netlist_sim_rule
pnr-sim-$(2)-$(1): FORCE
	@test -f $(PNR_DIR)/top-$(1)/synth/netlist.v || { echo "pnr-sim $(1): no netlist, run pnr-synth-top-$(1)"; exit 1; }
	@rm -f $(PNR_DIR)/sim-$(2)-$(1)/sim.log && $(call work_dir,$(PNR_DIR)/sim-$(2)-$(1))
	@cd $(PNR_DIR)/sim-$(2)-$(1) && start=$$$$(date +%s) && \
	  $(call netlist_sim_cmd,$(abspath $(PNR_DIR)/top-$(1)/synth/netlist.v),$(NETLIST_TB_F),$(NETLIST_MODEL),SBK_LAYOUT_SIZE $($(1).netlist_defines),$(NETLIST_SEED),+SBK_TEST=$($(2).netlist_test) +SBK_SEED=$(NETLIST_SEED) +SBK_NETLIST,$(call netlist_states,$(1),$(2)),$($(1).top)) \
	  > sim.log 2>&1; status=$$$$?; \
	  echo "$(2) test, $(call netlist_states,$(1),$(2)) mode, wall $$$$(( $$$$(date +%s) - start )) s, exit $$$$status" >> sim.log; \
	  grep -E '^\[|^TEST' sim.log | tail -n 6; tail -n 1 sim.log; \
	  test $$$$status -eq 0 && grep -q '^$(SIM_PASS_MARK)' sim.log
endef

$(foreach b,$(BUILDS),$(foreach t,$(NETLIST_TESTS),$(eval $(call netlist_sim_rule,$(b),$(t)))))

$(foreach l,$(LAYOUTS),pnr-report-$(l)): pnr-report-%: FORCE
	@$(call pnr_report_cmd,$(PNR_DIR)/$*/flow,$($*.top),$*) | tee $(PNR_DIR)/$*/summary.txt

$(foreach l,$(LAYOUTS),pnr-eq-$(l)): pnr-eq-%: FORCE
	$(call eq_cmd,$($*.top),$(call layout_files,$*),$(PNR_DIR)/$*,$(call layout_defines,$*),$($*.params),$($*.boxes))

# =============================================================================
# Housekeeping
# =============================================================================

clean:
	rm -rf $(BUILD_DIR)

FORCE:
