// Transaction-level reference model of the controller
#ifndef LZF_TXN_MODEL_H
#define LZF_TXN_MODEL_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Sizes
#define LZF_TXN_INSTANCES 4
#define LZF_TXN_LINES 32768
#define LZF_TXN_LINE_BYTES 64
#define LZF_TXN_SLOTS 32769
#define LZF_TXN_GAP_RESET 32768
#define LZF_TXN_SPARE_BASE 32769
#define LZF_TXN_RETIRE_ENTRIES 64
#define LZF_TXN_SPARES 64
#define LZF_TXN_REGIONS 32

// Sizes of one bank of the two-bank block (LA bit 14 selects the bank)
#define LZF_TXN_BANKS_MAX 2
#define LZF_TXN_BANK_LA_BIT 14
#define LZF_TXN_BANK_LINES 16384
#define LZF_TXN_BANK_SLOTS 16385
#define LZF_TXN_BANK_GAP_RESET 16384
#define LZF_TXN_BANK_SPARE_BASE 16385
#define LZF_TXN_BANK_SPARES 32
#define LZF_TXN_BANK_ROWS 16417
#define LZF_TXN_BANK_REGIONS 16

// AXI response codes
#define LZF_RESP_OKAY 0
#define LZF_RESP_EXOKAY 1
#define LZF_RESP_SLVERR 2
#define LZF_RESP_DECERR 3

// State of a line's content after its last event
#define LZF_LINE_KNOWN 0
#define LZF_LINE_BAD 1
#define LZF_LINE_UNKNOWN 2

// Setup and controller reset. Every instance has one bank after init; a bank
// count set with lzf_txn_set_banks (1 or 2, before any traffic) puts the
// registers at that block's reset values and is kept through lzf_txn_reset.
void lzf_txn_init(void);
void lzf_txn_reset(int inst, int64_t time);
int lzf_txn_set_banks(int inst, int banks);
int lzf_txn_banks(int inst);

// Registers: return the expected PSLVERR; reads give the expected data and
// the bits that can be compared
int lzf_txn_apb_write(int inst, int addr, int wdata, int strb);
int lzf_txn_apb_read(int inst, int addr, int *data, int *check_mask);
void lzf_txn_map_adopt(int inst, int addr, int value);
void lzf_txn_map_hw_changed(int inst);
void lzf_txn_set_busy(int inst, int busy);
int lzf_txn_host_en(int inst);

// Address map: the bank of a line (0 with one bank), and its row within that
// bank's macro, region and format; 1 when the row is a spare
int lzf_txn_la_bank(int inst, int la);
int lzf_txn_translate(int inst, int la, int *row, int *region, int *fmt);
int lzf_txn_translate_bank(int inst, int la, int *bank, int *row, int *region, int *fmt);

// Burst rules
int lzf_txn_burst_legal(int addr, int len, int size, int burst);
int lzf_txn_beat_range(int addr, int len, int size, int burst, int beat, int *low, int *high);

// Array content set outside the host path
void lzf_txn_preload(int inst, int la, const svBitVecVal *data, int fmt, int64_t time);
void lzf_txn_mark_bad(int inst, int la, int64_t time);
void lzf_txn_mark_unknown(int inst, int la, int64_t time);
// A program of the line may end with B SLVERR (stuck cells), after which its
// content is unknown
void lzf_txn_allow_program_fail(int inst, int la, int on);

// Writes: AW handshake, W beats, B handshake (0 = as expected)
int lzf_txn_aw(int inst, int64_t time, int id, int addr, int len, int size, int burst);
int lzf_txn_w(int handle, int64_t time, int beat, uint64_t data, int strb, int last);
int lzf_txn_b(int handle, int64_t time, int resp);

// Reads: AR handshake, R beats (0 = as expected)
int lzf_txn_ar(int inst, int64_t time, int id, int addr, int len, int size, int burst);
int lzf_txn_r(int handle, int64_t time, uint64_t data, int resp, int last);
int lzf_txn_read_done(int handle);
int lzf_txn_read_slverr(int handle);

// Expected content at the end of a test
int lzf_txn_next_line(int inst, int after);
int lzf_txn_line_expect(int inst, int la, svBitVecVal *data, svBitVecVal *known, int *fmt);

// Cover counts: 0 bytes read from writes newer than the committed value,
// 1 reads accepted while a write to their line was open
int lzf_txn_cover(int which);

// Line jobs as a test sees them at the macro port. Between begin and end a
// read of the job's line follows the rule of the job's kind: under a host
// program it is served from the line buffer at acceptance, under a move or
// save it returns the source's data, and under a restore it is not accepted.
// With two banks the same holds: only the job's own line has a rule, and
// reads of other lines, in either bank, are plain.
#define LZF_JOB_PROGRAM 0
#define LZF_JOB_MOVE 1
#define LZF_JOB_SAVE 2
#define LZF_JOB_RESTORE 3

#define LZF_READ_PLAIN 0
#define LZF_READ_FROM_ENTRIES 1
#define LZF_READ_SOURCE 2
#define LZF_READ_HELD 3

void lzf_txn_job_begin(int inst, int kind, int la, int64_t time);
void lzf_txn_job_end(int inst, int64_t time);
int lzf_txn_read_rule(int handle);
int lzf_txn_entry_byte(int inst, int la, int offset, int64_t time);

// Maintenance: a gap move applied to the model's START and GAP, the row of a
// slot, the line a slot holds (-1 for the gap), the patrol order and the
// bijection check of the map (0 when it holds). The calls without a bank act
// on bank 0, and lzf_txn_map_check checks every bank.
void lzf_txn_gap_move(int inst);
int lzf_txn_slot_row(int inst, int slot);
int lzf_txn_slot_la(int inst, int slot);
int lzf_txn_patrol_next(int inst, int slot);
int lzf_txn_map_check(int inst);
void lzf_txn_gap_move_bank(int inst, int bank);
int lzf_txn_slot_row_bank(int inst, int bank, int slot);
int lzf_txn_slot_la_bank(int inst, int bank, int slot);
int lzf_txn_patrol_next_bank(int inst, int bank, int slot);
int lzf_txn_map_check_bank(int inst, int bank);

// Text of the last mismatch
const char *lzf_txn_message(void);

#ifdef __cplusplus
}
#endif

#endif
