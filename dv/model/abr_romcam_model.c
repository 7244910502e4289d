#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abr_romcam_model.h"

/* STATE
 * Everything a run can see or change: the images, the ROM output registers
 * (a stale read returns them), the CAM words, the faults, the expected
 * signatures and the held signature. Prediction replays on a copy. */

typedef struct {
  int kind;
  int where;
  int other;
  int value;
} rc_fault_t;

typedef struct {
  uint64_t rom[ABR_RC_NUM_ROMS][ABR_RC_ROM_WORDS];
  uint64_t rom_out[ABR_RC_NUM_ROMS];
  uint64_t cam[ABR_RC_NUM_CAMS][ABR_RC_CAM_ENTRIES];
  int num_faults[ABR_RC_NUM_INSTS];
  rc_fault_t faults[ABR_RC_NUM_INSTS][ABR_RC_MAX_FAULTS];
  uint64_t expected[ABR_RC_NUM_ROMS]; /* RomSignature */
  int sig_valid;
  int sig_rom;
  uint64_t sig;
} rc_state_t;

static const uint64_t named_seeds[ABR_RC_NUM_ROMS] = {ABR_RC_SEED_PROTOCOL, ABR_RC_SEED_ADDR_MAP};

static rc_state_t live;
static rc_state_t snapshot;
static rc_state_t scratch;
static int live_ready;
static int bad_accesses;
static int activity;

enum { TRACE_MAX = 1 << 17, SEQ_MAX = ABR_RC_ROM_OPS };

static abr_rc_op_t trace[TRACE_MAX];
static uint64_t trace_results[TRACE_MAX];
static int trace_len;
static int trace_lost;

/* GENERATORS */

static uint64_t splitmix_word(uint64_t seed, int addr) {
  uint64_t z = seed + (uint64_t)(addr + 1) * 0x9E3779B97F4A7C15ULL;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static int parity64(uint64_t value) { return __builtin_parityll(value); }

static int lowest_bit(uint64_t value) { return value ? __builtin_ctzll(value) : 0; }

uint64_t abr_rc_misr_fold(uint64_t state, uint64_t data) {
  return ((state << 1) | (uint64_t)parity64(state & ABR_RC_MISR_TAPS)) ^ data;
}

static void load_image(rc_state_t *st, int rom, uint64_t seed) {
  int a;
  for (a = 0; a < ABR_RC_ROM_WORDS; a++) st->rom[rom][a] = splitmix_word(seed, a);
}

static void fill_cam(rc_state_t *st, int cam, int mode, int seed) {
  uint64_t state = ((uint64_t)(uint32_t)seed << 8) ^ (uint64_t)(cam + ABR_RC_NUM_ROMS);
  int e;
  for (e = 0; e < ABR_RC_CAM_ENTRIES; e++) {
    if (mode == 0) st->cam[cam][e] = 0;
    else if (mode == 1) st->cam[cam][e] = ABR_RC_WORD_MASK;
    else st->cam[cam][e] = splitmix_word(state, e) & ABR_RC_WORD_MASK;
  }
}

/* INSTANCE HELPERS */

static int is_rom(int inst) { return inst >= 0 && inst < ABR_RC_NUM_ROMS; }

static int is_cam(int inst) { return inst >= ABR_RC_NUM_ROMS && inst < ABR_RC_NUM_INSTS; }

static int inst_len(int inst) { return is_rom(inst) ? ABR_RC_ROM_OPS : ABR_RC_CAM_OPS; }

static void state_reset(rc_state_t *st) {
  int r, c;
  memset(st, 0, sizeof(*st));
  for (r = 0; r < ABR_RC_NUM_ROMS; r++) {
    load_image(st, r, named_seeds[r]);
    st->expected[r] = abr_rc_seed_signature(named_seeds[r]);
  }
  for (c = 0; c < ABR_RC_NUM_CAMS; c++) fill_cam(st, c, 2, 1);
}

static rc_state_t *live_state(void) {
  if (!live_ready) {
    state_reset(&live);
    live_ready = 1;
  }
  return &live;
}

/* ARRAY BEHAVIOUR */

/* Stuck storage and valid cells hold their value whatever is written */
static void enforce_cells(rc_state_t *st, int inst) {
  int i;
  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    uint64_t *word;
    int bit_pos;
    if (f->kind == ABR_RC_FAULT_CAM_CELL) bit_pos = f->other;
    else if (f->kind == ABR_RC_FAULT_CAM_VALID) bit_pos = ABR_RC_CAM_BITS;
    else continue;
    word = &st->cam[inst - ABR_RC_NUM_ROMS][f->where];
    if (f->value) *word |= 1ULL << bit_pos;
    else *word &= ~(1ULL << bit_pos);
  }
}

static uint64_t rom_read(rc_state_t *st, int inst, int addr) {
  int target = addr;
  uint64_t word;
  int i;

  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind == ABR_RC_FAULT_ROM_STALE && f->where == addr) return st->rom_out[inst];
  }
  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind == ABR_RC_FAULT_ROM_ALIAS && f->where == addr) {
      target = f->other;
      break;
    }
  }
  word = st->rom[inst][target];
  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind == ABR_RC_FAULT_ROM_FLIP && f->where == target) word ^= 1ULL << f->other;
  }
  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind != ABR_RC_FAULT_ROM_OUTPUT) continue;
    if (f->value) word |= 1ULL << f->other;
    else word &= ~(1ULL << f->other);
  }
  st->rom_out[inst] = word;
  return word;
}

static void cam_write(rc_state_t *st, int inst, int entry, uint64_t data, int valid) {
  int target = entry;
  int i;

  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind == ABR_RC_FAULT_CAM_WRITE && f->where == entry) {
      target = f->other;
      break;
    }
  }
  st->cam[inst - ABR_RC_NUM_ROMS][target] =
      (data & ABR_RC_DATA_MASK) | (valid ? ABR_RC_VALID_BIT : 0);
  enforce_cells(st, inst);
}

static uint64_t cam_read(const rc_state_t *st, int inst, int entry) {
  return st->cam[inst - ABR_RC_NUM_ROMS][entry];
}

static uint64_t cam_search(const rc_state_t *st, int inst, uint64_t key) {
  const uint64_t *words = st->cam[inst - ABR_RC_NUM_ROMS];
  uint64_t force_eq[ABR_RC_CAM_ENTRIES];
  uint64_t force_ne[ABR_RC_CAM_ENTRIES];
  uint64_t lines = 0, shorted;
  int e, i;

  memset(force_eq, 0, sizeof(force_eq));
  memset(force_ne, 0, sizeof(force_ne));
  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind == ABR_RC_FAULT_CAM_CMP_MATCH) force_eq[f->where] |= 1ULL << f->other;
    if (f->kind == ABR_RC_FAULT_CAM_CMP_MISMATCH) force_ne[f->where] |= 1ULL << f->other;
  }

  /* lines from the stored words and compare cells */
  for (e = 0; e < ABR_RC_CAM_ENTRIES; e++) {
    uint64_t differ = ((words[e] ^ key) & ABR_RC_DATA_MASK & ~force_eq[e]) | force_ne[e];
    if ((words[e] & ABR_RC_VALID_BIT) && differ == 0) lines |= 1ULL << e;
  }

  /* shorted neighbours: a chain of shorts reads as the AND of the whole chain */
  shorted = 0;
  for (i = 0; i < st->num_faults[inst]; i++)
    if (st->faults[inst][i].kind == ABR_RC_FAULT_CAM_SHORT)
      shorted |= 1ULL << st->faults[inst][i].where;
  if (shorted) {
    uint64_t out = lines;
    e = 0;
    while (e < ABR_RC_CAM_ENTRIES) {
      int last = e;
      uint64_t span, all;
      while (last < ABR_RC_CAM_ENTRIES - 1 && (shorted >> last) & 1) last++;
      span = (last - e + 1 == 64) ? ~0ULL : (((1ULL << (last - e + 1)) - 1) << e);
      all = (lines & span) == span ? span : 0;
      out = (out & ~span) | all;
      e = last + 1;
    }
    lines = out;
  }

  /* stuck lines */
  for (i = 0; i < st->num_faults[inst]; i++) {
    const rc_fault_t *f = &st->faults[inst][i];
    if (f->kind == ABR_RC_FAULT_CAM_LINE0) lines &= ~(1ULL << f->where);
    if (f->kind == ABR_RC_FAULT_CAM_LINE1) lines |= 1ULL << f->where;
  }
  return lines;
}

/* TRACE */

static void trace_add(int inst, int kind, int addr, uint64_t data, int valid) {
  abr_rc_op_t *op;
  activity |= 1 << inst;
  if (trace_len >= TRACE_MAX) {
    trace_lost++;
    return;
  }
  trace_results[trace_len] = 0;
  op = &trace[trace_len++];
  op->inst = inst;
  op->kind = kind;
  op->addr = addr;
  op->data = data;
  op->valid = valid;
}

void abr_rc_trace_clear(void) {
  trace_len = 0;
  trace_lost = 0;
}

int abr_rc_trace_len(void) { return trace_len + trace_lost; }

static void get_op(const abr_rc_op_t *list, int count, int index, int *inst, int *kind, int *addr,
                   uint64_t *data, int *valid) {
  if (index < 0 || index >= count) {
    *inst = -1;
    *kind = -1;
    *addr = -1;
    *data = 0;
    *valid = 0;
    return;
  }
  *inst = list[index].inst;
  *kind = list[index].kind;
  *addr = list[index].addr;
  *data = list[index].data;
  *valid = list[index].valid;
}

void abr_rc_trace_op(int index, int *inst, int *kind, int *addr, uint64_t *data, int *valid) {
  get_op(trace, trace_len, index, inst, kind, addr, data, valid);
}

/* The word or match vector the access returned */
static void trace_result(uint64_t value) {
  if (trace_len > 0 && !trace_lost) trace_results[trace_len - 1] = value;
}

uint64_t abr_rc_trace_result(int index) {
  return (index >= 0 && index < trace_len) ? trace_results[index] : 0;
}

int abr_rc_activity(void) {
  int mask = activity;
  activity = 0;
  return mask;
}

/* DPI: ARRAY ACCESS */

uint64_t abr_rc_rom_read(int inst, int addr) {
  rc_state_t *st = live_state();
  if (!is_rom(inst) || addr < 0 || addr >= ABR_RC_ROM_WORDS) {
    bad_accesses++;
    return 0;
  }
  trace_add(inst, ABR_RC_OP_ROM_READ, addr, 0, 0);
  trace_result(rom_read(st, inst, addr));
  return st->rom_out[inst];
}

void abr_rc_cam_write(int inst, int entry, uint64_t data, int valid) {
  rc_state_t *st = live_state();
  if (!is_cam(inst) || entry < 0 || entry >= ABR_RC_CAM_ENTRIES) {
    bad_accesses++;
    return;
  }
  trace_add(inst, ABR_RC_OP_CAM_WRITE, entry, data & ABR_RC_DATA_MASK, valid ? 1 : 0);
  cam_write(st, inst, entry, data, valid);
}

uint64_t abr_rc_cam_read(int inst, int entry) {
  rc_state_t *st = live_state();
  if (!is_cam(inst) || entry < 0 || entry >= ABR_RC_CAM_ENTRIES) {
    bad_accesses++;
    return 0;
  }
  trace_add(inst, ABR_RC_OP_CAM_READ, entry, 0, 0);
  trace_result(cam_read(st, inst, entry));
  return cam_read(st, inst, entry);
}

void abr_rc_cam_search(int inst, uint64_t key, uint64_t *match) {
  rc_state_t *st = live_state();
  if (!is_cam(inst)) {
    bad_accesses++;
    *match = 0;
    return;
  }
  trace_add(inst, ABR_RC_OP_CAM_SEARCH, 0, key & ABR_RC_DATA_MASK, 0);
  *match = cam_search(st, inst, key & ABR_RC_DATA_MASK);
  trace_result(*match);
}

int abr_rc_bad_accesses(void) { return bad_accesses; }

/* DPI: CONTENTS */

void abr_rc_reset(void) {
  state_reset(&live);
  live_ready = 1;
  snapshot = live;
  bad_accesses = 0;
  activity = 0;
  abr_rc_trace_clear();
}

uint64_t abr_rc_rom_seed(int inst) { return is_rom(inst) ? named_seeds[inst] : 0; }

void abr_rc_rom_load(int inst, uint64_t seed) {
  if (is_rom(inst)) load_image(live_state(), inst, seed);
}

uint64_t abr_rc_rom_word(int inst, int addr) {
  if (!is_rom(inst) || addr < 0 || addr >= ABR_RC_ROM_WORDS) return 0;
  return live_state()->rom[inst][addr];
}

void abr_rc_rom_poke(int inst, int addr, uint64_t data) {
  if (is_rom(inst) && addr >= 0 && addr < ABR_RC_ROM_WORDS) live_state()->rom[inst][addr] = data;
}

void abr_rc_cam_fill(int inst, int mode, int seed) {
  rc_state_t *st = live_state();
  if (!is_cam(inst)) return;
  fill_cam(st, inst - ABR_RC_NUM_ROMS, mode, seed);
  enforce_cells(st, inst);
}

uint64_t abr_rc_cam_peek(int inst, int entry) {
  if (!is_cam(inst) || entry < 0 || entry >= ABR_RC_CAM_ENTRIES) return 0;
  return cam_read(live_state(), inst, entry);
}

uint64_t abr_rc_rom_expect(int inst, int addr) {
  rc_state_t *st = live_state();
  uint64_t kept, word;
  if (!is_rom(inst) || addr < 0 || addr >= ABR_RC_ROM_WORDS) return 0;
  kept = st->rom_out[inst];
  word = rom_read(st, inst, addr);
  st->rom_out[inst] = kept;
  return word;
}

uint64_t abr_rc_cam_expect_search(int inst, uint64_t key) {
  if (!is_cam(inst)) return 0;
  return cam_search(live_state(), inst, key & ABR_RC_DATA_MASK);
}

/* SEQUENCE
 * Each operation carries the check its result gets, if any. */

typedef struct {
  abr_rc_op_t op;
  int check;
  int phase;
  int elem;
  int index;
  uint64_t expect; /* read word or match vector */
} rc_step_t;

static rc_step_t steps[SEQ_MAX];

uint64_t abr_rc_background(int phase, int entry) {
  uint64_t word = 0;
  int i;
  if (phase != ABR_RC_PHASE_MARCH_CHECK) return 0;
  for (i = 0; i < ABR_RC_CAM_WORD_BITS; i++)
    if ((i + entry) % 2) word |= 1ULL << i;
  return word;
}

uint64_t abr_rc_pattern(int entry) {
  uint64_t word = 0;
  int i;
  for (i = 0; i < ABR_RC_CAM_BITS; i++)
    if ((((entry >> (i % 6)) & 1) ^ ((i / 6) % 2)) != 0) word |= 1ULL << i;
  return word;
}

static int add_step(int count, int inst, int kind, int addr, uint64_t data, int valid) {
  rc_step_t *s = &steps[count];
  memset(s, 0, sizeof(*s));
  s->op.inst = inst;
  s->op.kind = kind;
  s->op.addr = addr;
  s->op.data = data;
  s->op.valid = valid;
  return count + 1;
}

static int add_check(int count, int phase, int elem, int index, uint64_t expect) {
  rc_step_t *s = &steps[count - 1];
  s->check = 1;
  s->phase = phase;
  s->elem = elem;
  s->index = index;
  s->expect = expect;
  return count;
}

static int add_cam_write(int count, int inst, int entry, uint64_t word) {
  return add_step(count, inst, ABR_RC_OP_CAM_WRITE, entry, word & ABR_RC_DATA_MASK,
                  (word & ABR_RC_VALID_BIT) ? 1 : 0);
}

/* March C- on one background, valid bit as bit 48 */
static int add_march(int count, int inst, int phase) {
  /* read polarity (-1 none), write polarity (-1 none) and direction */
  static const int reads[6] = {-1, 0, 1, 0, 1, 0};
  static const int writes[6] = {0, 1, 0, 1, 0, -1};
  static const int down[6] = {0, 0, 0, 1, 1, 0};
  int elem, k;

  for (elem = 0; elem < 6; elem++) {
    for (k = 0; k < ABR_RC_CAM_ENTRIES; k++) {
      int e = down[elem] ? ABR_RC_CAM_ENTRIES - 1 - k : k;
      uint64_t back = abr_rc_background(phase, e);
      if (reads[elem] >= 0) {
        count = add_step(count, inst, ABR_RC_OP_CAM_READ, e, 0, 0);
        count = add_check(count, phase, elem, e, reads[elem] ? back ^ ABR_RC_WORD_MASK : back);
      }
      if (writes[elem] >= 0)
        count = add_cam_write(count, inst, e, writes[elem] ? back ^ ABR_RC_WORD_MASK : back);
    }
  }
  return count;
}

static int add_solid_search(int count, int inst, int phase, uint64_t solid) {
  int e, b;
  for (e = 0; e < ABR_RC_CAM_ENTRIES; e++)
    count = add_cam_write(count, inst, e, solid | ABR_RC_VALID_BIT);
  count = add_step(count, inst, ABR_RC_OP_CAM_SEARCH, 0, solid, 0);
  count = add_check(count, phase, 0, 0, ~0ULL);
  for (b = 0; b < ABR_RC_CAM_BITS; b++) {
    count = add_step(count, inst, ABR_RC_OP_CAM_SEARCH, 0, solid ^ (1ULL << b), 0);
    count = add_check(count, phase, 1, b, 0);
  }
  return count;
}

static int build_sequence(int inst) {
  int count = 0;
  int a, e;

  if (is_rom(inst)) {
    for (a = 0; a < ABR_RC_ROM_WORDS; a++)
      count = add_step(count, inst, ABR_RC_OP_ROM_READ, a, 0, 0);
    for (a = ABR_RC_ROM_WORDS - 1; a >= 0; a--)
      count = add_step(count, inst, ABR_RC_OP_ROM_READ, a, 0, 0);
    return count;
  }

  count = add_march(count, inst, ABR_RC_PHASE_MARCH_SOLID);
  count = add_march(count, inst, ABR_RC_PHASE_MARCH_CHECK);
  count = add_solid_search(count, inst, ABR_RC_PHASE_SEARCH_ZEROS, 0);
  count = add_solid_search(count, inst, ABR_RC_PHASE_SEARCH_ONES, ABR_RC_DATA_MASK);

  for (e = 0; e < ABR_RC_CAM_ENTRIES; e++)
    count = add_cam_write(count, inst, e, abr_rc_pattern(e) | ABR_RC_VALID_BIT);
  for (e = 0; e < ABR_RC_CAM_ENTRIES; e++) {
    count = add_step(count, inst, ABR_RC_OP_CAM_SEARCH, 0, abr_rc_pattern(e), 0);
    count = add_check(count, ABR_RC_PHASE_ONE_HOT, 0, e, 1ULL << e);
  }

  for (e = 0; e < ABR_RC_CAM_ENTRIES; e++) count = add_cam_write(count, inst, e, 0);
  count = add_step(count, inst, ABR_RC_OP_CAM_SEARCH, 0, 0, 0);
  count = add_check(count, ABR_RC_PHASE_INVALID, 0, 0, 0);
  return count;
}

int abr_rc_sequence(int inst, abr_rc_op_t *ops, int max_ops, int *checks) {
  int count, k;
  if (inst < 0 || inst >= ABR_RC_NUM_INSTS) return -1;
  count = build_sequence(inst);
  *checks = is_rom(inst) ? ABR_RC_ROM_CHECKS : 0;
  for (k = 0; k < count; k++) {
    if (k < max_ops) ops[k] = steps[k].op;
    *checks += steps[k].check;
  }
  return count;
}

/* SIGNATURES */

static uint64_t image_signature(const uint64_t *image) {
  uint64_t s = ABR_RC_MISR_SEED;
  int a;
  for (a = 0; a < ABR_RC_ROM_WORDS; a++) s = abr_rc_misr_fold(s, image[a]);
  for (a = ABR_RC_ROM_WORDS - 1; a >= 0; a--) s = abr_rc_misr_fold(s, image[a]);
  return s;
}

uint64_t abr_rc_rom_signature(int inst) {
  if (!is_rom(inst)) return 0;
  return image_signature(live_state()->rom[inst]);
}

uint64_t abr_rc_seed_signature(uint64_t seed) {
  uint64_t image[ABR_RC_ROM_WORDS];
  int a;
  for (a = 0; a < ABR_RC_ROM_WORDS; a++) image[a] = splitmix_word(seed, a);
  return image_signature(image);
}

/* RomSignature starts as the signatures of the named images, so a loaded or
 * poked image reads as a changed ROM */
void abr_rc_set_expected_signature(int inst, uint64_t sig) {
  if (is_rom(inst)) live_state()->expected[inst] = sig;
}

/* DPI: FAULT INJECTION */

void abr_rc_fault_clear(int inst) {
  rc_state_t *st = live_state();
  int i;
  if (inst < 0) {
    for (i = 0; i < ABR_RC_NUM_INSTS; i++) st->num_faults[i] = 0;
    return;
  }
  if (inst < ABR_RC_NUM_INSTS) st->num_faults[inst] = 0;
}

int abr_rc_fault_count(int inst) {
  if (inst < 0 || inst >= ABR_RC_NUM_INSTS) return -1;
  return live_state()->num_faults[inst];
}

int abr_rc_fault_classes(int inst) {
  rc_state_t *st = live_state();
  int mask = 0, i;
  if (inst < 0 || inst >= ABR_RC_NUM_INSTS) return 0;
  for (i = 0; i < st->num_faults[inst]; i++) mask |= 1 << st->faults[inst][i].kind;
  return mask;
}

static int fault_args_ok(int inst, int kind, int where, int other) {
  switch (kind) {
    case ABR_RC_FAULT_ROM_FLIP:
      return is_rom(inst) && where >= 0 && where < ABR_RC_ROM_WORDS && other >= 0 &&
             other < ABR_RC_ROM_BITS;
    case ABR_RC_FAULT_ROM_OUTPUT: return is_rom(inst) && other >= 0 && other < ABR_RC_ROM_BITS;
    case ABR_RC_FAULT_ROM_ALIAS:
      return is_rom(inst) && where >= 0 && where < ABR_RC_ROM_WORDS && other >= 0 &&
             other < ABR_RC_ROM_WORDS && other != where;
    case ABR_RC_FAULT_ROM_STALE: return is_rom(inst) && where >= 0 && where < ABR_RC_ROM_WORDS;
    case ABR_RC_FAULT_CAM_CELL:
    case ABR_RC_FAULT_CAM_CMP_MATCH:
    case ABR_RC_FAULT_CAM_CMP_MISMATCH:
      return is_cam(inst) && where >= 0 && where < ABR_RC_CAM_ENTRIES && other >= 0 &&
             other < ABR_RC_CAM_BITS;
    case ABR_RC_FAULT_CAM_LINE0:
    case ABR_RC_FAULT_CAM_LINE1:
    case ABR_RC_FAULT_CAM_VALID:
      return is_cam(inst) && where >= 0 && where < ABR_RC_CAM_ENTRIES;
    case ABR_RC_FAULT_CAM_SHORT:
      return is_cam(inst) && where >= 0 && where < ABR_RC_CAM_ENTRIES - 1;
    case ABR_RC_FAULT_CAM_WRITE:
      return is_cam(inst) && where >= 0 && where < ABR_RC_CAM_ENTRIES && other >= 0 &&
             other < ABR_RC_CAM_ENTRIES && other != where;
    default: return 0;
  }
}

int abr_rc_fault_add(int inst, int kind, int where, int other, int value) {
  rc_state_t *st = live_state();
  rc_fault_t *f;
  if (!fault_args_ok(inst, kind, where, other)) return -1;
  if (st->num_faults[inst] >= ABR_RC_MAX_FAULTS) return -1;
  f = &st->faults[inst][st->num_faults[inst]++];
  f->kind = kind;
  f->where = where;
  f->other = other;
  f->value = value ? 1 : 0;
  if (is_cam(inst)) enforce_cells(st, inst);
  return 0;
}

int abr_rc_fault_rom_flip(int inst, int addr, int bit_pos) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_ROM_FLIP, addr, bit_pos, 0);
}

int abr_rc_fault_rom_output(int inst, int bit_pos, int value) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_ROM_OUTPUT, 0, bit_pos, value);
}

int abr_rc_fault_rom_alias(int inst, int addr, int other) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_ROM_ALIAS, addr, other, 0);
}

int abr_rc_fault_rom_stale(int inst, int addr) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_ROM_STALE, addr, 0, 0);
}

int abr_rc_fault_cam_cell(int inst, int entry, int bit_pos, int value) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_CAM_CELL, entry, bit_pos, value);
}

int abr_rc_fault_cam_compare(int inst, int entry, int bit_pos, int match) {
  return abr_rc_fault_add(
      inst, match ? ABR_RC_FAULT_CAM_CMP_MATCH : ABR_RC_FAULT_CAM_CMP_MISMATCH, entry, bit_pos, 0);
}

int abr_rc_fault_cam_line(int inst, int entry, int value) {
  return abr_rc_fault_add(inst, value ? ABR_RC_FAULT_CAM_LINE1 : ABR_RC_FAULT_CAM_LINE0, entry, 0,
                          value);
}

int abr_rc_fault_cam_short(int inst, int entry) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_CAM_SHORT, entry, entry + 1, 0);
}

int abr_rc_fault_cam_valid(int inst, int entry, int value) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_CAM_VALID, entry, 0, value);
}

int abr_rc_fault_cam_write(int inst, int entry, int other) {
  return abr_rc_fault_add(inst, ABR_RC_FAULT_CAM_WRITE, entry, other, 0);
}

/* PREDICTION */

typedef struct {
  int en;
  int status[ABR_RC_NUM_INSTS];
  int inst_ops[ABR_RC_NUM_INSTS];
  int first_valid, first_inst, first_phase, first_elem, first_index, first_pos;
  int count;
  int checks;
  int num_ops;
  abr_rc_op_t ops[TRACE_MAX];
} rc_result_t;

static rc_result_t result;

static void result_op(const abr_rc_op_t *op) {
  if (result.num_ops < TRACE_MAX) result.ops[result.num_ops] = *op;
  result.num_ops++;
  result.inst_ops[op->inst]++;
}

static void result_check(int failed, int inst, int phase, int elem, int index, int pos) {
  result.checks++;
  if (!failed) return;
  if (result.count < ABR_RC_COUNT_MAX) result.count++;
  if (result.first_valid) return;
  result.first_valid = 1;
  result.first_inst = inst;
  result.first_phase = phase;
  result.first_elem = elem;
  result.first_index = index;
  result.first_pos = pos;
}

/* One operation on the scratch state, with its check */
static int run_step(const rc_step_t *s, uint64_t *misr) {
  rc_state_t *st = &scratch;
  const abr_rc_op_t *op = &s->op;
  uint64_t seen = 0, differ;

  result_op(op);
  switch (op->kind) {
    case ABR_RC_OP_ROM_READ:
      *misr = abr_rc_misr_fold(*misr, rom_read(st, op->inst, op->addr));
      return 0;
    case ABR_RC_OP_CAM_WRITE: cam_write(st, op->inst, op->addr, op->data, op->valid); return 0;
    case ABR_RC_OP_CAM_READ: seen = cam_read(st, op->inst, op->addr); break;
    default: seen = cam_search(st, op->inst, op->data); break;
  }
  differ = seen ^ s->expect;
  result_check(differ != 0, op->inst, s->phase, s->elem, s->index, lowest_bit(differ));
  return differ != 0;
}

int abr_rc_predict(int en, int stop_inst, int stop_ops) {
  int inst;

  if (en < 0 || en >= (1 << ABR_RC_NUM_INSTS)) return -1;
  if (stop_inst >= ABR_RC_NUM_INSTS || stop_inst < -1) return -1;
  if (stop_inst >= 0 && (!((en >> stop_inst) & 1) || stop_ops < 0)) return -1;
  live_state();
  scratch = snapshot;
  /* The operation list is written before it is read, so only the fields
   * ahead of it are cleared: the whole record is 4 MB. */
  memset(&result, 0, offsetof(rc_result_t, ops));
  result.en = en;

  for (inst = 0; inst < ABR_RC_NUM_INSTS; inst++) {
    int len, issue, stopped, failed = 0, k;
    uint64_t misr = ABR_RC_MISR_SEED;
    if (!((en >> inst) & 1)) continue;
    if (inst == stop_inst && stop_ops == 0) break;
    len = build_sequence(inst);
    stopped = inst == stop_inst && stop_ops < len;
    issue = stopped ? stop_ops : len;
    if (is_rom(inst)) scratch.sig_valid = 0;

    for (k = 0; k < issue; k++) failed |= run_step(&steps[k], &misr);

    if (is_rom(inst) && !stopped) {
      uint64_t differ = misr ^ scratch.expected[inst];
      result_check(differ != 0, inst, ABR_RC_PHASE_ROM_SIG, 0, 0, lowest_bit(differ));
      failed |= differ != 0;
      scratch.sig_valid = 1;
      scratch.sig_rom = inst;
      scratch.sig = misr;
    }
    if (is_cam(inst) && stopped) {
      int e;
      for (e = 0; e < ABR_RC_CAM_ENTRIES; e++) {
        abr_rc_op_t op = {inst, ABR_RC_OP_CAM_WRITE, e, 0, 0};
        result_op(&op);
        cam_write(&scratch, inst, e, 0, 0);
      }
    }
    result.status[inst] = failed ? ABR_RC_FAILED : (stopped ? ABR_RC_NOT_RUN : ABR_RC_PASSED);
    if (inst == stop_inst) break;
  }
  return result.num_ops;
}

void abr_rc_run_begin(void) {
  snapshot = *live_state();
  abr_rc_trace_clear();
  activity = 0;
}

void abr_rc_run_end(void) {
  rc_state_t *st = live_state();
  st->sig_valid = scratch.sig_valid;
  st->sig_rom = scratch.sig_rom;
  st->sig = scratch.sig;
}

void abr_rc_core_reset(void) { live_state()->sig_valid = 0; }

int abr_rc_pred_status(int inst) {
  return (inst >= 0 && inst < ABR_RC_NUM_INSTS) ? result.status[inst] : -1;
}

void abr_rc_pred_first(int *valid, int *inst, int *phase, int *elem, int *index, int *pos) {
  *valid = result.first_valid;
  *inst = result.first_inst;
  *phase = result.first_phase;
  *elem = result.first_elem;
  *index = result.first_index;
  *pos = result.first_pos;
}

int abr_rc_pred_count(void) { return result.count; }

int abr_rc_pred_checks(void) { return result.checks; }

void abr_rc_pred_sig(int *valid, int *rom, uint64_t *sig) {
  *valid = scratch.sig_valid;
  *rom = scratch.sig_rom;
  *sig = scratch.sig;
}

int abr_rc_pred_ops(void) { return result.num_ops; }

int abr_rc_pred_inst_ops(int inst) {
  return (inst >= 0 && inst < ABR_RC_NUM_INSTS) ? result.inst_ops[inst] : -1;
}

void abr_rc_pred_op(int index, int *inst, int *kind, int *addr, uint64_t *data, int *valid) {
  get_op(result.ops, result.num_ops < TRACE_MAX ? result.num_ops : TRACE_MAX, index, inst, kind,
         addr, data, valid);
}

uint64_t abr_rc_pred_cam(int inst, int entry) {
  if (!is_cam(inst) || entry < 0 || entry >= ABR_RC_CAM_ENTRIES) return 0;
  return cam_read(&scratch, inst, entry);
}

static int same_op(const abr_rc_op_t *a, const abr_rc_op_t *b) {
  return a->inst == b->inst && a->kind == b->kind && a->addr == b->addr && a->data == b->data &&
         a->valid == b->valid;
}

/* Accesses of the run's instances only, so that functional accesses to other
 * instances can go on during a run */
static int in_run(int en, const abr_rc_op_t *op) { return (en >> op->inst) & 1; }

int abr_rc_trace_diff(void) {
  int k, pos = 0;
  for (k = 0; k < trace_len; k++) {
    if (!in_run(result.en, &trace[k])) continue;
    if (pos >= result.num_ops || pos >= TRACE_MAX || !same_op(&trace[k], &result.ops[pos]))
      return pos;
    pos++;
  }
  if (trace_lost || pos != result.num_ops) return pos;
  return -1;
}

int abr_rc_trace_outside(int en) {
  int k, count = 0;
  for (k = 0; k < trace_len; k++) count += !in_run(en, &trace[k]);
  return count;
}

void abr_rc_trace_stop(int en, int *stop_inst, int *stop_ops) {
  abr_rc_op_t *run = (abr_rc_op_t *)malloc(sizeof(abr_rc_op_t) * (trace_len + 1));
  int num = 0, pos = 0, inst, k;

  for (k = 0; k < trace_len; k++)
    if (in_run(en, &trace[k])) run[num++] = trace[k];
  *stop_inst = -1;
  *stop_ops = 0;
  for (inst = 0; inst < ABR_RC_NUM_INSTS; inst++) {
    int n = 0, len;
    if (!((en >> inst) & 1)) continue;
    while (pos + n < num && run[pos + n].inst == inst) n++;
    len = inst_len(inst);
    if (is_rom(inst) && n == len) {
      pos += n;
      continue;
    }
    if (is_cam(inst) && n == len && run[pos + n - 1].kind == ABR_RC_OP_CAM_SEARCH) {
      pos += n;
      continue;
    }
    *stop_inst = inst;
    if (is_cam(inst) && n > ABR_RC_CLEANUP_OPS) *stop_ops = n - ABR_RC_CLEANUP_OPS;
    else *stop_ops = is_cam(inst) ? 0 : n;
    break;
  }
  free(run);
}

/* SYSTEMVERILOG INCLUDE OF THE EXPECTED SIGNATURES */

void abr_rc_write_signature_svh(FILE *out) {
  int r;
  fprintf(out,
          "// Generated by dv/model/gen/abr_rom_signature.c from the C reference model, do not "
          "edit.\n"
          "// Signatures of the fault-free ROM images of the named seeds, ROM 1 first.\n"
          "localparam logic [NumRoms-1:0][abr_romcam_pkg::RomBits-1:0] TbRomSignature = {\n");
  for (r = ABR_RC_NUM_ROMS - 1; r >= 0; r--)
    fprintf(out, "  64'h%016llX%s  // ROM %d, seed 0x%016llX\n",
            (unsigned long long)abr_rc_seed_signature(named_seeds[r]), r ? "," : "", r,
            (unsigned long long)named_seeds[r]);
  fprintf(out, "};\n");
}
