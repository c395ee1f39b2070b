/* ==========================================================================
 * sbk_tb_regs_header.c : software register header seen through DPI
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "../../sw/sbk_regs.h"

/* ==========================================================================
 * Registers by name
 * ========================================================================== */

struct entry {
  const char *name;
  unsigned offset;
  unsigned mask;
};

#define GLOBAL(NAME, MASK) {#NAME, SBK_REG_##NAME, MASK}
#define CONTEXT(NAME, MASK) {#NAME, SBK_CTX_##NAME, MASK}

/* Read-back masks of the writable fields, CONTROL's clear bits reading 0 */
static const struct entry globals[] = {
    GLOBAL(ID, 0),
    GLOBAL(BUILD, 0),
    GLOBAL(STATUS, 0),
    GLOBAL(CODE_SEL, SBK_CODE_SEL_SET_MASK | SBK_CODE_SEL_WORD_MASK),
    GLOBAL(CODE_DATA, 0),
    GLOBAL(IRQ_STATUS, 0),
    GLOBAL(IRQ_ENABLE, SBK_IRQ_CTX(0) | SBK_IRQ_CTX(1) | SBK_IRQ_CTX(2) | SBK_IRQ_CTX(3)),
    GLOBAL(VERSION, 0),
    GLOBAL(CAPTURE, 0),
    GLOBAL(SLOT_STATUS, 0),
    GLOBAL(SLOT0_FIRST, 0),
    GLOBAL(SLOT1_FIRST, 0),
    GLOBAL(DROPPED, 0),
    GLOBAL(CONTROL, SBK_CONTROL_IRQ_MASTER_MASK),
};

static const struct entry contexts[] = {
    CONTEXT(SUBMIT, 0),
    CONTEXT(SUBMIT_STATUS, 0),
    CONTEXT(QUEUE, 0),
    CONTEXT(ABORT, 0),
    CONTEXT(SETUP, SBK_SETUP_WEIGHT_MASK | SBK_SETUP_PRIORITY_MASK),
    CONTEXT(RECORD_COUNT, 0),
    CONTEXT(TIMEOUT, SBK_TIMEOUT_MASK),
    CONTEXT(CODE_PART, SBK_CODE_PART_MASK),
    CONTEXT(SLOT_PART, SBK_SLOT_PART_MASK),
    CONTEXT(WINDOW_FIRST, SBK_WINDOW_PAGE_MASK),
    CONTEXT(WINDOW_LAST, SBK_WINDOW_PAGE_MASK),
    CONTEXT(RING_BASE_LO, SBK_RING_BASE_LO_MASK),
    CONTEXT(RING_BASE_HI, SBK_RING_BASE_HI_MASK),
    CONTEXT(RING_SIZE, SBK_RING_SIZE_MASK),
    CONTEXT(RING_HEAD, 0),
    CONTEXT(RING_TAIL, SBK_RING_COUNT_MASK),
    CONTEXT(RING_ERROR, 0),
    CONTEXT(SLOT_COUNT, 0),
    CONTEXT(BIN_COUNT, 0),
    CONTEXT(HYPOTHESES, 0),
    CONTEXT(ACCESSES, 0),
};

/* Descriptor words are named DESC0 to DESC15 */
static int desc_word(const char *name) {
  if (strncmp(name, "DESC", 4) != 0 || name[4] == '\0') return -1;
  return atoi(name + 4);
}

static const struct entry *find(const struct entry *table, size_t count, const char *name) {
  for (size_t i = 0; i < count; ++i)
    if (strcmp(table[i].name, name) == 0) return &table[i];
  return NULL;
}

#define FIND_GLOBAL(NAME) find(globals, sizeof globals / sizeof globals[0], NAME)
#define FIND_CONTEXT(NAME) find(contexts, sizeof contexts / sizeof contexts[0], NAME)

/* ==========================================================================
 * DPI functions
 * ========================================================================== */

/* Verilator compiles this file as C++, so the functions need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

int sbk_header_global(const char *name) {
  const struct entry *found = FIND_GLOBAL(name);
  return found != NULL ? (int)found->offset : -1;
}

int sbk_header_context(const char *name) {
  const struct entry *found = FIND_CONTEXT(name);
  if (found != NULL) return (int)found->offset;
  if (desc_word(name) >= 0 && desc_word(name) < (int)SBK_DESC_WORDS)
    return (int)(SBK_CTX_DESC + 4u * (unsigned)desc_word(name));
  return -1;
}

unsigned sbk_header_mask(const char *name) {
  const struct entry *found = FIND_GLOBAL(name);
  if (found == NULL) found = FIND_CONTEXT(name);
  if (found != NULL) return found->mask;
  if (desc_word(name) >= 0) return 0xFFFFFFFFu;
  return 0xDEADBEEFu;
}

/* Fixed values: ID and VERSION */
unsigned sbk_header_value(const char *name) {
  if (strcmp(name, "ID") == 0) return SBK_ID_VALUE;
  if (strcmp(name, "VERSION") == 0) return SBK_VERSION_VALUE;
  return 0xDEADBEEFu;
}

int sbk_header_block(int ctx) { return (int)sbk_ctx_reg((uint32_t)ctx, 0u); }

int sbk_header_ring_word(int ctx, int entry, int word) {
  return (int)sbk_ring_rx_word((uint32_t)ctx, (uint32_t)entry, (uint32_t)word);
}

int sbk_header_ring_entries(int log2_size, int offload) {
  return (int)sbk_ring_entries((uint32_t)log2_size, offload);
}

int sbk_header_ring_full(int head, int tail, int log2_size, int offload) {
  return sbk_ring_full((uint32_t)head, (uint32_t)tail, (uint32_t)log2_size, offload);
}

/* Address bits 39:0 as low and high words */
unsigned sbk_header_entry_address(unsigned base_hi, unsigned base_lo, int entry, int high) {
  uint64_t base = ((uint64_t)base_hi << 32) | base_lo;
  uint64_t address = sbk_ring_entry_address(base, (uint32_t)entry);
  return high ? (unsigned)(address >> 32) : (unsigned)address;
}

#ifdef __cplusplus
}
#endif
