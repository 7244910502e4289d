#ifndef ABR_ROMCAM_MODEL_H
#define ABR_ROMCAM_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* INSTANCES AND SHAPES
 * Instances 0 and 1 are the ROMs (protocol table, address map), 2 to 5 the
 * CAMs. A CAM word is {valid, data[47:0]}, with the valid bit at bit 48. */

enum {
  ABR_RC_NUM_ROMS = 2,
  ABR_RC_NUM_CAMS = 4,
  ABR_RC_NUM_INSTS = 6,
  ABR_RC_ROM_WORDS = 1024,
  ABR_RC_ROM_BITS = 64,
  ABR_RC_CAM_ENTRIES = 64,
  ABR_RC_CAM_BITS = 48,
  ABR_RC_CAM_WORD_BITS = 49,
  ABR_RC_ROM_OPS = 2048,
  ABR_RC_ROM_CHECKS = 1,
  ABR_RC_CAM_OPS = 1699,
  ABR_RC_CAM_CHECKS = 803,
  ABR_RC_CLEANUP_OPS = 64,
  ABR_RC_COUNT_MAX = 255,
  ABR_RC_MAX_FAULTS = 128
};

#define ABR_RC_VALID_BIT (1ULL << 48)
#define ABR_RC_DATA_MASK ((1ULL << 48) - 1)
#define ABR_RC_WORD_MASK ((1ULL << 49) - 1)

/* MISR: x^64 + x^63 + x^61 + x^60 + 1 in Fibonacci form, seeded with all ones.
 * A fold is s' = {s[62:0], ^(s & taps)} ^ d. */
#define ABR_RC_MISR_TAPS 0xD800000000000000ULL
#define ABR_RC_MISR_SEED 0xFFFFFFFFFFFFFFFFULL

/* ROM IMAGES
 * Each ROM has a named 64-bit seed. Word a of the image from seed s is the
 * (a+1)-th output of splitmix64 started from s:
 *   z = s + (a+1) * 0x9E3779B97F4A7C15
 *   z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9
 *   z = (z ^ (z >> 27)) * 0x94D049BB133111EB
 *   word = z ^ (z >> 31)
 * The seeds are the ASCII text of their names, first letter in the top byte. */
#define ABR_RC_SEED_PROTOCOL 0x50524F544F434F4CULL /* "PROTOCOL", ROM 0 */
#define ABR_RC_SEED_ADDR_MAP 0x414444525F4D4150ULL /* "ADDR_MAP", ROM 1 */

/* PHASES, STATUS AND OPERATIONS */

enum {
  ABR_RC_PHASE_ROM_SIG = 0,
  ABR_RC_PHASE_MARCH_SOLID = 1,
  ABR_RC_PHASE_MARCH_CHECK = 2,
  ABR_RC_PHASE_SEARCH_ZEROS = 3,
  ABR_RC_PHASE_SEARCH_ONES = 4,
  ABR_RC_PHASE_ONE_HOT = 5,
  ABR_RC_PHASE_INVALID = 6
};

enum { ABR_RC_NOT_RUN = 0, ABR_RC_PASSED = 1, ABR_RC_FAILED = 2 };

enum {
  ABR_RC_OP_ROM_READ = 0,
  ABR_RC_OP_CAM_WRITE = 1,
  ABR_RC_OP_CAM_READ = 2,
  ABR_RC_OP_CAM_SEARCH = 3
};

typedef struct {
  int inst;
  int kind;
  int addr;      /* ROM address or CAM entry, 0 for a search */
  uint64_t data; /* write data or search key */
  int valid;     /* valid bit of a CAM write */
} abr_rc_op_t;

/* FAULTS
 * ROM faults change what a read returns, never the image:
 *   FLIP addr, bit: the cell reads inverted;
 *   OUTPUT bit, value: output bit reads value on every read;
 *   ALIAS addr, other: a read of addr returns the word at other;
 *   STALE addr: a read of addr leaves the output as the previous read of the
 *     ROM left it (the word before, in a sequential read).
 * CAM faults:
 *   CELL entry, bit, value: storage cell stuck, seen by reads and searches;
 *   CMP_MATCH / CMP_MISMATCH entry, bit: the compare cell of that bit always
 *     matches, or never matches, whatever the stored bit and the key;
 *   LINE0 / LINE1 entry: match line stuck at 0 or 1;
 *   SHORT entry: match lines entry and entry+1 shorted. Both lines are
 *     precharged and pulled down by a mismatch, so a short reads as the AND
 *     of the two lines on both;
 *   VALID entry, value: valid cell stuck;
 *   WRITE entry, other: a write to entry lands on other instead.
 * A search forms each line from the stored word and the compare cells, then
 * applies the shorts, then the stuck lines. */

enum {
  ABR_RC_FAULT_ROM_FLIP = 0,
  ABR_RC_FAULT_ROM_OUTPUT = 1,
  ABR_RC_FAULT_ROM_ALIAS = 2,
  ABR_RC_FAULT_ROM_STALE = 3,
  ABR_RC_FAULT_CAM_CELL = 4,
  ABR_RC_FAULT_CAM_CMP_MATCH = 5,
  ABR_RC_FAULT_CAM_CMP_MISMATCH = 6,
  ABR_RC_FAULT_CAM_LINE0 = 7,
  ABR_RC_FAULT_CAM_LINE1 = 8,
  ABR_RC_FAULT_CAM_SHORT = 9,
  ABR_RC_FAULT_CAM_VALID = 10,
  ABR_RC_FAULT_CAM_WRITE = 11,
  ABR_RC_NUM_FAULT_KINDS = 12
};

/* DPI: ARRAY ACCESS (called by the array models at the clock edge)
 * An instance of the wrong shape or an address out of range is dropped (a
 * read returns zero) and counted. */
uint64_t abr_rc_rom_read(int inst, int addr);
void abr_rc_cam_write(int inst, int entry, uint64_t data, int valid);
uint64_t abr_rc_cam_read(int inst, int entry);
void abr_rc_cam_search(int inst, uint64_t key, uint64_t *match);
int abr_rc_bad_accesses(void);

/* DPI: CONTENTS
 * abr_rc_reset puts back the named images, clears every fault, fills each
 * CAM from its own fixed seed (random words and valid bits), clears the
 * outputs, the trace and the held signature. That is also the state before
 * any call. CAM fill: mode 0 all zero and invalid, 1 all ones and valid,
 * 2 random from seed. */
void abr_rc_reset(void);
uint64_t abr_rc_rom_seed(int inst);
void abr_rc_rom_load(int inst, uint64_t seed);
uint64_t abr_rc_rom_word(int inst, int addr);
void abr_rc_rom_poke(int inst, int addr, uint64_t data);
void abr_rc_cam_fill(int inst, int mode, int seed);
uint64_t abr_rc_cam_peek(int inst, int entry);
/* What a read would return now, faults included, without changing state */
uint64_t abr_rc_rom_expect(int inst, int addr);
uint64_t abr_rc_cam_expect_search(int inst, uint64_t key);

/* DPI: SIGNATURES
 * The signature of the ROM's present image read fault-free, and of the image
 * a seed generates. abr_rc_set_expected_signature sets the RomSignature that
 * a run compares the ROM's MISR with. abr_rc_reset puts back the signatures
 * of the named images, and a run takes the values it finds at
 * abr_rc_run_begin. */
uint64_t abr_rc_rom_signature(int inst);
uint64_t abr_rc_seed_signature(uint64_t seed);
uint64_t abr_rc_misr_fold(uint64_t state, uint64_t data);
void abr_rc_set_expected_signature(int inst, uint64_t sig);

/* DPI: FAULT INJECTION
 * Each returns 0, or -1 for a wrong shape, an argument out of range or a
 * full fault list. abr_rc_fault_add takes the kind and its arguments in the
 * order above (where = address or entry, other = bit, other address or
 * entry). abr_rc_fault_classes is the mask of kinds in the instance. */
void abr_rc_fault_clear(int inst);
int abr_rc_fault_count(int inst);
int abr_rc_fault_classes(int inst);
int abr_rc_fault_add(int inst, int kind, int where, int other, int value);
int abr_rc_fault_rom_flip(int inst, int addr, int bit_pos);
int abr_rc_fault_rom_output(int inst, int bit_pos, int value);
int abr_rc_fault_rom_alias(int inst, int addr, int other);
int abr_rc_fault_rom_stale(int inst, int addr);
int abr_rc_fault_cam_cell(int inst, int entry, int bit_pos, int value);
int abr_rc_fault_cam_compare(int inst, int entry, int bit_pos, int match);
int abr_rc_fault_cam_line(int inst, int entry, int value);
int abr_rc_fault_cam_short(int inst, int entry);
int abr_rc_fault_cam_valid(int inst, int entry, int value);
int abr_rc_fault_cam_write(int inst, int entry, int other);

/* DPI: RUN PREDICTION
 * abr_rc_run_begin snapshots the arrays, faults and signatures as a run
 * finds them and clears the trace. abr_rc_predict replays group 12 on a copy
 * of that snapshot for the enabled instances (bit i = instance i), stopped
 * after stop_ops operations of instance stop_inst (stop_inst -1 for no stop;
 * stop_ops 0 means the instance never started). A stopped CAM then writes
 * its 64 entries invalid. It returns the number of operations, or -1 for
 * arguments out of range. abr_rc_run_end makes the predicted signature the
 * held one, and abr_rc_core_reset clears the held one's valid flag. */
void abr_rc_run_begin(void);
int abr_rc_predict(int en, int stop_inst, int stop_ops);
void abr_rc_run_end(void);
void abr_rc_core_reset(void);

/* RESULTS OF THE LAST PREDICTION
 * status: ABR_RC_NOT_RUN, ABR_RC_PASSED or ABR_RC_FAILED. first: the run's
 * first failing check, valid 0 when none. count: failing checks, saturating
 * at 255. sig: the held signature after the run. checks: checks evaluated.
 * inst_ops: operations of the instance, stop clean-up included. cam: stored
 * word of an entry after the run. */
int abr_rc_pred_status(int inst);
void abr_rc_pred_first(int *valid, int *inst, int *phase, int *elem, int *index, int *pos);
int abr_rc_pred_count(void);
int abr_rc_pred_checks(void);
void abr_rc_pred_sig(int *valid, int *rom, uint64_t *sig);
int abr_rc_pred_ops(void);
int abr_rc_pred_inst_ops(int inst);
void abr_rc_pred_op(int index, int *inst, int *kind, int *addr, uint64_t *data, int *valid);
uint64_t abr_rc_pred_cam(int inst, int entry);

/* DPI: TRACE
 * Every array access since the last abr_rc_run_begin or abr_rc_trace_clear,
 * in call order. The comparisons look only at the accesses of the run's
 * instances, so a test may use the functional ports of the others during a
 * run, and abr_rc_trace_outside counts the accesses of the others.
 * abr_rc_trace_diff gives the first position in the run's accesses where the
 * trace and the last prediction differ (a missing or extra operation
 * included), or -1 when they are equal. abr_rc_trace_stop reads the stop
 * point back from the trace: stop_inst -1 when every enabled instance ran to
 * its end, else the first instance that did not, and the operations it
 * issued before a stop clean-up. abr_rc_trace_result is the word or match vector an access
 * returned (zero for a write). abr_rc_activity returns the instances
 * accessed since its last call, as a mask. */
void abr_rc_trace_clear(void);
int abr_rc_trace_len(void);
void abr_rc_trace_op(int index, int *inst, int *kind, int *addr, uint64_t *data, int *valid);
uint64_t abr_rc_trace_result(int index);
int abr_rc_trace_diff(void);
int abr_rc_trace_outside(int en);
void abr_rc_trace_stop(int en, int *stop_inst, int *stop_ops);
int abr_rc_activity(void);

/* SEQUENCE
 * The operations of the full sequence of one instance, and its checks, for a
 * fault-free array: the background of a March word and the P(e) pattern. */
int abr_rc_sequence(int inst, abr_rc_op_t *ops, int max_ops, int *checks);
uint64_t abr_rc_background(int phase, int entry);
uint64_t abr_rc_pattern(int entry);

/* SYSTEMVERILOG INCLUDE OF THE EXPECTED SIGNATURES */
void abr_rc_write_signature_svh(FILE *out);

#ifdef __cplusplus
}
#endif

#endif
