#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abr_alloc.h"
#include "abr_faultmap.h"

#define MAX_DEPTH 16
#define ENTRY_COLS 3
#define COL_TABLE_DEPTH 8
#define TARGET_PERCENT 98.0

// BITMAP MODEL
// One local analyzer: D row entries of up to three column identifiers or a
// must-repair mark, and a column table with the count of bitmap rows that fail
// in each column. Must-repair rules are applied until nothing changes, so a
// record sees the effect of every earlier record.
typedef struct {
  int valid;
  int row;
  int must;
  int cols;
  int col[ENTRY_COLS];  // column table index
} entry_t;

typedef struct {
  int valid;
  int bit;
  int count;
  int must;
} column_t;

enum { VERDICT_OK = 0, VERDICT_FULL, VERDICT_COLUMNS, VERDICT_SPARES, VERDICT_SEARCH };

typedef struct {
  int depth;
  int rows_free;
  int cols_free;
  int must_rows;
  int must_cols;
  int verdict;
  entry_t entry[MAX_DEPTH];
  column_t column[COL_TABLE_DEPTH];
} bitmap_t;

static void bitmap_clear(bitmap_t *bm, int depth, int rows_free, int cols_free) {
  memset(bm, 0, sizeof(*bm));
  bm->depth = depth;
  bm->rows_free = rows_free;
  bm->cols_free = cols_free;
}

static entry_t *find_entry(bitmap_t *bm, int row) {
  int i;
  for (i = 0; i < bm->depth; i++) {
    if (bm->entry[i].valid && bm->entry[i].row == row) return &bm->entry[i];
  }
  return NULL;
}

static entry_t *new_entry(bitmap_t *bm, int row) {
  int i;
  for (i = 0; i < bm->depth; i++) {
    entry_t *entry = &bm->entry[i];
    if (entry->valid) continue;
    memset(entry, 0, sizeof(*entry));
    entry->valid = 1;
    entry->row = row;
    return entry;
  }
  bm->verdict = VERDICT_FULL;
  return NULL;
}

static int find_column(bitmap_t *bm, int bit) {
  int i;
  for (i = 0; i < COL_TABLE_DEPTH; i++) {
    if (bm->column[i].valid && bm->column[i].bit == bit) return i;
  }
  return -1;
}

static int new_column(bitmap_t *bm, int bit) {
  int i;
  for (i = 0; i < COL_TABLE_DEPTH; i++) {
    column_t *column = &bm->column[i];
    if (column->valid) continue;
    memset(column, 0, sizeof(*column));
    column->valid = 1;
    column->bit = bit;
    return i;
  }
  bm->verdict = VERDICT_COLUMNS;
  return -1;
}

static void drop_count(bitmap_t *bm, int index) {
  column_t *column = &bm->column[index];
  column->count--;
  if (column->count == 0 && !column->must) column->valid = 0;
}

static void mark_row(bitmap_t *bm, entry_t *entry) {
  int i;
  for (i = 0; i < entry->cols; i++) drop_count(bm, entry->col[i]);
  entry->cols = 0;
  entry->must = 1;
  bm->must_rows++;
}

static void mark_column(bitmap_t *bm, int index) {
  int i, k;
  bm->column[index].must = 1;
  bm->column[index].count = 0;
  bm->must_cols++;
  for (i = 0; i < bm->depth; i++) {
    entry_t *entry = &bm->entry[i];
    if (!entry->valid || entry->must) continue;
    for (k = 0; k < entry->cols; k++) {
      if (entry->col[k] != index) continue;
      entry->col[k] = entry->col[--entry->cols];
      break;
    }
    if (entry->cols == 0) entry->valid = 0;
  }
}

// Must-repair rules to a fixed point
static void settle(bitmap_t *bm) {
  int changed = 1;
  while (changed && bm->verdict == VERDICT_OK) {
    int rows_left = bm->rows_free - bm->must_rows;
    int cols_left = bm->cols_free - bm->must_cols;
    int limit = cols_left < ENTRY_COLS ? cols_left : ENTRY_COLS;
    int i;

    changed = 0;
    if (rows_left < 0 || cols_left < 0) {
      bm->verdict = VERDICT_SPARES;
      return;
    }
    for (i = 0; i < bm->depth && !changed; i++) {
      entry_t *entry = &bm->entry[i];
      if (entry->valid && !entry->must && entry->cols > limit) {
        mark_row(bm, entry);
        changed = 1;
      }
    }
    for (i = 0; i < COL_TABLE_DEPTH && !changed; i++) {
      column_t *column = &bm->column[i];
      if (column->valid && !column->must && column->count > rows_left) {
        mark_column(bm, i);
        changed = 1;
      }
    }
  }
}

static void bitmap_record(bitmap_t *bm, const abr_fm_rec_t *rec) {
  entry_t *entry;
  int bits[2];
  int num_bits = 0;
  int i, k;

  if (bm->verdict != VERDICT_OK) return;
  entry = find_entry(bm, rec->row);
  if (entry && entry->must) return;

  // Too many bits in one word
  if (rec->multi) {
    if (!entry) entry = new_entry(bm, rec->row);
    if (!entry) return;
    mark_row(bm, entry);
    settle(bm);
    return;
  }

  // Bits not yet on a must-repair column
  for (i = 0; i < 2; i++) {
    int bit = i ? rec->hi : rec->lo;
    int index = find_column(bm, bit);
    if (i && bit == rec->lo) continue;
    if (index >= 0 && bm->column[index].must) continue;
    bits[num_bits++] = bit;
  }
  if (num_bits == 0) return;

  if (!entry) entry = new_entry(bm, rec->row);
  if (!entry) return;
  for (i = 0; i < num_bits; i++) {
    int index = find_column(bm, bits[i]);
    int known = 0;

    if (index >= 0) {
      for (k = 0; k < entry->cols; k++) known |= entry->col[k] == index;
    }
    if (known) continue;

    // A fourth column cannot be stored, so the row is must-repair
    if (entry->cols == ENTRY_COLS) {
      mark_row(bm, entry);
      break;
    }
    if (index < 0) index = new_column(bm, bits[i]);
    if (index < 0) return;
    entry->col[entry->cols++] = index;
    bm->column[index].count++;
  }
  settle(bm);
}

// Local search over the stored entries
static int bitmap_search(const bitmap_t *bm) {
  int rows_left = bm->rows_free - bm->must_rows;
  int cols_left = bm->cols_free - bm->must_cols;
  int open[MAX_DEPTH];
  int num_open = 0;
  unsigned subset, limit;
  int i;

  if (bm->verdict != VERDICT_OK) return 0;
  for (i = 0; i < bm->depth; i++) {
    if (bm->entry[i].valid && !bm->entry[i].must) open[num_open++] = i;
  }
  limit = 1u << num_open;
  for (subset = 0; subset < limit; subset++) {
    unsigned used = 0;
    int picked = 0, needed = 0;

    for (i = 0; i < num_open; i++) {
      const entry_t *entry = &bm->entry[open[i]];
      int k;
      if (subset >> i & 1u) {
        picked++;
        continue;
      }
      for (k = 0; k < entry->cols; k++) used |= 1u << entry->col[k];
    }
    if (picked > rows_left) continue;
    for (i = 0; i < COL_TABLE_DEPTH; i++) needed += (int)(used >> i & 1u);
    if (needed <= cols_left) return 1;
  }
  return 0;
}

static int bitmap_repairs(const abr_fm_map_t *map, const abr_fm_case_t *item, int depth) {
  const abr_fm_geom_t *geom = abr_fm_geom(map->shape);
  abr_fm_rec_t rec[ABR_FM_MAX_RECS];
  bitmap_t bm;
  int num_recs, i;

  num_recs = abr_fm_records(map, 0, item->fast_col, item->complement, rec, ABR_FM_MAX_RECS);
  bitmap_clear(&bm, depth, geom->loc_rows, geom->loc_cols);
  for (i = 0; i < num_recs; i++) bitmap_record(&bm, &rec[i]);
  return bitmap_search(&bm);
}

// SWEEP
static double percent(int part, int whole) { return whole ? 100.0 * part / whole : 100.0; }

int main(int argc, char **argv) {
  int maps = argc > 1 ? atoi(argv[1]) : ABR_FM_SET_MAPS;
  int repaired[ABR_FM_SHAPES][MAX_DEPTH + 1];
  int exhaustive[ABR_FM_SHAPES];
  int chosen = 0;
  int shape, depth;

  printf("Bitmap-sizing sweep: %d clustered maps per shape, 1 to %d faulty cells,\n", maps,
         ABR_FM_SET_MAX_CELLS);
  printf("local spares only, target %.0f%% of the exhaustive repairs\n", TARGET_PERCENT);

  for (shape = 0; shape < ABR_FM_SHAPES; shape++) {
    const abr_fm_geom_t *geom = abr_fm_geom(shape);
    int smallest = 0;
    int index;

    memset(repaired[shape], 0, sizeof(repaired[shape]));
    exhaustive[shape] = 0;
    for (index = 0; index < maps; index++) {
      abr_fm_case_t item;
      abr_fm_map_t map;

      abr_fm_case(shape, index, &item);
      abr_fm_generate(&map, shape, 1, item.cells, item.seed);
      if (!abr_alloc_local(&map, 0, geom->loc_rows, geom->loc_cols, NULL)) continue;
      exhaustive[shape]++;
      for (depth = 1; depth <= MAX_DEPTH; depth++) {
        repaired[shape][depth] += bitmap_repairs(&map, &item, depth);
      }
    }

    printf("\n%s (%d x 4 x %d, %d spare rows, %d spare columns)\n", geom->name, geom->rows,
           geom->bits, geom->loc_rows, geom->loc_cols);
    printf("%6s %10s %11s %8s\n", "D", "bitmap", "exhaustive", "rate");
    for (depth = 1; depth <= MAX_DEPTH; depth++) {
      double rate = percent(repaired[shape][depth], exhaustive[shape]);
      printf("%6d %10d %11d %7.2f%%\n", depth, repaired[shape][depth], exhaustive[shape], rate);
      if (!smallest && rate >= TARGET_PERCENT) smallest = depth;
    }
    printf("%s: smallest D %d\n", geom->name, smallest);
  }

  // Smallest depth that meets the target on every shape at once
  for (depth = 1; depth <= MAX_DEPTH && !chosen; depth++) {
    int every = 1;
    for (shape = 0; shape < ABR_FM_SHAPES; shape++) {
      every &= percent(repaired[shape][depth], exhaustive[shape]) >= TARGET_PERCENT;
    }
    if (every) chosen = depth;
  }
  if (!chosen) {
    printf("\nno depth up to %d meets the target on every shape\n", MAX_DEPTH);
    return 1;
  }
  printf("\nchosen D %d\n", chosen);
  return 0;
}
