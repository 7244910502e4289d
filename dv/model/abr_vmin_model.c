#include <stdint.h>
#include <string.h>

#include "abr_model.h"
#include "abr_vmin_model.h"

enum { NUM_GROUPS = 8, MAX_LEVEL = 63 };

/* SPARES IN USE */

typedef struct {
  int en;
  int block;
  int addr;
} spare_t;

static spare_t loc_rows[ABR_NUM_MEMS][2];
static spare_t loc_cols[ABR_NUM_MEMS][2];
static spare_t glb_rows[NUM_GROUPS][2];
static spare_t com_cols[NUM_GROUPS][2];

/* SWEEP RESULTS */

typedef struct {
  uint64_t run;  /* memories of the level's run */
  uint64_t fail; /* memories of the run that failed */
} level_result_t;

static level_result_t results[ABR_VMIN_MAX_LEVELS];
static int levels[ABR_VMIN_MAX_LEVELS];
static int num_levels;
static int num_commits;
static int log_state[ABR_NUM_MEMS];
static int log_level[ABR_NUM_MEMS];
static uint64_t last_done;
static uint64_t last_fail;

static void clear_results(void) {
  memset(results, 0, sizeof(results));
  memset(levels, 0, sizeof(levels));
  num_levels = 0;
  num_commits = 0;
  memset(log_state, 0, sizeof(log_state));
  memset(log_level, 0, sizeof(log_level));
  last_done = 0;
  last_fail = 0;
}

void abr_vmin_model_reset(void) {
  memset(loc_rows, 0, sizeof(loc_rows));
  memset(loc_cols, 0, sizeof(loc_cols));
  memset(glb_rows, 0, sizeof(glb_rows));
  memset(com_cols, 0, sizeof(com_cols));
  clear_results();
}

int abr_vmin_model_spare(int kind, int target, int spare, int block, int addr) {
  const abr_geom_t *geom;
  spare_t *slot;

  if (spare < 0 || spare > 1 || addr < 0) return -1;
  switch (kind) {
    case 0:
    case 1:
      if ((geom = abr_mem_geom(target)) == NULL) return -1;
      if (kind == 0 && addr >= geom->rows) return -1;
      if (kind == 1 && (spare >= geom->loc_cols || addr >= geom->bits)) return -1;
      slot = kind == 0 ? &loc_rows[target][spare] : &loc_cols[target][spare];
      block = 0;
      break;
    case 2:
    case 3:
      if (target < 0 || target >= NUM_GROUPS) return -1;
      geom = abr_mem_geom(4 * target);
      if (kind == 2 && addr >= geom->rows) return -1;
      if (kind == 3 && (block < 0 || block > 3 || addr >= geom->bits)) return -1;
      slot = kind == 2 ? &glb_rows[target][spare] : &com_cols[target][spare];
      if (kind == 2) block = 0;
      break;
    default: return -1;
  }
  if (slot->en) return -2;
  slot->en = 1;
  slot->block = block;
  slot->addr = addr;
  return 0;
}

/* ONE LEVEL */

static void load_spares(int mem) {
  const abr_geom_t *geom = abr_mem_geom(mem);
  int tag = geom->shape == ABR_SHAPE_TAG;
  int group = mem / 4;
  int i;

  abr_dpi_march_clear_spares();
  for (i = 0; i < 2; i++) {
    abr_dpi_march_row_spare(0, i, loc_rows[mem][i].en, loc_rows[mem][i].addr);
    abr_dpi_march_col_spare(0, i, loc_cols[mem][i].en, 0, loc_cols[mem][i].addr);
    if (!tag) continue;
    abr_dpi_march_row_spare(1, i, glb_rows[group][i].en, glb_rows[group][i].addr);
    abr_dpi_march_col_spare(1, i, com_cols[group][i].en, com_cols[group][i].block,
                            com_cols[group][i].addr);
  }
}

int abr_vmin_model_fails(int mem, int level, int algo, int fast_col, int complement, int bg_mask) {
  abr_mem_t *live = abr_mem_get(mem);
  int saved, records;

  if (live == NULL) return -1;
  load_spares(mem);

  /* The prediction copies the memory with its supply level, so only the copy
   * replays at the level and the live array keeps the level it sees. */
  saved = live->level;
  abr_mem_set_level(live, level);
  records = abr_dpi_march_predict(mem, algo, fast_col, complement, bg_mask, 0, 0);
  abr_mem_set_level(live, saved);
  return records > 0 ? 1 : 0;
}

/* Weak cells active at a level; levels with the same set give the same run */
static uint64_t weak_signature(int mem, int level) {
  const abr_mem_t *live = abr_mem_get(mem);
  uint64_t signature = 0;
  int i;

  for (i = 0; i < live->num_faults; i++)
    if (live->faults[i].kind == ABR_FAULT_WEAK && level < live->faults[i].threshold)
      signature |= (uint64_t)1 << i;
  return signature;
}

/* WHOLE SWEEP */

int abr_vmin_model_sweep(const svBitVecVal *mem_en, int first, int last, int step, int algo,
                         int fast_col, int complement, int bg_mask, int commits, int abandon) {
  uint64_t known[ABR_NUM_MEMS][ABR_VMIN_MAX_LEVELS];
  int known_fail[ABR_NUM_MEMS][ABR_VMIN_MAX_LEVELS];
  int num_known[ABR_NUM_MEMS];
  uint64_t in_sweep = 0;
  int natural, outcome, level, i, m, k;

  clear_results();
  if (step <= 0 || first < 0 || first > MAX_LEVEL || last < 0 || last > first) return -1;

  /* level sequence, a borrow ending it */
  for (level = first; num_levels < ABR_VMIN_MAX_LEVELS; level -= step) {
    levels[num_levels++] = level;
    if (level - step < last) break;
  }

  for (m = 0; m < ABR_NUM_MEMS; m++)
    if ((mem_en[m / 32] >> (m % 32)) & 1) in_sweep |= (uint64_t)1 << m;

  /* every level up to the natural end */
  memset(num_known, 0, sizeof(num_known));
  natural = 0;
  while (natural < num_levels && in_sweep) {
    level_result_t *res = &results[natural];
    res->run = in_sweep;
    res->fail = 0;
    for (m = 0; m < ABR_NUM_MEMS; m++) {
      uint64_t signature;
      int fail = -1;
      if (!((in_sweep >> m) & 1)) continue;
      signature = weak_signature(m, levels[natural]);
      for (k = 0; k < num_known[m]; k++)
        if (known[m][k] == signature) fail = known_fail[m][k];
      if (fail < 0) {
        fail = abr_vmin_model_fails(m, levels[natural], algo, fast_col, complement, bg_mask);
        known[m][num_known[m]] = signature;
        known_fail[m][num_known[m]++] = fail;
      }
      if (fail) res->fail |= (uint64_t)1 << m;
    }
    in_sweep &= ~res->fail;
    natural++;
  }
  num_levels = natural;

  /* commits */
  if (commits < 0 || commits > natural) {
    num_commits = natural;
    outcome = ABR_VMIN_DONE;
  } else {
    num_commits = commits;
    outcome = abandon;
  }
  for (i = 0; i < num_commits; i++) {
    for (m = 0; m < ABR_NUM_MEMS; m++) {
      if (!((results[i].run >> m) & 1)) continue;
      if (!((results[i].fail >> m) & 1)) {
        log_state[m] = ABR_VMIN_PASSED;
        log_level[m] = levels[i];
      } else if (log_state[m] == ABR_VMIN_PASSED) {
        log_state[m] = ABR_VMIN_FAILED;
      } else {
        log_state[m] = ABR_VMIN_FAILED_FIRST;
        log_level[m] = levels[i];
      }
    }
  }
  if (num_commits > 0) {
    last_done = results[num_commits - 1].run;
    last_fail = results[num_commits - 1].fail;
  }
  return outcome;
}

/* RESULTS */

void abr_vmin_model_entry(int mem, int *state, int *level) {
  int valid = mem >= 0 && mem < ABR_NUM_MEMS;
  *state = valid ? log_state[mem] : 0;
  *level = valid ? log_level[mem] : 0;
}

int abr_vmin_model_count(void) { return num_commits; }

int abr_vmin_model_levels(int index) {
  return (index >= 0 && index < num_levels) ? levels[index] : -1;
}

int abr_vmin_model_level_count(void) { return num_levels; }

int abr_vmin_model_last_level(void) { return num_levels > 0 ? levels[num_levels - 1] : -1; }

void abr_vmin_model_summary(svBitVecVal *done, svBitVecVal *fail) {
  done[0] = (svBitVecVal)(last_done & 0xffffffffu);
  done[1] = (svBitVecVal)(last_done >> 32);
  fail[0] = (svBitVecVal)(last_fail & 0xffffffffu);
  fail[1] = (svBitVecVal)(last_fail >> 32);
}

void abr_vmin_model_run_set(int index, svBitVecVal *mems) {
  uint64_t run = (index >= 0 && index < num_levels) ? results[index].run : 0;
  mems[0] = (svBitVecVal)(run & 0xffffffffu);
  mems[1] = (svBitVecVal)(run >> 32);
}

int abr_vmin_model_mem_status(int mem) {
  if (mem < 0 || mem >= ABR_NUM_MEMS || !((last_done >> mem) & 1)) return 0;
  return ((last_fail >> mem) & 1) ? 5 : 1;
}
