#include "abr_faultmap.h"

#include <stdlib.h>

// SHAPES
static const abr_fm_geom_t geom_table[ABR_FM_SHAPES] = {
    {"tag", 512, 80, 516, 2, 1, 2, 2, 0},
    {"dbuf", 128, 144, 130, 2, 2, 0, 0, 32},
    {"trk", 64, 96, 66, 2, 2, 0, 0, 40},
};

const abr_fm_geom_t *abr_fm_geom(int shape) {
  if (shape < 0 || shape >= ABR_FM_SHAPES) return NULL;
  return &geom_table[shape];
}

// RANDOM SOURCE
typedef struct {
  uint64_t state;
} fm_rng_t;

static uint64_t rng_next(fm_rng_t *rng) {
  uint64_t z = (rng->state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static int rng_below(fm_rng_t *rng, int limit) {
  return (int)(rng_next(rng) % (uint64_t)limit);
}

static double rng_unit(fm_rng_t *rng) {
  return (double)(rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

// CLUSTERING
// Polya-Eggenberger urns over word lines and bit lines. Every line starts with
// weight one and every placed fault adds ROW_GAIN (BIT_GAIN) times the line
// count to its own word line (bit line), so after n faults the next one lands
// on an earlier fault's word line with probability n*ROW_GAIN/(1+n*ROW_GAIN),
// and likewise for bit lines. A fault that reuses a word line keeps that
// fault's column select and block with probability WORD_KEEP. A fault that
// reuses a bit line stays in that fault's block.
#define ROW_GAIN 0.35
#define BIT_GAIN 0.35
#define WORD_KEEP 0.5

static int same_cell(const abr_fm_cell_t *a, const abr_fm_cell_t *b) {
  return a->block == b->block && a->row == b->row && a->col == b->col && a->bit == b->bit;
}

void abr_fm_generate(abr_fm_map_t *map, int shape, int blocks, int cells, uint32_t seed) {
  const abr_fm_geom_t *geom = abr_fm_geom(shape);
  fm_rng_t rng;
  int n;

  if (cells > ABR_FM_MAX_CELLS) cells = ABR_FM_MAX_CELLS;
  if (blocks < 1) blocks = 1;
  if (blocks > ABR_FM_MAX_BLOCKS) blocks = ABR_FM_MAX_BLOCKS;
  rng.state = ((uint64_t)seed << 8) ^ (uint64_t)(shape * 131 + blocks) ^ 0x2545f4914f6cdd1dull;
  map->shape = shape;
  map->blocks = blocks;
  map->count = 0;

  for (n = 0; n < cells; n++) {
    abr_fm_cell_t cell;
    int tries;

    for (tries = 0;; tries++) {
      double row_reuse = n * ROW_GAIN / (1.0 + n * ROW_GAIN);
      double bit_reuse = n * BIT_GAIN / (1.0 + n * BIT_GAIN);
      const abr_fm_cell_t *row_parent = NULL;
      const abr_fm_cell_t *bit_parent = NULL;
      int duplicate = 0;
      int k;

      // Fall back to fresh lines when the urns keep drawing taken cells
      if (n > 0 && rng_unit(&rng) < row_reuse && tries < 64)
        row_parent = &map->cell[rng_below(&rng, n)];
      if (n > 0 && rng_unit(&rng) < bit_reuse && tries < 64)
        bit_parent = &map->cell[rng_below(&rng, n)];

      cell.row = row_parent ? row_parent->row : rng_below(&rng, geom->rows);
      cell.bit = bit_parent ? bit_parent->bit : rng_below(&rng, geom->bits);
      cell.block = rng_below(&rng, blocks);
      cell.col = rng_below(&rng, 4);
      if (row_parent && rng_unit(&rng) < WORD_KEEP) {
        cell.block = row_parent->block;
        cell.col = row_parent->col;
      }
      if (bit_parent) {
        cell.block = bit_parent->block;
        if (!row_parent && rng_unit(&rng) < WORD_KEEP) cell.col = bit_parent->col;
      }
      cell.stuck = rng_below(&rng, 2);

      for (k = 0; k < n; k++) duplicate |= same_cell(&cell, &map->cell[k]);
      if (!duplicate) break;
    }
    map->cell[n] = cell;
    map->count = n + 1;
  }
}

void abr_fm_case(int set, int index, abr_fm_case_t *item) {
  item->seed = (uint32_t)(set * 100000 + index + 1);
  item->cells = 1 + index % ABR_FM_SET_MAX_CELLS;
  item->fast_col = (index / ABR_FM_SET_MAX_CELLS) & 1;
  item->complement = (index / (2 * ABR_FM_SET_MAX_CELLS)) & 1;
}

// MARCH C- READS
// Read elements of March C- after the initial write: direction and the value
// each read expects under the solid background.
static const struct {
  int down;
  int expect;
} read_elems[ABR_FM_READ_ELEMS] = {{0, 0}, {0, 1}, {1, 0}, {1, 1}, {0, 0}};

typedef struct {
  long order;
  abr_fm_rec_t rec;
} fm_slot_t;

static int slot_compare(const void *a, const void *b) {
  long x = ((const fm_slot_t *)a)->order;
  long y = ((const fm_slot_t *)b)->order;
  return (x > y) - (x < y);
}

// Position of a word in the up sequence of a test pass
static long word_order(int rows, int row, int col, int fast_col, int complement) {
  long words = 4L * rows;
  long addr = fast_col ? 4L * row + col : (long)col * rows + row;

  if (!complement) return addr;
  if (addr < words / 2) return 2 * addr;
  return 2 * (words - 1 - addr) + 1;
}

int abr_fm_records(const abr_fm_map_t *map, int block, int fast_col, int complement,
                   abr_fm_rec_t *rec, int max) {
  const abr_fm_geom_t *geom = abr_fm_geom(map->shape);
  fm_slot_t slot[ABR_FM_MAX_CELLS];
  int total = 0;
  int elem;

  for (elem = 0; elem < ABR_FM_READ_ELEMS; elem++) {
    int used = 0;
    int i, k;

    // Failing bits of each word in this element
    for (i = 0; i < map->count; i++) {
      const abr_fm_cell_t *cell = &map->cell[i];

      if (cell->block != block || cell->stuck == read_elems[elem].expect) continue;
      for (k = 0; k < used; k++) {
        if (slot[k].rec.row == cell->row && slot[k].rec.col == cell->col) break;
      }
      if (k == used) {
        slot[used].rec.row = cell->row;
        slot[used].rec.col = cell->col;
        slot[used].rec.lo = cell->bit;
        slot[used].rec.hi = cell->bit;
        slot[used].rec.multi = 0;
        slot[used].order = word_order(geom->phys_rows, cell->row, cell->col, fast_col, complement);
        used++;
        continue;
      }
      if (cell->bit < slot[k].rec.lo) slot[k].rec.lo = cell->bit;
      if (cell->bit > slot[k].rec.hi) slot[k].rec.hi = cell->bit;
    }

    // More than two failing bits sets multi
    for (k = 0; k < used; k++) {
      int count = 0;
      for (i = 0; i < map->count; i++) {
        const abr_fm_cell_t *cell = &map->cell[i];
        if (cell->block == block && cell->stuck != read_elems[elem].expect &&
            cell->row == slot[k].rec.row && cell->col == slot[k].rec.col)
          count++;
      }
      slot[k].rec.multi = count > 2;
    }

    qsort(slot, (size_t)used, sizeof(slot[0]), slot_compare);
    for (k = 0; k < used; k++) {
      int pick = read_elems[elem].down ? used - 1 - k : k;
      if (total < max) rec[total] = slot[pick].rec;
      total++;
    }
  }
  return total;
}
