/* Register map of the Lizardfish PCM controller (APB4, byte offsets from the block base) */
#ifndef LZF_PCMC_REGS_H
#define LZF_PCMC_REGS_H

/* ID */
#define LZF_PCMC_ID_OFFSET                      0x000u
#define LZF_PCMC_ID_RESET                       0x4C5A4601u

/* CTRL */
#define LZF_PCMC_CTRL_OFFSET                    0x004u
#define LZF_PCMC_CTRL_RESET                     0x00000004u
#define LZF_PCMC_CTRL_HOST_EN_SHIFT             0u
#define LZF_PCMC_CTRL_HOST_EN_MASK              0x00000001u
#define LZF_PCMC_CTRL_MAP_SYNC_SHIFT            1u
#define LZF_PCMC_CTRL_MAP_SYNC_MASK             0x00000002u
#define LZF_PCMC_CTRL_SCRUB_PAUSE_SHIFT         2u
#define LZF_PCMC_CTRL_SCRUB_PAUSE_MASK          0x00000004u
#define LZF_PCMC_CTRL_SLEEP_EN_SHIFT            3u
#define LZF_PCMC_CTRL_SLEEP_EN_MASK             0x00000008u
#define LZF_PCMC_CTRL_PD_EN_SHIFT               4u
#define LZF_PCMC_CTRL_PD_EN_MASK                0x00000010u

/* STATUS */
#define LZF_PCMC_STATUS_OFFSET                  0x008u
#define LZF_PCMC_STATUS_RESET                   0x00000000u
#define LZF_PCMC_STATUS_BUSY_SHIFT              0u
#define LZF_PCMC_STATUS_BUSY_MASK               0x00000001u
#define LZF_PCMC_STATUS_MAP_HOLD_SHIFT          1u
#define LZF_PCMC_STATUS_MAP_HOLD_MASK           0x00000002u
#define LZF_PCMC_STATUS_PAUSED_SHIFT            2u
#define LZF_PCMC_STATUS_PAUSED_MASK             0x00000004u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE share the cause bits */
#define LZF_PCMC_IRQ_STATUS_OFFSET              0x00Cu
#define LZF_PCMC_IRQ_STATUS_RESET               0x00000000u
#define LZF_PCMC_IRQ_ENABLE_OFFSET              0x010u
#define LZF_PCMC_IRQ_ENABLE_RESET               0x00000000u
#define LZF_PCMC_IRQ_MAP_CHANGE_SHIFT           0u
#define LZF_PCMC_IRQ_MAP_CHANGE_MASK            0x00000001u
#define LZF_PCMC_IRQ_UNCORR_READ_SHIFT          1u
#define LZF_PCMC_IRQ_UNCORR_READ_MASK           0x00000002u
#define LZF_PCMC_IRQ_FILL_FAIL_SHIFT            2u
#define LZF_PCMC_IRQ_FILL_FAIL_MASK             0x00000004u
#define LZF_PCMC_IRQ_RETIRE_SHIFT               3u
#define LZF_PCMC_IRQ_RETIRE_MASK                0x00000008u
#define LZF_PCMC_IRQ_WRITE_FAIL_SHIFT           4u
#define LZF_PCMC_IRQ_WRITE_FAIL_MASK            0x00000010u
#define LZF_PCMC_IRQ_LOG_OVERFLOW_SHIFT         5u
#define LZF_PCMC_IRQ_LOG_OVERFLOW_MASK          0x00000020u
#define LZF_PCMC_IRQ_SCRUB_UNCORR_SHIFT         6u
#define LZF_PCMC_IRQ_SCRUB_UNCORR_MASK          0x00000040u
#define LZF_PCMC_IRQ_MIGRATE_DONE_SHIFT         7u
#define LZF_PCMC_IRQ_MIGRATE_DONE_MASK          0x00000080u
#define LZF_PCMC_IRQ_RESIDUAL_SHIFT             8u
#define LZF_PCMC_IRQ_RESIDUAL_MASK              0x00000100u
#define LZF_PCMC_IRQ_ALL_MASK                   0x000001FFu

/* MAP_SEQ and MAP_ACK */
#define LZF_PCMC_MAP_SEQ_OFFSET                 0x014u
#define LZF_PCMC_MAP_SEQ_RESET                  0x00000000u
#define LZF_PCMC_MAP_SEQ_SEQ_SHIFT              0u
#define LZF_PCMC_MAP_SEQ_SEQ_MASK               0x0000FFFFu
#define LZF_PCMC_MAP_ACK_OFFSET                 0x018u
#define LZF_PCMC_MAP_ACK_RESET                  0x00000000u
#define LZF_PCMC_MAP_ACK_ACK_SHIFT              0u
#define LZF_PCMC_MAP_ACK_ACK_MASK               0x0000FFFFu

/* VERSION */
#define LZF_PCMC_VERSION_OFFSET                 0x01Cu
#define LZF_PCMC_VERSION_RESET                  0x00000102u
#define LZF_PCMC_VERSION_MINOR_SHIFT            0u
#define LZF_PCMC_VERSION_MINOR_MASK             0x000000FFu
#define LZF_PCMC_VERSION_MAJOR_SHIFT            8u
#define LZF_PCMC_VERSION_MAJOR_MASK             0x0000FF00u
/* DUAL_BANK is 1 in a two-bank block, so the bank count is 1 + DUAL_BANK. The reset value above
   is the one-bank block's. */
#define LZF_PCMC_VERSION_DUAL_BANK_SHIFT        16u
#define LZF_PCMC_VERSION_DUAL_BANK_MASK         0x00010000u
#define LZF_PCMC_BANKS(version)                 (1u + LZF_PCMC_FIELD_GET((version), \
                                                 LZF_PCMC_VERSION_DUAL_BANK_MASK, \
                                                 LZF_PCMC_VERSION_DUAL_BANK_SHIFT))

/* TIMING0 */
#define LZF_PCMC_TIMING0_OFFSET                 0x020u
#define LZF_PCMC_TIMING0_RESET                  0x00001008u
#define LZF_PCMC_TIMING0_T_SENSE_SHIFT          0u
#define LZF_PCMC_TIMING0_T_SENSE_MASK           0x0000000Fu
#define LZF_PCMC_TIMING0_T_PWRUP_SHIFT          8u
#define LZF_PCMC_TIMING0_T_PWRUP_MASK           0x0000FF00u

/* TIMING1 */
#define LZF_PCMC_TIMING1_OFFSET                 0x024u
#define LZF_PCMC_TIMING1_RESET                  0x00081804u
#define LZF_PCMC_TIMING1_T_RESET_SHIFT          0u
#define LZF_PCMC_TIMING1_T_RESET_MASK           0x000000FFu
#define LZF_PCMC_TIMING1_T_SET_SHIFT            8u
#define LZF_PCMC_TIMING1_T_SET_MASK             0x0000FF00u
#define LZF_PCMC_TIMING1_T_PSET_SHIFT           16u
#define LZF_PCMC_TIMING1_T_PSET_MASK            0x00FF0000u

/* PV_LIMITS */
#define LZF_PCMC_PV_LIMITS_OFFSET               0x028u
#define LZF_PCMC_PV_LIMITS_RESET                0x00010844u
#define LZF_PCMC_PV_LIMITS_SET_MAX_SHIFT        0u
#define LZF_PCMC_PV_LIMITS_SET_MAX_MASK         0x0000000Fu
#define LZF_PCMC_PV_LIMITS_RESET_MAX_SHIFT      4u
#define LZF_PCMC_PV_LIMITS_RESET_MAX_MASK       0x000000F0u
#define LZF_PCMC_PV_LIMITS_PSET_MAX_SHIFT       8u
#define LZF_PCMC_PV_LIMITS_PSET_MAX_MASK        0x00000F00u
#define LZF_PCMC_PV_LIMITS_RETIRE_ODD_SHIFT     12u
#define LZF_PCMC_PV_LIMITS_RETIRE_ODD_MASK      0x00007000u
#define LZF_PCMC_PV_LIMITS_RETIRE_EVEN_SHIFT    16u
#define LZF_PCMC_PV_LIMITS_RETIRE_EVEN_MASK     0x00070000u

/* CUR_WEIGHT */
#define LZF_PCMC_CUR_WEIGHT_OFFSET              0x02Cu
#define LZF_PCMC_CUR_WEIGHT_RESET               0x80010204u
#define LZF_PCMC_CUR_WEIGHT_RESET_WEIGHT_SHIFT  0u
#define LZF_PCMC_CUR_WEIGHT_RESET_WEIGHT_MASK   0x000000FFu
#define LZF_PCMC_CUR_WEIGHT_SET_WEIGHT_SHIFT    8u
#define LZF_PCMC_CUR_WEIGHT_SET_WEIGHT_MASK     0x0000FF00u
#define LZF_PCMC_CUR_WEIGHT_PSET_WEIGHT_SHIFT   16u
#define LZF_PCMC_CUR_WEIGHT_PSET_WEIGHT_MASK    0x00FF0000u
#define LZF_PCMC_CUR_WEIGHT_MAX_REQUEST_SHIFT   24u
#define LZF_PCMC_CUR_WEIGHT_MAX_REQUEST_MASK    0xFF000000u

/* ARB */
#define LZF_PCMC_ARB_OFFSET                     0x030u
#define LZF_PCMC_ARB_RESET                      0x00000408u
#define LZF_PCMC_ARB_READ_RUN_LIMIT_SHIFT       0u
#define LZF_PCMC_ARB_READ_RUN_LIMIT_MASK        0x000000FFu
#define LZF_PCMC_ARB_PAUSE_READS_SHIFT          8u
#define LZF_PCMC_ARB_PAUSE_READS_MASK           0x0000FF00u

/* WEAR */
#define LZF_PCMC_WEAR_OFFSET                    0x034u
#define LZF_PCMC_WEAR_RESET                     0x00000064u
#define LZF_PCMC_WEAR_GAP_INTERVAL_SHIFT        0u
#define LZF_PCMC_WEAR_GAP_INTERVAL_MASK         0x0000FFFFu

/* SCRUB */
#define LZF_PCMC_SCRUB_OFFSET                   0x038u
#define LZF_PCMC_SCRUB_RESET                    0x03320400u
#define LZF_PCMC_SCRUB_SCRUB_IDLE_SHIFT         0u
#define LZF_PCMC_SCRUB_SCRUB_IDLE_MASK          0x0000FFFFu
#define LZF_PCMC_SCRUB_REFRESH_BITS_SHIFT       16u
#define LZF_PCMC_SCRUB_REFRESH_BITS_MASK        0x00070000u
#define LZF_PCMC_SCRUB_REFRESH_AGE_SHIFT        20u
#define LZF_PCMC_SCRUB_REFRESH_AGE_MASK         0x00300000u
#define LZF_PCMC_SCRUB_MIGRATE_WEAR_SHIFT       24u
#define LZF_PCMC_SCRUB_MIGRATE_WEAR_MASK        0x07000000u
/* MIGRATE_WEAR values from this one up start no migration */
#define LZF_PCMC_SCRUB_MIGRATE_WEAR_NEVER       4u

/* SLEEP */
#define LZF_PCMC_SLEEP_OFFSET                   0x03Cu
#define LZF_PCMC_SLEEP_RESET                    0x00000100u
#define LZF_PCMC_SLEEP_SLEEP_IDLE_SHIFT         0u
#define LZF_PCMC_SLEEP_SLEEP_IDLE_MASK          0x0000FFFFu

/* EPOCH */
#define LZF_PCMC_EPOCH_OFFSET                   0x040u
#define LZF_PCMC_EPOCH_RESET                    0x00000014u
#define LZF_PCMC_EPOCH_EPOCH_SHIFT_SHIFT        0u
#define LZF_PCMC_EPOCH_EPOCH_SHIFT_MASK         0x0000001Fu

/* AGE_THRESH0..2 */
#define LZF_PCMC_AGE_THRESH_COUNT               3u
#define LZF_PCMC_AGE_THRESH_OFFSET(n)           (0x044u + 4u * (unsigned)(n))
#define LZF_PCMC_AGE_THRESH0_RESET              0x00000010u
#define LZF_PCMC_AGE_THRESH1_RESET              0x00000100u
#define LZF_PCMC_AGE_THRESH2_RESET              0x00001000u
#define LZF_PCMC_AGE_THRESH_THRESH_SHIFT        0u
#define LZF_PCMC_AGE_THRESH_THRESH_MASK         0x0000FFFFu

/* WEAR_THRESH0..2 */
#define LZF_PCMC_WEAR_THRESH_COUNT              3u
#define LZF_PCMC_WEAR_THRESH_OFFSET(n)          (0x050u + 4u * (unsigned)(n))
#define LZF_PCMC_WEAR_THRESH0_RESET             0x00000400u
#define LZF_PCMC_WEAR_THRESH1_RESET             0x00004000u
#define LZF_PCMC_WEAR_THRESH2_RESET             0x00040000u
#define LZF_PCMC_WEAR_THRESH_THRESH_SHIFT       0u
#define LZF_PCMC_WEAR_THRESH_THRESH_MASK        0x00FFFFFFu

/* Reference set layout of VERIFY_LO, VERIFY_HI, REF_TABLEn and LADDERn */
#define LZF_PCMC_REFS_R0_SHIFT                  0u
#define LZF_PCMC_REFS_R0_MASK                   0x0000003Fu
#define LZF_PCMC_REFS_R1_SHIFT                  8u
#define LZF_PCMC_REFS_R1_MASK                   0x00003F00u
#define LZF_PCMC_REFS_R2_SHIFT                  16u
#define LZF_PCMC_REFS_R2_MASK                   0x003F0000u

/* VERIFY_LO and VERIFY_HI */
#define LZF_PCMC_VERIFY_LO_OFFSET               0x05Cu
#define LZF_PCMC_VERIFY_LO_RESET                0x00261510u
#define LZF_PCMC_VERIFY_HI_OFFSET               0x060u
#define LZF_PCMC_VERIFY_HI_RESET                0x002A1712u

/* LADDER_STEPS */
#define LZF_PCMC_LADDER_STEPS_OFFSET            0x064u
#define LZF_PCMC_LADDER_STEPS_RESET             0x00000000u
#define LZF_PCMC_LADDER_STEPS_STEPS_SHIFT       0u
#define LZF_PCMC_LADDER_STEPS_STEPS_MASK        0x0000000Fu
#define LZF_PCMC_LADDER_STEPS_MAX               8u

/* REF_TABLE0..15, entry = age bucket * 4 + wear bucket */
#define LZF_PCMC_REF_TABLE_COUNT                16u
#define LZF_PCMC_REF_TABLE_OFFSET(n)            (0x080u + 4u * (unsigned)(n))
#define LZF_PCMC_REF_TABLE_RESET                0x00281611u
#define LZF_PCMC_REF_TABLE_INDEX(age, wear)     (4u * (unsigned)(age) + (unsigned)(wear))

/* LADDER0..7, signed six-bit offsets of step n+1 in the reference set layout */
#define LZF_PCMC_LADDER_COUNT                   8u
#define LZF_PCMC_LADDER_OFFSET(n)               (0x0C0u + 4u * (unsigned)(n))
#define LZF_PCMC_LADDER_RESET                   0x00000000u

/* Map sizes. With one bank the map spans the macro. With two banks, LA bit 14 (AXI address bit
   20) is the bank and each bank is a start-gap array of its own, with rows numbered within the
   bank. */
#define LZF_PCMC_LINES                          32768u
#define LZF_PCMC_SLOTS                          32769u
#define LZF_PCMC_SPARES                         64u
#define LZF_PCMC_SPARE_BASE                     32769u
#define LZF_PCMC_ROWS                           32833u
#define LZF_PCMC_REGIONS                        32u
#define LZF_PCMC_BANK_LA_BIT                    14u
#define LZF_PCMC_BANK_ADDR_BIT                  20u
#define LZF_PCMC_BANK_LINES                     16384u
#define LZF_PCMC_BANK_SLOTS                     16385u
#define LZF_PCMC_BANK_SPARES                    32u
#define LZF_PCMC_BANK_SPARE_BASE                16385u
#define LZF_PCMC_BANK_ROWS                      16417u
#define LZF_PCMC_BANK_REGIONS                   16u

/* START (map), bank 0's with two banks, then stored mod 16384 */
#define LZF_PCMC_START_OFFSET                   0x100u
#define LZF_PCMC_START_RESET                    0x00000000u
#define LZF_PCMC_START_START_SHIFT              0u
#define LZF_PCMC_START_START_MASK               0x00007FFFu

/* GAP (map), stored as 32768 above 32768, or as 16384 above 16384 with two banks */
#define LZF_PCMC_GAP_OFFSET                     0x104u
#define LZF_PCMC_GAP_RESET                      0x00008000u
#define LZF_PCMC_GAP_GAP_SHIFT                  0u
#define LZF_PCMC_GAP_GAP_MASK                   0x0000FFFFu

/* SPARE_PTR (map), refused at or below the spare of a valid RETIREn entry of its bank, stored as 64
   above 64, or as 32 above 32 with two banks */
#define LZF_PCMC_SPARE_PTR_OFFSET               0x108u
#define LZF_PCMC_SPARE_PTR_RESET                0x00000000u
#define LZF_PCMC_SPARE_PTR_PTR_SHIFT            0u
#define LZF_PCMC_SPARE_PTR_PTR_MASK             0x0000007Fu
#define LZF_PCMC_SPARE_PTR_NONE                 64u
#define LZF_PCMC_SPARE_PTR_BANK_NONE            32u

/* REWRITE (map), slot whose line is saved in the gap row during an in-place rewrite */
#define LZF_PCMC_REWRITE_OFFSET                 0x10Cu
#define LZF_PCMC_REWRITE_RESET                  0x00000000u
#define LZF_PCMC_REWRITE_SLOT_SHIFT             0u
#define LZF_PCMC_REWRITE_SLOT_MASK              0x0000FFFFu
#define LZF_PCMC_REWRITE_BANK_SHIFT             16u
#define LZF_PCMC_REWRITE_BANK_MASK              0x00010000u
#define LZF_PCMC_REWRITE_VALID_SHIFT            31u
#define LZF_PCMC_REWRITE_VALID_MASK             0x80000000u

/* Bank 1's START, GAP and SPARE_PTR (map), two banks only: unmapped with one bank */
#define LZF_PCMC_START1_OFFSET                  0x110u
#define LZF_PCMC_START1_RESET                   0x00000000u
#define LZF_PCMC_START1_START_SHIFT             0u
#define LZF_PCMC_START1_START_MASK              0x00003FFFu
#define LZF_PCMC_GAP1_OFFSET                    0x114u
#define LZF_PCMC_GAP1_RESET                     0x00004000u
#define LZF_PCMC_GAP1_GAP_SHIFT                 0u
#define LZF_PCMC_GAP1_GAP_MASK                  0x0000FFFFu
#define LZF_PCMC_SPARE_PTR1_OFFSET              0x118u
#define LZF_PCMC_SPARE_PTR1_RESET               0x00000000u
#define LZF_PCMC_SPARE_PTR1_PTR_SHIFT           0u
#define LZF_PCMC_SPARE_PTR1_PTR_MASK            0x0000003Fu

/* Reset of GAP in a two-bank block, as GAP1 */
#define LZF_PCMC_BANK_GAP_RESET                 0x00004000u

/* Map registers of bank b (0 or 1) in a two-bank block */
#define LZF_PCMC_BANK_START_OFFSET(b)           ((b) ? LZF_PCMC_START1_OFFSET \
                                                     : LZF_PCMC_START_OFFSET)
#define LZF_PCMC_BANK_GAP_OFFSET(b)             ((b) ? LZF_PCMC_GAP1_OFFSET \
                                                     : LZF_PCMC_GAP_OFFSET)
#define LZF_PCMC_BANK_SPARE_PTR_OFFSET(b)       ((b) ? LZF_PCMC_SPARE_PTR1_OFFSET \
                                                     : LZF_PCMC_SPARE_PTR_OFFSET)

/* REGION0..31 (map); with two banks region n is in bank n / 16 */
#define LZF_PCMC_REGION_COUNT                   32u
#define LZF_PCMC_REGION_OFFSET(n)               (0x180u + 4u * (unsigned)(n))
#define LZF_PCMC_REGION_RESET                   0x00000000u
#define LZF_PCMC_REGION_FORMAT_SHIFT            0u
#define LZF_PCMC_REGION_FORMAT_MASK             0x00000001u
#define LZF_PCMC_REGION_MIGRATE_SHIFT           1u
#define LZF_PCMC_REGION_MIGRATE_MASK            0x00000002u

/* RETIRE0..63 (map), a valid entry repeating the slot or spare of another valid entry of its bank,
   or with a spare at or above its bank's SPARE_PTR, is refused. With two banks SPARE is the spare
   within the bank (row 16385 + SPARE of that bank); with one bank BANK reads 0. */
#define LZF_PCMC_RETIRE_COUNT                   64u
#define LZF_PCMC_RETIRE_OFFSET(n)               (0x200u + 4u * (unsigned)(n))
#define LZF_PCMC_RETIRE_RESET                   0x00000000u
#define LZF_PCMC_RETIRE_SLOT_SHIFT              0u
#define LZF_PCMC_RETIRE_SLOT_MASK               0x0000FFFFu
#define LZF_PCMC_RETIRE_SPARE_SHIFT             16u
#define LZF_PCMC_RETIRE_SPARE_MASK              0x003F0000u
#define LZF_PCMC_RETIRE_BANK_SHIFT              24u
#define LZF_PCMC_RETIRE_BANK_MASK               0x01000000u
#define LZF_PCMC_RETIRE_VALID_SHIFT             31u
#define LZF_PCMC_RETIRE_VALID_MASK              0x80000000u

/* PCOUNT0..31 (map), saved and restored with the map */
#define LZF_PCMC_PCOUNT_COUNT                   32u
#define LZF_PCMC_PCOUNT_OFFSET(n)               (0x300u + 4u * (unsigned)(n))
#define LZF_PCMC_PCOUNT_RESET                   0x00000000u
#define LZF_PCMC_PCOUNT_COUNT_SHIFT             0u
#define LZF_PCMC_PCOUNT_COUNT_MASK              0x00FFFFFFu

/* AGE0..31 (map), saved and restored with the map */
#define LZF_PCMC_AGE_COUNT                      32u
#define LZF_PCMC_AGE_OFFSET(n)                  (0x380u + 4u * (unsigned)(n))
#define LZF_PCMC_AGE_RESET                      0x00000000u
#define LZF_PCMC_AGE_AGE_SHIFT                  0u
#define LZF_PCMC_AGE_AGE_MASK                   0x0000FFFFu

/* Error counters */
#define LZF_PCMC_CNT_CORR_ODD_OFFSET            0x400u
#define LZF_PCMC_CNT_CORR_EVEN_OFFSET           0x404u
#define LZF_PCMC_CNT_UNCORR_ODD_OFFSET          0x408u
#define LZF_PCMC_CNT_UNCORR_EVEN_OFFSET         0x40Cu
#define LZF_PCMC_CNT_RESET                      0x00000000u

/* LOG_STATUS and LOG_POP */
#define LZF_PCMC_LOG_STATUS_OFFSET              0x410u
#define LZF_PCMC_LOG_STATUS_RESET               0x00000000u
#define LZF_PCMC_LOG_STATUS_COUNT_SHIFT         0u
#define LZF_PCMC_LOG_STATUS_COUNT_MASK          0x0000000Fu
#define LZF_PCMC_LOG_STATUS_OVERFLOW_SHIFT      8u
#define LZF_PCMC_LOG_STATUS_OVERFLOW_MASK       0x00000100u
#define LZF_PCMC_LOG_POP_OFFSET                 0x414u
#define LZF_PCMC_LOG_POP_RESET                  0x00000000u
#define LZF_PCMC_LOG_POP_ADDR_SHIFT             0u
#define LZF_PCMC_LOG_POP_ADDR_MASK              0x001FFFFFu
#define LZF_PCMC_LOG_DEPTH                      8u

/* Residual log: RESID_STATUS, RESID_POP and the residual totals */
#define LZF_PCMC_RESID_STATUS_OFFSET            0x418u
#define LZF_PCMC_RESID_STATUS_RESET             0x00000000u
#define LZF_PCMC_RESID_STATUS_COUNT_SHIFT       0u
#define LZF_PCMC_RESID_STATUS_COUNT_MASK        0x0000000Fu
#define LZF_PCMC_RESID_STATUS_OVERFLOW_SHIFT    8u
#define LZF_PCMC_RESID_STATUS_OVERFLOW_MASK     0x00000100u
#define LZF_PCMC_RESID_POP_OFFSET               0x41Cu
#define LZF_PCMC_RESID_POP_RESET                0x00000000u
#define LZF_PCMC_RESID_POP_LA_SHIFT             0u
#define LZF_PCMC_RESID_POP_LA_MASK              0x00007FFFu
#define LZF_PCMC_RESID_POP_FLIPS_SHIFT          16u
#define LZF_PCMC_RESID_POP_FLIPS_MASK           0x00FF0000u
#define LZF_PCMC_RESID_POP_ODD_SHIFT            24u
#define LZF_PCMC_RESID_POP_ODD_MASK             0x0F000000u
#define LZF_PCMC_RESID_POP_EVEN_SHIFT           28u
#define LZF_PCMC_RESID_POP_EVEN_MASK            0xF0000000u
#define LZF_PCMC_RESID_DEPTH                    8u
#define LZF_PCMC_RESID_TOTAL_ODD_OFFSET         0x420u
#define LZF_PCMC_RESID_TOTAL_EVEN_OFFSET        0x424u
#define LZF_PCMC_RESID_TOTAL_RESET              0x00000000u

/* PAUSE_COUNT, saturating */
#define LZF_PCMC_PAUSE_COUNT_OFFSET             0x428u
#define LZF_PCMC_PAUSE_COUNT_RESET              0x00000000u
#define LZF_PCMC_PAUSE_COUNT_MAX                0xFFFFFFFFu

/* Field helpers */
#define LZF_PCMC_FIELD_GET(value, mask, shift)  (((value) & (mask)) >> (shift))
#define LZF_PCMC_FIELD_PREP(field, mask, shift) (((unsigned)(field) << (shift)) & (mask))

#endif /* LZF_PCMC_REGS_H */
