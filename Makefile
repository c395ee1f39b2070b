# =============================================================================
# Makefile : lint, elaboration and tests of Springbok-ACQ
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

# =============================================================================
# Top targets
# =============================================================================

.PHONY: all tools lint elab test clean FORCE

all: lint elab test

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

# =============================================================================
# Housekeeping
# =============================================================================

clean:
	rm -rf $(BUILD_DIR)

FORCE:
