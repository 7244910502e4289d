#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abr_model.h"

/* MICROCODE */

enum { PROG_DEPTH = 16, MAX_OPS = 6, DIR_UP = 0, DIR_DOWN = 1 };

typedef struct {
  int last;
  int pause;
  int chk;
  int dir;
  int num_ops;
  int write[MAX_OPS];
  int pol[MAX_OPS];
} element_t;

static element_t decode_element(uint32_t word) {
  element_t elem;
  int i;

  elem.last = (word >> 20) & 1;
  elem.pause = (word >> 19) & 1;
  elem.chk = (word >> 18) & 1;
  elem.dir = ((word >> 16) & 3) == 1 ? DIR_DOWN : DIR_UP;
  elem.num_ops = (word >> 13) & 7;
  if (elem.num_ops == 0) elem.num_ops = 1;
  if (elem.num_ops == 7) elem.num_ops = 6;
  for (i = 0; i < MAX_OPS; i++) {
    elem.write[i] = (word >> (2 * i + 1)) & 1;
    elem.pol[i] = (word >> (2 * i)) & 1;
  }
  return elem;
}

/* Built-in programs, one string per element: direction (u, d, e), optional
 * p (pause) and c (checkerboard), then the operations. */
static const char *const builtin_programs[4][7] = {
    {"e w0", "u r0 w1", "u r1 w0", "d r0 w1", "d r1 w0", "e r0", NULL},
    {"e w0", "u r0 r0 w0 r0 w1", "u r1 r1 w1 r1 w0", "d r0 r0 w0 r0 w1", "d r1 r1 w1 r1 w0",
     "e r0", NULL},
    {"ec w0", "ec r0", "ec w1", "ec r1", NULL},
    {"e w0", "ep r0 w1", "ep r1", NULL},
};

static element_t parse_element(const char *text) {
  element_t elem;
  const char *c = text;

  memset(&elem, 0, sizeof(elem));
  elem.dir = *c == 'd' ? DIR_DOWN : DIR_UP;
  for (c++; *c && *c != ' '; c++) {
    if (*c == 'p') elem.pause = 1;
    if (*c == 'c') elem.chk = 1;
  }
  while (*c) {
    if (*c == 'r' || *c == 'w') {
      elem.write[elem.num_ops] = *c == 'w';
      elem.pol[elem.num_ops] = c[1] == '1';
      elem.num_ops++;
      c++;
    }
    c++;
  }
  return elem;
}

static uint32_t program_words[PROG_DEPTH];

static int load_program(int algo, element_t *elems) {
  int count = 0;

  if (algo >= 0 && algo < 4) {
    while (builtin_programs[algo][count]) {
      elems[count] = parse_element(builtin_programs[algo][count]);
      count++;
    }
    return count;
  }
  while (count < PROG_DEPTH) {
    elems[count] = decode_element(program_words[count]);
    if (elems[count++].last) break;
  }
  return count;
}

void abr_dpi_march_program(int index, int elem) {
  if (index >= 0 && index < PROG_DEPTH) program_words[index] = (uint32_t)elem & 0x1fffffu;
}

/* SPARE STATE */

typedef struct {
  int en;
  int addr;
} spare_row_t;

typedef struct {
  int en;
  int block;
  int bit;
} spare_col_t;

static spare_row_t loc_rows[2], glb_rows[2];
static spare_col_t loc_cols[2], com_cols[2];

void abr_dpi_march_clear_spares(void) {
  memset(loc_rows, 0, sizeof(loc_rows));
  memset(glb_rows, 0, sizeof(glb_rows));
  memset(loc_cols, 0, sizeof(loc_cols));
  memset(com_cols, 0, sizeof(com_cols));
}

int abr_dpi_march_row_spare(int global, int index, int enable, int row) {
  spare_row_t *spare;

  if (index < 0 || index > 1) return -1;
  spare = global ? &glb_rows[index] : &loc_rows[index];
  spare->en = enable ? 1 : 0;
  spare->addr = row;
  return 0;
}

int abr_dpi_march_col_spare(int common, int index, int enable, int block, int bit) {
  spare_col_t *spare;

  if (index < 0 || index > 1) return -1;
  spare = common ? &com_cols[index] : &loc_cols[index];
  spare->en = enable ? 1 : 0;
  spare->block = block;
  spare->bit = bit;
  return 0;
}

/* Spare rows by physical position above the logical rows, lowest priority first */
typedef struct {
  int num_rows;
  spare_row_t rows[4];
  int num_slots;
  int slot_en[3];   /* slot in use */
  int slot_bit[3];  /* logical bit named by a slot in use */
  int served_by[ABR_MAX_PHYS_BITS]; /* slot position serving a logical bit, or -1 */
} steering_t;

static void build_steering(int mem, const abr_geom_t *geom, steering_t *steer) {
  int i, k;

  memset(steer, 0, sizeof(*steer));
  steer->num_rows = geom->loc_rows + geom->glb_rows;
  for (i = 0; i < geom->loc_rows; i++) steer->rows[i] = loc_rows[i];
  for (i = 0; i < geom->glb_rows; i++) steer->rows[geom->loc_rows + i] = glb_rows[i];

  steer->num_slots = geom->phys_bits - geom->bits;
  for (i = 0; i < geom->loc_cols; i++) {
    steer->slot_en[i] = loc_cols[i].en;
    steer->slot_bit[i] = loc_cols[i].bit;
  }
  for (i = 0; i < geom->com_cols; i++) {
    steer->slot_en[geom->loc_cols + i] = com_cols[i].en && com_cols[i].block == mem % 4;
    steer->slot_bit[geom->loc_cols + i] = com_cols[i].bit;
  }

  for (k = 0; k < ABR_MAX_PHYS_BITS; k++) steer->served_by[k] = -1;
  for (i = 0; i < steer->num_slots; i++)
    if (steer->slot_en[i] && steer->slot_bit[i] >= 0 && steer->slot_bit[i] < geom->bits)
      steer->served_by[steer->slot_bit[i]] = geom->bits + i;
}

/* Physical row of a logical row, the highest-priority matching spare winning */
static int steer_row(const abr_geom_t *geom, const steering_t *steer, int row) {
  int phys = row;
  int i;

  for (i = 0; i < steer->num_rows; i++)
    if (steer->rows[i].en && steer->rows[i].addr == row) phys = geom->rows + i;
  return phys;
}

/* RECORDS */

typedef struct {
  int row;
  int col;
  int test;
  int lo;
  int hi;
  int multi;
  int cycle;
  int elem;
} record_t;

static record_t *records;
static int num_records;
static int max_records;
static int total_cycles;
static int total_elems;
static abr_mem_t shadows[ABR_NUM_MEMS];
static abr_mem_t *shadow;

static void add_record(const record_t *rec) {
  if (num_records == max_records) {
    max_records = max_records ? 2 * max_records : 1024;
    records = (record_t *)realloc(records, sizeof(record_t) * (size_t)max_records);
  }
  records[num_records++] = *rec;
}

/* BACKGROUNDS */

enum { BG_SOLID = 0, BG_CHECKER = 1, BG_ROW_STRIPE = 2, BG_COL_STRIPE = 3 };

static int bg_value(int bg, int row, int col, int bit) {
  switch (bg) {
    case BG_CHECKER: return (row ^ col ^ bit) & 1;
    case BG_ROW_STRIPE: return row & 1;
    case BG_COL_STRIPE: return (col ^ bit) & 1;
    default: return 0;
  }
}

/* ONE OPERATION */

typedef struct {
  int test;
  int write;
  int pol;
  int bg;
  int row;
  int col;
  int cycle;
  int elem;
} operation_t;

static void execute(const abr_geom_t *geom, const steering_t *steer, const operation_t *op) {
  uint8_t data[ABR_MAX_PHYS_BITS];
  uint8_t word[ABR_MAX_PHYS_BITS];
  int phys_row, k, i;
  int failing = 0;
  record_t rec;

  /* row select */
  if (op->row < geom->rows) {
    phys_row = steer_row(geom, steer, op->row);
  } else {
    if (steer->rows[op->row - geom->rows].en) return;
    phys_row = op->row;
  }

  /* expected word, which is also the written word */
  for (k = 0; k < geom->bits; k++) data[k] = (uint8_t)(bg_value(op->bg, op->row, op->col, k) ^ op->pol);
  for (i = 0; i < steer->num_slots; i++) {
    int slot = geom->bits + i;
    int named = steer->slot_bit[i];
    if (steer->slot_en[i] && named >= 0 && named < geom->bits)
      data[slot] = data[named];
    else
      data[slot] = (uint8_t)(bg_value(op->bg, op->row, op->col, slot) ^ op->pol);
  }

  if (op->write) {
    abr_mem_write(shadow, phys_row, op->col, data);
    return;
  }

  /* compare */
  abr_mem_read(shadow, phys_row, op->col, word);
  memset(&rec, 0, sizeof(rec));
  rec.lo = -1;
  for (k = 0; k < geom->phys_bits; k++) {
    int actual;
    if (k < geom->bits) {
      actual = steer->served_by[k] >= 0 ? word[steer->served_by[k]] : word[k];
    } else {
      if (!op->test || steer->slot_en[k - geom->bits]) continue;
      actual = word[k];
    }
    if (actual == data[k]) continue;
    if (rec.lo < 0) rec.lo = k;
    rec.hi = k;
    failing++;
  }
  if (failing == 0) return;
  rec.row = op->row;
  rec.col = op->col;
  rec.test = op->test;
  rec.multi = failing > 2;
  rec.cycle = op->cycle;
  rec.elem = op->elem;
  add_record(&rec);
}

/* WHOLE RUN */

int abr_dpi_march_predict(int mem, int algo, int fast_col, int complement, int bg_mask,
                          int retention, int test) {
  const abr_geom_t *geom = abr_mem_geom(mem);
  element_t elems[PROG_DEPTH];
  int num_elems;
  steering_t steer;
  operation_t op;
  int bg, e, j, o;

  if (geom == NULL) return -1;
  shadow = &shadows[mem];
  abr_mem_copy(shadow, abr_mem_get(mem));
  num_records = 0;
  total_cycles = 0;
  total_elems = 0;

  build_steering(mem, geom, &steer);
  num_elems = load_program(algo, elems);
  memset(&op, 0, sizeof(op));
  op.test = test ? 1 : 0;

  for (bg = 0; bg < 4; bg++) {
    int rows = test ? geom->phys_rows : geom->rows;
    int words = rows * ABR_COL_MUX;

    if (!((bg_mask >> bg) & 1)) continue;
    for (e = 0; e < num_elems; e++) {
      const element_t *elem = &elems[e];

      if (elem->pause) total_cycles += retention;
      op.bg = elem->chk ? BG_CHECKER : bg;
      op.elem = total_elems;
      for (j = 0; j < words; j++) {
        int seq = elem->dir == DIR_DOWN ? words - 1 - j : j;
        int pos = complement ? ((seq & 1) ? words - 1 - seq / 2 : seq / 2) : seq;

        op.row = fast_col ? pos / ABR_COL_MUX : pos % rows;
        op.col = fast_col ? pos % ABR_COL_MUX : pos / rows;
        for (o = 0; o < elem->num_ops; o++) {
          op.write = elem->write[o];
          op.pol = elem->pol[o];
          op.cycle = total_cycles++;
          execute(geom, &steer, &op);
        }
      }
      total_elems++;
    }
  }
  return num_records;
}

void abr_dpi_march_record(int index, int *row, int *col, int *test, int *lo, int *hi, int *multi,
                          int *cycle, int *elem) {
  static const record_t none = {-1, -1, -1, -1, -1, -1, -1, -1};
  const record_t *rec = (index >= 0 && index < num_records) ? &records[index] : &none;

  *row = rec->row;
  *col = rec->col;
  *test = rec->test;
  *lo = rec->lo;
  *hi = rec->hi;
  *multi = rec->multi;
  *cycle = rec->cycle;
  *elem = rec->elem;
}

int abr_dpi_march_cycles(void) { return total_cycles; }

int abr_dpi_march_elems(void) { return total_elems; }

int abr_dpi_march_state_diff(int mem) {
  const abr_mem_t *live = abr_mem_get(mem);
  size_t count, i;
  int diff = 0;

  if (live == NULL || shadows[mem].cells == NULL) return -1;
  count = (size_t)live->geom->phys_rows * ABR_COL_MUX * (size_t)live->geom->phys_bits;
  for (i = 0; i < count; i++) diff += live->cells[i] != shadows[mem].cells[i];
  return diff;
}
