#ifndef ABR_FAULTMAP_H
#define ABR_FAULTMAP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// SHAPES
enum { ABR_FM_TAG = 0, ABR_FM_DBUF = 1, ABR_FM_TRK = 2, ABR_FM_SHAPES = 3 };

typedef struct {
  const char *name;
  int rows;       // logical word lines
  int bits;       // logical I/O bits
  int phys_rows;  // word lines including every spare row
  int loc_rows;
  int loc_cols;
  int glb_rows;   // per tag group
  int com_cols;   // per tag group
  int first_mem;
} abr_fm_geom_t;

const abr_fm_geom_t *abr_fm_geom(int shape);

// FAULT MAPS
#define ABR_FM_MAX_CELLS 48
#define ABR_FM_MAX_BLOCKS 4

typedef struct {
  int block;
  int row;
  int col;    // column select
  int bit;
  int stuck;  // value the cell reads back
} abr_fm_cell_t;

typedef struct {
  int shape;
  int blocks;
  int count;
  abr_fm_cell_t cell[ABR_FM_MAX_CELLS];
} abr_fm_map_t;

// Clustered map of `cells` distinct faulty cells over `blocks` blocks of one shape.
void abr_fm_generate(abr_fm_map_t *map, int shape, int blocks, int cells, uint32_t seed);

// Fixed map sets shared by the sweep and the repair-rate bench, one per shape
// and one of whole tag groups
#define ABR_FM_SET_TAG_GROUP 3
#define ABR_FM_SET_MAPS 10000
#define ABR_FM_SET_MAX_CELLS 12

typedef struct {
  uint32_t seed;
  int cells;
  int fast_col;
  int complement;
} abr_fm_case_t;

void abr_fm_case(int set, int index, abr_fm_case_t *item);

// MARCH RECORDS
#define ABR_FM_READ_ELEMS 5
#define ABR_FM_MAX_RECS (ABR_FM_READ_ELEMS * ABR_FM_MAX_CELLS)

typedef struct {
  int row;
  int col;
  int lo;
  int hi;
  int multi;
} abr_fm_rec_t;

// Failure records of one block under March C- with the solid background, over
// the physical rows, in the order the engine issues its reads.
int abr_fm_records(const abr_fm_map_t *map, int block, int fast_col, int complement,
                   abr_fm_rec_t *rec, int max);

#ifdef __cplusplus
}
#endif

#endif
