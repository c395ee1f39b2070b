/* ==========================================================================
 * sbk_tb_regs_header.c : software register header seen through DPI
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "../../sw/sbk_regs.h"

/* ==========================================================================
 * Registers by name
 * ========================================================================== */

enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_WO = 2, ACCESS_W1C = 3 };

struct entry {
  const char *name;
  int offset;
  int access;
  unsigned reset;
};

#define GLOBAL(NAME, RESET) {#NAME, SBK_##NAME, SBK_##NAME##_ACCESS, RESET}
#define CONTEXT(NAME, RESET) {#NAME, SBK_CTX_##NAME, SBK_CTX_##NAME##_ACCESS, RESET}

static const struct entry globals[] = {
    GLOBAL(ID, SBK_ID_RESET),
    GLOBAL(BUILD, 0),
    GLOBAL(STATUS, SBK_STATUS_RESET),
    GLOBAL(CODE_SEL, 0),
    GLOBAL(CODE_DATA, 0),
    GLOBAL(IRQ_STATUS, SBK_IRQ_STATUS_RESET),
    GLOBAL(IRQ_ENABLE, SBK_IRQ_ENABLE_RESET),
    GLOBAL(CAPTURE, 0),
    GLOBAL(SLOT_STATUS, 0),
    GLOBAL(SLOT0_FIRST, 0),
    GLOBAL(SLOT1_FIRST, 0),
    GLOBAL(DROPPED, 0),
};

static const struct entry contexts[] = {
    CONTEXT(SUBMIT, 0),
    CONTEXT(SUBMIT_STATUS, 0),
    CONTEXT(QUEUE, SBK_CTX_QUEUE_RESET),
    CONTEXT(ABORT, 0),
    CONTEXT(SETUP, SBK_CTX_SETUP_RESET),
    CONTEXT(RECORD_COUNT, SBK_CTX_RECORD_COUNT_RESET),
    CONTEXT(TIMEOUT, SBK_CTX_TIMEOUT_RESET),
    CONTEXT(CODE_PART, SBK_CTX_CODE_PART_RESET),
    CONTEXT(SLOT_PART, SBK_CTX_SLOT_PART_RESET),
    CONTEXT(WINDOW_FIRST, SBK_CTX_WINDOW_FIRST_RESET),
    CONTEXT(WINDOW_LAST, SBK_CTX_WINDOW_LAST_RESET),
    CONTEXT(RING_BASE_LO, 0),
    CONTEXT(RING_BASE_HI, 0),
    CONTEXT(RING_SIZE, 0),
    CONTEXT(RING_HEAD, SBK_CTX_RING_HEAD_RESET),
    CONTEXT(RING_TAIL, 0),
    CONTEXT(RING_ERROR, SBK_CTX_RING_ERROR_RESET),
    CONTEXT(SLOT_COUNT, SBK_CTX_SLOT_COUNT_RESET),
    CONTEXT(BIN_COUNT, SBK_CTX_BIN_COUNT_RESET),
    CONTEXT(HYPOTHESES, SBK_CTX_HYPOTHESES_RESET),
    CONTEXT(ACCESSES, SBK_CTX_ACCESSES_RESET),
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

static const struct entry *lookup(const char *name) {
  const struct entry *found = find(globals, sizeof globals / sizeof globals[0], name);
  if (found != NULL) return found;
  return find(contexts, sizeof contexts / sizeof contexts[0], name);
}

/* ==========================================================================
 * DPI functions
 * ========================================================================== */

int sbk_header_global(const char *name) {
  const struct entry *found = find(globals, sizeof globals / sizeof globals[0], name);
  return found != NULL ? found->offset : -1;
}

int sbk_header_context(const char *name) {
  const struct entry *found = find(contexts, sizeof contexts / sizeof contexts[0], name);
  if (found != NULL) return found->offset;
  if (desc_word(name) >= 0) return SBK_CTX_DESC(desc_word(name));
  return -1;
}

/* Access types in the order of the testbench's enumeration */
static int access_code(int value) {
  if (value == SBK_ACCESS_RO) return ACCESS_RO;
  if (value == SBK_ACCESS_RW) return ACCESS_RW;
  if (value == SBK_ACCESS_WO) return ACCESS_WO;
  if (value == SBK_ACCESS_W1C) return ACCESS_W1C;
  return -1;
}

int sbk_header_access(const char *name) {
  const struct entry *found = lookup(name);
  if (found != NULL) return access_code(found->access);
  if (desc_word(name) >= 0) return access_code(SBK_CTX_DESC_ACCESS);
  return -1;
}

unsigned sbk_header_reset(const char *name) {
  const struct entry *found = lookup(name);
  return found != NULL ? found->reset : 0xDEADBEEFu;
}

int sbk_header_block(int ctx) { return SBK_CTX_BLOCK(ctx); }

int sbk_header_ring_word(int ctx, int entry, int word) { return SBK_RING_WORD(ctx, entry, word); }
