// Self-checks of the transaction-level reference model
#include <stdio.h>
#include <string.h>

#include "lzf_txn_model.h"

static int failures;

#define CHECK(condition)                                                            \
  do {                                                                              \
    if (!(condition)) {                                                             \
      printf("FAIL line %d: %s (%s)\n", __LINE__, #condition, lzf_txn_message()); \
      failures++;                                                                   \
    }                                                                               \
  } while (0)

static uint64_t word_of(const uint8_t *line, int offset) {
  uint64_t word = 0;
  for (int k = 7; k >= 0; k--) word = (word << 8) | line[(offset & ~7) + k];
  return word;
}

static void pack_line(const uint8_t *bytes, svBitVecVal *vector) {
  memset(vector, 0, 16 * sizeof *vector);
  for (int k = 0; k < 64; k++) vector[k / 4] |= (svBitVecVal)bytes[k] << (8 * (k % 4));
}

static void test_bursts(void) {
  int low, high;

  CHECK(lzf_txn_burst_legal(0x000, 7, 3, 1));
  CHECK(!lzf_txn_burst_legal(0x000, 8, 3, 1));
  CHECK(!lzf_txn_burst_legal(0x008, 7, 3, 1));
  CHECK(lzf_txn_burst_legal(0x03e, 0, 2, 1));
  CHECK(!lzf_txn_burst_legal(0x03e, 1, 2, 1));
  CHECK(lzf_txn_burst_legal(0x01b, 63 - 0x1b, 0, 1));
  CHECK(!lzf_txn_burst_legal(0x000, 0, 4, 1));
  CHECK(!lzf_txn_burst_legal(0x000, 7, 3, 0));
  CHECK(!lzf_txn_burst_legal(0x000, 7, 3, 3));
  CHECK(lzf_txn_burst_legal(0x018, 3, 3, 2));
  CHECK(!lzf_txn_burst_legal(0x018, 2, 3, 2));
  CHECK(!lzf_txn_burst_legal(0x01c, 3, 3, 2));
  CHECK(!lzf_txn_burst_legal(0x000, 15, 3, 2));
  CHECK(lzf_txn_burst_legal(0x000, 15, 2, 2));

  CHECK(lzf_txn_beat_range(0x018, 3, 3, 2, 1, &low, &high) && low == 0x00 && high == 0x08);
  CHECK(lzf_txn_beat_range(0x018, 3, 3, 2, 3, &low, &high) && low == 0x10 && high == 0x18);
  CHECK(lzf_txn_beat_range(0x045, 1, 2, 1, 0, &low, &high) && low == 5 && high == 8);
  CHECK(lzf_txn_beat_range(0x045, 1, 2, 1, 1, &low, &high) && low == 8 && high == 12);
}

static void test_registers(void) {
  int data, mask, row, region, fmt;

  lzf_txn_init();
  CHECK(lzf_txn_apb_read(0, 0x000, &data, &mask) == 0 && data == 0x4c5a4601 && mask == -1);
  CHECK(lzf_txn_apb_read(0, 0x01c, &data, &mask) == 0 && data == 0x100 && mask == -1);
  CHECK(lzf_txn_apb_write(0, 0x01c, 0x200, 0xf) == 1);
  CHECK(lzf_txn_apb_read(0, 0x06c, &data, &mask) == 1 && data == 0);
  CHECK(lzf_txn_apb_write(0, 0x000, 1, 0xf) == 1);
  CHECK(lzf_txn_apb_read(0, 0x004, &data, &mask) == 0 && data == 0x04);
  CHECK(lzf_txn_apb_write(0, 0x100, 5, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x104, 100, 0x1) == 0);
  CHECK(lzf_txn_apb_read(0, 0x104, &data, &mask) == 0 && data == 0x8000);
  CHECK(lzf_txn_apb_write(0, 0x020, 0x1001, 0xf) == 0);
  CHECK(lzf_txn_apb_read(0, 0x020, &data, &mask) == 0 && data == 0x1002);
  CHECK(lzf_txn_apb_write(0, 0x10c, -1, 0xf) == 0);
  CHECK(lzf_txn_apb_read(0, 0x10c, &data, &mask) == 0 && data == (int)0x8000ffffu);
  CHECK(lzf_txn_apb_write(0, 0x104, 100, 0x3) == 0);
  CHECK(lzf_txn_translate(0, 0, &row, &region, &fmt) == 0 && row == 5);
  CHECK(lzf_txn_translate(0, 95, &row, &region, &fmt) == 0 && row == 101);
  CHECK(lzf_txn_apb_write(0, 0x200, (int)(0x80000000u | (3u << 16) | 101u), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x108, 5, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x200, (int)(0x80000000u | (5u << 16) | 101u), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x200, (int)(0x80000000u | (3u << 16) | 101u), 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x108, 3, 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x108, 4, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x108, 5, 0xf) == 0);
  CHECK(lzf_txn_translate(0, 95, &row, &region, &fmt) == 1 && row == 32772 && region == 0);
  CHECK(lzf_txn_apb_write(0, 0x204, (int)(0x80000000u | (4u << 16) | 101u), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x204, (int)(0x80000000u | (3u << 16) | 102u), 0xf) == 1);
  CHECK(lzf_txn_apb_read(0, 0x204, &data, &mask) == 0 && data == 0);
  CHECK(lzf_txn_apb_write(0, 0x204, (int)((3u << 16) | 101u), 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x200, (int)(0x80000000u | (3u << 16) | 101u), 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x204, (int)(0x80000000u | (4u << 16) | 102u), 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x204, 0, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x314, 0x123456, 0xf) == 0);
  CHECK(lzf_txn_apb_read(0, 0x314, &data, &mask) == 0 && mask == (int)0xff000000u);
  CHECK(lzf_txn_apb_write(0, 0x180 + 4 * 31, 1, 0xf) == 0);
  CHECK(lzf_txn_translate(0, 32767 - 5, &row, &region, &fmt) == 0 && row == 32768 && region == 31 &&
        fmt == 1);
  lzf_txn_set_busy(0, 1);
  CHECK(lzf_txn_apb_write(0, 0x100, 7, 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x028, 0, 0xf) == 0);
  lzf_txn_set_busy(0, 0);
  CHECK(lzf_txn_apb_write(0, 0x004, 1, 0x1) == 0);
  CHECK(lzf_txn_apb_write(0, 0x100, 7, 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x380, 7, 0xf) == 1);
  CHECK(lzf_txn_translate(0, 0, &row, &region, &fmt) == 0 && row == 5);
  lzf_txn_reset(0, 10);
  CHECK(lzf_txn_translate(0, 0, &row, &region, &fmt) == 0 && row == 0);
  CHECK(!lzf_txn_host_en(0));
}

static void test_data(void) {
  uint8_t old_line[64], new_line[64];
  svBitVecVal vector[16], known[2];
  int fmt, write, read;

  lzf_txn_init();
  lzf_txn_apb_write(0, 0x004, 1, 0x1);
  for (int k = 0; k < 64; k++) {
    old_line[k] = (uint8_t)(k * 7 + 1);
    new_line[k] = (uint8_t)(0xa0 ^ k);
  }
  pack_line(old_line, vector);
  lzf_txn_preload(0, 3, vector, 0, 0);

  // Clean read of the preloaded line
  read = lzf_txn_ar(0, 100, 1, 3 * 64, 7, 3, 1);
  for (int beat = 0; beat < 8; beat++)
    CHECK(lzf_txn_r(read, 110 + beat, word_of(old_line, 8 * beat), 0, beat == 7) == 0);
  CHECK(lzf_txn_read_done(read));

  // A wrong byte is caught
  read = lzf_txn_ar(0, 200, 1, 3 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 210, word_of(old_line, 8) ^ 0x100, 0, 1) == 1);

  // Write of bytes 8..15, acknowledged at 400
  write = lzf_txn_aw(0, 300, 2, 3 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_w(write, 301, 0, word_of(new_line, 8), 0xff, 1) == 0);

  // Read accepted before the B sees old or new
  read = lzf_txn_ar(0, 350, 1, 3 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 360, word_of(new_line, 8), 0, 1) == 0);
  read = lzf_txn_ar(0, 350, 1, 3 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 360, word_of(old_line, 8), 0, 1) == 0);
  CHECK(lzf_txn_b(write, 400, 0) == 0);

  // After the B only the new data
  read = lzf_txn_ar(0, 450, 1, 3 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 460, word_of(old_line, 8), 0, 1) == 1);
  read = lzf_txn_ar(0, 450, 1, 3 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 460, word_of(new_line, 8), 0, 1) == 0);

  // Good line never reads SLVERR
  read = lzf_txn_ar(0, 470, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 480, 0, 2, 1) == 1);

  // A write older than the committed one is no longer a permitted value
  {
    int older = lzf_txn_aw(0, 420, 3, 3 * 64 + 8, 0, 3, 1);
    int newer = lzf_txn_aw(0, 425, 4, 3 * 64 + 8, 0, 3, 1);
    uint8_t third[64];
    for (int k = 0; k < 64; k++) third[k] = (uint8_t)(0x33 + k);
    CHECK(lzf_txn_w(older, 421, 0, word_of(third, 8), 0xff, 1) == 0);
    CHECK(lzf_txn_w(newer, 426, 0, word_of(old_line, 8), 0xff, 1) == 0);
    CHECK(lzf_txn_b(newer, 430, 0) == 0);
    read = lzf_txn_ar(0, 440, 1, 3 * 64 + 8, 0, 3, 1);
    CHECK(lzf_txn_r(read, 445, word_of(third, 8), 0, 1) == 1);
    read = lzf_txn_ar(0, 440, 1, 3 * 64 + 8, 0, 3, 1);
    CHECK(lzf_txn_r(read, 445, word_of(old_line, 8), 0, 1) == 0);
    CHECK(lzf_txn_b(older, 446, 0) == 0);
    write = lzf_txn_aw(0, 447, 4, 3 * 64 + 8, 0, 3, 1);
    CHECK(lzf_txn_w(write, 448, 0, word_of(new_line, 8), 0xff, 1) == 0);
    CHECK(lzf_txn_b(write, 449, 0) == 0);
  }

  // Narrow write: one byte through lane 5
  write = lzf_txn_aw(0, 500, 2, 3 * 64 + 5, 0, 0, 1);
  CHECK(lzf_txn_w(write, 501, 0, 0x0000550000000000ull, 0x20, 1) == 0);
  CHECK(lzf_txn_b(write, 600, 0) == 0);
  read = lzf_txn_ar(0, 700, 4, 3 * 64 + 5, 0, 0, 1);
  {
    uint64_t expected = word_of(old_line, 0);
    expected = (expected & ~(0xffull << 40)) | (0x55ull << 40);
    CHECK(lzf_txn_r(read, 710, expected, 0, 1) == 0);
  }

  // Error bursts
  write = lzf_txn_aw(0, 800, 1, 3 * 64, 1, 3, 0);
  CHECK(lzf_txn_w(write, 801, 0, 1, 0xff, 0) == 0);
  CHECK(lzf_txn_w(write, 802, 1, 1, 0xff, 1) == 0);
  CHECK(lzf_txn_b(write, 900, 0) == 1);
  read = lzf_txn_ar(0, 900, 1, 3 * 64 + 8, 7, 3, 1);
  CHECK(lzf_txn_r(read, 910, 0, 2, 0) == 0);
  CHECK(lzf_txn_r(read, 911, 0, 0, 0) == 1);

  // Bad line: SLVERR with zero data, partial write may fail, full write heals
  lzf_txn_mark_bad(0, 3, 1000);
  read = lzf_txn_ar(0, 1100, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 1110, 0, 2, 1) == 0);
  read = lzf_txn_ar(0, 1100, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 1110, word_of(old_line, 0), 0, 1) == 1);
  write = lzf_txn_aw(0, 1200, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_w(write, 1201, 0, 7, 0xff, 1) == 0);
  CHECK(lzf_txn_b(write, 1300, 2) == 0);
  write = lzf_txn_aw(0, 1400, 1, 3 * 64, 7, 3, 1);
  for (int beat = 0; beat < 8; beat++)
    CHECK(lzf_txn_w(write, 1401 + beat, beat, word_of(new_line, 8 * beat), 0xff, beat == 7) == 0);
  CHECK(lzf_txn_b(write, 1500, 2) == 1);
  write = lzf_txn_aw(0, 1600, 1, 3 * 64, 7, 3, 1);
  for (int beat = 0; beat < 8; beat++)
    CHECK(lzf_txn_w(write, 1601 + beat, beat, word_of(new_line, 8 * beat), 0xff, beat == 7) == 0);
  CHECK(lzf_txn_b(write, 1700, 0) == 0);
  read = lzf_txn_ar(0, 1800, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 1810, 0, 2, 1) == 1);
  CHECK(lzf_txn_line_expect(0, 3, vector, known, &fmt) == 0);
  CHECK(known[0] == 0xffffffffu && known[1] == 0xffffffffu && (vector[0] & 0xff) == new_line[0]);

  // Reset with an open write leaves the line unknown; host access is off
  write = lzf_txn_aw(0, 1900, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_w(write, 1901, 0, 9, 0xff, 1) == 0);
  lzf_txn_reset(0, 2000);
  CHECK(lzf_txn_line_expect(0, 3, vector, known, &fmt) == 2);
  read = lzf_txn_ar(0, 2100, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 2110, 0, 2, 1) == 0);
  read = lzf_txn_ar(0, 2100, 1, 3 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 2110, 5, 2, 1) == 1);
}

// Gap moves, the map bijection and the patrol order
static void test_maintenance(void) {
  int row, region, fmt;

  lzf_txn_init();
  CHECK(lzf_txn_apb_write(0, 0x100, 32767, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x104, 1, 0xf) == 0);
  CHECK(lzf_txn_map_check(0) == 0);
  CHECK(lzf_txn_slot_la(0, 1) == -1);
  CHECK(lzf_txn_slot_la(0, 0) == 1);
  CHECK(lzf_txn_slot_la(0, 32768) == 0);
  lzf_txn_gap_move(0);
  CHECK(lzf_txn_apb_read(0, 0x104, &row, &region) == 0 && row == 0);
  CHECK(lzf_txn_translate(0, 1, &row, &region, &fmt) == 0 && row == 1);
  CHECK(lzf_txn_map_check(0) == 0);
  lzf_txn_gap_move(0);
  CHECK(lzf_txn_apb_read(0, 0x104, &row, &region) == 0 && row == 32768);
  CHECK(lzf_txn_apb_read(0, 0x100, &row, &region) == 0 && row == 0);
  CHECK(lzf_txn_translate(0, 0, &row, &region, &fmt) == 0 && row == 0);
  CHECK(lzf_txn_translate(0, 32767, &row, &region, &fmt) == 0 && row == 32767 && region == 31);
  CHECK(lzf_txn_map_check(0) == 0);

  // A retired slot is patrolled at its spare; a retirement onto the gap
  // row's slot is still a bijection, a duplicate spare is not
  CHECK(lzf_txn_apb_write(0, 0x104, 5, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x108, 8, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x200, (int)(0x80000000u | (7u << 16) | 3u), 0xf) == 0);
  CHECK(lzf_txn_slot_row(0, 3) == 32776);
  CHECK(lzf_txn_patrol_next(0, -1) == 0);
  CHECK(lzf_txn_patrol_next(0, 4) == 6);
  CHECK(lzf_txn_patrol_next(0, 32767) == 32768);
  CHECK(lzf_txn_patrol_next(0, 32768) == -1);
  CHECK(lzf_txn_map_check(0) == 0);
  lzf_txn_map_adopt(0, 0x204, (int)(0x80000000u | (7u << 16) | 9u));
  CHECK(lzf_txn_map_check(0) == 1);
}

// Reads of the line of a running job
static void test_job_reads(void) {
  uint8_t old_line[64], job_line[64];
  svBitVecVal vector[16];
  int data, mask, program, younger, read;

  lzf_txn_init();
  CHECK(lzf_txn_apb_read(0, 0x030, &data, &mask) == 0 && data == 0x408);
  CHECK(lzf_txn_apb_write(0, 0x428, 1, 0xf) == 1);
  lzf_txn_apb_write(0, 0x004, 1, 0x1);
  for (int k = 0; k < 64; k++) {
    old_line[k] = (uint8_t)(k + 1);
    job_line[k] = (uint8_t)(0x80 | k);
  }
  pack_line(old_line, vector);
  lzf_txn_preload(0, 5, vector, 0, 0);

  // Full write W1 in its program part, younger 4-byte write W2 at bytes 8..11
  program = lzf_txn_aw(0, 100, 1, 5 * 64, 7, 3, 1);
  for (int beat = 0; beat < 8; beat++)
    CHECK(lzf_txn_w(program, 101 + beat, beat, word_of(job_line, 8 * beat), 0xff, beat == 7) == 0);
  lzf_txn_job_begin(0, 0, 5, 200);
  younger = lzf_txn_aw(0, 300, 2, 5 * 64 + 8, 0, 2, 1);
  CHECK(lzf_txn_w(younger, 301, 0, 0x00000000a1b2c3d4ull, 0x0f, 1) == 0);

  // Load: the younger bytes over the job's, exactly
  read = lzf_txn_ar(0, 400, 3, 5 * 64, 7, 3, 1);
  CHECK(lzf_txn_read_rule(read) == 1);
  CHECK(lzf_txn_entry_byte(0, 5, 8, 400) == 0xd4 && lzf_txn_entry_byte(0, 5, 12, 400) == 0x8c);
  CHECK(lzf_txn_r(read, 410, word_of(job_line, 0), 0, 0) == 0);
  CHECK(lzf_txn_r(read, 411, (word_of(job_line, 8) & ~0xffffffffull) | 0xa1b2c3d4ull, 0, 0) == 0);
  CHECK(lzf_txn_r(read, 412, word_of(old_line, 16), 0, 0) == 1);

  // Old data, which the general rule allows during the write, is refused
  read = lzf_txn_ar(0, 400, 3, 5 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 410, word_of(job_line, 8), 0, 1) == 1);
  read = lzf_txn_ar(0, 400, 3, 5 * 64, 0, 3, 1);
  CHECK(lzf_txn_r(read, 410, 0, 2, 1) == 1);

  // Bytes that arrive after the AR handshake are not in the copy
  read = lzf_txn_ar(0, 301, 3, 5 * 64 + 8, 0, 3, 1);
  CHECK(lzf_txn_r(read, 310, word_of(job_line, 8), 0, 1) == 0);

  // Other lines and the line of a move follow the general rule
  read = lzf_txn_ar(0, 420, 3, 6 * 64, 0, 3, 1);
  CHECK(lzf_txn_read_rule(read) == 0);
  lzf_txn_job_end(0, 500);
  CHECK(lzf_txn_b(program, 510, 0) == 0);
  lzf_txn_job_begin(0, 1, 5, 600);
  read = lzf_txn_ar(0, 610, 3, 5 * 64, 0, 3, 1);
  CHECK(lzf_txn_read_rule(read) == 2);
  CHECK(lzf_txn_r(read, 620, word_of(job_line, 0), 0, 1) == 0);
  lzf_txn_job_end(0, 700);

  // A read accepted while the restore of its line runs is a fault
  lzf_txn_job_begin(0, 3, 5, 800);
  read = lzf_txn_ar(0, 810, 3, 5 * 64, 0, 3, 1);
  CHECK(lzf_txn_read_rule(read) == 3);
  CHECK(lzf_txn_r(read, 820, word_of(job_line, 0), 0, 1) == 1);
  lzf_txn_job_end(0, 900);
  read = lzf_txn_ar(0, 910, 3, 5 * 64, 0, 3, 1);
  CHECK(lzf_txn_read_rule(read) == 0);
}

int main(void) {
  test_bursts();
  test_registers();
  test_data();
  test_maintenance();
  test_job_reads();
  printf("%s: transaction model self-check, %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures != 0;
}
