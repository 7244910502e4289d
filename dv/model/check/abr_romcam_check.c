#define _POSIX_C_SOURCE 200809L

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abr_romcam_model.h"

static int errors;
static int checks;

static void expect(int ok, const char *what) {
  checks++;
  if (ok) return;
  errors++;
  printf("ERROR %s\n", what);
}

static void expect_int(long long seen, long long wanted, const char *what) {
  char text[240];
  snprintf(text, sizeof(text), "%s: %lld, expected %lld", what, seen, wanted);
  expect(seen == wanted, text);
}

static void expect_u64(uint64_t seen, uint64_t wanted, const char *what) {
  char text[240];
  snprintf(text, sizeof(text), "%s: 0x%016llx, expected 0x%016llx", what,
           (unsigned long long)seen, (unsigned long long)wanted);
  expect(seen == wanted, text);
}

/* INDEPENDENT REFERENCES
 * splitmix64 as published (state advanced, then mixed), and the MISR one bit
 * at a time from its polynomial. */

static uint64_t splitmix_next(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

/* x^64 + x^63 + x^61 + x^60 + 1: the feedback bit is the XOR of stages 63, 62, 60, 59 */
static void misr_bits(unsigned char *s, uint64_t data) {
  unsigned char next[64];
  int i;
  next[0] = (unsigned char)(s[63] ^ s[62] ^ s[60] ^ s[59] ^ (data & 1));
  for (i = 1; i < 64; i++) next[i] = (unsigned char)(s[i - 1] ^ ((data >> i) & 1));
  memcpy(s, next, sizeof(next));
}

static uint64_t bits_value(const unsigned char *s) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < 64; i++) value |= (uint64_t)s[i] << i;
  return value;
}

/* Signature of the read sequence over words[], reads[] giving the word each
 * of the 2048 reads returns */
static uint64_t reference_signature(const uint64_t *reads) {
  unsigned char s[64];
  int k;
  memset(s, 1, sizeof(s));
  for (k = 0; k < ABR_RC_ROM_OPS; k++) misr_bits(s, reads[k]);
  return bits_value(s);
}

static int read_addr(int k) { return k < ABR_RC_ROM_WORDS ? k : ABR_RC_ROM_OPS - 1 - k; }

static void reference_image(uint64_t seed, uint64_t *image) {
  uint64_t state = seed;
  int a;
  for (a = 0; a < ABR_RC_ROM_WORDS; a++) image[a] = splitmix_next(&state);
}

static uint64_t reference_image_signature(const uint64_t *image) {
  uint64_t reads[ABR_RC_ROM_OPS];
  int k;
  for (k = 0; k < ABR_RC_ROM_OPS; k++) reads[k] = image[read_addr(k)];
  return reference_signature(reads);
}

static int lowest(uint64_t value) {
  int i;
  for (i = 0; i < 64; i++)
    if ((value >> i) & 1) return i;
  return 0;
}

/* CASE HELPERS */

typedef struct {
  int status[ABR_RC_NUM_INSTS];
  int valid, inst, phase, elem, index, pos;
  int count;
} outcome_t;

static void start_case(void) { abr_rc_reset(); }

static int predict(int en, int stop_inst, int stop_ops) {
  abr_rc_run_begin();
  return abr_rc_predict(en, stop_inst, stop_ops);
}

static void expect_first(int inst, int phase, int elem, int index, int pos, const char *what) {
  int v, i, ph, el, ix, po;
  char text[200];
  abr_rc_pred_first(&v, &i, &ph, &el, &ix, &po);
  snprintf(text, sizeof(text),
           "%s: first failure valid %d inst %d phase %d elem %d index %d pos %d, expected inst %d "
           "phase %d elem %d index %d pos %d",
           what, v, i, ph, el, ix, po, inst, phase, elem, index, pos);
  expect(v && i == inst && ph == phase && el == elem && ix == index && po == pos, text);
}

static void expect_no_first(const char *what) {
  int v, i, ph, el, ix, po;
  char text[200];
  abr_rc_pred_first(&v, &i, &ph, &el, &ix, &po);
  snprintf(text, sizeof(text), "%s: a first failure predicted", what);
  expect(!v, text);
}

static void expect_status(int inst, int status, const char *what) {
  char text[200];
  snprintf(text, sizeof(text), "%s, status of instance %d", what, inst);
  expect_int(abr_rc_pred_status(inst), status, text);
}

/* Replays the predicted operations through the array functions, as the
 * design would issue them */
static void replay_prediction(void) {
  int k, n = abr_rc_pred_ops();
  for (k = 0; k < n; k++) {
    int inst, kind, addr, valid;
    uint64_t data, match;
    abr_rc_pred_op(k, &inst, &kind, &addr, &data, &valid);
    switch (kind) {
      case ABR_RC_OP_ROM_READ: (void)abr_rc_rom_read(inst, addr); break;
      case ABR_RC_OP_CAM_WRITE: abr_rc_cam_write(inst, addr, data, valid); break;
      case ABR_RC_OP_CAM_READ: (void)abr_rc_cam_read(inst, addr); break;
      default: abr_rc_cam_search(inst, data, &match); break;
    }
  }
}

/* SEQUENCE SIZES */

static void check_sequences(void) {
  static abr_rc_op_t ops[ABR_RC_ROM_OPS];
  int inst, count, num_checks, k;
  int kinds[4];

  for (inst = 0; inst < ABR_RC_NUM_INSTS; inst++) {
    char text[100];
    count = abr_rc_sequence(inst, ops, ABR_RC_ROM_OPS, &num_checks);
    snprintf(text, sizeof(text), "instance %d operations", inst);
    expect_int(count, inst < ABR_RC_NUM_ROMS ? 2048 : 1699, text);
    snprintf(text, sizeof(text), "instance %d checks", inst);
    expect_int(num_checks, inst < ABR_RC_NUM_ROMS ? 1 : 803, text);
    memset(kinds, 0, sizeof(kinds));
    for (k = 0; k < count; k++) kinds[ops[k].kind]++;
    if (inst < ABR_RC_NUM_ROMS) {
      expect_int(kinds[ABR_RC_OP_ROM_READ], 2048, "ROM reads");
      for (k = 0; k < count; k++)
        if (ops[k].addr != read_addr(k)) break;
      expect_int(k, count, "ROM read order, first address out of order");
    } else {
      /* March: 5 writes and 5 reads an entry in each background; searches:
         49 and 49 solid, 64 one-hot, 1 invalid; writes 64 in each later phase */
      expect_int(kinds[ABR_RC_OP_CAM_WRITE], 2 * 5 * 64 + 4 * 64, "CAM writes");
      expect_int(kinds[ABR_RC_OP_CAM_READ], 2 * 5 * 64, "CAM reads");
      expect_int(kinds[ABR_RC_OP_CAM_SEARCH], 49 + 49 + 64 + 1, "CAM searches");
      expect_int(ops[1698].kind, ABR_RC_OP_CAM_SEARCH, "last CAM operation is a search");
      expect_int(ops[1634].kind == ABR_RC_OP_CAM_WRITE && ops[1634].addr == 0 &&
                     ops[1634].valid == 0,
                 1, "phase 6 starts at operation 1634 with an invalid write of entry 0");
    }
  }

  /* P(e) differs from every other pattern in eight bits */
  for (k = 0; k < 64; k++) {
    int j, worst = 48;
    for (j = 0; j < 64; j++)
      if (j != k) {
        int d = __builtin_popcountll(abr_rc_pattern(k) ^ abr_rc_pattern(j));
        if (d < worst) worst = d;
      }
    if (worst != 8) break;
  }
  expect_int(k, 64, "P(e) distance, first entry closer than eight bits");
  expect_u64(abr_rc_background(ABR_RC_PHASE_MARCH_CHECK, 0), 0x0AAAAAAAAAAAAULL,
             "checkerboard of entry 0");
  expect_u64(abr_rc_background(ABR_RC_PHASE_MARCH_CHECK, 1), 0x1555555555555ULL,
             "checkerboard of entry 1");
}

/* IMAGES AND SIGNATURES */

static void check_signatures(void) {
  static uint64_t image[ABR_RC_ROM_WORDS];
  uint64_t seeds[2] = {ABR_RC_SEED_PROTOCOL, ABR_RC_SEED_ADDR_MAP};
  unsigned char bits[64];
  int r, a;

  start_case();
  for (r = 0; r < 2; r++) {
    char text[100];
    expect_u64(abr_rc_rom_seed(r), seeds[r], "named seed");
    reference_image(seeds[r], image);
    for (a = 0; a < ABR_RC_ROM_WORDS; a++)
      if (abr_rc_rom_word(r, a) != image[a]) break;
    snprintf(text, sizeof(text), "ROM %d image, first word off splitmix64", r);
    expect_int(a, ABR_RC_ROM_WORDS, text);
    snprintf(text, sizeof(text), "ROM %d signature", r);
    expect_u64(abr_rc_rom_signature(r), reference_image_signature(image), text);
    expect_u64(abr_rc_seed_signature(seeds[r]), reference_image_signature(image), text);
  }
  expect(abr_rc_seed_signature(seeds[0]) != abr_rc_seed_signature(seeds[1]),
         "the two ROMs have the same signature");

  /* one fold against the bit-serial register */
  memset(bits, 0, sizeof(bits));
  bits[63] = 1;
  bits[5] = 1;
  misr_bits(bits, 0x8000000000000001ULL);
  expect_u64(abr_rc_misr_fold((1ULL << 63) | (1ULL << 5), 0x8000000000000001ULL),
             bits_value(bits), "one fold with the feedback set");
}

/* The committed include must be what the generator prints */
static void check_include(void) {
  char generated[2048], committed[2048];
  FILE *mem, *file;
  size_t length, read;

  mem = fmemopen(generated, sizeof(generated), "w");
  abr_rc_write_signature_svh(mem);
  length = (size_t)ftell(mem);
  fclose(mem);
  file = fopen("dv/tb/abr_rom_signature.svh", "r");
  expect(file != NULL, "dv/tb/abr_rom_signature.svh missing");
  if (file == NULL) return;
  read = fread(committed, 1, sizeof(committed), file);
  fclose(file);
  expect(read == length && memcmp(generated, committed, length) == 0,
         "dv/tb/abr_rom_signature.svh differs from the generator's output (make rom-signature)");
}

/* FAULT-FREE RUN */

static void check_clean_run(void) {
  int inst, e, valid, rom;
  uint64_t sig;

  start_case();
  expect_int(predict(0x3F, -1, 0), 2 * 2048 + 4 * 1699, "fault-free run, operations");
  for (inst = 0; inst < ABR_RC_NUM_INSTS; inst++) expect_status(inst, ABR_RC_PASSED, "fault-free");
  expect_int(abr_rc_pred_count(), 0, "fault-free count");
  expect_int(abr_rc_pred_checks(), 2 + 4 * 803, "fault-free checks");
  expect_no_first("fault-free");
  abr_rc_pred_sig(&valid, &rom, &sig);
  expect(valid && rom == 1, "fault-free signature held for ROM 1");
  expect_u64(sig, abr_rc_seed_signature(ABR_RC_SEED_ADDR_MAP), "fault-free held signature");
  for (inst = 2; inst < 6; inst++)
    for (e = 0; e < 64; e++)
      if (abr_rc_pred_cam(inst, e) != 0) break;
  expect_int(e, 64, "an entry left valid or non-zero after the full sequence");

  /* the live arrays reach the same state through the array functions */
  replay_prediction();
  expect_int(abr_rc_trace_diff(), -1, "replayed trace against the prediction");
  expect_u64(abr_rc_trace_result(0), abr_rc_rom_word(0, 0), "result of the first ROM read");
  expect_u64(abr_rc_trace_result(2 * 2048 + 1280 + 64), ~0ULL, "result of the first search of D");
  expect_u64(abr_rc_trace_result(2 * 2048 + 1280 + 65), 0, "result of D with bit 0 inverted");
  {
    int si, so;
    abr_rc_trace_stop(0x3F, &si, &so);
    expect_int(si, -1, "stop point of a full trace");
  }
  for (inst = 2; inst < 6; inst++)
    for (e = 0; e < 64; e++)
      if (abr_rc_cam_peek(inst, e) != abr_rc_pred_cam(inst, e)) break;
  expect_int(e, 64, "live CAM state after the replay");
  abr_rc_run_end();

  /* a CAM-only run keeps the held signature, a ROM 0 run replaces it */
  predict(0x3C, -1, 0);
  abr_rc_pred_sig(&valid, &rom, &sig);
  expect(valid && rom == 1 && sig == abr_rc_seed_signature(ABR_RC_SEED_ADDR_MAP),
         "CAM-only run keeps the signature");
  predict(0x01, -1, 0);
  abr_rc_pred_sig(&valid, &rom, &sig);
  expect(valid && rom == 0 && sig == abr_rc_seed_signature(ABR_RC_SEED_PROTOCOL),
         "ROM 0 run holds its signature");
  abr_rc_core_reset();
  predict(0x04, -1, 0);
  abr_rc_pred_sig(&valid, &rom, &sig);
  expect(!valid, "signature valid after a core reset");
}

/* RomSignature at zero: each fault-free ROM fails its only check, at the
 * lowest set bit of its signature, and still holds that signature */

static void check_zero_signature(void) {
  static uint64_t image[ABR_RC_ROM_WORDS];
  uint64_t good[ABR_RC_NUM_ROMS], sig;
  int r, inst, valid, rom;

  start_case();
  for (r = 0; r < ABR_RC_NUM_ROMS; r++) {
    reference_image(abr_rc_rom_seed(r), image);
    good[r] = reference_image_signature(image);
    abr_rc_set_expected_signature(r, 0);
  }
  abr_rc_set_expected_signature(2, 0);  /* a CAM has none */
  predict(0x3F, -1, 0);
  for (inst = 0; inst < ABR_RC_NUM_INSTS; inst++)
    expect_status(inst, inst < ABR_RC_NUM_ROMS ? ABR_RC_FAILED : ABR_RC_PASSED,
                  "expected signatures at zero");
  expect_int(abr_rc_pred_count(), 2, "expected signatures at zero, count");
  expect_first(0, ABR_RC_PHASE_ROM_SIG, 0, 0, lowest(good[0]), "expected signatures at zero");
  abr_rc_pred_sig(&valid, &rom, &sig);
  expect(valid && rom == 1, "expected signatures at zero, signature held for ROM 1");
  expect_u64(sig, good[1], "expected signatures at zero, held signature");

  /* the snapshot keeps the value a run found, and a reset puts back the images' */
  abr_rc_set_expected_signature(0, good[0]);
  abr_rc_predict(0x01, -1, 0);
  expect_status(0, ABR_RC_FAILED, "expected signature set after the snapshot");
  predict(0x03, -1, 0);
  expect_status(0, ABR_RC_PASSED, "expected signature set back");
  expect_status(1, ABR_RC_FAILED, "expected signature of ROM 1 still zero");
  start_case();
  predict(0x03, -1, 0);
  expect_int(abr_rc_pred_count(), 0, "expected signatures after a reset, count");
}

/* ROM FAULTS
 * The expected signature comes from a reference read sequence with the fault
 * applied by hand. */

static void check_rom_fault(int inst, int kind, int where, int other, int value,
                            const char *what) {
  static uint64_t image[ABR_RC_ROM_WORDS];
  uint64_t reads[ABR_RC_ROM_OPS], faulty, good, out = 0;
  int k;

  start_case();
  reference_image(abr_rc_rom_seed(inst), image);
  for (k = 0; k < ABR_RC_ROM_OPS; k++) {
    int a = read_addr(k);
    uint64_t word = image[a];
    if (kind == ABR_RC_FAULT_ROM_FLIP && a == where) word ^= 1ULL << other;
    if (kind == ABR_RC_FAULT_ROM_OUTPUT)
      word = value ? word | (1ULL << other) : word & ~(1ULL << other);
    if (kind == ABR_RC_FAULT_ROM_ALIAS && a == where) word = image[other];
    if (kind == ABR_RC_FAULT_ROM_STALE && a == where) word = out;
    out = word;
    reads[k] = word;
  }
  faulty = reference_signature(reads);
  good = reference_image_signature(image);

  expect_int(abr_rc_fault_add(inst, kind, where, other, value), 0, what);
  expect_int(abr_rc_fault_classes(inst), 1 << kind, what);
  predict(1 << inst, -1, 0);
  expect_status(inst, ABR_RC_FAILED, what);
  expect_int(abr_rc_pred_count(), 1, what);
  expect_first(inst, ABR_RC_PHASE_ROM_SIG, 0, 0, lowest(faulty ^ good), what);
  {
    int valid, rom;
    uint64_t sig;
    abr_rc_pred_sig(&valid, &rom, &sig);
    expect(valid && rom == inst, what);
    expect_u64(sig, faulty, what);
  }
}

static void check_rom_faults(void) {
  check_rom_fault(0, ABR_RC_FAULT_ROM_FLIP, 100, 5, 0, "ROM 0 flipped cell");
  check_rom_fault(1, ABR_RC_FAULT_ROM_FLIP, 1023, 63, 0, "ROM 1 flipped cell at the turn");
  check_rom_fault(0, ABR_RC_FAULT_ROM_OUTPUT, 0, 7, 1, "ROM 0 output bit stuck at 1");
  check_rom_fault(1, ABR_RC_FAULT_ROM_OUTPUT, 0, 40, 0, "ROM 1 output bit stuck at 0");
  check_rom_fault(0, ABR_RC_FAULT_ROM_ALIAS, 10, 20, 0, "ROM 0 address reads another word");
  check_rom_fault(1, ABR_RC_FAULT_ROM_ALIAS, 0, 1023, 0, "ROM 1 address reads another word");
  check_rom_fault(0, ABR_RC_FAULT_ROM_STALE, 500, 0, 0, "ROM 0 read returns the previous word");
  check_rom_fault(1, ABR_RC_FAULT_ROM_STALE, 1, 0, 0, "ROM 1 read returns the previous word");

  /* a changed image against the expected signature */
  start_case();
  abr_rc_rom_poke(1, 77, abr_rc_rom_word(1, 77) ^ 0x100);
  predict(0x02, -1, 0);
  expect_status(1, ABR_RC_FAILED, "changed image");
  {
    int valid, rom;
    uint64_t sig;
    abr_rc_pred_sig(&valid, &rom, &sig);
    expect_u64(sig, abr_rc_rom_signature(1), "signature of a changed image");
  }
}

/* CAM FAULTS
 * First failures and counts worked by hand from the sequence. */

static void check_cam_fault(int inst, int kind, int where, int other, int value, int phase,
                            int elem, int index, int pos, int count, const char *what) {
  start_case();
  if (kind == ABR_RC_FAULT_CAM_WRITE) abr_rc_cam_fill(inst, 1, 0);
  expect_int(abr_rc_fault_add(inst, kind, where, other, value), 0, what);
  expect_int(abr_rc_fault_classes(inst), 1 << kind, what);
  predict(1 << inst, -1, 0);
  expect_status(inst, ABR_RC_FAILED, what);
  expect_first(inst, phase, elem, index, pos, what);
  if (count >= 0) expect_int(abr_rc_pred_count(), count, what);
}

static void check_cam_faults(void) {
  /* stuck cells fail the first read that expects the other value */
  check_cam_fault(2, ABR_RC_FAULT_CAM_CELL, 7, 3, 1, 1, 1, 7, 3, -1, "cell stuck at 1");
  check_cam_fault(3, ABR_RC_FAULT_CAM_CELL, 7, 47, 0, 1, 2, 7, 47, -1, "cell stuck at 0");
  /* compare stuck at match: entry 9 matches D with bit 11 inverted, D = 0 and all ones */
  check_cam_fault(4, ABR_RC_FAULT_CAM_CMP_MATCH, 9, 11, 0, 3, 1, 11, 9, 2, "compare stuck at match");
  /* stuck at mismatch: entry 9 misses D = 0, D = ones and P(9) */
  check_cam_fault(5, ABR_RC_FAULT_CAM_CMP_MISMATCH, 9, 11, 0, 3, 0, 0, 9, 3,
                  "compare stuck at mismatch");
  check_cam_fault(2, ABR_RC_FAULT_CAM_LINE0, 20, 0, 0, 3, 0, 0, 20, 3, "match line stuck at 0");
  /* 48 and 48 single-bit searches, 63 one-hot searches and the invalid search */
  check_cam_fault(3, ABR_RC_FAULT_CAM_LINE1, 20, 0, 1, 3, 1, 0, 20, 160, "match line stuck at 1");
  /* the AND of lines 30 and 31 misses P(30) and P(31) */
  check_cam_fault(4, ABR_RC_FAULT_CAM_SHORT, 30, 31, 0, 5, 0, 30, 30, 2, "match lines shorted");
  check_cam_fault(5, ABR_RC_FAULT_CAM_SHORT, 62, 63, 0, 5, 0, 62, 62, 2, "last match lines shorted");
  check_cam_fault(2, ABR_RC_FAULT_CAM_VALID, 40, 0, 0, 1, 2, 40, 48, -1, "valid cell stuck at 0");
  check_cam_fault(3, ABR_RC_FAULT_CAM_VALID, 40, 0, 1, 1, 1, 40, 48, -1, "valid cell stuck at 1");
  /* the all-ones fill stays in entry 12 when its writes land on 13 */
  check_cam_fault(4, ABR_RC_FAULT_CAM_WRITE, 12, 13, 0, 1, 1, 12, 0, -1,
                  "write landing on another entry");

  /* a stuck valid cell at 1 leaves its entry valid after the sequence */
  start_case();
  abr_rc_fault_cam_valid(5, 3, 1);
  predict(0x20, -1, 0);
  expect_u64(abr_rc_pred_cam(5, 3), ABR_RC_VALID_BIT, "entry 3 with a valid cell stuck at 1");

  /* a CAM whose cells of bit 0 are all stuck at 1 fails more than 255 checks */
  start_case();
  {
    int e;
    for (e = 0; e < 64; e++) abr_rc_fault_cam_cell(5, e, 0, 1);
  }
  predict(0x20, -1, 0);
  expect_int(abr_rc_pred_count(), 255, "saturated count of one CAM");

  /* the count saturates: every line of two CAMs stuck at 1 */
  start_case();
  {
    int e;
    for (e = 0; e < 64; e++) {
      abr_rc_fault_cam_line(2, e, 1);
      abr_rc_fault_cam_line(3, e, 1);
    }
    expect_int(abr_rc_fault_count(2), 64, "fault list of CAM 2");
  }
  predict(0x0C, -1, 0);
  expect_int(abr_rc_pred_count(), 255, "saturated count");
  expect_first(2, 3, 1, 0, 0, "every line stuck at 1");

  /* searches against the model's search, worked by hand */
  start_case();
  abr_rc_cam_fill(2, 0, 0);
  abr_rc_cam_write(2, 5, 0x123, 1);
  abr_rc_cam_write(2, 6, 0x123, 0);
  abr_rc_cam_write(2, 7, 0x123, 1);
  expect_u64(abr_rc_cam_expect_search(2, 0x123), (1ULL << 5) | (1ULL << 7), "two valid matches");
  abr_rc_fault_cam_short(2, 4);
  expect_u64(abr_rc_cam_expect_search(2, 0x123), 1ULL << 7, "line 5 shorted to line 4");
  abr_rc_fault_cam_compare(2, 7, 0, 0);
  expect_u64(abr_rc_cam_expect_search(2, 0x123), 0, "compare of entry 7 stuck at mismatch");
  abr_rc_fault_cam_line(2, 63, 1);
  expect_u64(abr_rc_cam_expect_search(2, 0x123), 1ULL << 63, "line 63 stuck at 1");
  {
    uint64_t match;
    abr_rc_cam_search(2, 0x123, &match);
    expect_u64(match, 1ULL << 63, "search through the array function");
  }
}

/* STOPS */

static void check_stop(int en, int stop_inst, int stop_ops, const char *what) {
  int inst, si, so, ops_before = 0, len;
  char text[200];

  start_case();
  abr_rc_fault_cam_cell(4, 2, 0, 1);
  for (inst = 0; inst < stop_inst; inst++)
    if ((en >> inst) & 1) ops_before += inst < 2 ? 2048 : 1699;
  len = predict(en, stop_inst, stop_ops);
  snprintf(text, sizeof(text), "%s, operations", what);
  expect_int(len, ops_before + stop_ops + (stop_inst >= 2 ? 64 : 0), text);
  snprintf(text, sizeof(text), "%s, operations of the stopped instance", what);
  expect_int(abr_rc_pred_inst_ops(stop_inst), stop_ops + (stop_inst >= 2 ? 64 : 0), text);
  for (inst = stop_inst + 1; inst < ABR_RC_NUM_INSTS; inst++)
    expect_status(inst, ABR_RC_NOT_RUN, what);
  if (stop_inst >= 2) {
    int e;
    for (e = 0; e < 64; e++)
      if (abr_rc_pred_cam(stop_inst, e) & ABR_RC_VALID_BIT) break;
    snprintf(text, sizeof(text), "%s, first entry left valid", what);
    expect_int(e, 64, text);
  }

  /* the stop point reads back from the trace of the same operations */
  replay_prediction();
  snprintf(text, sizeof(text), "%s, trace", what);
  expect_int(abr_rc_trace_diff(), -1, text);
  abr_rc_trace_stop(en, &si, &so);
  snprintf(text, sizeof(text), "%s, stop point from the trace", what);
  expect(si == stop_inst && so == stop_ops, text);
}

static void check_stops(void) {
  int valid, rom;
  uint64_t sig;

  /* CAM 4 has a cell of entry 2 stuck at 1, seen by the first read of phase 1 */
  check_stop(0x3F, 1, 1500, "ROM 1 stopped in its descending pass");
  expect_status(0, ABR_RC_PASSED, "ROM 1 stopped");
  expect_status(1, ABR_RC_NOT_RUN, "ROM 1 stopped");
  abr_rc_pred_sig(&valid, &rom, &sig);
  expect(!valid, "signature valid after a stopped ROM");
  check_stop(0x3F, 0, 300, "ROM 0 stopped in its ascending pass");

  check_stop(0x3F, 3, 100, "CAM 3 stopped in phase 1");
  expect_status(3, ABR_RC_NOT_RUN, "CAM 3 stopped in phase 1");
  check_stop(0x14, 4, 69, "CAM 4 stopped after the failing read");
  expect_status(4, ABR_RC_FAILED, "CAM 4 stopped after the failing read");
  expect_int(abr_rc_pred_count(), 1, "CAM 4 stopped, count");
  check_stop(0x14, 4, 68, "CAM 4 stopped before the failing read");
  expect_status(4, ABR_RC_NOT_RUN, "CAM 4 stopped before the failing read");
  check_stop(0x3C, 5, 1000, "CAM 5 stopped in phase 2");
  check_stop(0x3C, 5, 1300, "CAM 5 stopped in phase 3");
  check_stop(0x3C, 5, 1450, "CAM 5 stopped in phase 4");
  check_stop(0x3C, 5, 1550, "CAM 5 stopped in phase 5");
  check_stop(0x3C, 5, 1635, "CAM 5 stopped after the first write of phase 6");
  check_stop(0x3C, 5, 1698, "CAM 5 stopped before the last search");

  /* a stop before an instance starts leaves it and every later one not run */
  start_case();
  expect_int(predict(0x3F, 2, 0), 2 * 2048, "stop before CAM 2 starts, operations");
  expect_status(1, ABR_RC_PASSED, "stop before CAM 2 starts");
  expect_status(2, ABR_RC_NOT_RUN, "stop before CAM 2 starts");

  /* arguments out of range */
  expect_int(predict(0x40, -1, 0), -1, "enable past instance 5");
  expect_int(predict(0x01, 2, 5), -1, "stop in an instance not enabled");

  /* a wrong operation in the trace is found at its index */
  start_case();
  predict(0x04, -1, 0);
  replay_prediction();
  abr_rc_rom_read(1, 5);
  expect_int(abr_rc_trace_diff(), -1, "a ROM read outside the run");
  expect_int(abr_rc_trace_outside(0x04), 1, "accesses outside the run");
  abr_rc_cam_write(2, 0, 0, 0);
  expect_int(abr_rc_trace_diff(), 1699, "an extra operation at the end");
}

/* FAULT ARGUMENTS */

static void check_fault_args(void) {
  start_case();
  expect_int(abr_rc_fault_rom_flip(2, 0, 0), -1, "ROM fault in a CAM");
  expect_int(abr_rc_fault_cam_cell(1, 0, 0, 1), -1, "CAM fault in a ROM");
  expect_int(abr_rc_fault_cam_cell(2, 0, 48, 1), -1, "data cell 48");
  expect_int(abr_rc_fault_cam_short(2, 63), -1, "short past the last line");
  expect_int(abr_rc_fault_rom_alias(0, 5, 5), -1, "alias onto itself");
  expect_int(abr_rc_fault_cam_write(3, 64, 0), -1, "write fault past the last entry");
  expect_int(abr_rc_fault_count(2), 0, "faults kept after refusals");
  expect_int(abr_rc_rom_read(2, 0) == 0 && abr_rc_bad_accesses() == 1, 1, "ROM read of a CAM");
}

int main(void) {
  check_sequences();
  check_signatures();
  check_include();
  check_clean_run();
  check_zero_signature();
  check_rom_faults();
  check_cam_faults();
  check_stops();
  check_fault_args();
  printf("%d checks, %d errors\n", checks, errors);
  if (errors == 0) {
    printf("TEST PASSED model_romcam\n");
    return 0;
  }
  printf("TEST FAILED model_romcam\n");
  return 1;
}
