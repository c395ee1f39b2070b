# =============================================================================
# tools.mk : simulator, lint and synthesis tool commands
# =============================================================================
#
# Every testbench folder dv/<name>/ holds a tests.mk that the Makefile
# includes. It adds each test with one line, and may name tests that are
# known to fail:
#
#   $(eval $(call sim_test,NAME,FILES.f,TOP,SEED,DUT,EXTRA,DEFINES,PLUSARGS))
#   KNOWN_FAILING += NAME
#
#   NAME      unique test name, also its folder build/NAME
#   FILES.f   file list of RTL and testbench, relative to the repository
#   TOP       testbench top module
#   SEED      simulator seed, also the seed of the random initial state
#   DUT       module(s) started from random two-state values
#   EXTRA     further sources, such as a C++ transaction model (optional)
#   DEFINES   macro names, such as SBK_LAYOUT_SIZE (optional)
#   PLUSARGS  run-time plusargs, such as +bins=3 (optional)
#
# A test that starts the whole design from X instead is added with
# sim_test_four_state, which takes the same arguments without DUT:
#
#   $(eval $(call sim_test_four_state,NAME,FILES.f,TOP,SEED,EXTRA,DEFINES,PLUSARGS))
# sim_test also records its arguments, so that the coverage build runs the
# same test under Verilator without a line of its own.
#
# A test passes when the simulator exits with 0 and the log holds a line that
# starts with SIM_PASS_MARK. The testbench prints it once every check has run.
# A check that is a script is added with script_test instead. A test named in
# KNOWN_FAILING still runs and is reported, but does not fail the run.

# =============================================================================
# Common settings
# =============================================================================

BUILD_DIR        ?= build
NPROC            := $(shell nproc)
TEST_TIMEOUT     ?= 600
SIM_PASS_MARK    := TEST PASSED
MACRO_MODELS_F   := dv/macros/models.f
RAM_CHECKERS_F   := dv/macros/checkers.f
CLOCK_GATE       := sbk_clock_gate

# =============================================================================
# Simulator (Poppy)
# =============================================================================

SIM              := poppy
SIM_VERSION      := $(SIM) --version
# One thread each. Tests run side by side, and extra threads took about a
# quarter more processor time for no shorter run.
SIM_FLAGS        := sim --timescale 1ns/1ps --stop-after-errors 20 \
                    --threads 1 --build-threads 1

# Run from the test's own folder, see work_dir. Without DUT modules the
# simulator keeps every variable in four states, starting from X.
# $(call sim_cmd,FILES.f,TOP,SEED,DUT,EXTRA,DEFINES,PLUSARGS)
sim_two_state = $(if $(strip $(2)),--two-state=random:$(1) $(addprefix --two-state-module ,$(2)))

sim_cmd = $(SIM) $(SIM_FLAGS) \
  --cache cache \
  $(addprefix +define+,$(6)) \
  -f $(MACRO_MODELS_F) \
  -f $(RAM_CHECKERS_F) \
  -f $(1) \
  $(5) \
  --top $(2) \
  --seed $(3) \
  $(call sim_two_state,$(3),$(4)) \
  $(7)

# =============================================================================
# Verilator build of the same testbench, with coverage
# =============================================================================

VERILATOR        := verilator
VERILATOR_VERSION := $(VERILATOR) --version
VLT_SIM_FLAGS    := --timing --assert --timescale 1ns/1ps \
                    --coverage-line --coverage-user \
                    -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique

# Single test, every core
VLT_TEST_FLAGS   := --binary -j $(NPROC) --build-jobs $(NPROC)

# Coverage model of many runs, written as C++ only and compiled by
# vlt_compile_cmd. The output is split and gathered into GROUPS files.
# Every file also loads the model's precompiled header, so hundreds of
# small files cost more than a few large ones.
# $(call vlt_cov_flags,GROUPS)
vlt_cov_flags    = --cc --exe --main \
                    --output-split 4000 --output-split-cfuncs 2000 --output-groups $(1)

# The compile runs as a sub-make of the caller, so its jobs take slots of
# the caller's job server. The caller marks the recipe line with "+".
# A receiver run took as long at -O2 as at -O1, so the cheaper compile is
# kept.
VLT_CXX_OPT      := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# $(call vlt_compile_cmd,DIR,TOP)
vlt_compile_cmd  = $(MAKE) --no-print-directory -C $(1)/verilator -f V$(2).mk $(VLT_CXX_OPT)

# $(call vlt_build_cmd,FILES.f,TOP,EXTRA,DEFINES,DIR,OPTIONS)
vlt_build_cmd = $(VERILATOR) $(VLT_SIM_FLAGS) $(6) \
  $(addprefix +define+,$(4)) \
  -Mdir $(5)/verilator \
  -o sim \
  -f $(MACRO_MODELS_F) \
  -f $(RAM_CHECKERS_F) \
  -f $(1) \
  $(3) \
  --top-module $(2)

# Run from the test's own folder
# $(call vlt_run_cmd,SEED,PLUSARGS)
vlt_run_cmd = verilator/sim \
  +verilator+seed+$(1) \
  +verilator+rand+reset+2 \
  +verilator+coverage+file+coverage.dat \
  $(2)

# =============================================================================
# Lint (Verilator and slang)
# =============================================================================

VLT_LINT_FLAGS   := --lint-only -Wall lint/waivers.vlt
SLANG            := slang
SLANG_VERSION    := $(SLANG) --version
SLANG_FLAGS      := -f lint/slang.opts

# $(call vlt_lint_cmd,FILES.f,TOP,DEFINES)
vlt_lint_cmd = $(VERILATOR) $(VLT_LINT_FLAGS) \
  $(addprefix +define+,$(3)) \
  -f $(MACRO_MODELS_F) \
  -f $(1) \
  --top-module $(2)

# $(call slang_lint_cmd,FILES.f,TOP,DEFINES)
slang_lint_cmd = $(SLANG) $(SLANG_FLAGS) \
  $(addprefix -D ,$(3)) \
  -f $(MACRO_MODELS_F) \
  -f $(1) \
  --top $(2)

# =============================================================================
# Elaboration check (gatesyn)
# =============================================================================

SYN              := gatesyn
SYN_VERSION      := $(SYN) --version

# The macro models are read as trusted files, so the check judges only the
# project's own RTL and sees the macros as fixed cells.
# $(call elab_cmd,FILES.f,TOP,DEFINES)
elab_cmd = $(SYN) lint \
  --top $(2) \
  --rules chip \
  --no-latches \
  --blackbox $(CLOCK_GATE) \
  $(addprefix --ours ,$(shell grep -v '^\s*\(//\|$$\)' $(MACRO_MODELS_F))) \
  $(addprefix -D ,$(3)) \
  -f $(1)

# =============================================================================
# Synthesis (gatesyn)
# =============================================================================

SYN_SCRIPT       := tools/synth.tcl
SYN_REPORT       := tools/synth_report.py
SYN_THREADS      ?= $(NPROC)

# The script writes the netlist and the raw reports into OUT, and the run's
# messages go to OUT/synth.log, where the report step finds the estimate.
# A run for layout also names the parameters of its top and the folder of
# the inner stages that guide the equivalence check, and may name modules
# that stay black boxes.
# $(call synth_cmd,TOP,FILES.f,SDC,OUT,UNITS,RESETS,CROSSING,LIBS,DEFINES,PARAMETERS,STAGES,PARTS,BOXES)
synth_cmd = $(SYN) $(SYN_SCRIPT) \
  top=$(1) \
  files=$(2) \
  sdc=$(3) \
  out=$(4) \
  "units=$(5)" \
  "parts=$(12)" \
  "resets=$(6)" \
  crossing=$(if $(7),1,0) \
  "libs=$(8)" \
  "defines=$(9)" \
  "parameters=$(10)" \
  "boxes=$(13)" \
  stages=$(11) \
  threads=$(SYN_THREADS) \
  > $(4)/synth.log 2>&1

# $(call synth_report_cmd,OUT,BUILD,UNITS,CROSSING,PARTS)
synth_report_cmd = python3 $(SYN_REPORT) $(1) \
  --build $(2) \
  --units $(3) \
  $(if $(5),--parts $(5)) \
  $(if $(4),--crossing)

# =============================================================================
# Hold timing of a netlist (OpenSTA)
# =============================================================================

STA              := sta
STA_VERSION      := $(STA) -version
HOLD_SCRIPT      := syn/hold.tcl

# Synthesis times setup only, so hold is timed by OpenSTA on the written
# netlist with the fast-corner libraries. The script writes hold.rpt and the
# hold path reports into OUT.
# $(call hold_cmd,TOP,OUT,SDC,LIBS,RESETS)
hold_cmd = HOLD_TOP=$(1) \
  HOLD_NETLIST=$(2)/netlist.v \
  HOLD_SDC=$(3) \
  HOLD_OUT=$(2) \
  HOLD_LIBS="$(4)" \
  HOLD_RESETS="$(5)" \
  $(STA) -no_init -no_splash -threads $(SYN_THREADS) -exit $(HOLD_SCRIPT) \
  > $(2)/hold.log 2>&1

# =============================================================================
# Place and route (laypnr running the OpenROAD flow scripts)
# =============================================================================

PNR              := laypnr
PNR_VERSION      := $(PNR) -version
PNR_REPORT       := tools/pnr_report.py
PNR_NICE         ?= nice -n 10

# The flow runs in OUT/ with its own make, so none of this make's flags
# reach it.
# $(call pnr_make,TOP,NETLIST,OUT,CONFIG,SDC,TARGET,LOG)
pnr_make = mkdir -p $(3) && cd $(3) && \
  env MAKEFLAGS= MAKELEVEL= $(PNR_NICE) make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(4)) \
  WORK_HOME=$(abspath $(3)) \
  OPENROAD_EXE=$$(command -v $(PNR)) \
  NUM_CORES=$(PNR_CORES) \
  SBK_UNIT=$(1) \
  SBK_NETLIST=$(abspath $(2)) \
  SBK_SDC=$(abspath $(5)) \
  "SBK_MACROS=$(ASAP7_MACROS)" \
  $(6) \
  > $(abspath $(3))/$(7) 2>&1 || \
  { tail -n 30 $(abspath $(3))/$(7); exit 1; }

# $(call pnr_cmd,TOP,NETLIST,OUT,CONFIG,SDC)
pnr_cmd = $(call pnr_make,$(1),$(2),$(3),$(4),$(5),,flow.log)

# Abstract of a routed part, for a parent that holds it as a block: a LEF
# view and one Liberty timing model per corner, beside the flow's results.
# do-generate_abstract runs on the routed design without redoing a stage.
# $(call pnr_abstract_cmd,TOP,NETLIST,OUT,CONFIG,SDC)
pnr_abstract_cmd = $(call pnr_make,$(1),$(2),$(3),$(4),$(5),do-generate_abstract,abstract.log)

# Path stem of the abstract that pnr_abstract_cmd writes
# $(call pnr_abstract_stem,TOP,OUT)
pnr_abstract_stem = $(abspath $(2))/results/asap7/$(1)/base/$(1)

# $(call pnr_report_cmd,FLOW,TOP,NAME)
pnr_report_cmd = python3 $(PNR_REPORT) $(1) --top $(2) --name $(3)

# =============================================================================
# Netlist simulation (Poppy)
# =============================================================================

NETLIST_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS     = $(wildcard $(NETLIST_CELL_DIR)/*RVT*.v) $(NETLIST_CELL_DIR)/empty.v

# The cells' timing is off. STATES four keeps every variable in four states
# from X, two starts the DUT from random two-state values, and compiled
# builds a two-state model with the simulator's compiled mode, then runs it.
# Run from the test's own folder, see work_dir.
# $(call netlist_sim_cmd,NETLIST,FILES.f,EXTRA,DEFINES,SEED,PLUSARGS,STATES,DUT)
netlist_sim_cmd = $(if $(filter compiled,$(7)),$(call netlist_compiled_cmd,$(1),$(2),$(3),$(4),$(5),$(6)),$(call netlist_event_cmd,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8)))

# Defines, cells, macro models, netlist, testbench and model
netlist_sources = $(addprefix +define+,$(4)) \
  $(addprefix -v ,$(NETLIST_CELLS)) \
  -f $(MACRO_MODELS_F) \
  $(1) \
  -f $(2) \
  $(3)

netlist_event_cmd = timeout $(NETLIST_TIMEOUT) $(SIM) $(SIM_FLAGS) \
  --cache cache \
  -nospecify \
  $(call netlist_sources,$(1),$(2),$(3),$(4)) \
  --top tb \
  --seed $(5) \
  $(if $(filter two,$(7)),$(call sim_two_state,$(5),$(8))) \
  $(6)

NETLIST_VLT_FLAGS := --binary --timing --timescale 1ns/1ps \
                     -Wno-fatal -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique \
                     -j 4 --build-jobs 4

# The build's messages go to build.log
netlist_compiled_cmd = $(SIM) verilate $(NETLIST_VLT_FLAGS) \
  $(call netlist_sources,$(1),$(2),$(3),$(4)) \
  --top-module tb \
  -Mdir verilator \
  -o sim \
  > build.log 2>&1 && \
  timeout $(NETLIST_TIMEOUT) verilator/sim \
  +verilator+seed+$(5) \
  +verilator+rand+reset+2 \
  $(6)

# =============================================================================
# Equivalence (eqcheck)
# =============================================================================

EQ               := eqcheck
EQ_VERSION       := $(EQ) --version
EQ_SCRIPT        := tools/pnr_eq.sh
EQ_BUDGET_S      ?= 3000

# The reference, the routed netlist and the job go to DIR/eq, and the check
# runs in DIR, because the checker refuses inputs in its own folder.
# $(call eq_cmd,TOP,FILES.f,DIR,DEFINES,PARAMETERS,BOXES)
eq_cmd = $(PNR_NICE) bash $(EQ_SCRIPT) $(1) $(2) $(3) "$(4)" "$(5)" "$(SYNTH_LIBS)" $(EQ_BUDGET_S) "$(6)"

# Tools that lint, elab and test need, and every version line
CI_TOOLS         := $(SIM) $(SYN) $(VERILATOR) $(SLANG) sby yosys
TOOL_VERSIONS    := "$(SIM_VERSION)" "$(SYN_VERSION)" "$(EQ_VERSION)" "$(PNR_VERSION)" \
                    "$(VERILATOR_VERSION)" "$(SLANG_VERSION)" "$(STA_VERSION)"

# =============================================================================
# Test definition
# =============================================================================

TESTS            :=
SIM_TESTS        :=
SCRIPT_TESTS     :=
KNOWN_FAILING    :=

# The simulator leaves compiler scratch files in its working folder, so each
# test runs in build/NAME, which links every top-level entry of the tree and
# keeps the repository's relative paths valid there.
SOURCE_ENTRIES    = $(filter-out build,$(notdir $(wildcard $(CURDIR)/*)))
work_dir          = mkdir -p $(1) && \
                    for entry in $(SOURCE_ENTRIES); do ln -sfn $(CURDIR)/$$$$entry $(1)/$$$$entry; done

# $(call sim_test,NAME,FILES.f,TOP,SEED,DUT,EXTRA,DEFINES,PLUSARGS)
define sim_test
$(if $(strip $(5)),,$(error test $(1): no DUT module for the random initial state))
$(call sim_rules,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8))
endef

# $(call sim_test_four_state,NAME,FILES.f,TOP,SEED,EXTRA,DEFINES,PLUSARGS)
define sim_test_four_state
$(call sim_rules,$(1),$(2),$(3),$(4),,$(5),$(6),$(7))
endef

# Rules of one simulation test, with an empty DUT for a four-state start
define sim_rules
$(if $(filter $(1),$(TESTS)),$(error test $(1) is defined twice))
TESTS += $(1)
SIM_TESTS += $(1)
$(1).sim_files    := $(2)
$(1).sim_top      := $(3)
$(1).sim_seed     := $(4)
$(1).sim_extra    := $(6)
$(1).sim_defines  := $(7)
$(1).sim_plusargs := $(8)

.PHONY: test-$(1) build-$(1) vsim-$(1)

$(BUILD_DIR)/$(1)/result: FORCE
	@rm -rf $(BUILD_DIR)/$(1)/result $(BUILD_DIR)/$(1)/sim.log
	@$(call work_dir,$(BUILD_DIR)/$(1))
	@status=0; \
	cd $(BUILD_DIR)/$(1) && \
	if ! scripts/find_module.sh "$(5)" $(2) > sim.log 2>&1; then \
	  echo "FAIL DUT module missing, see sim.log" > result; \
	  exit 0; \
	fi; \
	$(call timed,time.txt,timeout $(TEST_TIMEOUT) $(call sim_cmd,$(2),$(3),$(4),$(5),$(6),$(7),$(8)) \
	  > sim.log 2>&1) || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then \
	  echo "FAIL timed out after $(TEST_TIMEOUT) s" > result; \
	elif [ $$$$status -ne 0 ]; then \
	  echo "FAIL simulator exit $$$$status" > result; \
	elif ! grep -q '^$(SIM_PASS_MARK)' sim.log; then \
	  echo "FAIL no '$(SIM_PASS_MARK)' line in the log" > result; \
	else \
	  echo "PASS" > result; \
	fi

test-$(1): $(BUILD_DIR)/$(1)/result
	@echo "$(1): $$$$(cat $$<) ($(BUILD_DIR)/$(1)/sim.log)"
	@grep -q '^PASS' $$<

build-$(1):
	@$(call work_dir,$(BUILD_DIR)/$(1))
	cd $(BUILD_DIR)/$(1) && $(call sim_cmd,$(2),$(3),$(4),$(5),$(6),$(7),$(8)) --lint-only

vsim-$(1):
	@$(call work_dir,$(BUILD_DIR)/$(1))
	cd $(BUILD_DIR)/$(1) && $(call vlt_build_cmd,$(2),$(3),$(6),$(7),.,$(VLT_TEST_FLAGS))
	cd $(BUILD_DIR)/$(1) && $(call vlt_run_cmd,$(4),$(8)) | tee vsim.log
	@grep -q '^$(SIM_PASS_MARK)' $(BUILD_DIR)/$(1)/vsim.log
endef

# A check that is a script, such as a NumPy comparison, runs from the
# repository and passes when the command exits with 0.
# $(call script_test,NAME,COMMAND,PREREQUISITES)
define script_test
$(if $(filter $(1),$(TESTS)),$(error test $(1) is defined twice))
TESTS += $(1)
SCRIPT_TESTS += $(1)

.PHONY: test-$(1)

$(BUILD_DIR)/$(1)/result: $(3) FORCE
	@rm -f $$@
	@mkdir -p $$(@D)
	@if $(call timed,$$(@D)/time.txt,timeout $(TEST_TIMEOUT) $(2) > $$(@D)/sim.log 2>&1); then \
	  echo "PASS" > $$@; \
	else \
	  echo "FAIL check exit $$$$?" > $$@; \
	fi

test-$(1): $(BUILD_DIR)/$(1)/result
	@echo "$(1): $$$$(cat $$<) ($(BUILD_DIR)/$(1)/sim.log)"
	@grep -q '^PASS' $$<
endef
