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
#define LZF_TXN_REGIONS 32

// AXI response codes
#define LZF_RESP_OKAY 0
#define LZF_RESP_EXOKAY 1
#define LZF_RESP_SLVERR 2
#define LZF_RESP_DECERR 3

// State of a line's content after its last event
#define LZF_LINE_KNOWN 0
#define LZF_LINE_BAD 1
#define LZF_LINE_UNKNOWN 2

// Setup and controller reset
void lzf_txn_init(void);
void lzf_txn_reset(int inst, int64_t time);

// Registers: return the expected PSLVERR; reads give the expected data and
// the bits that can be compared
int lzf_txn_apb_write(int inst, int addr, int wdata, int strb);
int lzf_txn_apb_read(int inst, int addr, int *data, int *check_mask);
void lzf_txn_map_adopt(int inst, int addr, int value);
void lzf_txn_map_hw_changed(int inst);
void lzf_txn_set_busy(int inst, int busy);
int lzf_txn_host_en(int inst);

// Address map
int lzf_txn_translate(int inst, int la, int *row, int *region, int *fmt);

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
// bijection check of the map (0 when it holds)
void lzf_txn_gap_move(int inst);
int lzf_txn_slot_row(int inst, int slot);
int lzf_txn_slot_la(int inst, int slot);
int lzf_txn_patrol_next(int inst, int slot);
int lzf_txn_map_check(int inst);

// Text of the last mismatch
const char *lzf_txn_message(void);

#ifdef __cplusplus
}
#endif

#endif
