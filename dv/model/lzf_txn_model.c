// Transaction-level reference model of the controller
//
// We keep, per instance and logical line, the last event that set the array
// content outside the host path (preload, injected damage, a reset that cut a
// program short) and the history of every host write. A read byte is checked
// against the write with the latest AW among those acknowledged before the
// AR handshake, or against any write still open at that time whose AW came
// before the beat. A read of a line whose host program is in its program
// part is served from the line buffer at acceptance, so its bytes are exact:
// each is the byte of the newest write whose data had arrived by then.
#include "lzf_txn_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NEVER INT64_MAX

// Register addresses (bytes)
#define REG_ID 0x000
#define REG_CTRL 0x004
#define REG_START 0x100
#define REG_GAP 0x104
#define REG_SPARE_PTR 0x108
#define REG_REWRITE 0x10c
#define REG_START1 0x110
#define REG_GAP1 0x114
#define REG_SPARE_PTR1 0x118
#define REG_TIMING0 0x020
#define REG_TIMING1 0x024
#define REG_CUR_WEIGHT 0x02c
#define REG_LADDER_STEPS 0x064
#define REG_VERSION 0x01c
#define REG_REGION0 0x180
#define REG_RETIRE0 0x200
#define REG_PCOUNT0 0x300
#define REG_AGE0 0x380
#define REG_SPACE 0x1000
#define ID_VALUE 0x4c5a4601u
#define VERSION_VALUE 0x00000102u
#define VERSION_DUAL_BANK 0x00010000u

// Retirement entry fields
#define RETIRE_VALID 0x80000000u
#define RETIRE_BANK_SHIFT 24
#define RETIRE_SPARE_SHIFT 16

// Map registers that the block also counts on its own (program counts and
// ages) are written like map registers and read as live values
enum reg_kind { REG_NONE, REG_RW, REG_RO_CONST, REG_RO_LIVE, REG_W1C, REG_MAP, REG_MAP_LIVE };

typedef struct {
  enum reg_kind kind;
  uint32_t mask;
  uint32_t reset;
} reg_def_t;

enum write_state { WR_OPEN, WR_OKAY, WR_SLVERR, WR_ABORTED };

typedef struct {
  int inst;
  int id;
  int la;
  int addr, len, size, burst;
  int error_burst;
  int full;
  int beats_seen;
  int last_seen;
  enum write_state state;
  int64_t aw_time;
  int64_t ack_time;
  uint8_t data[LZF_TXN_LINE_BYTES];
  uint8_t mask[LZF_TXN_LINE_BYTES];
  int64_t byte_time[LZF_TXN_LINE_BYTES];
} write_t;

typedef struct {
  int inst;
  int id;
  int la;
  int addr, len, size, burst;
  int error_burst;
  int beats_seen;
  int okay_beats;
  int slverr_beats;
  int aborted;
  int rule;
  int64_t ar_time;
} read_t;

typedef struct {
  int touched;
  int program_may_fail;
  int event_state;
  int64_t event_time;
  int fmt;
  uint8_t value[LZF_TXN_LINE_BYTES];
  uint8_t known[LZF_TXN_LINE_BYTES];
  int count, capacity;
  int *writes;
} line_t;

typedef struct {
  int active;
  int kind;
  int la;
  int64_t begin_time;
} job_t;

// Sizes of one bank's start-gap array: with one bank it is the whole macro
typedef struct {
  int lines;
  int slots;
  int spare_base;
  int spares;
  int regions;
} geometry_t;

static const geometry_t geometries[LZF_TXN_BANKS_MAX] = {
    {LZF_TXN_LINES, LZF_TXN_SLOTS, LZF_TXN_SPARE_BASE, LZF_TXN_SPARES, LZF_TXN_REGIONS},
    {LZF_TXN_BANK_LINES, LZF_TXN_BANK_SLOTS, LZF_TXN_BANK_SPARE_BASE, LZF_TXN_BANK_SPARES,
     LZF_TXN_BANK_REGIONS},
};

// Map registers of each bank
static const int start_regs[LZF_TXN_BANKS_MAX] = {REG_START, REG_START1};
static const int gap_regs[LZF_TXN_BANKS_MAX] = {REG_GAP, REG_GAP1};
static const int spare_ptr_regs[LZF_TXN_BANKS_MAX] = {REG_SPARE_PTR, REG_SPARE_PTR1};

typedef struct {
  int banks;
  uint32_t regs[REG_SPACE / 4];
  int map_hw_changed;
  int busy;
  job_t job;
  line_t *lines[LZF_TXN_LINES];
} instance_t;

// Register tables of the one-bank and the two-bank block
static reg_def_t reg_defs[LZF_TXN_BANKS_MAX][REG_SPACE / 4];
static instance_t instances[LZF_TXN_INSTANCES];
static write_t *writes;
static int write_count, write_capacity;
static read_t *reads;
static int read_count, read_capacity;
static char message[1024];
static int cover_newer_bytes;
static int cover_read_during_write;

static int fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(message, sizeof message, format, args);
  va_end(args);
  return 1;
}

const char *lzf_txn_message(void) { return message; }

int lzf_txn_cover(int which) { return which == 0 ? cover_newer_bytes : cover_read_during_write; }

// Register map

static reg_def_t *defining;

static void define_reg(int addr, enum reg_kind kind, uint32_t mask, uint32_t reset) {
  defining[addr / 4].kind = kind;
  defining[addr / 4].mask = mask;
  defining[addr / 4].reset = reset;
}

static void define_regs(int banks) {
  const uint32_t ref_mask = 0x3f3f3fu;
  defining = reg_defs[banks - 1];
  memset(defining, 0, sizeof reg_defs[0]);
  define_reg(REG_ID, REG_RO_CONST, 0xffffffffu, ID_VALUE);
  define_reg(REG_CTRL, REG_RW, 0x1fu, 0x04u);
  define_reg(0x008, REG_RO_LIVE, 0x7u, 0);
  define_reg(0x00c, REG_W1C, 0x1ffu, 0);
  define_reg(0x010, REG_RW, 0x1ffu, 0);
  define_reg(0x014, REG_RO_LIVE, 0xffffu, 0);
  define_reg(0x018, REG_RW, 0xffffu, 0);
  define_reg(0x01c, REG_RO_CONST, 0xffffffffu, VERSION_VALUE);
  define_reg(0x020, REG_RW, 0xff0fu, 0x1008u);
  define_reg(0x024, REG_RW, 0xffffffu, 0x081804u);
  define_reg(0x028, REG_RW, 0x77fffu, 0x10844u);
  define_reg(0x02c, REG_RW, 0xffffffffu, 0x80010204u);
  define_reg(0x030, REG_RW, 0xffffu, 0x0408u);
  define_reg(0x034, REG_RW, 0xffffu, 100u);
  define_reg(0x038, REG_RW, 0x0737ffffu, 0x03320400u);
  define_reg(0x03c, REG_RW, 0xffffu, 256u);
  define_reg(0x040, REG_RW, 0x1fu, 20u);
  define_reg(0x044, REG_RW, 0xffffu, 0x0010u);
  define_reg(0x048, REG_RW, 0xffffu, 0x0100u);
  define_reg(0x04c, REG_RW, 0xffffu, 0x1000u);
  define_reg(0x050, REG_RW, 0xffffffu, 0x000400u);
  define_reg(0x054, REG_RW, 0xffffffu, 0x004000u);
  define_reg(0x058, REG_RW, 0xffffffu, 0x040000u);
  define_reg(0x05c, REG_RW, ref_mask, (38u << 16) | (21u << 8) | 16u);
  define_reg(0x060, REG_RW, ref_mask, (42u << 16) | (23u << 8) | 18u);
  define_reg(0x064, REG_RW, 0xfu, 0);
  for (int k = 0; k < 16; k++)
    define_reg(0x080 + 4 * k, REG_RW, ref_mask, (40u << 16) | (22u << 8) | 17u);
  for (int k = 0; k < 8; k++) define_reg(0x0c0 + 4 * k, REG_RW, ref_mask, 0);
  define_reg(REG_START, REG_MAP, 0x7fffu, 0);
  define_reg(REG_GAP, REG_MAP, 0xffffu, LZF_TXN_GAP_RESET);
  define_reg(REG_SPARE_PTR, REG_MAP, 0x7fu, 0);
  define_reg(REG_REWRITE, REG_MAP, 0x8000ffffu, 0);
  for (int k = 0; k < LZF_TXN_REGIONS; k++) define_reg(REG_REGION0 + 4 * k, REG_MAP, 0x3u, 0);
  for (int k = 0; k < LZF_TXN_RETIRE_ENTRIES; k++)
    define_reg(REG_RETIRE0 + 4 * k, REG_MAP, 0x803fffffu, 0);
  for (int k = 0; k < LZF_TXN_REGIONS; k++) {
    define_reg(REG_PCOUNT0 + 4 * k, REG_MAP_LIVE, 0xffffffu, 0);
    define_reg(REG_AGE0 + 4 * k, REG_MAP_LIVE, 0xffffu, 0);
  }
  for (int k = 0; k < 4; k++) define_reg(0x400 + 4 * k, REG_RO_LIVE, 0xffffffffu, 0);
  define_reg(0x410, REG_RO_LIVE, 0x10fu, 0);
  define_reg(0x414, REG_RO_LIVE, 0x1fffffu, 0);
  define_reg(0x418, REG_RO_LIVE, 0x10fu, 0);
  define_reg(0x41c, REG_RO_LIVE, 0xffff7fffu, 0);
  define_reg(0x420, REG_RO_LIVE, 0xffffffffu, 0);
  define_reg(0x424, REG_RO_LIVE, 0xffffffffu, 0);
  define_reg(0x428, REG_RO_LIVE, 0xffffffffu, 0);
  if (banks == 1) return;

  // Two banks: bank 1's map registers and the BANK fields. START keeps bits 13:0 only, so it
  // holds its value mod 16,384; GAP and SPARE_PTR keep their fields and clamp lower.
  define_reg(REG_VERSION, REG_RO_CONST, 0xffffffffu, VERSION_VALUE | VERSION_DUAL_BANK);
  define_reg(REG_START, REG_MAP, 0x3fffu, 0);
  define_reg(REG_GAP, REG_MAP, 0xffffu, LZF_TXN_BANK_GAP_RESET);
  define_reg(REG_REWRITE, REG_MAP, 0x8001ffffu, 0);
  define_reg(REG_START1, REG_MAP, 0x3fffu, 0);
  define_reg(REG_GAP1, REG_MAP, 0xffffu, LZF_TXN_BANK_GAP_RESET);
  define_reg(REG_SPARE_PTR1, REG_MAP, 0x3fu, 0);
  for (int k = 0; k < LZF_TXN_RETIRE_ENTRIES; k++)
    define_reg(REG_RETIRE0 + 4 * k, REG_MAP, 0x813fffffu, 0);
}

static const reg_def_t *defs_of(const instance_t *instance) {
  return reg_defs[instance->banks - 1];
}

static const geometry_t *geometry_of(const instance_t *instance) {
  return &geometries[instance->banks - 1];
}

static void reset_regs(instance_t *instance) {
  const reg_def_t *defs = defs_of(instance);
  for (int k = 0; k < REG_SPACE / 4; k++) instance->regs[k] = defs[k].reset;
  instance->map_hw_changed = 0;
  instance->busy = 0;
  instance->job.active = 0;
}

// Values outside a field's legal range are stored as the nearest legal one
static uint32_t clamp_field(uint32_t value, int low_bit, int width, uint32_t low, uint32_t high) {
  uint32_t mask = ((1u << width) - 1u) << low_bit;
  uint32_t field = (value & mask) >> low_bit;
  if (field < low) field = low;
  if (field > high) field = high;
  return (value & ~mask) | (field << low_bit);
}

static void clamp_fields(const instance_t *instance, uint32_t *regs, int addr) {
  const geometry_t *geometry = geometry_of(instance);
  uint32_t *reg = &regs[addr / 4];
  switch (addr) {
    case REG_TIMING0:
      *reg = clamp_field(*reg, 0, 4, 2, 15);
      break;
    case REG_TIMING1:
      for (int field = 0; field < 3; field++) *reg = clamp_field(*reg, 8 * field, 8, 1, 255);
      break;
    case REG_CUR_WEIGHT:
      for (int field = 0; field < 3; field++) *reg = clamp_field(*reg, 8 * field, 8, 1, 255);
      break;
    case REG_LADDER_STEPS:
      *reg = clamp_field(*reg, 0, 4, 0, 8);
      break;
    case REG_GAP:
      *reg = clamp_field(*reg, 0, 16, 0, (uint32_t)geometry->lines);
      break;
    case REG_SPARE_PTR:
      *reg = clamp_field(*reg, 0, 7, 0, (uint32_t)geometry->spares);
      break;
    case REG_GAP1:
      *reg = clamp_field(*reg, 0, 16, 0, LZF_TXN_BANK_GAP_RESET);
      break;
    case REG_SPARE_PTR1:
      *reg = clamp_field(*reg, 0, 6, 0, LZF_TXN_BANK_SPARES);
      break;
    default:
      break;
  }
}

static int valid_inst(int inst) { return inst >= 0 && inst < LZF_TXN_INSTANCES; }

int lzf_txn_host_en(int inst) { return instances[inst].regs[REG_CTRL / 4] & 1u; }

// Retirement entry fields. BANK is masked off with one bank, so it reads 0.
static int entry_valid(uint32_t entry) { return (entry & RETIRE_VALID) != 0; }
static int entry_bank(uint32_t entry) { return (int)((entry >> RETIRE_BANK_SHIFT) & 1u); }
static int entry_spare(uint32_t entry) { return (int)((entry >> RETIRE_SPARE_SHIFT) & 0x3fu); }
static int entry_slot(uint32_t entry) { return (int)(entry & 0xffffu); }

// A valid retirement entry may not repeat the slot or the spare of another
// valid entry of its bank
static int retire_duplicate(const uint32_t *regs, int entry, uint32_t value) {
  if (!entry_valid(value)) return 0;
  for (int k = 0; k < LZF_TXN_RETIRE_ENTRIES; k++) {
    uint32_t other = regs[REG_RETIRE0 / 4 + k];
    if (k == entry || !entry_valid(other) || entry_bank(other) != entry_bank(value)) continue;
    if (entry_slot(other) == entry_slot(value)) return 1;
    if (entry_spare(other) == entry_spare(value)) return 1;
  }
  return 0;
}

// Each bank's spare pointer stays above the spare of every valid entry of the
// bank: a valid entry with a spare at or above its bank's pointer, or a
// pointer at or below a valid entry's spare, is refused
static int spare_ptr_refused(const uint32_t *regs, int word, uint32_t value) {
  for (int bank = 0; bank < LZF_TXN_BANKS_MAX; bank++) {
    if (word != spare_ptr_regs[bank] / 4) continue;
    for (int k = 0; k < LZF_TXN_RETIRE_ENTRIES; k++) {
      uint32_t entry = regs[REG_RETIRE0 / 4 + k];
      if (entry_valid(entry) && entry_bank(entry) == bank && (int)value <= entry_spare(entry))
        return 1;
    }
    return 0;
  }
  if (word >= REG_RETIRE0 / 4 && word < REG_RETIRE0 / 4 + LZF_TXN_RETIRE_ENTRIES)
    return entry_valid(value) &&
           entry_spare(value) >= (int)regs[spare_ptr_regs[entry_bank(value)] / 4];
  return 0;
}

int lzf_txn_apb_write(int inst, int addr, int wdata, int strb) {
  instance_t *instance = &instances[inst];
  int word = (addr & (REG_SPACE - 1)) / 4;
  const reg_def_t *def = &defs_of(instance)[word];
  uint32_t byte_mask = 0;
  uint32_t value;

  for (int k = 0; k < 4; k++)
    if (strb & (1 << k)) byte_mask |= 0xffu << (8 * k);

  switch (def->kind) {
    case REG_NONE:
    case REG_RO_CONST:
    case REG_RO_LIVE:
      return 1;
    case REG_W1C:
      return 0;
    case REG_MAP:
    case REG_MAP_LIVE:
      if (lzf_txn_host_en(inst) || instance->busy) return 1;
      break;
    default:
      break;
  }
  value = ((instance->regs[word] & ~byte_mask) | ((uint32_t)wdata & byte_mask)) & def->mask;
  if (word >= REG_RETIRE0 / 4 && word < REG_RETIRE0 / 4 + LZF_TXN_RETIRE_ENTRIES &&
      retire_duplicate(instance->regs, word - REG_RETIRE0 / 4, value))
    return 1;
  if ((def->kind == REG_MAP) && spare_ptr_refused(instance->regs, word, value)) return 1;
  instance->regs[word] = value;
  clamp_fields(instance, instance->regs, word * 4);
  return 0;
}

int lzf_txn_apb_read(int inst, int addr, int *data, int *check_mask) {
  instance_t *instance = &instances[inst];
  int word = (addr & (REG_SPACE - 1)) / 4;
  const reg_def_t *def = &defs_of(instance)[word];

  *data = 0;
  *check_mask = 0;
  switch (def->kind) {
    case REG_NONE:
      *check_mask = -1;
      return 1;
    case REG_RO_LIVE:
    case REG_MAP_LIVE:
    case REG_W1C:
      *check_mask = (int)~def->mask;
      return 0;
    case REG_MAP:
      *data = (int)instance->regs[word];
      *check_mask = instance->map_hw_changed ? (int)~def->mask : -1;
      return 0;
    default:
      *data = (int)instance->regs[word];
      *check_mask = -1;
      return 0;
  }
}

void lzf_txn_map_adopt(int inst, int addr, int value) {
  int word = (addr & (REG_SPACE - 1)) / 4;
  const reg_def_t *def = &defs_of(&instances[inst])[word];
  if (def->kind == REG_MAP) instances[inst].regs[word] = (uint32_t)value & def->mask;
}

void lzf_txn_map_hw_changed(int inst) { instances[inst].map_hw_changed = 1; }

void lzf_txn_set_busy(int inst, int busy) { instances[inst].busy = busy; }

// A new bank count is a new block, so the registers take its reset values
int lzf_txn_set_banks(int inst, int banks) {
  if (!valid_inst(inst)) return fail("instance %d does not exist", inst);
  if (banks != 1 && banks != 2) return fail("instance %d: %d banks, expected 1 or 2", inst, banks);
  instances[inst].banks = banks;
  reset_regs(&instances[inst]);
  return 0;
}

int lzf_txn_banks(int inst) { return instances[inst].banks; }

int lzf_txn_la_bank(int inst, int la) {
  return instances[inst].banks == 2 ? (la >> LZF_TXN_BANK_LA_BIT) & 1 : 0;
}

static int valid_bank(int inst, int bank) { return bank >= 0 && bank < instances[inst].banks; }

// Address map

// Row within the line's bank; returns 1 when the slot is retired to a spare
int lzf_txn_translate_bank(int inst, int la, int *bank, int *row, int *region, int *fmt) {
  const instance_t *instance = &instances[inst];
  const geometry_t *geometry = geometry_of(instance);
  const uint32_t *regs = instance->regs;
  int line = la & (geometry->lines - 1);
  int start, gap, slot;

  *bank = lzf_txn_la_bank(inst, la);
  start = (int)regs[start_regs[*bank] / 4];
  gap = (int)regs[gap_regs[*bank] / 4];
  slot = (line + start) % geometry->lines;
  if (slot >= gap) slot += 1;

  *region = *bank * geometry->regions;
  *region += slot >= geometry->lines ? geometry->regions - 1 : slot >> 10;
  *fmt = (int)(regs[REG_REGION0 / 4 + *region] & 1u);
  *row = slot;
  for (int k = 0; k < LZF_TXN_RETIRE_ENTRIES; k++) {
    uint32_t entry = regs[REG_RETIRE0 / 4 + k];
    if (entry_valid(entry) && entry_bank(entry) == *bank && entry_slot(entry) == slot) {
      *row = geometry->spare_base + entry_spare(entry);
      return 1;
    }
  }
  return 0;
}

int lzf_txn_translate(int inst, int la, int *row, int *region, int *fmt) {
  int bank;
  return lzf_txn_translate_bank(inst, la, &bank, row, region, fmt);
}

// Burst rules

int lzf_txn_burst_legal(int addr, int len, int size, int burst) {
  int beats = len + 1;
  int bytes;

  if (size > 3) return 0;
  bytes = 1 << size;
  if (burst == 1) return ((addr & 63) & ~(bytes - 1)) + beats * bytes <= 64;
  if (burst == 2) {
    if (beats != 2 && beats != 4 && beats != 8 && beats != 16) return 0;
    if (addr & (bytes - 1)) return 0;
    return beats * bytes <= 64;
  }
  return 0;
}

// Byte offsets [low, high) of one beat of a legal burst inside its line
int lzf_txn_beat_range(int addr, int len, int size, int burst, int beat, int *low, int *high) {
  int bytes = 1 << size;
  int offset = addr & 63;

  if (!lzf_txn_burst_legal(addr, len, size, burst) || beat > len) return 0;
  if (burst == 1) {
    int aligned = offset & ~(bytes - 1);
    *low = beat == 0 ? offset : aligned + beat * bytes;
    *high = aligned + (beat + 1) * bytes;
  } else {
    int total = (len + 1) * bytes;
    int base = offset & ~(total - 1);
    *low = base + ((offset - base + beat * bytes) & (total - 1));
    *high = *low + bytes;
  }
  return 1;
}

// Lines

static line_t *line_get(int inst, int la) {
  instance_t *instance = &instances[inst];
  line_t *line = instance->lines[la];
  if (!line) {
    line = (line_t *)calloc(1, sizeof *line);
    line->event_state = LZF_LINE_UNKNOWN;
    line->event_time = -1;
    instance->lines[la] = line;
  }
  return line;
}

static void line_add_write(line_t *line, int handle) {
  if (line->count == line->capacity) {
    line->capacity = line->capacity ? 2 * line->capacity : 16;
    line->writes = (int *)realloc(line->writes, (size_t)line->capacity * sizeof *line->writes);
  }
  line->writes[line->count++] = handle;
}

static void line_event(int inst, int la, int state, int64_t time) {
  line_t *line = line_get(inst, la);
  line->touched = 1;
  line->event_state = state;
  line->event_time = time;
  memset(line->known, 0, sizeof line->known);
}

void lzf_txn_preload(int inst, int la, const svBitVecVal *data, int fmt, int64_t time) {
  line_t *line;
  line_event(inst, la, LZF_LINE_KNOWN, time);
  line = line_get(inst, la);
  line->fmt = fmt;
  for (int k = 0; k < LZF_TXN_LINE_BYTES; k++) {
    line->value[k] = (uint8_t)(data[k / 4] >> (8 * (k % 4)));
    line->known[k] = 1;
  }
}

void lzf_txn_mark_bad(int inst, int la, int64_t time) {
  line_event(inst, la, LZF_LINE_BAD, time);
}

void lzf_txn_mark_unknown(int inst, int la, int64_t time) {
  line_event(inst, la, LZF_LINE_UNKNOWN, time);
}

void lzf_txn_allow_program_fail(int inst, int la, int on) {
  line_get(inst, la)->program_may_fail = on;
}

// The line may read as uncorrectable for an access at time: its last event
// left it bad or unknown and no write has rewritten it since
static int line_may_fail(const line_t *line, int64_t time) {
  if (line->event_state == LZF_LINE_KNOWN) return 0;
  for (int k = 0; k < line->count; k++) {
    const write_t *write = &writes[line->writes[k]];
    if (write->state == WR_OKAY && write->ack_time > line->event_time && write->ack_time < time)
      return 0;
  }
  return 1;
}

// Committed value of one byte for a read accepted at time; returns 0 when
// any value is allowed, 1 with a value, -1 when there is none (bad line).
// base_aw is the AW time of that value's write, or the time of the event.
static int byte_base(const line_t *line, int offset, int64_t time, uint8_t *value,
                     int64_t *base_aw) {
  const write_t *best = NULL;
  for (int k = 0; k < line->count; k++) {
    const write_t *write = &writes[line->writes[k]];
    if (write->state != WR_OKAY || !write->mask[offset]) continue;
    if (write->ack_time <= line->event_time || write->ack_time >= time) continue;
    if (!best || write->aw_time > best->aw_time) best = write;
  }
  *base_aw = line->event_time;
  if (best) {
    *value = best->data[offset];
    *base_aw = best->aw_time;
    return 1;
  }
  if (line->event_state == LZF_LINE_KNOWN && line->known[offset]) {
    *value = line->value[offset];
    return 1;
  }
  if (line->event_state == LZF_LINE_BAD) return -1;
  return 0;
}

// A write newer than the committed value whose AW came before the beat. It
// cannot have been acknowledged before the AR handshake, or it would be the
// committed value itself. Aborted writes never reach the array.
static int byte_concurrent(const line_t *line, int offset, int64_t base_aw, int64_t beat_time,
                           uint8_t value) {
  for (int k = 0; k < line->count; k++) {
    const write_t *write = &writes[line->writes[k]];
    if (!write->mask[offset] || write->state == WR_ABORTED) continue;
    if (write->aw_time <= base_aw || write->aw_time >= beat_time) continue;
    if (write->data[offset] == value) return 1;
  }
  return 0;
}

// Adds the last writes of a byte to the mismatch text: handle, AW and B
// times in ns, state and value
static int list_writes(const line_t *line, int offset) {
  size_t used = strlen(message);
  int listed = 0;
  used += (size_t)snprintf(message + used, sizeof message - used, "; writes of the byte:");
  for (int k = line->count - 1; k >= 0 && listed < 6 && used < sizeof message; k--) {
    const write_t *write = &writes[line->writes[k]];
    if (!write->mask[offset]) continue;
    used += (size_t)snprintf(message + used, sizeof message - used, " %d (AW %lld B %lld state %d) 0x%02x",
                             line->writes[k], (long long)(write->aw_time / 1000),
                             write->ack_time == NEVER ? -1LL : (long long)(write->ack_time / 1000),
                             (int)write->state, write->data[offset]);
    listed++;
  }
  if (used < sizeof message)
    snprintf(message + used, sizeof message - used, ", last event at %lld ns",
             (long long)(line->event_time / 1000));
  return 1;
}

// Line jobs and the read of a line under program

void lzf_txn_job_begin(int inst, int kind, int la, int64_t time) {
  job_t *job = &instances[inst].job;
  job->active = 1;
  job->kind = kind;
  job->la = la & (LZF_TXN_LINES - 1);
  job->begin_time = time;
}

void lzf_txn_job_end(int inst, int64_t time) {
  (void)time;
  instances[inst].job.active = 0;
}

int lzf_txn_read_rule(int handle) { return reads[handle].rule; }

// Byte of a line as its line-buffer entries hold it at time: the byte of the
// write with the latest AW whose data for it arrived before time, over the
// committed value. Writes that ended in SLVERR before time left no entry.
// Returns the byte, or -1 when no value is known.
int lzf_txn_entry_byte(int inst, int la, int offset, int64_t time) {
  const line_t *line = line_get(inst, la & (LZF_TXN_LINES - 1));
  const write_t *best = NULL;
  uint8_t value = 0;
  int64_t base_aw;
  for (int k = 0; k < line->count; k++) {
    const write_t *write = &writes[line->writes[k]];
    if (write->state == WR_ABORTED || !write->mask[offset]) continue;
    if (write->aw_time >= time || write->byte_time[offset] >= time) continue;
    if (write->state == WR_SLVERR && write->ack_time < time) continue;
    if (!best || write->aw_time > best->aw_time) best = write;
  }
  if (best) return best->data[offset];
  if (byte_base(line, offset, time, &value, &base_aw) == 1) return value;
  return -1;
}

// One beat of a read served from the entries of a line under program: never
// SLVERR, every byte exact
static int entry_read_beat(const read_t *read, int handle, int beat, uint64_t data, int resp) {
  int low, high;
  if (resp != LZF_RESP_OKAY)
    return fail("read %d of line 0x%04x under program: beat %d got RRESP %d, expected OKAY from "
                "the line buffer", handle, read->la, beat, resp);
  lzf_txn_beat_range(read->addr, read->len, read->size, read->burst, beat, &low, &high);
  low &= ~7;
  for (int offset = low; offset < low + 8; offset++) {
    uint8_t seen = (uint8_t)(data >> (8 * (offset & 7)));
    int expected = lzf_txn_entry_byte(read->inst, read->la, offset, read->ar_time);
    if (expected < 0 || seen == (uint8_t)expected) continue;
    fail("read %d (id %d addr 0x%06x) of line 0x%04x under program, beat %d: byte %d is 0x%02x, "
         "expected 0x%02x from the line buffer",
         handle, read->id, read->addr, read->la, beat, offset, seen, expected);
    return list_writes(line_get(read->inst, read->la), offset);
  }
  return 0;
}

// Controller reset

void lzf_txn_reset(int inst, int64_t time) {
  reset_regs(&instances[inst]);
  for (int handle = 0; handle < write_count; handle++) {
    write_t *write = &writes[handle];
    if (write->inst != inst || write->state != WR_OPEN) continue;
    write->state = WR_ABORTED;
    write->ack_time = time;
    if (!write->error_burst) lzf_txn_mark_unknown(inst, write->la, time);
  }
  for (int handle = 0; handle < read_count; handle++)
    if (reads[handle].inst == inst) reads[handle].aborted = 1;
}

void lzf_txn_init(void) {
  for (int inst = 0; inst < LZF_TXN_INSTANCES; inst++) {
    for (int la = 0; la < LZF_TXN_LINES; la++) {
      line_t *line = instances[inst].lines[la];
      if (line) {
        free(line->writes);
        free(line);
      }
    }
  }
  memset(instances, 0, sizeof instances);
  free(writes);
  free(reads);
  writes = NULL;
  reads = NULL;
  write_count = write_capacity = 0;
  read_count = read_capacity = 0;
  define_regs(1);
  define_regs(2);
  for (int inst = 0; inst < LZF_TXN_INSTANCES; inst++) {
    instances[inst].banks = 1;
    reset_regs(&instances[inst]);
  }
  message[0] = 0;
  cover_newer_bytes = 0;
  cover_read_during_write = 0;
}

// Writes

int lzf_txn_aw(int inst, int64_t time, int id, int addr, int len, int size, int burst) {
  write_t *write;
  int handle;

  if (!valid_inst(inst)) return -1;
  if (write_count == write_capacity) {
    write_capacity = write_capacity ? 2 * write_capacity : 1024;
    writes = (write_t *)realloc(writes, (size_t)write_capacity * sizeof *writes);
  }
  handle = write_count++;
  write = &writes[handle];
  memset(write, 0, sizeof *write);
  write->inst = inst;
  write->id = id;
  write->la = (addr >> 6) & (LZF_TXN_LINES - 1);
  write->addr = addr;
  write->len = len;
  write->size = size;
  write->burst = burst;
  write->error_burst = !lzf_txn_burst_legal(addr, len, size, burst) || !lzf_txn_host_en(inst);
  write->state = WR_OPEN;
  write->aw_time = time;
  write->ack_time = NEVER;
  if (!write->error_burst) {
    line_t *line = line_get(inst, write->la);
    line->touched = 1;
    line_add_write(line, handle);
  }
  return handle;
}

int lzf_txn_w(int handle, int64_t time, int beat, uint64_t data, int strb, int last) {
  write_t *write = &writes[handle];
  int low, high;

  if (beat != write->beats_seen) return fail("W beat %d of write %d arrived as beat %d", beat, handle, write->beats_seen);
  write->beats_seen++;
  if (beat > write->len) return fail("write %d got W beat %d past its length %d", handle, beat, write->len);
  if (last != (beat == write->len)) return fail("write %d: WLAST %d on beat %d of %d", handle, last, beat, write->len + 1);
  if (last) write->last_seen = 1;
  if (write->error_burst) return 0;
  lzf_txn_beat_range(write->addr, write->len, write->size, write->burst, beat, &low, &high);
  for (int offset = low; offset < high; offset++) {
    int lane = offset & 7;
    if (!(strb & (1 << lane))) continue;
    write->data[offset] = (uint8_t)(data >> (8 * lane));
    write->mask[offset] = 1;
    write->byte_time[offset] = time;
  }
  if (last) {
    write->full = 1;
    for (int offset = 0; offset < LZF_TXN_LINE_BYTES; offset++)
      if (!write->mask[offset]) write->full = 0;
  }
  return 0;
}

int lzf_txn_b(int handle, int64_t time, int resp) {
  write_t *write = &writes[handle];

  if (write->state != WR_OPEN) return fail("write %d got a second B", handle);
  if (!write->last_seen) return fail("write %d got B before its WLAST beat", handle);
  write->ack_time = time;
  if (write->error_burst) {
    write->state = WR_SLVERR;
    if (resp != LZF_RESP_SLVERR)
      return fail("write %d (addr 0x%06x len %d size %d burst %d) is an error burst but got BRESP %d",
                  handle, write->addr, write->len, write->size, write->burst, resp);
    return 0;
  }
  if (resp == LZF_RESP_OKAY) {
    write->state = WR_OKAY;
    return 0;
  }
  write->state = WR_SLVERR;

  // Stuck cells past what the code corrects: the program fails and the line
  // may hold anything afterwards
  if (resp == LZF_RESP_SLVERR && line_get(write->inst, write->la)->program_may_fail) {
    line_event(write->inst, write->la, LZF_LINE_UNKNOWN, time);
    return 0;
  }
  if (resp == LZF_RESP_SLVERR && !write->full &&
      line_may_fail(line_get(write->inst, write->la), write->aw_time))
    return 0;
  return fail("write %d (line 0x%04x addr 0x%06x) got BRESP %d, expected OKAY", handle,
              write->la, write->addr, resp);
}

// Reads

int lzf_txn_ar(int inst, int64_t time, int id, int addr, int len, int size, int burst) {
  read_t *read;
  int handle;

  if (!valid_inst(inst)) return -1;
  if (read_count == read_capacity) {
    read_capacity = read_capacity ? 2 * read_capacity : 1024;
    reads = (read_t *)realloc(reads, (size_t)read_capacity * sizeof *reads);
  }
  handle = read_count++;
  read = &reads[handle];
  memset(read, 0, sizeof *read);
  read->inst = inst;
  read->id = id;
  read->la = (addr >> 6) & (LZF_TXN_LINES - 1);
  read->addr = addr;
  read->len = len;
  read->size = size;
  read->burst = burst;
  read->error_burst = !lzf_txn_burst_legal(addr, len, size, burst) || !lzf_txn_host_en(inst);
  read->ar_time = time;
  read->rule = LZF_READ_PLAIN;
  if (!read->error_burst && instances[inst].job.active && instances[inst].job.la == read->la) {
    switch (instances[inst].job.kind) {
      case LZF_JOB_PROGRAM:
        read->rule = LZF_READ_FROM_ENTRIES;
        break;
      case LZF_JOB_RESTORE:
        read->rule = LZF_READ_HELD;
        break;
      default:
        read->rule = LZF_READ_SOURCE;
        break;
    }
  }
  if (!read->error_burst) {
    const line_t *line = line_get(inst, read->la);
    for (int k = 0; k < line->count; k++) {
      if (writes[line->writes[k]].state == WR_OPEN) {
        cover_read_during_write++;
        break;
      }
    }
  }
  return handle;
}

int lzf_txn_r(int handle, int64_t time, uint64_t data, int resp, int last) {
  read_t *read = &reads[handle];
  int beat = read->beats_seen++;
  const line_t *line;
  int low, high;

  if (read->aborted) return fail("read %d got R after its controller was reset", handle);
  if (beat > read->len) return fail("read %d got beat %d past its length %d", handle, beat, read->len);
  if (last != (beat == read->len))
    return fail("read %d: RLAST %d on beat %d of %d", handle, last, beat, read->len + 1);
  if (resp == LZF_RESP_SLVERR) read->slverr_beats++;
  else read->okay_beats++;

  if (read->error_burst) {
    if (resp != LZF_RESP_SLVERR || data != 0)
      return fail("read %d (addr 0x%06x len %d size %d burst %d) is an error burst: beat %d "
                  "got RRESP %d data 0x%016llx, expected SLVERR and zero",
                  handle, read->addr, read->len, read->size, read->burst, beat, resp,
                  (unsigned long long)data);
    return 0;
  }
  if (resp != LZF_RESP_OKAY && resp != LZF_RESP_SLVERR)
    return fail("read %d beat %d got RRESP %d", handle, beat, resp);
  if (read->slverr_beats && read->okay_beats)
    return fail("read %d mixes OKAY and SLVERR beats (beat %d RRESP %d)", handle, beat, resp);

  line = line_get(read->inst, read->la);
  if (read->rule == LZF_READ_HELD)
    return fail("read %d of line 0x%04x was accepted while the restore of its line ran", handle,
                read->la);
  if (read->rule == LZF_READ_FROM_ENTRIES)
    return entry_read_beat(read, handle, beat, data, resp);
  if (resp == LZF_RESP_SLVERR) {
    if (!line_may_fail(line, read->ar_time))
      return fail("read %d of line 0x%04x beat %d got SLVERR but the line holds good data",
                  handle, read->la, beat);
    if (data != 0)
      return fail("read %d beat %d: uncorrectable beat with data 0x%016llx, expected zero", handle,
                  beat, (unsigned long long)data);
    return 0;
  }

  lzf_txn_beat_range(read->addr, read->len, read->size, read->burst, beat, &low, &high);
  low &= ~7;
  for (int offset = low; offset < low + 8; offset++) {
    uint8_t seen = (uint8_t)(data >> (8 * (offset & 7)));
    uint8_t expected = 0;
    int64_t base_aw;
    int base = byte_base(line, offset, read->ar_time, &expected, &base_aw);
    if (base == 0) continue;
    if (base == 1 && seen == expected) continue;
    if (byte_concurrent(line, offset, base_aw, time, seen)) {
      cover_newer_bytes++;
      continue;
    }
    if (base == 1)
      fail("read %d (id %d addr 0x%06x len %d size %d burst %d) beat %d: line 0x%04x "
           "byte %d is 0x%02x, expected 0x%02x",
           handle, read->id, read->addr, read->len, read->size, read->burst, beat, read->la,
           offset, seen, expected);
    else
      fail("read %d beat %d: line 0x%04x is bad, but byte %d read 0x%02x with OKAY", handle,
           beat, read->la, offset, seen);
    return list_writes(line, offset);
  }
  return 0;
}

int lzf_txn_read_done(int handle) { return reads[handle].beats_seen > reads[handle].len; }

int lzf_txn_read_slverr(int handle) { return reads[handle].slverr_beats != 0; }

// Expected content at the end of a test

int lzf_txn_next_line(int inst, int after) {
  for (int la = after + 1; la < LZF_TXN_LINES; la++) {
    const line_t *line = instances[inst].lines[la];
    if (line && line->touched) return la;
  }
  return -1;
}

int lzf_txn_line_expect(int inst, int la, svBitVecVal *data, svBitVecVal *known, int *fmt) {
  const line_t *line = line_get(inst, la);
  int any_value = 0;
  int translated_row, region;

  lzf_txn_translate(inst, la, &translated_row, &region, fmt);
  for (int word = 0; word < 16; word++) data[word] = 0;
  for (int word = 0; word < 2; word++) known[word] = 0;
  if (line_may_fail(line, NEVER)) return line->event_state;
  for (int offset = 0; offset < LZF_TXN_LINE_BYTES; offset++) {
    uint8_t value = 0;
    int64_t base_aw;
    if (byte_base(line, offset, NEVER, &value, &base_aw) != 1) continue;
    any_value = 1;
    data[offset / 4] |= (svBitVecVal)value << (8 * (offset % 4));
    known[offset / 32] |= (svBitVecVal)1u << (offset % 32);
  }
  return any_value ? LZF_LINE_KNOWN : LZF_LINE_UNKNOWN;
}

// Maintenance: gap moves, the map bijection and the patrol order. The calls
// without a bank act on bank 0, which is the whole map with one bank.

static int map_reg(int inst, int addr) { return (int)instances[inst].regs[addr / 4]; }

// One gap move of a bank: GAP-1 to GAP and GAP down by one, or from GAP 0 the
// bank's last slot to slot 0, GAP back to that last slot and START up by one
void lzf_txn_gap_move_bank(int inst, int bank) {
  uint32_t *regs = instances[inst].regs;
  uint32_t lines = (uint32_t)geometry_of(&instances[inst])->lines;
  uint32_t *gap, *start;
  if (!valid_bank(inst, bank)) return;
  gap = &regs[gap_regs[bank] / 4];
  start = &regs[start_regs[bank] / 4];
  if (*gap > 0) {
    *gap -= 1;
  } else {
    *gap = lines;
    *start = (*start + 1) % lines;
  }
}

void lzf_txn_gap_move(int inst) { lzf_txn_gap_move_bank(inst, 0); }

// Row of a slot of a bank through the retirement table
int lzf_txn_slot_row_bank(int inst, int bank, int slot) {
  const geometry_t *geometry = geometry_of(&instances[inst]);
  for (int k = 0; k < LZF_TXN_RETIRE_ENTRIES; k++) {
    uint32_t entry = instances[inst].regs[REG_RETIRE0 / 4 + k];
    if (entry_valid(entry) && entry_bank(entry) == bank && entry_slot(entry) == slot)
      return geometry->spare_base + entry_spare(entry);
  }
  return slot;
}

int lzf_txn_slot_row(int inst, int slot) { return lzf_txn_slot_row_bank(inst, 0, slot); }

// Logical line held by a slot of a bank, or -1 for the bank's gap slot
int lzf_txn_slot_la_bank(int inst, int bank, int slot) {
  int lines = geometry_of(&instances[inst])->lines;
  int gap, base;
  if (!valid_bank(inst, bank)) return -1;
  gap = map_reg(inst, gap_regs[bank]);
  if (slot == gap) return -1;
  base = slot > gap ? slot - 1 : slot;
  return bank * lines + (base - map_reg(inst, start_regs[bank]) + lines) % lines;
}

int lzf_txn_slot_la(int inst, int slot) { return lzf_txn_slot_la_bank(inst, 0, slot); }

// Next slot of a bank the patrol visits after slot (-1 for the first of the
// bank): in increasing order, the gap slot left out; -1 past the last
int lzf_txn_patrol_next_bank(int inst, int bank, int slot) {
  int slots = geometry_of(&instances[inst])->slots;
  int gap;
  if (!valid_bank(inst, bank)) return -1;
  gap = map_reg(inst, gap_regs[bank]);
  for (int next = slot + 1; next < slots; next++)
    if (next != gap) return next;
  return -1;
}

int lzf_txn_patrol_next(int inst, int slot) { return lzf_txn_patrol_next_bank(inst, 0, slot); }

// Every logical line of a bank on its own row of the bank, none on the gap
// row, every row in range; 0 when the bank's map is a bijection, else 1 with
// the message set
int lzf_txn_map_check_bank(int inst, int bank) {
  static int owner[LZF_TXN_SLOTS + LZF_TXN_SPARES];
  const geometry_t *geometry = geometry_of(&instances[inst]);
  int rows = geometry->slots + geometry->spares;
  int two = instances[inst].banks == 2;
  int gap_row, row, region, fmt, line_bank;
  if (!valid_bank(inst, bank)) return fail("instance %d has no bank %d", inst, bank);
  gap_row = lzf_txn_slot_row_bank(inst, bank, map_reg(inst, gap_regs[bank]));
  for (int k = 0; k < rows; k++) owner[k] = -1;
  for (int line = 0; line < geometry->lines; line++) {
    int la = bank * geometry->lines + line;
    lzf_txn_translate_bank(inst, la, &line_bank, &row, &region, &fmt);
    if (line_bank != bank)
      return fail("line 0x%04x translates to bank %d, not %d", la, line_bank, bank);
    if (row < 0 || row >= rows) {
      if (two) return fail("line 0x%04x translates to row %d, outside bank %d", la, row, bank);
      return fail("line 0x%04x translates to row %d, outside the macro", la, row);
    }
    if (row == gap_row) {
      if (two) return fail("line 0x%04x translates to the gap row %d of bank %d", la, row, bank);
      return fail("line 0x%04x translates to the gap row %d", la, row);
    }
    if (owner[row] >= 0) {
      if (two)
        return fail("lines 0x%04x and 0x%04x translate to row %d of bank %d", owner[row], la, row,
                    bank);
      return fail("lines 0x%04x and 0x%04x translate to row %d", owner[row], la, row);
    }
    owner[row] = la;
  }
  return 0;
}

int lzf_txn_map_check(int inst) {
  for (int bank = 0; bank < instances[inst].banks; bank++)
    if (lzf_txn_map_check_bank(inst, bank)) return 1;
  return 0;
}
