# =============================================================================
# tests.mk : SymbiYosys proofs, run by make formal
# =============================================================================

# The proofs run under their own target and not under make test. Each task
# is one proof named formal_SBY_TASK, and the proofs run in parallel.
# A proof that is known to fail is added to FORMAL_KNOWN_FAILING.
#
#   $(call formal_test,SBY,TASK)
#
# The proof engines are given a short TMPDIR, because ABC can hang on a long
# one. A time-out, an undecided result or a missing log fails the proof.
FORMAL_DIR       := $(BUILD_DIR)/formal
FORMAL_RUN       := env TMPDIR=/tmp sby -f -d
FORMAL_TESTS     :=
FORMAL_KNOWN_FAILING :=

define formal_rule
$(if $(filter $(1),$(FORMAL_TESTS) $(TESTS)),$(error test $(1) is defined twice))
FORMAL_TESTS += $(1)

.PHONY: test-$(1)

$(BUILD_DIR)/$(1)/result: formal/$(2).sby FORCE
	@rm -f $$@
	@mkdir -p $$(@D)
	@if $(call timed,$$(@D)/time.txt,timeout $(TEST_TIMEOUT) $(FORMAL_RUN) $(FORMAL_DIR)/$(2)_$(3) formal/$(2).sby $(3) \
	  > $$(@D)/sim.log 2>&1); then \
	  echo "PASS" > $$@; \
	else \
	  echo "FAIL proof exit $$$$?" > $$@; \
	fi
	@echo "$(1): $$$$(cat $$@), $$$$(grep -o 'Elapsed clock time.*' $$(@D)/sim.log | tail -n 1)"

test-$(1): $(BUILD_DIR)/$(1)/result
	@grep -q '^PASS' $$<
endef

formal_test = $(eval $(call formal_rule,formal_$(1)_$(2),$(1),$(2)))

# =============================================================================
# Sample FIFO, both clocks free
# =============================================================================

$(call formal_test,async_fifo,order)
$(call formal_test,async_fifo,progress)
$(call formal_test,async_fifo,gray)

# =============================================================================
# Peak list insertion
# =============================================================================

$(call formal_test,peak_insert,sorted)
$(call formal_test,peak_insert,apart)
$(call formal_test,peak_insert,route)
$(call formal_test,peak_insert,content)

# =============================================================================
# AXI burst accounting, offload build
# =============================================================================

$(call formal_test,ingest_ax,slots)
$(call formal_test,ingest_ax,order)
$(call formal_test,ingest_ax,reach)

# =============================================================================
# Snapshot slot owners, receiver build
# =============================================================================

$(call formal_test,ingest_rx,owner)
$(call formal_test,ingest_rx,reach)

# =============================================================================
# Scheduler job engine
# =============================================================================

$(call formal_test,sched_job,end)
$(call formal_test,sched_job,issue)
$(call formal_test,sched_job,commit)
$(call formal_test,sched_job,progress)

# =============================================================================
# Scheduler descriptor queues, job engines cut
# =============================================================================

$(call formal_test,sched_queue,order)
$(call formal_test,sched_queue,depth)
$(call formal_test,sched_queue,owner)
$(call formal_test,sched_queue,flush)

# =============================================================================
# Result rings, both builds
# =============================================================================

$(call formal_test,regs_ring,rx_order)
$(call formal_test,regs_ring,rx_entry)
$(call formal_test,regs_ring,ax_order)
$(call formal_test,regs_ring,ax_entry)
$(call formal_test,regs_ring,rx_reach)
$(call formal_test,regs_ring,ax_reach)

# =============================================================================
# Peak unit kill filter, one and four contexts unbounded
# =============================================================================

$(call formal_test,peak_filter,prove)
$(call formal_test,peak_filter,contexts)
$(call formal_test,peak_filter,reach)
