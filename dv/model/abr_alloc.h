#ifndef ABR_ALLOC_H
#define ABR_ALLOC_H

#include "abr_faultmap.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ABR_ALLOC_MAX_ROWS 4
#define ABR_ALLOC_MAX_COLS 6

// Spares of one block: local rows and columns
typedef struct {
  int rows;
  int row[ABR_ALLOC_MAX_ROWS];
  int cols;
  int col[ABR_ALLOC_MAX_COLS];
} abr_alloc_local_t;

// Spares of a tag group: global rows, and per block its local spares and the
// common columns handed to it
typedef struct {
  int glb_rows;
  int glb_row[ABR_ALLOC_MAX_ROWS];
  abr_alloc_local_t block[ABR_FM_MAX_BLOCKS];
  int com_cols;
  int com_block[ABR_ALLOC_MAX_COLS];
  int com_bit[ABR_ALLOC_MAX_COLS];
  int com_slot[ABR_ALLOC_MAX_COLS];
} abr_alloc_group_t;

// Exhaustive optimal allocation over local spares of one block. Returns 1 when
// the block is repairable, with the assignment that uses the fewest spares.
int abr_alloc_local(const abr_fm_map_t *map, int block, int free_rows, int free_cols,
                    abr_alloc_local_t *sol);

// Exhaustive optimal allocation for a whole tag group with global rows and
// common columns. Returns 1 when the group is repairable.
int abr_alloc_group(const abr_fm_map_t *map, int glb_free, int com_free, int loc_rows,
                    int loc_cols, abr_alloc_group_t *sol);

// The same with the common-column slots each block may take, one mask bit per
// slot (a slot used already or defective in a block is left out of its mask).
// The solution names the slot of every common column.
int abr_alloc_group_slots(const abr_fm_map_t *map, int glb_free, const int *slots, int loc_rows,
                          int loc_cols, abr_alloc_group_t *sol);

// Faulty cells of a block left uncovered by the given rows and columns
int abr_alloc_uncovered(const abr_fm_map_t *map, int block, const int *rows, int num_rows,
                        const int *cols, int num_cols);

// Faulty cells of a group left uncovered by a group assignment
int abr_alloc_group_uncovered(const abr_fm_map_t *map, const abr_alloc_group_t *sol);

// REPAIR-RATE BENCH HOOKS (DPI-C)
void abr_rate_limit(int cells);
int abr_rate_load(int shape, int index);
void abr_rate_record(int index, int *row, int *col, int *lo, int *hi, int *multi);
int abr_rate_seed(void);
int abr_rate_cells(void);
int abr_rate_repairable(void);
void abr_rate_solution(int *row_en, int *row0, int *row1, int *col_en, int *col0, int *col1);
int abr_rate_check(int row_en, int row0, int row1, int col_en, int col0, int col1);
void abr_rate_describe(void);

// Tag-group maps: four blocks, a local solution per block and the group spares
int abr_rate_group_load(int index);
int abr_rate_group_records(int block);
void abr_rate_group_record(int block, int index, int *row, int *col, int *lo, int *hi, int *multi);
void abr_rate_group_local(int block, int row_en, int row0, int row1, int col_en, int col0);
int abr_rate_group_check(int glb_en, int glb0, int glb1, int com_en, int com_block0, int com_bit0,
                         int com_block1, int com_bit1);
void abr_rate_group_describe(void);

#ifdef __cplusplus
}
#endif

#endif
