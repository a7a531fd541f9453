#ifndef SLV_REGS_H
#define SLV_REGS_H

/* register byte offsets from the block base */
#define SLV_REG_ID 0x000u
#define SLV_REG_SLOT_NEXT 0x004u
#define SLV_REG_ALLOC_COUNT 0x008u
#define SLV_REG_ARM 0x00Cu
#define SLV_REG_STATUS 0x010u
#define SLV_REG_IRQ_STATUS 0x014u
#define SLV_REG_IRQ_MASK 0x018u
#define SLV_REG_CNT_CLEAR 0x01Cu
#define SLV_REG_CNT_BASE 0x040u
#define SLV_REG_SHADOW_BASE 0x100u
#define SLV_REG_ACTIVE_BASE 0x200u
#define SLV_REG_PENDING_BASE 0x300u

#define SLV_ID_VALUE 0x534C0100u

/* counters */
#define SLV_CNT_INVALID_DESC 0
#define SLV_CNT_SLOT_SKIPPED 1
#define SLV_CNT_LATE_CHAN 2
#define SLV_CNT_TLAST_MISSING 3
#define SLV_CNT_EARLY_END 4
#define SLV_CNT_SYM_SEQ 5
#define SLV_CNT_ERASED_TILE 6
#define SLV_CNT_TILE_ISSUED 7
#define SLV_NUM_CNT 8
#define SLV_CNT_W 32
#define SLV_REG_CNT(n) (SLV_REG_CNT_BASE + 4u * (unsigned)(n))

/* interrupt status and mask bits */
#define SLV_IRQ_INVALID_DESC 0
#define SLV_IRQ_SLOT_SKIPPED 1
#define SLV_IRQ_LATE_CHAN 2
#define SLV_IRQ_FRAMING 3
#define SLV_IRQ_ERASED_TILE 4
#define SLV_IRQ_COMMIT 5
#define SLV_NUM_IRQ 6
#define SLV_IRQ_ALL_MASK 0x3Fu

/* status fields */
#define SLV_ST_ARMED 0
#define SLV_ST_PENDING 1
#define SLV_ST_ACTIVE 2
#define SLV_ST_DEFERRED 3
#define SLV_ST_ACT_SLOT_LSB 8
#define SLV_ST_ACT_SLOT_MASK 0x0000FF00u
#define SLV_ST_PEND_SLOT_LSB 16
#define SLV_ST_PEND_SLOT_MASK 0x00FF0000u
#define SLV_ST_ACT_COUNT_LSB 24
#define SLV_ST_ACT_COUNT_MASK 0x1F000000u

/* allocation tables, four words per entry */
#define SLV_DW_PER_ENTRY 4
#define SLV_NUM_ALLOC 16
#define SLV_ALLOC_COUNT_MAX 16
#define SLV_REG_SHADOW(e, w) (SLV_REG_SHADOW_BASE + 16u * (unsigned)(e) + 4u * (unsigned)(w))
#define SLV_REG_ACTIVE(e, w) (SLV_REG_ACTIVE_BASE + 16u * (unsigned)(e) + 4u * (unsigned)(w))
#define SLV_REG_PENDING(e, w) (SLV_REG_PENDING_BASE + 16u * (unsigned)(e) + 4u * (unsigned)(w))

/* word 0 */
#define SLV_D0_RNTI_LSB 0
#define SLV_D0_RNTI_MASK 0x0000FFFFu
#define SLV_D0_START_PRB_LSB 16
#define SLV_D0_START_PRB_MASK 0x01FF0000u

/* word 1 */
#define SLV_D1_PRB_COUNT_LSB 0
#define SLV_D1_PRB_COUNT_MASK 0x000001FFu
#define SLV_D1_START_SYM_LSB 16
#define SLV_D1_START_SYM_MASK 0x000F0000u
#define SLV_D1_SYM_COUNT_LSB 24
#define SLV_D1_SYM_COUNT_MASK 0x0F000000u

/* word 2 */
#define SLV_D2_DMRS_MASK_LSB 0
#define SLV_D2_DMRS_MASK_MASK 0x00003FFFu
#define SLV_D2_DMRS_MODE_LSB 16
#define SLV_D2_DMRS_MODE_MASK 0x00010000u
#define SLV_D2_LAYERS_LSB 20
#define SLV_D2_LAYERS_MASK 0x00700000u
#define SLV_D2_MOD_LSB 24
#define SLV_D2_MOD_MASK 0x03000000u

/* word 3 */
#define SLV_D3_SCALE_LSB 0
#define SLV_D3_SCALE_MASK 0x000000FFu
#define SLV_D3_DEADLINE_LSB 16
#define SLV_D3_DEADLINE_MASK 0xFFFF0000u

#endif
