#ifndef ABR_ECC_REPAIR_H
#define ABR_ECC_REPAIR_H

#include "abr_ecclog.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  ABR_ECCREP_GROUPS = 12,
  ABR_ECCREP_BLOCKS = 4,
  ABR_ECCREP_MAX_FAILS = ABR_ECCLOG_MAX_ENTRIES,
  ABR_ECCREP_MAX_NEW = 16
};

/* Checks of a design assignment, as returned by abr_eccrep_model_check */
enum {
  ABR_ECCREP_OK = 0,
  ABR_ECCREP_BAD_SPARE = -1,   /* a spare that does not exist */
  ABR_ECCREP_NOT_FREE = -2,    /* a spare already enabled before the repair */
  ABR_ECCREP_DEFECTIVE = -3,   /* a spare the spare test fails */
  ABR_ECCREP_TWICE = -4,       /* a spare named twice */
  ABR_ECCREP_UNREP_SPARE = -5, /* a spare serving a memory found unrepairable */
  ABR_ECCREP_UNCOVERED = -6,   /* a location of a repaired memory left failing */
  ABR_ECCREP_ORDER = -7,       /* a higher index taken while a lower one could serve */
  ABR_ECCREP_USELESS = -8      /* a spare that serves no location of the repair */
};

typedef struct {
  int en;
  int addr;
  int block; /* common column only */
  int bad;   /* local and global spares: the spare test fails it */
} abr_eccrep_spare_t;

/* Spare state of one test group. Tag groups use one local column per block
 * and the global rows and common columns; data-buffer and tracker groups use
 * two local columns and nothing shared. */
typedef struct {
  abr_eccrep_spare_t loc_row[ABR_ECCREP_BLOCKS][2];
  abr_eccrep_spare_t loc_col[ABR_ECCREP_BLOCKS][2];
  abr_eccrep_spare_t glb_row[2];
  abr_eccrep_spare_t com_col[2];
  int com_bad[2]; /* blocks in which common slot s fails, one bit per block */
  int glb_bad[2]; /* blocks in which global row s fails, one bit per block */
} abr_eccrep_group_t;

/* A location fed to the analysis: a cell, or a word (all bits, must-repair) */
typedef struct {
  int block;
  int row;
  int bit;
  int word;
  int entry; /* log entry it came from */
} abr_eccrep_fail_t;

/* A new spare, as its repair record names it */
typedef struct {
  int kind; /* ABR_ECCLOG_SPARE_* */
  int target;
  int index;
  int block;
  int addr;
} abr_eccrep_new_t;

typedef struct {
  int group;
  int tag;
  int fails;
  abr_eccrep_fail_t fail[ABR_ECCREP_MAX_FAILS];
  int failing;    /* blocks with a location */
  int unrep;      /* blocks found unrepairable */
  int min_spares; /* fewest new spares of an exhaustive assignment */
  int spares;     /* the assignment found */
  abr_eccrep_new_t spare[ABR_ECCREP_MAX_NEW];
} abr_eccrep_result_t;

/* C API */
int abr_eccrep_group_is_tag(int group);
void abr_eccrep_fails_from_log(const abr_ecclog_t *log, int group, abr_eccrep_result_t *res);
void abr_eccrep_solve(const abr_eccrep_group_t *state, abr_eccrep_result_t *res);
int abr_eccrep_model_check(const abr_eccrep_group_t *before, const abr_eccrep_result_t *res,
                           const abr_eccrep_new_t *got, int num_got, int *detail);
void abr_eccrep_sort(abr_eccrep_new_t *spare, int num);
void abr_eccrep_enable(abr_eccrep_group_t *state, const abr_eccrep_new_t *spare);
int abr_eccrep_apply(abr_ecclog_t *log, const abr_eccrep_new_t *spare, int num, int unrep);

/* DPI: spare state of every group, one repair at a time, on the log model
 * behind abr_ecclog_* */
void abr_eccrep_reset(void);
int abr_eccrep_set(int kind, int target, int index, int block, int addr, int en);
int abr_eccrep_defect(int kind, int target, int index, int block);
int abr_eccrep_predict(int group);
int abr_eccrep_predicted_spares(void);
int abr_eccrep_failing(void);
void abr_eccrep_got_clear(void);
void abr_eccrep_got(int kind, int target, int index, int block, int addr);
int abr_eccrep_check(void);
int abr_eccrep_check_detail(void);
int abr_eccrep_commit(void);
int abr_eccrep_on_used(void);
void abr_eccrep_describe(void);

#ifdef __cplusplus
}
#endif

#endif
