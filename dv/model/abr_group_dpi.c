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

void abr_dpi_group_clear(void) {
  listed.count = 0;
  solution_valid = 0;
  memset(&solution, 0, sizeof(solution));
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

  solution_valid = 0;
  memset(&solution, 0, sizeof(solution));
  if (reduce(loc_cols + com_free + 1, loc_rows + glb_free + 1, &map) < 0) return -1;
  found = abr_alloc_group(&map, glb_free, com_free, loc_rows, loc_cols, &solution);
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

#ifdef __cplusplus
}
#endif
