/* Spot checks of the register header against the register table */
#include <stdio.h>

#include "lzf_pcmc_regs.h"

static int failures;

static void expect(const char *what, unsigned actual, unsigned expected)
{
    if (actual != expected) {
        printf("mismatch %s: 0x%08x, expected 0x%08x\n", what, actual, expected);
        failures++;
    }
}

int main(void)
{
    expect("CTRL offset", LZF_PCMC_CTRL_OFFSET, 0x004u);
    expect("CTRL reset", LZF_PCMC_CTRL_RESET, 0x4u);
    expect("SCRUB_PAUSE mask", LZF_PCMC_CTRL_SCRUB_PAUSE_MASK, 1u << 2);
    expect("MAP_ACK offset", LZF_PCMC_MAP_ACK_OFFSET, 0x018u);
    expect("TIMING0 offset", LZF_PCMC_TIMING0_OFFSET, 0x020u);
    expect("T_SET field", LZF_PCMC_FIELD_GET(LZF_PCMC_TIMING1_RESET, LZF_PCMC_TIMING1_T_SET_MASK,
                                             LZF_PCMC_TIMING1_T_SET_SHIFT), 24u);
    expect("RETIRE_EVEN reset", LZF_PCMC_FIELD_GET(LZF_PCMC_PV_LIMITS_RESET,
                                                   LZF_PCMC_PV_LIMITS_RETIRE_EVEN_MASK,
                                                   LZF_PCMC_PV_LIMITS_RETIRE_EVEN_SHIFT), 1u);
    expect("MAX_REQUEST reset", LZF_PCMC_FIELD_GET(LZF_PCMC_CUR_WEIGHT_RESET,
                                                   LZF_PCMC_CUR_WEIGHT_MAX_REQUEST_MASK,
                                                   LZF_PCMC_CUR_WEIGHT_MAX_REQUEST_SHIFT), 128u);
    expect("VERIFY_HI offset", LZF_PCMC_VERIFY_HI_OFFSET, 0x060u);
    expect("REF_TABLE15 offset", LZF_PCMC_REF_TABLE_OFFSET(15), 0x0BCu);
    expect("REF_TABLE R1 reset", LZF_PCMC_FIELD_GET(LZF_PCMC_REF_TABLE_RESET, LZF_PCMC_REFS_R1_MASK,
                                                    LZF_PCMC_REFS_R1_SHIFT), 22u);
    expect("LADDER7 offset", LZF_PCMC_LADDER_OFFSET(7), 0x0DCu);
    expect("GAP reset", LZF_PCMC_GAP_RESET, 32768u);
    expect("REGION31 offset", LZF_PCMC_REGION_OFFSET(31), 0x1FCu);
    expect("RETIRE63 offset", LZF_PCMC_RETIRE_OFFSET(63), 0x2FCu);
    expect("RETIRE VALID mask", LZF_PCMC_RETIRE_VALID_MASK, 1u << 31);
    expect("AGE0 offset", LZF_PCMC_AGE_OFFSET(0), 0x380u);
    expect("CNT_UNCORR_EVEN offset", LZF_PCMC_CNT_UNCORR_EVEN_OFFSET, 0x40Cu);
    expect("LOG_POP offset", LZF_PCMC_LOG_POP_OFFSET, 0x414u);
    expect("RESID_STATUS offset", LZF_PCMC_RESID_STATUS_OFFSET, 0x418u);
    expect("RESID_POP offset", LZF_PCMC_RESID_POP_OFFSET, 0x41Cu);
    expect("RESID_POP FLIPS mask", LZF_PCMC_RESID_POP_FLIPS_MASK, 0xFFu << 16);
    expect("RESID_POP EVEN shift", LZF_PCMC_RESID_POP_EVEN_SHIFT, 28u);
    expect("RESID_TOTAL_EVEN offset", LZF_PCMC_RESID_TOTAL_EVEN_OFFSET, 0x424u);
    expect("RESIDUAL irq", LZF_PCMC_IRQ_RESIDUAL_MASK, 1u << 8);
    expect("LOG_OVERFLOW irq", LZF_PCMC_IRQ_LOG_OVERFLOW_MASK, 1u << 5);
    expect("ID reset", LZF_PCMC_ID_RESET, 0x4C5A4601u);
    expect("VERSION offset", LZF_PCMC_VERSION_OFFSET, 0x01Cu);
    expect("VERSION reset", LZF_PCMC_VERSION_RESET, 0x00000102u);
    expect("VERSION MAJOR reset", LZF_PCMC_FIELD_GET(LZF_PCMC_VERSION_RESET,
                                                     LZF_PCMC_VERSION_MAJOR_MASK,
                                                     LZF_PCMC_VERSION_MAJOR_SHIFT), 1u);
    expect("VERSION MINOR reset", LZF_PCMC_FIELD_GET(LZF_PCMC_VERSION_RESET,
                                                     LZF_PCMC_VERSION_MINOR_MASK,
                                                     LZF_PCMC_VERSION_MINOR_SHIFT), 2u);
    expect("SCRUB reset", LZF_PCMC_SCRUB_RESET, 0x03320400u);
    expect("MIGRATE_WEAR mask", LZF_PCMC_SCRUB_MIGRATE_WEAR_MASK, 7u << 24);
    expect("MIGRATE_WEAR reset", LZF_PCMC_FIELD_GET(LZF_PCMC_SCRUB_RESET,
                                                    LZF_PCMC_SCRUB_MIGRATE_WEAR_MASK,
                                                    LZF_PCMC_SCRUB_MIGRATE_WEAR_SHIFT), 3u);
    expect("MIGRATE_WEAR never", LZF_PCMC_SCRUB_MIGRATE_WEAR_NEVER, 4u);
    expect("ARB offset", LZF_PCMC_ARB_OFFSET, 0x030u);
    expect("ARB reset", LZF_PCMC_ARB_RESET, 0x00000408u);
    expect("READ_RUN_LIMIT reset", LZF_PCMC_FIELD_GET(LZF_PCMC_ARB_RESET,
                                                      LZF_PCMC_ARB_READ_RUN_LIMIT_MASK,
                                                      LZF_PCMC_ARB_READ_RUN_LIMIT_SHIFT), 8u);
    expect("PAUSE_READS mask", LZF_PCMC_ARB_PAUSE_READS_MASK, 0xFFu << 8);
    expect("PAUSE_READS reset", LZF_PCMC_FIELD_GET(LZF_PCMC_ARB_RESET,
                                                   LZF_PCMC_ARB_PAUSE_READS_MASK,
                                                   LZF_PCMC_ARB_PAUSE_READS_SHIFT), 4u);
    expect("PAUSE_READS prep", LZF_PCMC_FIELD_PREP(0u, LZF_PCMC_ARB_PAUSE_READS_MASK,
                                                   LZF_PCMC_ARB_PAUSE_READS_SHIFT) |
                                   LZF_PCMC_FIELD_PREP(8u, LZF_PCMC_ARB_READ_RUN_LIMIT_MASK,
                                                       LZF_PCMC_ARB_READ_RUN_LIMIT_SHIFT), 0x8u);
    expect("STATUS PAUSED mask", LZF_PCMC_STATUS_PAUSED_MASK, 1u << 2);
    expect("STATUS PAUSED shift", LZF_PCMC_STATUS_PAUSED_SHIFT, 2u);
    expect("STATUS reset", LZF_PCMC_STATUS_RESET, 0u);
    expect("PAUSE_COUNT offset", LZF_PCMC_PAUSE_COUNT_OFFSET, 0x428u);
    expect("PAUSE_COUNT reset", LZF_PCMC_PAUSE_COUNT_RESET, 0u);
    expect("PAUSE_COUNT saturation", LZF_PCMC_PAUSE_COUNT_MAX, 0xFFFFFFFFu);

    /* Two banks */
    expect("VERSION DUAL_BANK mask", LZF_PCMC_VERSION_DUAL_BANK_MASK, 1u << 16);
    expect("banks of one-bank VERSION", LZF_PCMC_BANKS(LZF_PCMC_VERSION_RESET), 1u);
    expect("banks of two-bank VERSION", LZF_PCMC_BANKS(0x00010102u), 2u);
    expect("REWRITE offset", LZF_PCMC_REWRITE_OFFSET, 0x10Cu);
    expect("START1 offset", LZF_PCMC_START1_OFFSET, 0x110u);
    expect("START1 reset", LZF_PCMC_START1_RESET, 0u);
    expect("START1 mask", LZF_PCMC_START1_START_MASK, 0x3FFFu);
    expect("GAP1 offset", LZF_PCMC_GAP1_OFFSET, 0x114u);
    expect("GAP1 reset", LZF_PCMC_GAP1_RESET, 16384u);
    expect("GAP1 mask", LZF_PCMC_GAP1_GAP_MASK, 0xFFFFu);
    expect("SPARE_PTR1 offset", LZF_PCMC_SPARE_PTR1_OFFSET, 0x118u);
    expect("SPARE_PTR1 reset", LZF_PCMC_SPARE_PTR1_RESET, 0u);
    expect("SPARE_PTR1 mask", LZF_PCMC_SPARE_PTR1_PTR_MASK, 0x3Fu);
    expect("SPARE_PTR1 none", LZF_PCMC_SPARE_PTR_BANK_NONE, 32u);
    expect("two-bank GAP reset", LZF_PCMC_BANK_GAP_RESET, 16384u);
    expect("bank 1 START offset", LZF_PCMC_BANK_START_OFFSET(1), 0x110u);
    expect("bank 1 GAP offset", LZF_PCMC_BANK_GAP_OFFSET(1), 0x114u);
    expect("bank 1 SPARE_PTR offset", LZF_PCMC_BANK_SPARE_PTR_OFFSET(1), 0x118u);
    expect("bank 0 SPARE_PTR offset", LZF_PCMC_BANK_SPARE_PTR_OFFSET(0), 0x108u);
    expect("REWRITE BANK mask", LZF_PCMC_REWRITE_BANK_MASK, 1u << 16);
    expect("RETIRE BANK mask", LZF_PCMC_RETIRE_BANK_MASK, 1u << 24);
    expect("RETIRE BANK shift", LZF_PCMC_RETIRE_BANK_SHIFT, 24u);
    expect("RETIRE entry of bank 1", LZF_PCMC_RETIRE_VALID_MASK |
                                         LZF_PCMC_FIELD_PREP(1u, LZF_PCMC_RETIRE_BANK_MASK,
                                                             LZF_PCMC_RETIRE_BANK_SHIFT) |
                                         LZF_PCMC_FIELD_PREP(31u, LZF_PCMC_RETIRE_SPARE_MASK,
                                                             LZF_PCMC_RETIRE_SPARE_SHIFT) |
                                         LZF_PCMC_FIELD_PREP(16384u, LZF_PCMC_RETIRE_SLOT_MASK,
                                                             LZF_PCMC_RETIRE_SLOT_SHIFT),
           0x811F4000u);
    expect("bank lines", LZF_PCMC_BANK_LINES, 16384u);
    expect("bank rows", LZF_PCMC_BANK_ROWS, 16417u);
    expect("bank slots", LZF_PCMC_BANK_SLOTS, 16385u);
    expect("bank spare base", LZF_PCMC_BANK_SPARE_BASE, 16385u);
    expect("bank regions", LZF_PCMC_BANK_REGIONS, 16u);
    expect("bank of AXI address 0x100000", (0x100000u >> LZF_PCMC_BANK_ADDR_BIT) & 1u, 1u);
    expect("bank LA bit", LZF_PCMC_BANK_LA_BIT + 6u, LZF_PCMC_BANK_ADDR_BIT);
    expect("one-bank rows", LZF_PCMC_ROWS, 32833u);
    expect("one-bank spare base", LZF_PCMC_SPARE_BASE, 32769u);

    if (failures != 0) {
        printf("FAIL test_regs_header: %d mismatches\n", failures);
        return 1;
    }
    printf("PASS test_regs_header\n");
    return 0;
}
