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
#define SLV_REG_IN_DEADLINE 0x020u
#define SLV_REG_EVLOG_STATUS 0x024u
#define SLV_REG_STATS_STATUS 0x028u
#define SLV_REG_STATS_ACK 0x02Cu
#define SLV_REG_EVLOG_DATA0 0x030u
#define SLV_REG_EVLOG_DATA1 0x034u
#define SLV_REG_EVLOG_DATA2 0x038u
#define SLV_REG_EVLOG_DATA3 0x03Cu
#define SLV_REG_EVLOG_DATA(w) (SLV_REG_EVLOG_DATA0 + 4u * (unsigned)(w))
#define SLV_REG_CNT_BASE 0x040u
#define SLV_REG_SHADOW_BASE 0x100u
#define SLV_REG_ACTIVE_BASE 0x200u
#define SLV_REG_PENDING_BASE 0x300u
#define SLV_REG_STATS_BASE 0x400u

#define SLV_ID_VALUE 0x534C0100u
#define SLV_ID_CODE(id) (((id) >> 16) & 0xFFFFu)
#define SLV_ID_MAJOR(id) (((id) >> 8) & 0xFFu)
#define SLV_ID_MINOR(id) ((id) & 0xFFu)

/* counters */
#define SLV_CNT_INVALID_DESC 0
#define SLV_CNT_SLOT_SKIPPED 1
#define SLV_CNT_LATE_CHAN 2
#define SLV_CNT_TLAST_MISSING 3
#define SLV_CNT_EARLY_END 4
#define SLV_CNT_SYM_SEQ 5
#define SLV_CNT_ERASED_TILE 6
#define SLV_CNT_TILE_ISSUED 7
#define SLV_CNT_LATE_INPUT 8
#define SLV_CNT_LATE_OUTPUT 9
#define SLV_CNT_EVLOG_LOST 10
#define SLV_CNT_STATS_OVERRUN 11
#define SLV_NUM_CNT 12
#define SLV_CNT_SLOTS 16
#define SLV_CNT_W 32
#define SLV_REG_CNT(n) (SLV_REG_CNT_BASE + 4u * (unsigned)(n))

/* interrupt status and mask bits */
#define SLV_IRQ_INVALID_DESC 0
#define SLV_IRQ_SLOT_SKIPPED 1
#define SLV_IRQ_LATE_CHAN 2
#define SLV_IRQ_FRAMING 3
#define SLV_IRQ_ERASED_TILE 4
#define SLV_IRQ_COMMIT 5
#define SLV_IRQ_LATE_INPUT 6
#define SLV_IRQ_LATE_OUTPUT 7
#define SLV_IRQ_EVLOG_LOST 8
#define SLV_IRQ_STATS_READY 9
#define SLV_NUM_IRQ 10
#define SLV_IRQ_ALL_MASK 0x3FFu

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

/* input deadline */
#define SLV_IN_DEADLINE_W 16
#define SLV_IN_DEADLINE_MASK 0x0000FFFFu
#define SLV_IN_DEADLINE_RESET 0xFFFFu

/* event log */
#define SLV_LOG_DEPTH 16
#define SLV_ELS_LEVEL_LSB 0
#define SLV_ELS_LEVEL_W 5
#define SLV_ELS_LEVEL_MASK 0x0000001Fu
#define SLV_ELS_LOST 8
#define SLV_EL0_KIND_LSB 0
#define SLV_EL0_KIND_MASK 0x0000000Fu
#define SLV_EL0_CAUSE 4
#define SLV_EL0_ALLOC_LSB 8
#define SLV_EL0_ALLOC_MASK 0x00000F00u
#define SLV_EL0_SYM_LSB 12
#define SLV_EL0_SYM_MASK 0x0000F000u
#define SLV_EL0_SLOT_LSB 16
#define SLV_EL0_SLOT_MASK 0x00FF0000u
#define SLV_EL0_VALID 31
#define SLV_EL1_RNTI_LSB 0
#define SLV_EL1_RNTI_MASK 0x0000FFFFu

/* event kinds */
#define SLV_LOG_LATE_INPUT 1
#define SLV_LOG_LATE_OUTPUT 2
#define SLV_LOG_SLOT_SKIPPED 3
#define SLV_LOG_LATE_CHAN 4
#define SLV_LOG_TLAST_MISSING 5
#define SLV_LOG_EARLY_END 6
#define SLV_LOG_SYM_SEQ 7

/* quality statistics */
#define SLV_SS_READY 0
#define SLV_SS_WAITING 1
#define SLV_SS_SLOT_LSB 8
#define SLV_SS_SLOT_MASK 0x0000FF00u
#define SLV_SS_SEQ_LSB 16
#define SLV_SS_SEQ_MASK 0xFFFF0000u
#define SLV_ST_SEQ_W 16
#define SLV_ST_WORDS_PER_ALLOC 16
#define SLV_ST_WORD_W 8
#define SLV_REG_STATS(a, w) (SLV_REG_STATS_BASE + 64u * (unsigned)(a) + 4u * (unsigned)(w))
#define SLV_SP0_RNTI_LSB 0
#define SLV_SP0_RNTI_MASK 0x0000FFFFu
#define SLV_SP0_LAYERS_LSB 16
#define SLV_SP0_LAYERS_MASK 0x00070000u
#define SLV_SP0_VALID 24
#define SLV_SP1_TILES_LSB 0
#define SLV_SP1_TILES_MASK 0x0000FFFFu
#define SLV_SP1_ERASED_LSB 16
#define SLV_SP1_ERASED_MASK 0xFFFF0000u
#define SLV_SP_SINR_WORD 2
#define SLV_SP_EVM_WORD 6
#define SLV_SP_SINR_LAYER_WORD(l) (SLV_SP_SINR_WORD + (unsigned)(l))
#define SLV_SP_EVM_LAYER_WORD(l) (SLV_SP_EVM_WORD + (unsigned)(l))
#define SLV_SP_MANT_LSB 0
#define SLV_SP_MANT_MASK 0x0000FFFFu
#define SLV_SP_EXP_LSB 16
#define SLV_SP_EXP_MASK 0x003F0000u

#endif
