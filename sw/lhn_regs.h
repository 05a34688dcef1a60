#ifndef LHN_REGS_H
#define LHN_REGS_H

#include <stdint.h>

/* Register offsets (bytes from the block base, 32-bit registers) */
#define LHN_ID_OFFSET          0x000u
#define LHN_MODE_OFFSET        0x004u
#define LHN_AGENT_EN_OFFSET    0x008u
#define LHN_STATUS_OFFSET      0x00Cu
#define LHN_ERR_STATUS_OFFSET  0x010u
#define LHN_ERR_INFO0_OFFSET   0x014u
#define LHN_ERR_LINE_LO_OFFSET 0x018u
#define LHN_ERR_LINE_HI_OFFSET 0x01Cu
#define LHN_ERR_COUNT_OFFSET   0x020u
#define LHN_IRQ_EN_OFFSET      0x024u

/* ID */
#define LHN_ID_VALUE 0x4C484E01u

/* MODE */
#define LHN_MODE_MOESI_SHIFT           0u
#define LHN_MODE_MOESI_MASK            0x00000001u
#define LHN_MODE_DIRECT_TRANSFER_SHIFT 1u
#define LHN_MODE_DIRECT_TRANSFER_MASK  0x00000002u
#define LHN_MODE_VICTIM_POLICY_SHIFT   2u
#define LHN_MODE_VICTIM_POLICY_MASK    0x0000000Cu

#define LHN_VICTIM_SINGLE_SHARER 0u
#define LHN_VICTIM_RANDOM        1u

/* STATUS */
#define LHN_STATUS_INIT_DONE_SHIFT 0u
#define LHN_STATUS_INIT_DONE_MASK  0x00000001u
#define LHN_STATUS_TRK_BUSY_SHIFT  8u
#define LHN_STATUS_TRK_BUSY_MASK   0x0000FF00u

/* ERR_STATUS (write 1 to clear) */
#define LHN_ERR_STATUS_VALID_SHIFT    0u
#define LHN_ERR_STATUS_VALID_MASK     0x00000001u
#define LHN_ERR_STATUS_OVERFLOW_SHIFT 1u
#define LHN_ERR_STATUS_OVERFLOW_MASK  0x00000002u

/* ERR_INFO0 */
#define LHN_ERR_INFO0_CODE_SHIFT  0u
#define LHN_ERR_INFO0_CODE_MASK   0x0000000Fu
#define LHN_ERR_INFO0_AGENT_SHIFT 4u
#define LHN_ERR_INFO0_AGENT_MASK  0x000001F0u
#define LHN_ERR_INFO0_TRK_SHIFT   9u
#define LHN_ERR_INFO0_TRK_MASK    0x0000FE00u

/* ERR_LINE_HI holds line address bits 41:32 */
#define LHN_ERR_LINE_HI_MASK 0x000003FFu

/* ERR_COUNT */
#define LHN_ERR_COUNT_MASK 0x0000FFFFu

/* IRQ_EN */
#define LHN_IRQ_EN_ERR_SHIFT 0u
#define LHN_IRQ_EN_ERR_MASK  0x00000001u

/* Error codes in ERR_INFO0.CODE */
#define LHN_ERR_NONE         0u
#define LHN_ERR_FLT_CE       1u
#define LHN_ERR_FLT_UE_TAG   2u
#define LHN_ERR_FLT_UE_STATE 3u
#define LHN_ERR_BUF_CE       4u
#define LHN_ERR_BUF_UE       5u
#define LHN_ERR_AXI_RD       6u
#define LHN_ERR_AXI_WR       7u
#define LHN_ERR_NO_CREDIT    8u
#define LHN_ERR_BAD_OPCODE   9u
#define LHN_ERR_UNEXPECTED   10u
#define LHN_ERR_AGENT_OFF    11u

/* Line address of the logged error; the byte address is the line shifted left by 6. */
static inline uint64_t lhn_err_line(uint32_t line_lo, uint32_t line_hi)
{
    return ((uint64_t)(line_hi & LHN_ERR_LINE_HI_MASK) << 32) | line_lo;
}

#endif /* LHN_REGS_H */
