#include <string.h>

#include "abr_alloc.h"

#ifdef __cplusplus
extern "C" {
#endif

/* TAG-GROUP SOLVER FOR THE TOP-LEVEL BENCH
 *
 * The bench lists the logical faulty cells of one tag group as (block, row,
 * bit) and asks the exhaustive group solver for the spares that cover them.
 * Word lines and stuck outputs fail far more cells than a solver map holds,
 * so the map is reduced first, and the reduction keeps the set of covering
 * assignments. A row of a block with more distinct failing bits than the
 * column spares that can reach the block must take a row spare, so a few
 * more bits than those spares stand for all of them. The same holds for a
 * bit with more failing rows than the row spares of the block. */

enum { GROUP_MAX_CELLS = 8192 };

static struct {
  int count;
  int block[GROUP_MAX_CELLS];
  int row[GROUP_MAX_CELLS];
  int bit[GROUP_MAX_CELLS];
} listed;

static abr_alloc_group_t solution;
static int solution_valid;

// Common-column slots defective per block, one bit per physical slot
static int com_bad[ABR_FM_MAX_BLOCKS];

// Spares the design enabled in its run, for the rule and coverage check
static abr_alloc_group_t got;
static int got_slot_twice;

void abr_dpi_group_clear(void) {
  listed.count = 0;
  solution_valid = 0;
  memset(&solution, 0, sizeof(solution));
  memset(com_bad, 0, sizeof(com_bad));
}

int abr_dpi_group_com_bad(int block, int slot) {
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS) return -1;
  if (slot < 0 || slot >= abr_fm_geom(ABR_FM_TAG)->com_cols) return -1;
  com_bad[block] |= 1 << slot;
  return 0;
}

// Spares are taken lowest first, so the free common columns are the highest
// com_free slots
static int free_slots(int com_free) {
  int slots = abr_fm_geom(ABR_FM_TAG)->com_cols;
  if (com_free < 0) com_free = 0;
  if (com_free > slots) com_free = slots;
  return ((1 << slots) - 1) & ~((1 << (slots - com_free)) - 1);
}

int abr_dpi_group_cell(int block, int row, int bit) {
  int i;
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS || row < 0 || bit < 0) return -1;
  for (i = 0; i < listed.count; i++)
    if (listed.block[i] == block && listed.row[i] == row && listed.bit[i] == bit) return 0;
  if (listed.count == GROUP_MAX_CELLS) return -1;
  listed.block[listed.count] = block;
  listed.row[listed.count] = row;
  listed.bit[listed.count] = bit;
  listed.count++;
  return 0;
}

/* REDUCTION */

static int count_row_bits(const int *keep, int upto, int block, int row) {
  int i, n = 0;
  for (i = 0; i < upto; i++)
    if (keep[i] && listed.block[i] == block && listed.row[i] == row) n++;
  return n;
}

static int count_bit_rows(const int *keep, int upto, int block, int bit) {
  int i, n = 0;
  for (i = 0; i < upto; i++)
    if (keep[i] && listed.block[i] == block && listed.bit[i] == bit) n++;
  return n;
}

static int reduce(int row_limit, int bit_limit, abr_fm_map_t *map) {
  static int keep[GROUP_MAX_CELLS];
  int i;

  for (i = 0; i < listed.count; i++) keep[i] = 1;
  for (i = 0; i < listed.count; i++)
    if (count_row_bits(keep, i, listed.block[i], listed.row[i]) >= row_limit) keep[i] = 0;
  for (i = 0; i < listed.count; i++)
    if (keep[i] && count_bit_rows(keep, i, listed.block[i], listed.bit[i]) >= bit_limit)
      keep[i] = 0;

  memset(map, 0, sizeof(*map));
  map->shape = ABR_FM_TAG;
  map->blocks = ABR_FM_MAX_BLOCKS;
  for (i = 0; i < listed.count; i++) {
    abr_fm_cell_t *cell;
    if (!keep[i]) continue;
    if (map->count == ABR_FM_MAX_CELLS) return -1;
    cell = &map->cell[map->count++];
    cell->block = listed.block[i];
    cell->row = listed.row[i];
    cell->col = 0;
    cell->bit = listed.bit[i];
    cell->stuck = 1;
  }
  return map->count;
}

/* SOLVE
 * Returns 1 when the free spares cover every listed cell, 0 when they do not,
 * and -1 when the reduced map is still too large for the solver. */
int abr_dpi_group_solve(int glb_free, int com_free, int loc_rows, int loc_cols) {
  abr_fm_map_t map;
  int found;
  int slots[ABR_FM_MAX_BLOCKS];
  int block;

  solution_valid = 0;
  memset(&solution, 0, sizeof(solution));
  for (block = 0; block < ABR_FM_MAX_BLOCKS; block++)
    slots[block] = free_slots(com_free) & ~com_bad[block];
  if (reduce(loc_cols + com_free + 1, loc_rows + glb_free + 1, &map) < 0) return -1;
  found = abr_alloc_group_slots(&map, glb_free, slots, loc_rows, loc_cols, &solution);
  if (found && abr_alloc_group_uncovered(&map, &solution) != 0) return -1;
  solution_valid = found;
  return found;
}

/* SOLUTION */

int abr_dpi_group_spares(void) {
  int spares, block;
  if (!solution_valid) return -1;
  spares = solution.glb_rows + solution.com_cols;
  for (block = 0; block < ABR_FM_MAX_BLOCKS; block++)
    spares += solution.block[block].rows + solution.block[block].cols;
  return spares;
}

int abr_dpi_group_glb_rows(void) { return solution_valid ? solution.glb_rows : -1; }

int abr_dpi_group_glb_row(int index) {
  return (solution_valid && index >= 0 && index < solution.glb_rows) ? solution.glb_row[index] : -1;
}

int abr_dpi_group_loc_rows(int block) {
  return (solution_valid && block >= 0 && block < ABR_FM_MAX_BLOCKS) ? solution.block[block].rows
                                                                     : -1;
}

int abr_dpi_group_loc_cols(int block) {
  return (solution_valid && block >= 0 && block < ABR_FM_MAX_BLOCKS) ? solution.block[block].cols
                                                                     : -1;
}

int abr_dpi_group_com_cols(void) { return solution_valid ? solution.com_cols : -1; }

void abr_dpi_group_com_col(int index, int *block, int *bit) {
  int ok = solution_valid && index >= 0 && index < solution.com_cols;
  *block = ok ? solution.com_block[index] : -1;
  *bit = ok ? solution.com_bit[index] : -1;
}

int abr_dpi_group_com_slot(int index) {
  int ok = solution_valid && index >= 0 && index < solution.com_cols;
  return ok ? solution.com_slot[index] : -1;
}

/* CHECK OF THE DESIGN'S ASSIGNMENT
 * The bench hands over the spares that the run enabled. The check takes them
 * against the free spares and the defective slots and against every listed
 * cell, not only the reduced map. */

void abr_dpi_group_got_clear(void) {
  memset(&got, 0, sizeof(got));
  got_slot_twice = 0;
}

void abr_dpi_group_got_glb(int row) {
  if (got.glb_rows < ABR_ALLOC_MAX_ROWS) got.glb_row[got.glb_rows] = row;
  got.glb_rows++;
}

void abr_dpi_group_got_row(int block, int row) {
  abr_alloc_local_t *part;
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS) return;
  part = &got.block[block];
  if (part->rows < ABR_ALLOC_MAX_ROWS) part->row[part->rows] = row;
  part->rows++;
}

void abr_dpi_group_got_col(int block, int bit) {
  abr_alloc_local_t *part;
  if (block < 0 || block >= ABR_FM_MAX_BLOCKS) return;
  part = &got.block[block];
  if (part->cols < ABR_ALLOC_MAX_COLS) part->col[part->cols] = bit;
  part->cols++;
}

void abr_dpi_group_got_com(int slot, int block, int bit) {
  int i;
  for (i = 0; i < got.com_cols && i < ABR_ALLOC_MAX_COLS; i++)
    if (got.com_slot[i] == slot) got_slot_twice = 1;
  if (got.com_cols < ABR_ALLOC_MAX_COLS) {
    got.com_slot[got.com_cols] = slot;
    got.com_block[got.com_cols] = block;
    got.com_bit[got.com_cols] = bit;
  }
  got.com_cols++;
}

/* Returns the number of listed cells that the spares leave uncovered, or a
 * negative rule violation: -1 more global rows than free, -2 more local rows
 * or columns in a block than free, -3 a common column in a slot that is not
 * free, -4 a slot twice, -5 a slot defective in the block it serves, -6 a
 * common column for a block outside 0 to 3. */
int abr_dpi_group_check(int glb_free, int com_free, int loc_rows, int loc_cols) {
  int i, k, block, missed = 0;
  if (got.glb_rows > glb_free) return -1;
  for (block = 0; block < ABR_FM_MAX_BLOCKS; block++)
    if (got.block[block].rows > loc_rows || got.block[block].cols > loc_cols) return -2;
  if (got.com_cols > ABR_ALLOC_MAX_COLS) return -3;
  for (k = 0; k < got.com_cols; k++) {
    if (got.com_slot[k] < 0 || got.com_slot[k] >= ABR_ALLOC_MAX_COLS ||
        !(free_slots(com_free) & (1 << got.com_slot[k])))
      return -3;
    if (got.com_block[k] < 0 || got.com_block[k] >= ABR_FM_MAX_BLOCKS) return -6;
  }
  if (got_slot_twice) return -4;
  for (k = 0; k < got.com_cols; k++)
    if (com_bad[got.com_block[k]] & (1 << got.com_slot[k])) return -5;

  for (i = 0; i < listed.count; i++) {
    const abr_alloc_local_t *part = &got.block[listed.block[i]];
    int covered = 0;
    for (k = 0; k < got.glb_rows; k++) covered |= got.glb_row[k] == listed.row[i];
    for (k = 0; k < part->rows; k++) covered |= part->row[k] == listed.row[i];
    for (k = 0; k < part->cols; k++) covered |= part->col[k] == listed.bit[i];
    for (k = 0; k < got.com_cols; k++)
      covered |= got.com_block[k] == listed.block[i] && got.com_bit[k] == listed.bit[i];
    missed += !covered;
  }
  return missed;
}

#ifdef __cplusplus
}
#endif
