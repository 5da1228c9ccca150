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
  CHECK(lzf_txn_apb_read(0, 0x01c, &data, &mask) == 0 && data == 0x102 && mask == -1);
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

// Retirement entry {VALID, BANK, SPARE, SLOT}
static int entry(int bank, int spare, int slot) {
  return (int)(0x80000000u | ((unsigned)bank << 24) | ((unsigned)spare << 16) | (unsigned)slot);
}

static int reads_as(int inst, int addr, int expected) {
  int data, mask;
  return lzf_txn_apb_read(inst, addr, &data, &mask) == 0 && data == expected;
}

// Registers of the two-bank block beside a one-bank instance
static void test_bank_registers(void) {
  int data, mask;

  lzf_txn_init();
  CHECK(lzf_txn_banks(0) == 1);
  CHECK(lzf_txn_set_banks(0, 3) == 1 && lzf_txn_banks(0) == 1);
  CHECK(lzf_txn_set_banks(0, 2) == 0 && lzf_txn_banks(0) == 2);

  // VERSION.DUAL_BANK, reset values of both banks
  CHECK(reads_as(0, 0x01c, 0x10102));
  CHECK(reads_as(1, 0x01c, 0x102));
  CHECK(reads_as(0, 0x104, 16384) && reads_as(0, 0x114, 16384));
  CHECK(reads_as(0, 0x100, 0) && reads_as(0, 0x110, 0) && reads_as(0, 0x118, 0));
  CHECK(reads_as(1, 0x104, 32768));

  // Bank 1's registers are unmapped with one bank
  CHECK(lzf_txn_apb_read(1, 0x110, &data, &mask) == 1 && data == 0 && mask == -1);
  CHECK(lzf_txn_apb_read(1, 0x114, &data, &mask) == 1);
  CHECK(lzf_txn_apb_read(1, 0x118, &data, &mask) == 1);
  CHECK(lzf_txn_apb_write(1, 0x110, 1, 0xf) == 1);
  CHECK(lzf_txn_apb_write(1, 0x114, 1, 0xf) == 1);
  CHECK(lzf_txn_apb_write(1, 0x118, 1, 0xf) == 1);
  lzf_txn_map_adopt(1, 0x110, 7);
  CHECK(lzf_txn_apb_read(1, 0x110, &data, &mask) == 1 && data == 0);

  // START mod 16,384, GAP and GAP1 at most 16,384 in their 16-bit fields,
  // SPARE_PTR at most 32.
  CHECK(lzf_txn_apb_write(0, 0x100, 0x4005, 0xf) == 0 && reads_as(0, 0x100, 5));
  CHECK(lzf_txn_apb_write(0, 0x110, 0x7fff, 0xf) == 0 && reads_as(0, 0x110, 16383));
  CHECK(lzf_txn_apb_write(0, 0x104, 20000, 0xf) == 0 && reads_as(0, 0x104, 16384));
  CHECK(lzf_txn_apb_write(0, 0x104, 0x8000, 0xf) == 0 && reads_as(0, 0x104, 16384));
  CHECK(lzf_txn_apb_write(0, 0x114, 20000, 0xf) == 0 && reads_as(0, 0x114, 16384));
  CHECK(lzf_txn_apb_write(0, 0x114, 0x18005, 0xf) == 0 && reads_as(0, 0x114, 16384));
  CHECK(lzf_txn_apb_write(0, 0x114, 0x10005, 0xf) == 0 && reads_as(0, 0x114, 5));
  CHECK(lzf_txn_apb_write(0, 0x108, 40, 0xf) == 0 && reads_as(0, 0x108, 32));
  CHECK(lzf_txn_apb_write(0, 0x118, 40, 0xf) == 0 && reads_as(0, 0x118, 32));
  CHECK(lzf_txn_apb_write(0, 0x118, 0x41, 0xf) == 0 && reads_as(0, 0x118, 1));

  // REWRITE.BANK and RETIREn.BANK exist only with two banks
  CHECK(lzf_txn_apb_write(0, 0x10c, -1, 0xf) == 0 && reads_as(0, 0x10c, (int)0x8001ffffu));
  CHECK(lzf_txn_apb_write(1, 0x10c, -1, 0xf) == 0 && reads_as(1, 0x10c, (int)0x8000ffffu));
  CHECK(lzf_txn_apb_write(0, 0x200, (int)(0x01000000u | (40u << 16) | 7u), 0xf) == 0 &&
        reads_as(0, 0x200, (int)(0x01000000u | (40u << 16) | 7u)));
  CHECK(lzf_txn_apb_write(1, 0x200, (int)(0x01000000u | (40u << 16) | 7u), 0xf) == 0 &&
        reads_as(1, 0x200, (int)((40u << 16) | 7u)));

  // Adopted values keep only their fields; after a hardware map change bits
  // outside them are still compared
  lzf_txn_map_adopt(0, 0x110, 0x12345);
  CHECK(reads_as(0, 0x110, 0x2345));
  lzf_txn_map_adopt(0, 0x204, (int)0xffffffffu);
  CHECK(reads_as(0, 0x204, (int)0x813fffffu));
  lzf_txn_map_hw_changed(0);
  CHECK(lzf_txn_apb_read(0, 0x110, &data, &mask) == 0 && mask == (int)~0x3fffu);

  // Bank 1's registers are map registers, and the bank count outlives a reset
  CHECK(lzf_txn_apb_write(0, 0x004, 1, 0x1) == 0);
  CHECK(lzf_txn_apb_write(0, 0x114, 3, 0xf) == 1);
  lzf_txn_reset(0, 100);
  CHECK(lzf_txn_banks(0) == 2 && lzf_txn_banks(1) == 1);
  CHECK(reads_as(0, 0x01c, 0x10102) && reads_as(0, 0x114, 16384) && reads_as(0, 0x110, 0));
  CHECK(reads_as(0, 0x204, 0));
}

// Translation, gap moves and the patrol of each bank
static void test_bank_map(void) {
  int bank, row, region, fmt;

  lzf_txn_init();
  lzf_txn_set_banks(0, 2);
  CHECK(lzf_txn_la_bank(0, 16383) == 0 && lzf_txn_la_bank(0, 16384) == 1);
  CHECK(lzf_txn_la_bank(1, 16384) == 0);
  CHECK(lzf_txn_translate_bank(1, 16384, &bank, &row, &region, &fmt) == 0 && bank == 0 &&
        row == 16384 && region == 16);

  // Bank 0: START 5, GAP 100. Bank 1: START 16,383, GAP 0, region 16 at t=4.
  CHECK(lzf_txn_apb_write(0, 0x100, 5, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x104, 100, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x110, 16383, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x114, 0, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x180 + 4 * 16, 1, 0xf) == 0);
  CHECK(lzf_txn_map_check(0) == 0);

  // LA 0: base 5 below GAP. LA 95: base 100 at GAP, slot 101. LA 16,378:
  // base 16,383, slot 16,384 in region 15.
  CHECK(lzf_txn_translate_bank(0, 0, &bank, &row, &region, &fmt) == 0 && bank == 0 && row == 5 &&
        region == 0 && fmt == 0);
  CHECK(lzf_txn_translate_bank(0, 95, &bank, &row, &region, &fmt) == 0 && bank == 0 && row == 101);
  CHECK(lzf_txn_translate_bank(0, 16378, &bank, &row, &region, &fmt) == 0 && bank == 0 &&
        row == 16384 && region == 15);

  // LA 16,384 (bank 1, line 0): base 16,383 at or above GAP 0, slot 16,384 in
  // region 31. LA 16,385: base 0, slot 1 in region 16 (t=4). LA 32,767: base
  // 16,382, slot 16,383 in region 31.
  CHECK(lzf_txn_translate_bank(0, 16384, &bank, &row, &region, &fmt) == 0 && bank == 1 &&
        row == 16384 && region == 31 && fmt == 0);
  CHECK(lzf_txn_translate_bank(0, 16385, &bank, &row, &region, &fmt) == 0 && bank == 1 &&
        row == 1 && region == 16 && fmt == 1);
  CHECK(lzf_txn_translate_bank(0, 32767, &bank, &row, &region, &fmt) == 0 && bank == 1 &&
        row == 16383 && region == 31);
  CHECK(lzf_txn_translate(0, 16385, &row, &region, &fmt) == 0 && row == 1 && region == 16);
  CHECK(lzf_txn_slot_la_bank(0, 1, 0) == -1 && lzf_txn_slot_la_bank(0, 1, 16384) == 16384);
  CHECK(lzf_txn_slot_la_bank(0, 1, 1) == 16385);

  // Wrap move of bank 1: slot 16,384 to slot 0, GAP1 16,384, START1 0. Line 0
  // of the bank moves to slot 0 and line 16,383 stays at slot 16,383.
  lzf_txn_gap_move_bank(0, 1);
  CHECK(reads_as(0, 0x114, 16384) && reads_as(0, 0x110, 0));
  CHECK(reads_as(0, 0x104, 100) && reads_as(0, 0x100, 5));
  CHECK(lzf_txn_translate_bank(0, 16384, &bank, &row, &region, &fmt) == 0 && bank == 1 &&
        row == 0 && region == 16);
  CHECK(lzf_txn_translate_bank(0, 32767, &bank, &row, &region, &fmt) == 0 && row == 16383);
  CHECK(lzf_txn_slot_la_bank(0, 1, 16384) == -1 && lzf_txn_slot_la_bank(0, 1, 5) == 16389);
  CHECK(lzf_txn_map_check(0) == 0);

  // Move of bank 0: slot 99 to slot 100, so LA 94 (base 99) moves there
  CHECK(lzf_txn_translate_bank(0, 94, &bank, &row, &region, &fmt) == 0 && row == 99);
  lzf_txn_gap_move(0);
  CHECK(reads_as(0, 0x104, 99) && reads_as(0, 0x114, 16384));
  CHECK(lzf_txn_translate_bank(0, 94, &bank, &row, &region, &fmt) == 0 && row == 100);
  CHECK(lzf_txn_slot_la(0, 99) == -1 && lzf_txn_slot_la_bank(0, 0, 100) == 94);
  CHECK(lzf_txn_map_check(0) == 0);

  // Patrol: each bank's slots without its gap
  CHECK(lzf_txn_patrol_next_bank(0, 0, 98) == 100);
  CHECK(lzf_txn_patrol_next_bank(0, 0, 16383) == 16384);
  CHECK(lzf_txn_patrol_next_bank(0, 0, 16384) == -1);
  CHECK(lzf_txn_patrol_next(0, 16384) == -1);
  CHECK(lzf_txn_patrol_next_bank(0, 1, -1) == 0);
  CHECK(lzf_txn_patrol_next_bank(0, 1, 16383) == -1);
  CHECK(lzf_txn_patrol_next_bank(1, 1, -1) == -1);
  CHECK(lzf_txn_patrol_next(1, 16384) == 16385 && lzf_txn_patrol_next(1, 32767) == -1);

  // Bank 0 wrap: START 16,383 and GAP 0 go to START 0 and GAP 16,384
  CHECK(lzf_txn_apb_write(0, 0x100, 16383, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x104, 0, 0xf) == 0);
  lzf_txn_gap_move_bank(0, 0);
  CHECK(reads_as(0, 0x104, 16384) && reads_as(0, 0x100, 0) && reads_as(0, 0x114, 16384));
}

// Retirement in bank 1 with bank 0 out of spares, and the per-bank APB rules
static void test_bank_retirement(void) {
  int bank, row, region, fmt;

  lzf_txn_init();
  lzf_txn_set_banks(0, 2);
  CHECK(lzf_txn_apb_write(0, 0x100, 5, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x104, 99, 0xf) == 0);

  // Bank 0 has no spare left; bank 1 claims its spare 0 for slot 200
  CHECK(lzf_txn_apb_write(0, 0x108, 32, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x200, entry(1, 0, 200), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x118, 1, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x200, entry(1, 0, 200), 0xf) == 0);

  // LA 16,584 is line 200 of bank 1 (START1 0, GAP1 16,384): spare row 16,385.
  // LA 194 is at slot 200 of bank 0 (base 199 above GAP 99) and stays there.
  CHECK(lzf_txn_translate_bank(0, 16584, &bank, &row, &region, &fmt) == 1 && bank == 1 &&
        row == 16385 && region == 16);
  CHECK(lzf_txn_translate_bank(0, 194, &bank, &row, &region, &fmt) == 0 && bank == 0 && row == 200);
  CHECK(lzf_txn_slot_row_bank(0, 1, 200) == 16385 && lzf_txn_slot_row(0, 200) == 200);

  // Bank 0 cannot take a spare beyond its pointer, whatever bank 1 has left;
  // an entry restored from a claimed spare is accepted
  CHECK(lzf_txn_apb_write(0, 0x204, entry(0, 32, 7), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x204, entry(0, 31, 7), 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x208, entry(1, 31, 8), 0xf) == 1);

  // Uniqueness per bank: slot 200 and spare 0 of bank 0 are free
  CHECK(lzf_txn_apb_write(0, 0x208, entry(1, 0, 300), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x208, entry(0, 0, 200), 0xf) == 0);
  CHECK(lzf_txn_translate_bank(0, 194, &bank, &row, &region, &fmt) == 1 && bank == 0 &&
        row == 16385);
  CHECK(lzf_txn_apb_write(0, 0x118, 8, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x20c, entry(1, 5, 200), 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x20c, entry(1, 5, 201), 0xf) == 0);
  CHECK(lzf_txn_map_check(0) == 0);

  // Each pointer is held above its own bank's spares only
  CHECK(lzf_txn_apb_write(0, 0x118, 5, 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x118, 6, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x108, 31, 0xf) == 1);
  CHECK(lzf_txn_apb_write(0, 0x204, 0, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x208, 0, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x108, 0, 0xf) == 0);
  CHECK(lzf_txn_apb_write(0, 0x118, 0, 0xf) == 1);

  // Two bank-1 lines on spare 5, or a spare row past the bank, break the
  // bijection of bank 1 only
  lzf_txn_map_adopt(0, 0x210, entry(1, 5, 300));
  CHECK(lzf_txn_map_check_bank(0, 0) == 0);
  CHECK(lzf_txn_map_check_bank(0, 1) == 1 && lzf_txn_map_check(0) == 1);
  lzf_txn_map_adopt(0, 0x210, entry(1, 40, 300));
  CHECK(lzf_txn_map_check_bank(0, 1) == 1);
  CHECK(strstr(lzf_txn_message(), "outside bank 1") != NULL);
  lzf_txn_map_adopt(0, 0x210, 0);
  CHECK(lzf_txn_map_check(0) == 0);
  CHECK(lzf_txn_map_check_bank(0, 2) == 1 && lzf_txn_map_check_bank(1, 1) == 1);
}

// Lines of bank 1 through the host path, and the format of their region
static void test_bank_data(void) {
  uint8_t line[64];
  svBitVecVal vector[16], known[2];
  int fmt, read;

  lzf_txn_init();
  lzf_txn_set_banks(0, 2);
  CHECK(lzf_txn_apb_write(0, 0x180 + 4 * 16, 1, 0xf) == 0);
  lzf_txn_apb_write(0, 0x004, 1, 0x1);
  for (int k = 0; k < 64; k++) line[k] = (uint8_t)(0x5a ^ k);
  pack_line(line, vector);
  lzf_txn_preload(0, 16384, vector, 1, 0);
  read = lzf_txn_ar(0, 100, 1, 0x100000, 0, 3, 1);
  CHECK(lzf_txn_r(read, 110, word_of(line, 0), 0, 1) == 0);
  CHECK(lzf_txn_line_expect(0, 16384, vector, known, &fmt) == 0 && fmt == 1);
  CHECK(lzf_txn_line_expect(0, 0, vector, known, &fmt) == 2 && fmt == 0);
}

int main(void) {
  test_bursts();
  test_registers();
  test_data();
  test_maintenance();
  test_job_reads();
  test_bank_registers();
  test_bank_map();
  test_bank_retirement();
  test_bank_data();
  printf("%s: transaction model self-check, %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures != 0;
}
