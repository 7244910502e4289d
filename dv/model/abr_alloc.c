#include "abr_alloc.h"

#include <stdio.h>
#include <string.h>

// LINE LISTS
typedef struct {
  int count;
  int item[ABR_FM_MAX_CELLS];
} line_set_t;

static void set_add(line_set_t *set, int value) {
  int i;
  for (i = 0; i < set->count; i++) {
    if (set->item[i] == value) return;
  }
  set->item[set->count++] = value;
}

static int set_has(const int *item, int count, int value) {
  int i;
  for (i = 0; i < count; i++) {
    if (item[i] == value) return 1;
  }
  return 0;
}

// Distinct bits of a block's cells outside the chosen rows
static void open_bits(const abr_fm_map_t *map, int block, const int *rows, int num_rows,
                      line_set_t *bits) {
  int i;
  bits->count = 0;
  for (i = 0; i < map->count; i++) {
    const abr_fm_cell_t *cell = &map->cell[i];
    if (cell->block != block || set_has(rows, num_rows, cell->row)) continue;
    set_add(bits, cell->bit);
  }
}

// BLOCK SEARCH
// Visits every set of at most max_rows of the candidate rows. For each it asks
// how many columns the rest needs and keeps, per number of columns beyond
// base_cols, the set with the fewest spares.
typedef struct {
  int feasible;
  int cost;
  abr_alloc_local_t sol;
} block_best_t;

static void block_search(const abr_fm_map_t *map, int block, const line_set_t *rows,
                         const int *skip, int num_skip, int max_rows, int base_cols, int max_extra,
                         block_best_t *best) {
  int pick[ABR_ALLOC_MAX_ROWS];
  int chosen[ABR_ALLOC_MAX_ROWS + ABR_ALLOC_MAX_ROWS];
  int size, extra;

  for (extra = 0; extra <= max_extra; extra++) best[extra].feasible = 0;

  for (size = 0; size <= max_rows && size <= rows->count; size++) {
    int depth;

    for (depth = 0; depth < size; depth++) pick[depth] = depth;
    for (;;) {
      line_set_t bits;
      int num_chosen = 0;
      int need, cost, i;

      for (i = 0; i < num_skip; i++) chosen[num_chosen++] = skip[i];
      for (i = 0; i < size; i++) chosen[num_chosen++] = rows->item[pick[i]];
      open_bits(map, block, chosen, num_chosen, &bits);
      need = bits.count > base_cols ? bits.count - base_cols : 0;
      cost = size + bits.count;
      for (extra = need; extra <= max_extra; extra++) {
        if (!best[extra].feasible || cost < best[extra].cost) {
          best[extra].feasible = 1;
          best[extra].cost = cost;
          best[extra].sol.rows = size;
          for (i = 0; i < size; i++) best[extra].sol.row[i] = rows->item[pick[i]];
          best[extra].sol.cols = bits.count < ABR_ALLOC_MAX_COLS ? bits.count : ABR_ALLOC_MAX_COLS;
          for (i = 0; i < best[extra].sol.cols; i++) best[extra].sol.col[i] = bits.item[i];
        }
      }

      // Next combination of `size` rows
      depth = size - 1;
      while (depth >= 0 && pick[depth] == rows->count - size + depth) depth--;
      if (depth < 0) break;
      pick[depth]++;
      for (i = depth + 1; i < size; i++) pick[i] = pick[i - 1] + 1;
    }
  }
}

static void block_rows(const abr_fm_map_t *map, int block, const int *skip, int num_skip,
                       line_set_t *rows) {
  int i;
  rows->count = 0;
  for (i = 0; i < map->count; i++) {
    const abr_fm_cell_t *cell = &map->cell[i];
    if (cell->block != block || set_has(skip, num_skip, cell->row)) continue;
    set_add(rows, cell->row);
  }
}

// LOCAL SPARES
int abr_alloc_local(const abr_fm_map_t *map, int block, int free_rows, int free_cols,
                    abr_alloc_local_t *sol) {
  line_set_t rows;
  block_best_t best[1];

  if (free_rows > ABR_ALLOC_MAX_ROWS) free_rows = ABR_ALLOC_MAX_ROWS;
  block_rows(map, block, NULL, 0, &rows);
  block_search(map, block, &rows, NULL, 0, free_rows, free_cols, 0, best);
  if (!best[0].feasible) return 0;
  if (sol) *sol = best[0].sol;
  return 1;
}

// TAG GROUP
// Global rows are tried over every word line that fails in some block. For a
// choice of global rows, each block reports the cheapest local assignment for
// every count of common columns it takes, and the counts are combined.
int abr_alloc_group(const abr_fm_map_t *map, int glb_free, int com_free, int loc_rows,
                    int loc_cols, abr_alloc_group_t *sol) {
  int slots[ABR_FM_MAX_BLOCKS];
  int block;

  if (com_free > ABR_ALLOC_MAX_COLS) com_free = ABR_ALLOC_MAX_COLS;
  for (block = 0; block < ABR_FM_MAX_BLOCKS; block++) slots[block] = (1 << com_free) - 1;
  return abr_alloc_group_slots(map, glb_free, slots, loc_rows, loc_cols, sol);
}

// SLOT MATCHING
// Common columns per block fit the slots when every set of blocks asks for no
// more columns than the slots that some block of the set may take (Hall).
static int slots_fit(const int *share, const int *slots, int blocks) {
  int subset, block;
  for (subset = 1; subset < (1 << blocks); subset++) {
    int asked = 0, reach = 0, count = 0;
    for (block = 0; block < blocks; block++) {
      if (!(subset & (1 << block))) continue;
      asked += share[block];
      reach |= slots[block] & ((1 << ABR_ALLOC_MAX_COLS) - 1);
    }
    for (; reach; reach &= reach - 1) count++;
    if (asked > count) return 0;
  }
  return 1;
}

// One slot per common column, found by trying the slots in rising order
static int slots_assign(const int *owner_block, int num, const int *slots, int taken,
                        int *slot) {
  int s;
  if (num == 0) return 1;
  for (s = 0; s < ABR_ALLOC_MAX_COLS; s++) {
    if ((taken & (1 << s)) || !(slots[owner_block[0]] & (1 << s))) continue;
    slot[0] = s;
    if (slots_assign(owner_block + 1, num - 1, slots, taken | (1 << s), slot + 1)) return 1;
  }
  return 0;
}

int abr_alloc_group_slots(const abr_fm_map_t *map, int glb_free, const int *slots, int loc_rows,
                          int loc_cols, abr_alloc_group_t *sol) {
  line_set_t lines;
  int pick[ABR_ALLOC_MAX_ROWS];
  int found = 0;
  int best_cost = 0;
  int com_free = 0;
  int reach = 0;
  int size, i;

  if (glb_free > ABR_ALLOC_MAX_ROWS) glb_free = ABR_ALLOC_MAX_ROWS;
  for (i = 0; i < map->blocks; i++) reach |= slots[i] & ((1 << ABR_ALLOC_MAX_COLS) - 1);
  for (; reach; reach &= reach - 1) com_free++;
  lines.count = 0;
  for (i = 0; i < map->count; i++) set_add(&lines, map->cell[i].row);

  for (size = 0; size <= glb_free && size <= lines.count; size++) {
    int depth;

    for (depth = 0; depth < size; depth++) pick[depth] = depth;
    for (;;) {
      int glb[ABR_ALLOC_MAX_ROWS];
      block_best_t best[ABR_FM_MAX_BLOCKS][ABR_ALLOC_MAX_COLS + 1];
      int share[ABR_FM_MAX_BLOCKS];
      int block;

      for (i = 0; i < size; i++) glb[i] = lines.item[pick[i]];
      for (block = 0; block < map->blocks; block++) {
        line_set_t rows;
        block_rows(map, block, glb, size, &rows);
        block_search(map, block, &rows, glb, size, loc_rows, loc_cols, com_free, best[block]);
      }

      // Every split of the common columns over the blocks
      memset(share, 0, sizeof(share));
      for (;;) {
        int used = 0, cost = size, fits = 1;

        for (block = 0; block < map->blocks; block++) {
          used += share[block];
          if (!best[block][share[block]].feasible) fits = 0;
          else cost += best[block][share[block]].cost;
        }
        if (fits && used <= com_free && slots_fit(share, slots, map->blocks) &&
            (!found || cost < best_cost)) {
          found = 1;
          best_cost = cost;
          if (sol) {
            int com = 0;
            memset(sol, 0, sizeof(*sol));
            sol->glb_rows = size;
            for (i = 0; i < size; i++) sol->glb_row[i] = glb[i];
            for (block = 0; block < map->blocks; block++) {
              const abr_alloc_local_t *part = &best[block][share[block]].sol;
              int local = part->cols < loc_cols ? part->cols : loc_cols;
              sol->block[block].rows = part->rows;
              for (i = 0; i < part->rows; i++) sol->block[block].row[i] = part->row[i];
              sol->block[block].cols = local;
              for (i = 0; i < local; i++) sol->block[block].col[i] = part->col[i];
              for (i = local; i < part->cols; i++) {
                sol->com_block[com] = block;
                sol->com_bit[com] = part->col[i];
                com++;
              }
            }
            sol->com_cols = com;
            slots_assign(sol->com_block, com, slots, 0, sol->com_slot);
          }
        }

        block = 0;
        while (block < map->blocks && share[block] == com_free) share[block++] = 0;
        if (block == map->blocks) break;
        share[block]++;
      }

      depth = size - 1;
      while (depth >= 0 && pick[depth] == lines.count - size + depth) depth--;
      if (depth < 0) break;
      pick[depth]++;
      for (i = depth + 1; i < size; i++) pick[i] = pick[i - 1] + 1;
    }
  }
  return found;
}

// COVERAGE
int abr_alloc_uncovered(const abr_fm_map_t *map, int block, const int *rows, int num_rows,
                        const int *cols, int num_cols) {
  int missed = 0;
  int i;
  for (i = 0; i < map->count; i++) {
    const abr_fm_cell_t *cell = &map->cell[i];
    if (cell->block != block) continue;
    if (set_has(rows, num_rows, cell->row) || set_has(cols, num_cols, cell->bit)) continue;
    missed++;
  }
  return missed;
}

int abr_alloc_group_uncovered(const abr_fm_map_t *map, const abr_alloc_group_t *sol) {
  int missed = 0;
  int i, k;
  for (i = 0; i < map->count; i++) {
    const abr_fm_cell_t *cell = &map->cell[i];
    const abr_alloc_local_t *part = &sol->block[cell->block];
    int covered = set_has(sol->glb_row, sol->glb_rows, cell->row) ||
                  set_has(part->row, part->rows, cell->row) ||
                  set_has(part->col, part->cols, cell->bit);
    for (k = 0; k < sol->com_cols; k++) {
      if (sol->com_block[k] == cell->block && sol->com_bit[k] == cell->bit) covered = 1;
    }
    missed += !covered;
  }
  return missed;
}

// REPAIR-RATE BENCH HOOKS
// One map at a time: the bench loads it, drives its records and hands back the
// spares the analyzer chose.
static struct {
  int shape;
  abr_fm_case_t item;
  abr_fm_map_t map;
  int num_recs;
  abr_fm_rec_t rec[ABR_FM_MAX_RECS];
  int repairable;
  abr_alloc_local_t sol;
} rate;

static int rate_cell_limit = ABR_FM_SET_MAX_CELLS;

// Wider maps for exploratory runs, outside the fixed set
void abr_rate_limit(int cells) {
  if (cells >= 1 && cells <= ABR_FM_MAX_CELLS) rate_cell_limit = cells;
}

int abr_rate_load(int shape, int index) {
  const abr_fm_geom_t *geom = abr_fm_geom(shape);
  if (!geom) return -1;
  rate.shape = shape;
  abr_fm_case(shape, index, &rate.item);
  if (rate_cell_limit != ABR_FM_SET_MAX_CELLS) rate.item.cells = 1 + index % rate_cell_limit;
  abr_fm_generate(&rate.map, shape, 1, rate.item.cells, rate.item.seed);
  rate.num_recs = abr_fm_records(&rate.map, 0, rate.item.fast_col, rate.item.complement, rate.rec,
                                 ABR_FM_MAX_RECS);
  memset(&rate.sol, 0, sizeof(rate.sol));
  rate.repairable = abr_alloc_local(&rate.map, 0, geom->loc_rows, geom->loc_cols, &rate.sol);
  return rate.num_recs;
}

void abr_rate_record(int index, int *row, int *col, int *lo, int *hi, int *multi) {
  const abr_fm_rec_t *rec = &rate.rec[index < 0 || index >= rate.num_recs ? 0 : index];
  *row = rec->row;
  *col = rec->col;
  *lo = rec->lo;
  *hi = rec->hi;
  *multi = rec->multi;
}

int abr_rate_seed(void) { return (int)rate.item.seed; }

int abr_rate_cells(void) { return rate.item.cells; }

int abr_rate_repairable(void) { return rate.repairable; }

void abr_rate_solution(int *row_en, int *row0, int *row1, int *col_en, int *col0, int *col1) {
  *row_en = (1 << rate.sol.rows) - 1;
  *row0 = rate.sol.row[0];
  *row1 = rate.sol.row[1];
  *col_en = (1 << rate.sol.cols) - 1;
  *col0 = rate.sol.col[0];
  *col1 = rate.sol.col[1];
}

int abr_rate_check(int row_en, int row0, int row1, int col_en, int col0, int col1) {
  int rows[2], cols[2];
  int num_rows = 0, num_cols = 0;
  if (row_en & 1) rows[num_rows++] = row0;
  if (row_en & 2) rows[num_rows++] = row1;
  if (col_en & 1) cols[num_cols++] = col0;
  if (col_en & 2) cols[num_cols++] = col1;
  return abr_alloc_uncovered(&rate.map, 0, rows, num_rows, cols, num_cols);
}

void abr_rate_describe(void) {
  int i;
  printf("  map seed %u cells %d order %s%s:", (unsigned)rate.item.seed, rate.item.cells,
         rate.item.fast_col ? "fast-column" : "fast-row", rate.item.complement ? " complement" : "");
  for (i = 0; i < rate.map.count; i++) {
    const abr_fm_cell_t *cell = &rate.map.cell[i];
    printf(" (%d,%d,%d)", cell->row, cell->col, cell->bit);
  }
  printf("\n");
  if (rate.repairable) {
    printf("  exhaustive: rows");
    for (i = 0; i < rate.sol.rows; i++) printf(" %d", rate.sol.row[i]);
    printf(", columns");
    for (i = 0; i < rate.sol.cols; i++) printf(" %d", rate.sol.col[i]);
    printf("\n");
  }
  fflush(stdout);
}

// TAG-GROUP REPAIR-RATE HOOKS
// A whole group of four blocks: records per block, the exhaustive group solver,
// and the coverage check of the spares the lane chose.
static struct {
  abr_fm_case_t item;
  abr_fm_map_t map;
  int num_recs[ABR_FM_MAX_BLOCKS];
  abr_fm_rec_t rec[ABR_FM_MAX_BLOCKS][ABR_FM_MAX_RECS];
  int repairable;
  abr_alloc_group_t sol;
  abr_alloc_group_t got;
} group_rate;

int abr_rate_group_load(int index) {
  const abr_fm_geom_t *geom = abr_fm_geom(ABR_FM_TAG);
  int block;
  abr_fm_case(ABR_FM_SET_TAG_GROUP, index, &group_rate.item);
  if (rate_cell_limit != ABR_FM_SET_MAX_CELLS) group_rate.item.cells = 1 + index % rate_cell_limit;
  abr_fm_generate(&group_rate.map, ABR_FM_TAG, ABR_FM_MAX_BLOCKS, group_rate.item.cells,
                  group_rate.item.seed);
  for (block = 0; block < ABR_FM_MAX_BLOCKS; block++) {
    group_rate.num_recs[block] =
        abr_fm_records(&group_rate.map, block, group_rate.item.fast_col, group_rate.item.complement,
                       group_rate.rec[block], ABR_FM_MAX_RECS);
  }
  memset(&group_rate.sol, 0, sizeof(group_rate.sol));
  memset(&group_rate.got, 0, sizeof(group_rate.got));
  group_rate.repairable = abr_alloc_group(&group_rate.map, geom->glb_rows, geom->com_cols,
                                          geom->loc_rows, geom->loc_cols, &group_rate.sol);
  rate.item = group_rate.item;
  rate.repairable = group_rate.repairable;
  return group_rate.map.count;
}

int abr_rate_group_records(int block) {
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS) return 0;
  return group_rate.num_recs[block];
}

void abr_rate_group_record(int block, int index, int *row, int *col, int *lo, int *hi, int *multi) {
  const abr_fm_rec_t *rec;
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS) block = 0;
  if (index < 0 || index >= group_rate.num_recs[block]) index = 0;
  rec = &group_rate.rec[block][index];
  *row = rec->row;
  *col = rec->col;
  *lo = rec->lo;
  *hi = rec->hi;
  *multi = rec->multi;
}

void abr_rate_group_local(int block, int row_en, int row0, int row1, int col_en, int col0) {
  abr_alloc_local_t *part;
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS) return;
  part = &group_rate.got.block[block];
  part->rows = 0;
  part->cols = 0;
  if (row_en & 1) part->row[part->rows++] = row0;
  if (row_en & 2) part->row[part->rows++] = row1;
  if (col_en & 1) part->col[part->cols++] = col0;
}

int abr_rate_group_check(int glb_en, int glb0, int glb1, int com_en, int com_block0, int com_bit0,
                         int com_block1, int com_bit1) {
  abr_alloc_group_t *got = &group_rate.got;
  got->glb_rows = 0;
  got->com_cols = 0;
  if (glb_en & 1) got->glb_row[got->glb_rows++] = glb0;
  if (glb_en & 2) got->glb_row[got->glb_rows++] = glb1;
  if (com_en & 1) {
    got->com_block[got->com_cols] = com_block0;
    got->com_bit[got->com_cols++] = com_bit0;
  }
  if (com_en & 2) {
    got->com_block[got->com_cols] = com_block1;
    got->com_bit[got->com_cols++] = com_bit1;
  }
  return abr_alloc_group_uncovered(&group_rate.map, got);
}

void abr_rate_group_describe(void) {
  const abr_alloc_group_t *sol = &group_rate.sol;
  int i, block;
  printf("  group map seed %u cells %d order %s%s:", (unsigned)group_rate.item.seed,
         group_rate.item.cells, group_rate.item.fast_col ? "fast-column" : "fast-row",
         group_rate.item.complement ? " complement" : "");
  for (i = 0; i < group_rate.map.count; i++) {
    const abr_fm_cell_t *cell = &group_rate.map.cell[i];
    printf(" (b%d %d,%d,%d)", cell->block, cell->row, cell->col, cell->bit);
  }
  printf("\n");
  if (group_rate.repairable) {
    printf("  exhaustive: global rows");
    for (i = 0; i < sol->glb_rows; i++) printf(" %d", sol->glb_row[i]);
    for (block = 0; block < group_rate.map.blocks; block++) {
      printf("; b%d rows", block);
      for (i = 0; i < sol->block[block].rows; i++) printf(" %d", sol->block[block].row[i]);
      printf(" cols");
      for (i = 0; i < sol->block[block].cols; i++) printf(" %d", sol->block[block].col[i]);
    }
    printf("; common");
    for (i = 0; i < sol->com_cols; i++) printf(" b%d:%d", sol->com_block[i], sol->com_bit[i]);
    printf("\n");
  }
  fflush(stdout);
}
