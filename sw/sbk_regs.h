/* =============================================================================
 * sbk_regs.h : Springbok-ACQ registers, records and result rings
 * =============================================================================
 */

#ifndef SBK_REGS_H
#define SBK_REGS_H

#include <stdint.h>

/* =============================================================================
 * Field access
 * =============================================================================
 */

#define SBK_FIELD_GET(word, NAME) (((uint32_t)(word) & NAME##_MASK) >> NAME##_SHIFT)
#define SBK_FIELD_PUT(value, NAME) (((uint32_t)(value) << NAME##_SHIFT) & NAME##_MASK)

/* =============================================================================
 * Identification
 * =============================================================================
 */

#define SBK_ID_VALUE                0x53424B41u
#define SBK_VERSION_VALUE           0x00000100u

/* =============================================================================
 * Global registers
 * =============================================================================
 */

#define SBK_REG_ID                  0x000u
#define SBK_REG_BUILD               0x004u
#define SBK_REG_STATUS              0x008u
#define SBK_REG_CODE_SEL            0x00Cu
#define SBK_REG_CODE_DATA           0x010u
#define SBK_REG_IRQ_STATUS          0x014u
#define SBK_REG_IRQ_ENABLE          0x018u
#define SBK_REG_VERSION             0x01Cu
#define SBK_REG_CAPTURE             0x020u
#define SBK_REG_SLOT_STATUS         0x024u
#define SBK_REG_SLOT0_FIRST         0x028u
#define SBK_REG_SLOT1_FIRST         0x02Cu
#define SBK_REG_DROPPED             0x030u
#define SBK_REG_CONTROL             0x040u

/* BUILD */
#define SBK_BUILD_LOG2_N_MASK       0x000000FFu
#define SBK_BUILD_LOG2_N_SHIFT      0
#define SBK_BUILD_LOG2_W_MAX_MASK   0x0000FF00u
#define SBK_BUILD_LOG2_W_MAX_SHIFT  8
#define SBK_BUILD_OFFLOAD_MASK      0x00010000u
#define SBK_BUILD_OFFLOAD_SHIFT     16

/* VERSION */
#define SBK_VERSION_MINOR_MASK      0x000000FFu
#define SBK_VERSION_MINOR_SHIFT     0
#define SBK_VERSION_MAJOR_MASK      0x0000FF00u
#define SBK_VERSION_MAJOR_SHIFT     8

/* STATUS */
#define SBK_STATUS_RUNNING_MASK     0x0000000Fu
#define SBK_STATUS_RUNNING_SHIFT    0
#define SBK_STATUS_ANY_MASK         0x00000010u
#define SBK_STATUS_ANY_SHIFT        4
#define SBK_STATUS_HELD_MASK        0x00000F00u
#define SBK_STATUS_HELD_SHIFT       8
#define SBK_STATUS_RING_FULL_MASK   0x0000F000u
#define SBK_STATUS_RING_FULL_SHIFT  12
#define SBK_STATUS_RING_BUSY_MASK   0x00010000u
#define SBK_STATUS_RING_BUSY_SHIFT  16

/* CODE_SEL */
#define SBK_CODE_SEL_SET_MASK       0x0000000Fu
#define SBK_CODE_SEL_SET_SHIFT      0
#define SBK_CODE_SEL_WORD_MASK      0x01FF0000u
#define SBK_CODE_SEL_WORD_SHIFT     16

/* IRQ_STATUS and IRQ_ENABLE, one bit per context */
#define SBK_IRQ_CTX(ctx)            (1u << (ctx))

/* CONTROL */
#define SBK_CONTROL_CLEAR_MASK      0x0000000Fu
#define SBK_CONTROL_CLEAR_SHIFT     0
#define SBK_CONTROL_IRQ_MASTER_MASK 0x00000100u
#define SBK_CONTROL_IRQ_MASTER_SHIFT 8

/* Code sets */
#define SBK_CODE_SETS               16u
#define SBK_CODE_WORDS              325u
#define SBK_CODE_PRIMARY_WORDS      320u
#define SBK_CODE_SECONDARY_WORD     320u
#define SBK_CODE_LENGTH_WORD        324u

/* =============================================================================
 * Capture registers, receiver build
 * =============================================================================
 */

#define SBK_CAPTURE_SLOTS_MASK      0x00000003u
#define SBK_CAPTURE_SLOTS_SHIFT     0
#define SBK_CAPTURE_CTX_MASK        0x00000030u
#define SBK_CAPTURE_CTX_SHIFT       4
#define SBK_CAPTURE_RELEASE_MASK    0x00000100u
#define SBK_CAPTURE_RELEASE_SHIFT   8

#define SBK_SLOT_STATUS_STATE0_MASK  0x00000003u
#define SBK_SLOT_STATUS_STATE0_SHIFT 0
#define SBK_SLOT_STATUS_OWNER0_MASK  0x0000000Cu
#define SBK_SLOT_STATUS_OWNER0_SHIFT 2
#define SBK_SLOT_STATUS_STATE1_MASK  0x00000030u
#define SBK_SLOT_STATUS_STATE1_SHIFT 4
#define SBK_SLOT_STATUS_OWNER1_MASK  0x000000C0u
#define SBK_SLOT_STATUS_OWNER1_SHIFT 6
#define SBK_SLOT_STATUS_JOINED_MASK  0x00000100u
#define SBK_SLOT_STATUS_JOINED_SHIFT 8
#define SBK_SLOT_STATUS_LINKED_MASK  0x00000200u
#define SBK_SLOT_STATUS_LINKED_SHIFT 9

#define SBK_SLOT_FREE               0u
#define SBK_SLOT_CAPTURING          1u
#define SBK_SLOT_VALID              2u

/* =============================================================================
 * Context registers
 * =============================================================================
 */

#define SBK_CONTEXTS                4u
#define SBK_CTX_BASE                0x100u
#define SBK_CTX_STRIDE              0x100u

#define SBK_CTX_DESC                0x00u
#define SBK_CTX_SUBMIT              0x40u
#define SBK_CTX_SUBMIT_STATUS       0x44u
#define SBK_CTX_QUEUE               0x48u
#define SBK_CTX_ABORT               0x4Cu
#define SBK_CTX_SETUP               0x50u
#define SBK_CTX_RECORD_COUNT        0x54u
#define SBK_CTX_TIMEOUT             0x58u
#define SBK_CTX_CODE_PART           0x5Cu
#define SBK_CTX_SLOT_PART           0x60u
#define SBK_CTX_WINDOW_FIRST        0x64u
#define SBK_CTX_WINDOW_LAST         0x68u
#define SBK_CTX_RING_BASE_LO        0x6Cu
#define SBK_CTX_RING_BASE_HI        0x70u
#define SBK_CTX_RING_SIZE           0x74u
#define SBK_CTX_RING_HEAD           0x78u
#define SBK_CTX_RING_TAIL           0x7Cu
#define SBK_CTX_RING_ERROR          0x80u
#define SBK_CTX_SLOT_COUNT          0x84u
#define SBK_CTX_BIN_COUNT           0x88u
#define SBK_CTX_HYPOTHESES          0x8Cu
#define SBK_CTX_ACCESSES            0x90u

/* SUBMIT_STATUS */
#define SBK_SUBMIT_STATUS_CODE_MASK  0x0000000Fu
#define SBK_SUBMIT_STATUS_CODE_SHIFT 0
#define SBK_SUBMIT_STATUS_JOB_MASK   0x0000FF00u
#define SBK_SUBMIT_STATUS_JOB_SHIFT  8

/* QUEUE */
#define SBK_QUEUE_ENTRIES_MASK      0x00000007u
#define SBK_QUEUE_ENTRIES_SHIFT     0
#define SBK_QUEUE_RUNNING_MASK      0x00000010u
#define SBK_QUEUE_RUNNING_SHIFT     4
#define SBK_QUEUE_HELD_MASK         0x00000020u
#define SBK_QUEUE_HELD_SHIFT        5
#define SBK_QUEUE_ABORTING_MASK     0x00000040u
#define SBK_QUEUE_ABORTING_SHIFT    6

/* SETUP */
#define SBK_SETUP_WEIGHT_MASK       0x0000000Fu
#define SBK_SETUP_WEIGHT_SHIFT      0
#define SBK_SETUP_PRIORITY_MASK     0x00000100u
#define SBK_SETUP_PRIORITY_SHIFT    8

/* TIMEOUT, CODE_PART, SLOT_PART, WINDOW_FIRST and WINDOW_LAST */
#define SBK_TIMEOUT_MASK            0x00FFFFFFu
#define SBK_TIMEOUT_UNIT_CYCLES     1024u
#define SBK_CODE_PART_MASK          0x0000FFFFu
#define SBK_SLOT_PART_MASK          0x00000003u
#define SBK_WINDOW_PAGE_MASK        0x0FFFFFFFu
#define SBK_WINDOW_PAGE_SHIFT       12

/* RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL */
#define SBK_RING_BASE_LO_MASK       0xFFFFFF80u
#define SBK_RING_BASE_HI_MASK       0x000000FFu
#define SBK_RING_SIZE_MASK          0x0000000Fu
#define SBK_RING_COUNT_MASK         0x0000FFFFu

/* RING_ERROR */
#define SBK_RING_ERROR_FAILED_MASK  0x00000001u
#define SBK_RING_ERROR_FAILED_SHIFT 0
#define SBK_RING_ERROR_JOB_MASK     0x0000FF00u
#define SBK_RING_ERROR_JOB_SHIFT    8

/* Submission status codes */
#define SBK_SUBMIT_ACCEPTED         0u
#define SBK_SUBMIT_QUEUE_FULL       1u
#define SBK_SUBMIT_BAD_MODE         2u
#define SBK_SUBMIT_BAD_K            3u
#define SBK_SUBMIT_BAD_WINDOW       4u
#define SBK_SUBMIT_BAD_CODES        5u
#define SBK_SUBMIT_BAD_SOURCE       6u
#define SBK_SUBMIT_BAD_BINS         7u
#define SBK_SUBMIT_BAD_RATE         8u
#define SBK_SUBMIT_BAD_PARTITION    9u

/* =============================================================================
 * Descriptor
 * =============================================================================
 */

#define SBK_DESC_WORDS              16u

#define SBK_MODE_DUAL               0u
#define SBK_MODE_PILOT              1u
#define SBK_MODE_DATA               2u
#define SBK_MODE_EXHAUSTIVE         3u
#define SBK_MODE_FULL               4u

#define SBK_SOURCE_SLOT0            0u
#define SBK_SOURCE_SLOT1            1u
#define SBK_SOURCE_JOINED           2u

/* word 0 */
#define SBK_DESC0_MODE_MASK         0x00000007u
#define SBK_DESC0_MODE_SHIFT        0
#define SBK_DESC0_CHANNEL_MASK      0x00000008u
#define SBK_DESC0_CHANNEL_SHIFT     3
#define SBK_DESC0_K_MASK            0x000001F0u
#define SBK_DESC0_K_SHIFT           4
#define SBK_DESC0_LOG2_W_MASK       0x00001E00u
#define SBK_DESC0_LOG2_W_SHIFT      9
#define SBK_DESC0_BINS_MASK         0x00FF0000u
#define SBK_DESC0_BINS_SHIFT        16
#define SBK_DESC0_BLOCKS_MASK       0x1F000000u
#define SBK_DESC0_BLOCKS_SHIFT      24
#define SBK_DESC0_BOTH_MASK         0x20000000u
#define SBK_DESC0_BOTH_SHIFT        29

/* word 1 */
#define SBK_DESC1_DATA_SET_MASK     0x0000000Fu
#define SBK_DESC1_DATA_SET_SHIFT    0
#define SBK_DESC1_PILOT_SET_MASK    0x000000F0u
#define SBK_DESC1_PILOT_SET_SHIFT   4
#define SBK_DESC1_NOISE_SET_MASK    0x00000F00u
#define SBK_DESC1_NOISE_SET_SHIFT   8
#define SBK_DESC1_SOURCE_MASK       0x00003000u
#define SBK_DESC1_SOURCE_SHIFT      12

/* words 2 to 11 */
#define SBK_DESC_W0                 2u
#define SBK_DESC_F0                 3u
#define SBK_DESC_DF                 4u
#define SBK_DESC_R0                 5u
#define SBK_DESC_DR                 6u
#define SBK_DESC_START              7u
#define SBK_DESC_LENGTH             8u
#define SBK_DESC_THRESHOLD          9u
#define SBK_DESC_BASE_LO            10u
#define SBK_DESC_BASE_HI            11u

#define SBK_DESC_W0_MASK            0x00003FFFu
#define SBK_DESC_SAMPLES_MASK       0x000FFFFFu
#define SBK_DESC_THRESHOLD_MASK     0x0000FFFFu
#define SBK_DESC_THRESHOLD_FRAC     4
#define SBK_DESC_BASE_HI_MASK       0x000000FFu

/* =============================================================================
 * Record
 * =============================================================================
 */

#define SBK_RECORD_WORDS            32u
#define SBK_RECORD_PEAKS            8u

#define SBK_RECORD_OK               0u
#define SBK_RECORD_ABORTED          1u
#define SBK_RECORD_TIMEOUT          2u
#define SBK_RECORD_AXI_ERROR        3u
#define SBK_RECORD_FLUSHED          4u

/* word 0 */
#define SBK_REC0_CTX_MASK           0x00000003u
#define SBK_REC0_CTX_SHIFT          0
#define SBK_REC0_JOB_MASK           0x0000FF00u
#define SBK_REC0_JOB_SHIFT          8
#define SBK_REC0_STATUS_MASK        0x000F0000u
#define SBK_REC0_STATUS_SHIFT       16
#define SBK_REC0_PEAKS_MASK         0x00F00000u
#define SBK_REC0_PEAKS_SHIFT        20
#define SBK_REC0_RETRIES_MASK       0xFF000000u
#define SBK_REC0_RETRIES_SHIFT      24

/* word 1 */
#define SBK_REC1_BINS_MASK          0x000000FFu
#define SBK_REC1_BINS_SHIFT         0
#define SBK_REC1_FAIL_BIN_MASK      0x0000FF00u
#define SBK_REC1_FAIL_BIN_SHIFT     8

/* words 2 to 6 */
#define SBK_REC_NOISE_MEAN          2u
#define SBK_REC_THRESHOLD           3u
#define SBK_REC_ABOVE               4u
#define SBK_REC_HYPOTHESES          5u
#define SBK_REC_ACCESSES            6u

/* peak p at words 8 + 3p, 9 + 3p and 10 + 3p */
#define SBK_REC_PEAK_STAT(p)        (8u + 3u * (p))
#define SBK_REC_PEAK_PLACE(p)       (9u + 3u * (p))
#define SBK_REC_PEAK_COMBINATION(p) (10u + 3u * (p))

#define SBK_PEAK_PHASE_MASK         0x00003FFFu
#define SBK_PEAK_PHASE_SHIFT        0
#define SBK_PEAK_BIN_MASK           0x00FF0000u
#define SBK_PEAK_BIN_SHIFT          16

/* Float words: 8-bit exponent above a 24-bit normalized mantissa */
#define SBK_FLOAT_MANTISSA_MASK     0x00FFFFFFu
#define SBK_FLOAT_MANTISSA_SHIFT    0
#define SBK_FLOAT_EXPONENT_MASK     0xFF000000u
#define SBK_FLOAT_EXPONENT_SHIFT    24
#define SBK_FLOAT_EXPONENT_BIAS     64

/* =============================================================================
 * Result rings
 * =============================================================================
 */

#define SBK_RING_ENTRY_BYTES        128u
#define SBK_RING_LOG2_MAX           15u
#define SBK_RING_RX_LOG2_MAX        3u
#define SBK_RING_RX_WINDOW          0x1000u
#define SBK_RING_RX_CTX_STRIDE      0x400u

/* =============================================================================
 * Helpers
 * =============================================================================
 */

/* Byte offset of a context register */
static inline uint32_t sbk_ctx_reg(uint32_t ctx, uint32_t offset)
{
    return SBK_CTX_BASE + SBK_CTX_STRIDE * ctx + offset;
}

/* Records that a ring holds, from RING_HEAD and RING_TAIL */
static inline uint32_t sbk_ring_count(uint32_t head, uint32_t tail)
{
    return (head - tail) & SBK_RING_COUNT_MASK;
}

/* Entries of a ring, the receiver build capping RING_SIZE at 3 */
static inline uint32_t sbk_ring_entries(uint32_t log2_size, int offload)
{
    if (!offload && log2_size > SBK_RING_RX_LOG2_MAX) log2_size = SBK_RING_RX_LOG2_MAX;
    return 1u << log2_size;
}

/* Entry that holds record number 'record' of the context */
static inline uint32_t sbk_ring_entry(uint32_t record, uint32_t log2_size, int offload)
{
    return record & (sbk_ring_entries(log2_size, offload) - 1u);
}

/* Byte address of an entry in memory, offload build */
static inline uint64_t sbk_ring_entry_address(uint64_t base, uint32_t entry)
{
    return (base & ~(uint64_t)(SBK_RING_ENTRY_BYTES - 1u)) + (uint64_t)SBK_RING_ENTRY_BYTES * entry;
}

/* APB offset of word 'word' of an on-chip entry, receiver build */
static inline uint32_t sbk_ring_rx_word(uint32_t ctx, uint32_t entry, uint32_t word)
{
    return SBK_RING_RX_WINDOW + SBK_RING_RX_CTX_STRIDE * ctx + SBK_RING_ENTRY_BYTES * entry + 4u * word;
}

/* A ring is full when it holds at least its entries */
static inline int sbk_ring_full(uint32_t head, uint32_t tail, uint32_t log2_size, int offload)
{
    return sbk_ring_count(head, tail) >= sbk_ring_entries(log2_size, offload);
}

#endif /* SBK_REGS_H */
