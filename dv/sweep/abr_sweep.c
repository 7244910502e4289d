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

enum { VERDICT_OK = 0, VERDICT_FULL, VERDICT_COLUMNS, VERDICT_SPARES };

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

  // A column that this new row pushes past the spare rows folds first
  if (!entry) {
    int rows_left = bm->rows_free - bm->must_rows;
    int kept = 0;
    for (i = 0; i < num_bits; i++) {
      int index = find_column(bm, bits[i]);
      int count = index >= 0 ? bm->column[index].count : 0;
      if (count + 1 <= rows_left) {
        bits[kept++] = bits[i];
        continue;
      }
      if (index < 0) index = new_column(bm, bits[i]);
      if (index < 0) return;
      mark_column(bm, index);
    }
    num_bits = kept;
    settle(bm);
    if (bm->verdict != VERDICT_OK || num_bits == 0) return;
    entry = new_entry(bm, rec->row);
    if (!entry) return;
  }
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

// SEARCH
// Fewest columns left for column spares when at most `rows` spare rows are
// placed on the entries and the word lines in `skip` are covered already.
// Returns -1 when the must-repair rows alone need more than `rows`.
static int count_bits(unsigned value) {
  int count = 0;
  for (; value; value &= value - 1) count++;
  return count;
}

static int fewest_walk(const unsigned *cols, int num_open, int index, int rows, unsigned kept) {
  int best, value;
  if (index == num_open) return count_bits(kept);
  best = fewest_walk(cols, num_open, index + 1, rows, kept | cols[index]);
  if (rows > 0) {
    value = fewest_walk(cols, num_open, index + 1, rows - 1, kept);
    if (value < best) best = value;
  }
  return best;
}

static int fewest_columns(const bitmap_t *bm, int rows, const int *skip, int num_skip) {
  unsigned cols[MAX_DEPTH];
  int num_open = 0, musts = 0;
  int i, k;

  for (i = 0; i < bm->depth; i++) {
    const entry_t *entry = &bm->entry[i];
    int skipped = 0;
    if (!entry->valid) continue;
    for (k = 0; k < num_skip; k++) skipped |= skip[k] == entry->row;
    if (skipped) continue;
    if (entry->must) {
      musts++;
      continue;
    }
    cols[num_open] = 0;
    for (k = 0; k < entry->cols; k++) cols[num_open] |= 1u << entry->col[k];
    num_open++;
  }
  if (musts > rows) return -1;
  return bm->must_cols + fewest_walk(cols, num_open, 0, rows - musts, 0u);
}

// LOCAL-ONLY SHAPES
static int local_repairs(const abr_fm_map_t *map, const abr_fm_case_t *item, int depth) {
  const abr_fm_geom_t *geom = abr_fm_geom(map->shape);
  abr_fm_rec_t rec[ABR_FM_MAX_RECS];
  bitmap_t bm;
  int num_recs, need, i;

  num_recs = abr_fm_records(map, 0, item->fast_col, item->complement, rec, ABR_FM_MAX_RECS);
  bitmap_clear(&bm, depth, geom->loc_rows, geom->loc_cols);
  for (i = 0; i < num_recs; i++) bitmap_record(&bm, &rec[i]);
  if (bm.verdict != VERDICT_OK) return 0;
  need = fewest_columns(&bm, geom->loc_rows, NULL, 0);
  return need >= 0 && need <= geom->loc_cols;
}

// TAG GROUPS
// Each block's analyzer counts every spare that could serve it: its local
// rows and the global rows, its local column and the common columns. Global
// rows go to word lines stored in two or more blocks, and a global row left
// over serves one extra row of a single block.
static int group_repairs(const abr_fm_map_t *map, const abr_fm_case_t *item, int depth) {
  const abr_fm_geom_t *geom = abr_fm_geom(ABR_FM_TAG);
  bitmap_t bm[ABR_FM_MAX_BLOCKS];
  int lines[ABR_FM_MAX_BLOCKS * MAX_DEPTH];
  int num_lines = 0;
  int block, first, second, i, k;

  for (block = 0; block < map->blocks; block++) {
    abr_fm_rec_t rec[ABR_FM_MAX_RECS];
    int num_recs = abr_fm_records(map, block, item->fast_col, item->complement, rec,
                                  ABR_FM_MAX_RECS);
    bitmap_clear(&bm[block], depth, geom->loc_rows + geom->glb_rows,
                 geom->loc_cols + geom->com_cols);
    for (i = 0; i < num_recs; i++) bitmap_record(&bm[block], &rec[i]);
    if (bm[block].verdict != VERDICT_OK) return 0;
  }

  // Word lines stored in two or more blocks
  for (block = 0; block < map->blocks; block++) {
    for (i = 0; i < depth; i++) {
      const entry_t *entry = &bm[block].entry[i];
      int seen = 0, others = 0, other;
      if (!entry->valid) continue;
      for (k = 0; k < num_lines; k++) seen |= lines[k] == entry->row;
      for (other = block + 1; other < map->blocks; other++) {
        for (k = 0; k < depth; k++) {
          others |= bm[other].entry[k].valid && bm[other].entry[k].row == entry->row;
        }
      }
      if (!seen && others) lines[num_lines++] = entry->row;
    }
  }

  // Global choices: none, one line, two lines
  for (first = -1; first < num_lines; first++) {
    for (second = first; second < num_lines; second++) {
      int glb[2];
      int num_glb = 0;
      int need[ABR_FM_MAX_BLOCKS][3];
      int spare, extra[ABR_FM_MAX_BLOCKS];

      if (first < 0 && second >= 0) break;
      if (first >= 0) glb[num_glb++] = lines[first];
      if (second > first) glb[num_glb++] = lines[second];
      spare = geom->glb_rows - num_glb;

      for (block = 0; block < map->blocks; block++) {
        int more;
        for (more = 0; more <= spare; more++) {
          int cols = fewest_columns(&bm[block], geom->loc_rows + more, glb, num_glb);
          need[block][more] = cols < 0 ? 99 : (cols > geom->loc_cols ? cols - geom->loc_cols : 0);
        }
      }

      // Extra rows per block within the left-over global rows
      memset(extra, 0, sizeof(extra));
      for (;;) {
        int rows_used = 0, common = 0;
        for (block = 0; block < map->blocks; block++) {
          rows_used += extra[block];
          common += need[block][extra[block]];
        }
        if (rows_used <= spare && common <= geom->com_cols) return 1;
        block = 0;
        while (block < map->blocks && extra[block] == spare) extra[block++] = 0;
        if (block == map->blocks) break;
        extra[block]++;
      }
    }
  }
  return 0;
}

// SWEEP
enum { SET_TAG, SET_DBUF, SET_TRK, SET_GROUP, SETS };

static double percent(int part, int whole) { return whole ? 100.0 * part / whole : 100.0; }

int main(int argc, char **argv) {
  static const char *const titles[SETS] = {
      "tag bank, local spares only (2 rows, 1 column)",
      "data buffer (2 rows, 2 columns)",
      "tracker (2 rows, 2 columns)",
      "tag group, 4 blocks (2 local rows and 1 local column each, 2 global rows, 2 common columns)",
  };
  int maps = argc > 1 ? atoi(argv[1]) : ABR_FM_SET_MAPS;
  int repaired[SETS][MAX_DEPTH + 1];
  int exhaustive[SETS];
  int chosen = 0;
  int set, depth;

  printf("Bitmap-sizing sweep: %d clustered maps per shape, 1 to %d faulty cells,\n", maps,
         ABR_FM_SET_MAX_CELLS);
  printf("target %.0f%% of the exhaustive repairs\n", TARGET_PERCENT);

  for (set = 0; set < SETS; set++) {
    const abr_fm_geom_t *geom = abr_fm_geom(set == SET_GROUP ? ABR_FM_TAG : set);
    int smallest = 0;
    int index;

    memset(repaired[set], 0, sizeof(repaired[set]));
    exhaustive[set] = 0;
    for (index = 0; index < maps; index++) {
      abr_fm_case_t item;
      abr_fm_map_t map;
      int fixable;

      abr_fm_case(set == SET_GROUP ? ABR_FM_SET_TAG_GROUP : set, index, &item);
      if (set == SET_GROUP) {
        abr_fm_generate(&map, ABR_FM_TAG, ABR_FM_MAX_BLOCKS, item.cells, item.seed);
        fixable = abr_alloc_group(&map, geom->glb_rows, geom->com_cols, geom->loc_rows,
                                  geom->loc_cols, NULL);
      } else {
        abr_fm_generate(&map, set, 1, item.cells, item.seed);
        fixable = abr_alloc_local(&map, 0, geom->loc_rows, geom->loc_cols, NULL);
      }
      if (!fixable) continue;
      exhaustive[set]++;
      for (depth = 1; depth <= MAX_DEPTH; depth++) {
        repaired[set][depth] += set == SET_GROUP ? group_repairs(&map, &item, depth)
                                                 : local_repairs(&map, &item, depth);
      }
    }

    printf("\n%s\n", titles[set]);
    printf("%6s %10s %11s %8s\n", "D", "bitmap", "exhaustive", "rate");
    for (depth = 1; depth <= MAX_DEPTH; depth++) {
      double rate = percent(repaired[set][depth], exhaustive[set]);
      printf("%6d %10d %11d %7.2f%%\n", depth, repaired[set][depth], exhaustive[set], rate);
      if (!smallest && rate >= TARGET_PERCENT) smallest = depth;
    }
    printf("smallest D %d\n", smallest);
  }

  // Smallest depth that meets the target on every shape at once
  for (depth = 1; depth <= MAX_DEPTH && !chosen; depth++) {
    int every = 1;
    for (set = 0; set < SETS; set++) {
      every &= percent(repaired[set][depth], exhaustive[set]) >= TARGET_PERCENT;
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
