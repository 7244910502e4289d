#ifndef ABR_VMIN_MODEL_H
#define ABR_VMIN_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* OUTCOMES AND LOG STATES (VMIN_STATUS.OUTCOME, VMIN_LOG.STATE) */

enum {
  ABR_VMIN_NONE = 0,
  ABR_VMIN_DONE = 1,
  ABR_VMIN_STOPPED = 2,
  ABR_VMIN_TIMEOUT = 3,
  ABR_VMIN_SUPPLY_LOST = 4
};

enum {
  ABR_VMIN_NOT_RUN = 0,
  ABR_VMIN_PASSED = 1,
  ABR_VMIN_FAILED = 2,
  ABR_VMIN_FAILED_FIRST = 3
};

enum { ABR_VMIN_MAX_LEVELS = 64 };

/* SPARES IN USE
 * Fields of a repair record: kind 0 local row, 1 local column, 2 global row,
 * 3 common column. target is the memory for local spares and the tag group
 * for global rows and common columns, block the block a common column serves,
 * addr the logical row or logical bit. Returns 0, -1 for a record that names
 * no spare or an address outside the shape, -2 for a spare already in use
 * (the record is refused and changes nothing, as on the repair bus). */
void abr_vmin_model_reset(void);
int abr_vmin_model_spare(int kind, int target, int spare, int block, int addr);

/* ONE LEVEL
 * 1 if the memory fails a logical-space test-only run at the level with the
 * spares in use and the faults of the array model, weak cells included, else
 * 0. It replays the March model on a copy, so it sets the March model's spare
 * state and its last prediction. */
int abr_vmin_model_fails(int mem, int level, int algo, int fast_col, int complement, int bg_mask);

/* WHOLE SWEEP
 * mem_en is 48 bits. commits is -1 for a sweep that runs to its natural end,
 * else the number of levels committed before an abandon with outcome abandon
 * (2 stopped, 3 time-out, 4 supply lost). An abandon in step 4 of the last
 * level, after its commit, passes commits equal to the natural level count.
 * Returns the outcome, or -1 for settings that VMIN_CTRL refuses. */
int abr_vmin_model_sweep(const svBitVecVal *mem_en, int first, int last, int step, int algo,
                         int fast_col, int complement, int bg_mask, int commits, int abandon);

/* RESULTS OF THE LAST PREDICTED SWEEP
 * entry: VMIN_LOG state and level. levels and level_count: the levels the
 * sweep requests up to its natural end, whatever the abandon. last_level:
 * the last of them, -1 when none. summary: DONE and FAIL of the run of the
 * last committed level (zero when none), and mem_status its MEM_STATUS state
 * (0 not run, 1 pass, 5 fail), valid when no run started after that level.
 * run_set: the memories of the run of the index-th level, zero past the
 * natural end. */
void abr_vmin_model_entry(int mem, int *state, int *level);
int abr_vmin_model_count(void);
int abr_vmin_model_levels(int index);
int abr_vmin_model_level_count(void);
int abr_vmin_model_last_level(void);
void abr_vmin_model_summary(svBitVecVal *done, svBitVecVal *fail);
int abr_vmin_model_mem_status(int mem);
void abr_vmin_model_run_set(int index, svBitVecVal *mems);

#ifdef __cplusplus
}
#endif

#endif
