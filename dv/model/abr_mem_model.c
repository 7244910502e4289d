#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abr_model.h"

/* GEOMETRY */

static const abr_geom_t tag_geom = {ABR_SHAPE_TAG, 512, 80, 516, 83, 2, 1, 2, 2};
static const abr_geom_t dbuf_geom = {ABR_SHAPE_DBUF, 128, 144, 130, 146, 2, 2, 0, 0};
static const abr_geom_t trk_geom = {ABR_SHAPE_TRK, 64, 96, 66, 98, 2, 2, 0, 0};

const abr_geom_t *abr_mem_geom(int mem) {
  if (mem < 0 || mem >= ABR_NUM_MEMS) return NULL;
  if (mem < 32) return &tag_geom;
  if (mem < 40) return &dbuf_geom;
  return &trk_geom;
}

/* STORAGE */

static abr_mem_t *mems[ABR_NUM_MEMS];
static int supply_level = ABR_LEVEL_NOMINAL;
static int bad_accesses;
static long long access_counts[ABR_NUM_MEMS];

static size_t cell_count(const abr_geom_t *geom) {
  return (size_t)geom->phys_rows * ABR_COL_MUX * (size_t)geom->phys_bits;
}

static size_t cell_index(const abr_mem_t *mem, int row, int col, int bit) {
  return ((size_t)row * ABR_COL_MUX + (size_t)col) * (size_t)mem->geom->phys_bits + (size_t)bit;
}

static uint64_t next_random(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void fill_cells(abr_mem_t *mem, int mode, int seed) {
  size_t count = cell_count(mem->geom);
  uint64_t state = ((uint64_t)(uint32_t)seed << 8) ^ (uint64_t)mem->id;
  uint64_t bits = 0;
  size_t i;

  for (i = 0; i < count; i++) {
    if (mode == 0) {
      mem->cells[i] = 0;
    } else if (mode == 1) {
      mem->cells[i] = 1;
    } else {
      if ((i & 63) == 0) bits = next_random(&state);
      mem->cells[i] = (uint8_t)((bits >> (i & 63)) & 1);
    }
  }
}

abr_mem_t *abr_mem_get(int id) {
  abr_mem_t *mem;

  if (id < 0 || id >= ABR_NUM_MEMS) return NULL;
  if (mems[id]) return mems[id];
  mem = (abr_mem_t *)calloc(1, sizeof(abr_mem_t));
  mem->id = id;
  mem->geom = abr_mem_geom(id);
  mem->cells = (uint8_t *)malloc(cell_count(mem->geom));
  mem->level = supply_level;
  fill_cells(mem, 2, 1);
  mems[id] = mem;
  return mem;
}

void abr_mem_copy(abr_mem_t *dst, const abr_mem_t *src) {
  uint8_t *cells = dst->cells;
  size_t count = cell_count(src->geom);

  if (cells == NULL || dst->geom == NULL || cell_count(dst->geom) != count)
    cells = (uint8_t *)realloc(cells, count);
  *dst = *src;
  dst->cells = cells;
  memcpy(dst->cells, src->cells, count);
}

void abr_mem_free(abr_mem_t *mem) {
  free(mem->cells);
  mem->cells = NULL;
}

/* CELL HELPERS */

static int cell_valid(const abr_mem_t *mem, int row, int col, int bit) {
  return row >= 0 && row < mem->geom->phys_rows && col >= 0 && col < ABR_COL_MUX && bit >= 0 &&
         bit < mem->geom->phys_bits;
}

static uint8_t *cell_at(abr_mem_t *mem, abr_cell_t cell) {
  return &mem->cells[cell_index(mem, cell.row, cell.col, cell.bit)];
}

static int same_cell(abr_cell_t a, abr_cell_t b) {
  return a.row == b.row && a.col == b.col && a.bit == b.bit;
}

/* Stuck cells win over every write and coupling */
static void enforce_stuck(abr_mem_t *mem, abr_cell_t cell) {
  int i;

  for (i = 0; i < mem->num_faults; i++) {
    const abr_fault_t *fault = &mem->faults[i];
    if (fault->kind == ABR_FAULT_STUCK && same_cell(fault->victim, cell))
      *cell_at(mem, cell) = (uint8_t)fault->value;
  }
}

static void enforce_state_coupling(abr_mem_t *mem) {
  int i;

  for (i = 0; i < mem->num_faults; i++) {
    const abr_fault_t *fault = &mem->faults[i];
    if (fault->kind != ABR_FAULT_CF_ST) continue;
    if (*cell_at(mem, fault->aggressor) == fault->trigger) {
      *cell_at(mem, fault->victim) = (uint8_t)fault->value;
      enforce_stuck(mem, fault->victim);
    }
  }
}

/* ADDRESS DECODE */

enum { MAX_SELECT = 8 };

static int select_add(int *set, int count, int value) {
  int i;

  for (i = 0; i < count; i++)
    if (set[i] == value) return count;
  if (count < MAX_SELECT) set[count++] = value;
  return count;
}

static int select_remove(int *set, int count, int value) {
  int i, out = 0;

  for (i = 0; i < count; i++)
    if (set[i] != value) set[out++] = set[i];
  return out;
}

/* Returns the number of selected lines; *fill is the read value of an empty set */
static int decode(const abr_mem_t *mem, int address, int col_select, int *set, int *fill) {
  abr_fault_kind_t also = col_select ? ABR_FAULT_COL_ALSO : ABR_FAULT_ROW_ALSO;
  abr_fault_kind_t instead = col_select ? ABR_FAULT_COL_INSTEAD : ABR_FAULT_ROW_INSTEAD;
  abr_fault_kind_t none = col_select ? ABR_FAULT_COL_NONE : ABR_FAULT_ROW_NONE;
  int count = 1;
  int i;

  set[0] = address;
  for (i = 0; i < mem->num_faults; i++) {
    const abr_fault_t *fault = &mem->faults[i];
    if (fault->from != address) continue;
    if (fault->kind == also) {
      count = select_add(set, count, fault->to);
    } else if (fault->kind == instead) {
      count = select_remove(set, count, address);
      count = select_add(set, count, fault->to);
    } else if (fault->kind == none) {
      count = 0;
      *fill = fault->value;
    }
  }
  return count;
}

/* WORD ACCESS */

void abr_mem_write(abr_mem_t *mem, int row, int col, const uint8_t *data) {
  int bits = mem->geom->phys_bits;
  int rows[MAX_SELECT], cols[MAX_SELECT];
  uint8_t old[MAX_SELECT * MAX_SELECT][ABR_MAX_PHYS_BITS];
  int fill = 0;
  int num_rows = decode(mem, row, 0, rows, &fill);
  int num_cols = decode(mem, col, 1, cols, &fill);
  int r, c, i;

  /* plain write */
  for (r = 0; r < num_rows; r++) {
    for (c = 0; c < num_cols; c++) {
      uint8_t *word = &mem->cells[cell_index(mem, rows[r], cols[c], 0)];
      memcpy(old[r * MAX_SELECT + c], word, (size_t)bits);
      memcpy(word, data, (size_t)bits);
    }
  }

  /* cell faults of the written cells */
  for (i = 0; i < mem->num_faults; i++) {
    const abr_fault_t *fault = &mem->faults[i];
    if (fault->kind != ABR_FAULT_STUCK && fault->kind != ABR_FAULT_TRANSITION) continue;
    for (r = 0; r < num_rows; r++) {
      for (c = 0; c < num_cols; c++) {
        uint8_t *cell;
        uint8_t before;
        if (fault->victim.row != rows[r] || fault->victim.col != cols[c]) continue;
        cell = cell_at(mem, fault->victim);
        before = old[r * MAX_SELECT + c][fault->victim.bit];
        if (fault->kind == ABR_FAULT_STUCK) {
          *cell = (uint8_t)fault->value;
        } else if (fault->trigger && before == 0 && *cell == 1) {
          *cell = 0;
        } else if (!fault->trigger && before == 1 && *cell == 0) {
          *cell = 1;
        }
      }
    }
  }

  /* transition coupling from written aggressors */
  for (i = 0; i < mem->num_faults; i++) {
    const abr_fault_t *fault = &mem->faults[i];
    if (fault->kind != ABR_FAULT_CF_INV && fault->kind != ABR_FAULT_CF_ID) continue;
    for (r = 0; r < num_rows; r++) {
      for (c = 0; c < num_cols; c++) {
        uint8_t before, after;
        if (fault->aggressor.row != rows[r] || fault->aggressor.col != cols[c]) continue;
        before = old[r * MAX_SELECT + c][fault->aggressor.bit];
        after = *cell_at(mem, fault->aggressor);
        if (before == after || after != fault->trigger) continue;
        if (fault->kind == ABR_FAULT_CF_INV)
          *cell_at(mem, fault->victim) ^= 1;
        else
          *cell_at(mem, fault->victim) = (uint8_t)fault->value;
        enforce_stuck(mem, fault->victim);
      }
    }
  }

  enforce_state_coupling(mem);
}

/* Stored word as the sense amplifiers see it, weak cells below their threshold applied */
static void sense_word(const abr_mem_t *mem, int row, int col, uint8_t *word) {
  int i;

  memcpy(word, &mem->cells[cell_index(mem, row, col, 0)], (size_t)mem->geom->phys_bits);
  for (i = 0; i < mem->num_faults; i++) {
    const abr_fault_t *fault = &mem->faults[i];
    if (fault->kind == ABR_FAULT_WEAK && fault->victim.row == row && fault->victim.col == col &&
        mem->level < fault->threshold)
      word[fault->victim.bit] = (uint8_t)fault->value;
  }
}

void abr_mem_read(const abr_mem_t *mem, int row, int col, uint8_t *data) {
  int bits = mem->geom->phys_bits;
  int rows[MAX_SELECT], cols[MAX_SELECT];
  uint8_t word[ABR_MAX_PHYS_BITS];
  int fill = 0;
  int num_rows = decode(mem, row, 0, rows, &fill);
  int num_cols = decode(mem, col, 1, cols, &fill);
  int r, c, k;

  if (num_rows == 0 || num_cols == 0) {
    memset(data, fill, (size_t)bits);
  } else {
    sense_word(mem, rows[0], cols[0], data);
    for (r = 0; r < num_rows; r++) {
      for (c = 0; c < num_cols; c++) {
        sense_word(mem, rows[r], cols[c], word);
        for (k = 0; k < bits; k++)
          data[k] = mem->wired_or ? (data[k] | word[k]) : (data[k] & word[k]);
      }
    }
  }

  /* stuck outputs */
  for (k = 0; k < mem->num_faults; k++)
    if (mem->faults[k].kind == ABR_FAULT_IO_STUCK)
      data[mem->faults[k].victim.bit] = (uint8_t)mem->faults[k].value;
}

/* DPI: ARRAY ACCESS */

void abr_dpi_write(int id, int row, int col, const svBitVecVal *data) {
  abr_mem_t *mem = abr_mem_get(id);
  uint8_t word[ABR_MAX_PHYS_BITS];
  int k;

  if (mem == NULL || row < 0 || row >= mem->geom->phys_rows || col < 0 || col >= ABR_COL_MUX) {
    bad_accesses++;
    return;
  }
  access_counts[id]++;
  for (k = 0; k < mem->geom->phys_bits; k++) word[k] = (uint8_t)((data[k / 32] >> (k % 32)) & 1);
  abr_mem_write(mem, row, col, word);
}

void abr_dpi_read(int id, int row, int col, svBitVecVal *data) {
  abr_mem_t *mem = abr_mem_get(id);
  uint8_t word[ABR_MAX_PHYS_BITS];
  int k;

  memset(data, 0, sizeof(svBitVecVal) * ABR_DATA_WORDS);
  if (mem == NULL || row < 0 || row >= mem->geom->phys_rows || col < 0 || col >= ABR_COL_MUX) {
    bad_accesses++;
    return;
  }
  access_counts[id]++;
  abr_mem_read(mem, row, col, word);
  for (k = 0; k < mem->geom->phys_bits; k++)
    if (word[k]) data[k / 32] |= (svBitVecVal)1 << (k % 32);
}

int abr_dpi_bad_accesses(void) { return bad_accesses; }

long long abr_dpi_access_count(int mem) {
  return (mem >= 0 && mem < ABR_NUM_MEMS) ? access_counts[mem] : 0;
}

/* DPI: CONTENTS */

void abr_dpi_mem_fill(int id, int mode, int seed) {
  int i;

  if (id < 0) {
    for (i = 0; i < ABR_NUM_MEMS; i++) abr_dpi_mem_fill(i, mode, seed);
    return;
  }
  if (abr_mem_get(id) == NULL) return;
  fill_cells(mems[id], mode, seed);
  for (i = 0; i < mems[id]->num_faults; i++)
    if (mems[id]->faults[i].kind == ABR_FAULT_STUCK) enforce_stuck(mems[id], mems[id]->faults[i].victim);
  enforce_state_coupling(mems[id]);
}

int abr_dpi_peek(int id, int row, int col, int bit) {
  abr_mem_t *mem = abr_mem_get(id);
  if (mem == NULL || !cell_valid(mem, row, col, bit)) return -1;
  return mem->cells[cell_index(mem, row, col, bit)];
}

void abr_dpi_poke(int id, int row, int col, int bit, int value) {
  abr_mem_t *mem = abr_mem_get(id);
  abr_cell_t cell;

  if (mem == NULL || !cell_valid(mem, row, col, bit)) return;
  cell.row = row;
  cell.col = col;
  cell.bit = bit;
  *cell_at(mem, cell) = (uint8_t)(value & 1);
  enforce_stuck(mem, cell);
  enforce_state_coupling(mem);
}

void abr_dpi_mem_read_mode(int id, int wired_or) {
  abr_mem_t *mem = abr_mem_get(id);
  if (mem) mem->wired_or = wired_or ? 1 : 0;
}

/* DPI: FAULT INJECTION */

void abr_dpi_fault_clear(int id) {
  int i;

  if (id < 0) {
    for (i = 0; i < ABR_NUM_MEMS; i++) abr_dpi_fault_clear(i);
    return;
  }
  if (abr_mem_get(id)) mems[id]->num_faults = 0;
}

int abr_dpi_fault_count(int id) {
  abr_mem_t *mem = abr_mem_get(id);
  return mem ? mem->num_faults : -1;
}

static abr_fault_t *new_fault(abr_mem_t *mem, abr_fault_kind_t kind) {
  abr_fault_t *fault;

  if (mem == NULL || mem->num_faults >= ABR_MAX_FAULTS) return NULL;
  fault = &mem->faults[mem->num_faults++];
  memset(fault, 0, sizeof(*fault));
  fault->kind = kind;
  fault->from = -1;
  fault->to = -1;
  return fault;
}

static abr_cell_t make_cell(int row, int col, int bit) {
  abr_cell_t cell;
  cell.row = row;
  cell.col = col;
  cell.bit = bit;
  return cell;
}

int abr_dpi_fault_stuck(int id, int row, int col, int bit, int value) {
  abr_mem_t *mem = abr_mem_get(id);
  abr_fault_t *fault;

  if (mem == NULL || !cell_valid(mem, row, col, bit)) return -1;
  if ((fault = new_fault(mem, ABR_FAULT_STUCK)) == NULL) return -1;
  fault->victim = make_cell(row, col, bit);
  fault->value = value & 1;
  enforce_stuck(mem, fault->victim);
  return 0;
}

int abr_dpi_fault_transition(int id, int row, int col, int bit, int rising) {
  abr_mem_t *mem = abr_mem_get(id);
  abr_fault_t *fault;

  if (mem == NULL || !cell_valid(mem, row, col, bit)) return -1;
  if ((fault = new_fault(mem, ABR_FAULT_TRANSITION)) == NULL) return -1;
  fault->victim = make_cell(row, col, bit);
  fault->trigger = rising ? 1 : 0;
  return 0;
}

int abr_dpi_fault_coupling(int id, int kind, int aggr_row, int aggr_col, int aggr_bit, int trigger,
                           int vict_row, int vict_col, int vict_bit, int value) {
  static const abr_fault_kind_t kinds[3] = {ABR_FAULT_CF_INV, ABR_FAULT_CF_ID, ABR_FAULT_CF_ST};
  abr_mem_t *mem = abr_mem_get(id);
  abr_fault_t *fault;

  if (mem == NULL || kind < 0 || kind > 2) return -1;
  if (!cell_valid(mem, aggr_row, aggr_col, aggr_bit) || !cell_valid(mem, vict_row, vict_col, vict_bit))
    return -1;
  if (aggr_row == vict_row && aggr_col == vict_col && aggr_bit == vict_bit) return -1;
  if ((fault = new_fault(mem, kinds[kind])) == NULL) return -1;
  fault->aggressor = make_cell(aggr_row, aggr_col, aggr_bit);
  fault->victim = make_cell(vict_row, vict_col, vict_bit);
  fault->trigger = trigger & 1;
  fault->value = value & 1;
  enforce_state_coupling(mem);
  return 0;
}

int abr_dpi_fault_decoder(int id, int col_select, int kind, int from, int to, int value) {
  static const abr_fault_kind_t row_kinds[3] = {ABR_FAULT_ROW_ALSO, ABR_FAULT_ROW_INSTEAD,
                                                ABR_FAULT_ROW_NONE};
  static const abr_fault_kind_t col_kinds[3] = {ABR_FAULT_COL_ALSO, ABR_FAULT_COL_INSTEAD,
                                                ABR_FAULT_COL_NONE};
  abr_mem_t *mem = abr_mem_get(id);
  abr_fault_t *fault;
  int limit;

  if (mem == NULL || kind < 0 || kind > 2) return -1;
  limit = col_select ? ABR_COL_MUX : mem->geom->phys_rows;
  if (from < 0 || from >= limit) return -1;
  if (kind != 2 && (to < 0 || to >= limit || to == from)) return -1;
  if ((fault = new_fault(mem, col_select ? col_kinds[kind] : row_kinds[kind])) == NULL) return -1;
  fault->from = from;
  fault->to = kind == 2 ? -1 : to;
  fault->value = value & 1;
  return 0;
}

int abr_dpi_fault_io_stuck(int id, int bit, int value) {
  abr_mem_t *mem = abr_mem_get(id);
  abr_fault_t *fault;

  if (mem == NULL || bit < 0 || bit >= mem->geom->phys_bits) return -1;
  if ((fault = new_fault(mem, ABR_FAULT_IO_STUCK)) == NULL) return -1;
  fault->victim = make_cell(0, 0, bit);
  fault->value = value & 1;
  return 0;
}

int abr_dpi_fault_weak(int id, int row, int col, int bit, int threshold, int value) {
  abr_mem_t *mem = abr_mem_get(id);
  abr_fault_t *fault;

  if (mem == NULL || !cell_valid(mem, row, col, bit)) return -1;
  if (threshold < 0 || threshold > ABR_LEVEL_NOMINAL) return -1;
  if ((fault = new_fault(mem, ABR_FAULT_WEAK)) == NULL) return -1;
  fault->victim = make_cell(row, col, bit);
  fault->threshold = threshold;
  fault->value = value & 1;
  return 0;
}

/* DPI: SUPPLY */

void abr_dpi_supply_level(int level) {
  int i;

  if (level < 0) level = 0;
  if (level > ABR_LEVEL_NOMINAL) level = ABR_LEVEL_NOMINAL;
  supply_level = level;
  for (i = 0; i < ABR_NUM_MEMS; i++)
    if (mems[i]) mems[i]->level = level;
}

int abr_mem_supply_level(void) { return supply_level; }

void abr_mem_set_level(abr_mem_t *mem, int level) { mem->level = level; }
