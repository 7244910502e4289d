#ifndef ABR_ECCLOG_H
#define ABR_ECCLOG_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum {
  ABR_ECCLOG_MAX_ENTRIES = 8,
  ABR_ECCLOG_MEMS = 48,
  ABR_ECCLOG_COUNT_MAX = 15,
  ABR_ECCLOG_SPARES_MAX = 7
};

/* Entry states and location kinds, as read in ECC_ENTRY0 */
enum {
  ABR_ECCLOG_FREE = 0,
  ABR_ECCLOG_COUNTING = 1,
  ABR_ECCLOG_CONFIRMED = 2,
  ABR_ECCLOG_IN_REPAIR = 3,
  ABR_ECCLOG_SCRUB = 4,
  ABR_ECCLOG_UNREP = 5
};

enum {
  ABR_ECCLOG_CELL = 0,
  ABR_ECCLOG_WORD = 1,
  ABR_ECCLOG_LOC_ROW = 2,
  ABR_ECCLOG_GLB_ROW = 3,
  ABR_ECCLOG_COLUMN = 4,
  ABR_ECCLOG_MEMORY = 5
};

/* Commands, as the bit numbers of ECC_CMD */
enum {
  ABR_ECCLOG_CMD_REPAIR = 0,
  ABR_ECCLOG_CMD_CLEAR = 1,
  ABR_ECCLOG_CMD_RELEASE = 2,
  ABR_ECCLOG_CMD_UNBLOCK = 3
};

/* What became of the record of a cycle, by the rule that handled it */
enum {
  ABR_ECCLOG_REC_NONE = 0,
  ABR_ECCLOG_REC_NOT_READY = 1,
  ABR_ECCLOG_REC_DISABLED = 2,
  ABR_ECCLOG_REC_RANGE = 3,
  ABR_ECCLOG_REC_IN_REPAIR = 4,
  ABR_ECCLOG_REC_ABSORBED = 5,
  ABR_ECCLOG_REC_HIT = 6,
  ABR_ECCLOG_REC_NEW = 7,
  ABR_ECCLOG_REC_REPLACED = 8,
  ABR_ECCLOG_REC_FULL = 9
};

/* Interrupt causes of a cycle, bit i is IRQ_STATUS bit 4 + i */
enum {
  ABR_ECCLOG_EV_CONFIRMED = 1,
  ABR_ECCLOG_EV_FULL = 2,
  ABR_ECCLOG_EV_DONE = 4,
  ABR_ECCLOG_EV_UNREP = 8,
  ABR_ECCLOG_EV_ABANDONED = 16
};

/* Repair-record kinds of a spare */
enum {
  ABR_ECCLOG_SPARE_LOC_ROW = 0,
  ABR_ECCLOG_SPARE_LOC_COL = 1,
  ABR_ECCLOG_SPARE_GLB_ROW = 2,
  ABR_ECCLOG_SPARE_COM_COL = 3
};

typedef struct {
  int state;
  int kind;
  int count;
  int mem;
  int addr;
  int bit;
  uint64_t touch;
} abr_ecclog_entry_t;

/* Everything that acts at one clock edge, in the order of the specification:
 * the start of a repair, the command, the record and the outcome. */
typedef struct {
  int start;
  int cmd_valid;
  int cmd;
  int cmd_index;
  int rec_valid;
  int rec_ready; /* ready_o at the edge that took the record */
  int mem;
  int addr;
  int bit;
  int uncorr;
  int spare_valid;
  int spare_kind;
  int spare_target;
  int spare_block;
  int spare_addr;
  int end;
  int end_abandon;
  int end_unrep; /* by block */
} abr_ecclog_edge_t;

typedef struct {
  int entries;
  abr_ecclog_entry_t entry[ABR_ECCLOG_MAX_ENTRIES];
  int log_en;
  int auto_en;
  int threshold;
  int busy;
  int group;
  int held;
  int pending;
  int taken;
  int dropped;
  int confirmed;
  int repairs;
  int unrep;
  int mem_spares[ABR_ECCLOG_MEMS];
  uint64_t time;
  int events;       /* causes of the last edge */
  int rec_outcome;  /* rule that handled the last edge's record */
  int rec_entry;    /* entry it counted in, or -1 */
} abr_ecclog_t;

/* C API of the model */
void abr_ecclog_model_reset(abr_ecclog_t *log, int entries);
void abr_ecclog_model_edge(abr_ecclog_t *log, const abr_ecclog_edge_t *edge);
int abr_ecclog_model_due(const abr_ecclog_t *log, int ready);
int abr_ecclog_model_oldest(const abr_ecclog_t *log);
int abr_ecclog_mem_ok(int mem);
int abr_ecclog_mem_bits(int mem);
int abr_ecclog_mem_addr_bits(int mem);

/* DPI of the one model instance a bench uses */
abr_ecclog_t *abr_ecclog_instance(void);
void abr_ecclog_reset(int entries);
void abr_ecclog_ctrl(int log_en, int auto_en, int threshold);
void abr_ecclog_edge(int start, int cmd_valid, int cmd, int cmd_index, int rec_valid,
                     int rec_ready, int mem, int addr, int bit, int uncorr, int spare_valid,
                     int spare_kind, int spare_target, int spare_block, int spare_addr, int end,
                     int end_abandon, int end_unrep);
int abr_ecclog_due(int ready);
int abr_ecclog_probe(int rec_ready, int mem, int addr, int bit, int uncorr, int *entry);
int abr_ecclog_group(void);
int abr_ecclog_busy(void);
int abr_ecclog_held(void);
int abr_ecclog_pending(void);
int abr_ecclog_events(void);
int abr_ecclog_outcome(void);
int abr_ecclog_outcome_entry(void);
void abr_ecclog_entry(int index, int *state, int *kind, int *count, int *mem, int *addr,
                      int *bit);
void abr_ecclog_counts(int *taken, int *dropped, int *confirmed, int *repairs, int *unrep);
int abr_ecclog_spares(int mem);

#ifdef __cplusplus
}
#endif

#endif
