# =============================================================================
# tests.mk : formal proofs of ingest, peak unit, FIFO and scheduler
# =============================================================================

# Every task runs as its own test, so they share the cores with the
# simulations. The proof engines are given a short TMPDIR, because ABC can
# hang on a long one.
FORMAL_DIR       := $(BUILD_DIR)/formal
FORMAL_RUN       := env TMPDIR=/tmp sby -f -d

# $(call formal_test,SBY,TASK)
formal_test = $(eval $(call script_test,formal_$(1)_$(2),$(FORMAL_RUN) $(FORMAL_DIR)/$(1)_$(2) formal/$(1).sby $(2)))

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
# Scheduler job engine, bounded to 24 cycles
# =============================================================================

$(call formal_test,sched_job,end)
$(call formal_test,sched_job,issue)

# =============================================================================
# Peak unit kill filter, one context unbounded, four contexts to 12 cycles
# =============================================================================

$(call formal_test,peak_filter,prove)
$(call formal_test,peak_filter,contexts)
