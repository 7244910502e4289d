#ifndef ABR_MODEL_H
#define ABR_MODEL_H

#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* GEOMETRY */

enum {
  ABR_NUM_MEMS = 48,
  ABR_COL_MUX = 4,
  ABR_MAX_PHYS_BITS = 146,
  ABR_DATA_WORDS = 5, /* 32-bit words of a bit [145:0] DPI argument */
  ABR_MAX_FAULTS = 64,
  ABR_LEVEL_NOMINAL = 64
};

typedef enum { ABR_SHAPE_TAG = 0, ABR_SHAPE_DBUF = 1, ABR_SHAPE_TRK = 2 } abr_shape_t;

typedef struct {
  abr_shape_t shape;
  int rows;      /* logical word lines */
  int bits;      /* logical bits */
  int phys_rows; /* logical rows, then spare rows */
  int phys_bits; /* logical bits, then spare column slots */
  int loc_rows;
  int loc_cols;
  int glb_rows;
  int com_cols;
} abr_geom_t;

const abr_geom_t *abr_mem_geom(int mem);

/* FAULTS
 *
 * A cell is (physical row, column select, physical bit). Every fault lives in
 * one memory, and any cell may be used, spare rows and spare column slots
 * included. The stored cell value is always the physical state, so a read
 * returns stored values.
 *
 * Stuck-at: the cell holds value (0 or 1) from injection on, whatever is
 * written or coupled into it.
 * Transition: rising = 1 means a write of 1 into a cell holding 0 leaves it 0
 * (up transition fails); rising = 0 means a 0 written over a 1 leaves it 1.
 * Coupling faults act after the whole word write that moved the aggressor,
 * so a victim in the same word ends with the coupled value:
 *   inversion: an aggressor transition to trigger (1 rising, 0 falling)
 *     inverts the victim;
 *   idempotent: an aggressor transition to trigger forces the victim to value;
 *   state: while the aggressor holds trigger the victim is forced to value
 *     (checked at injection and after every write).
 * A stuck-at victim keeps its stuck value. Faults apply in injection order.
 *
 * Address-decoder faults map a row (or column select) to a set of physical
 * rows (column selects) for every access:
 *   ROW_ALSO from, to: an access to row from also selects row to. A write goes
 *     to both rows, a read returns the AND of both (OR after
 *     abr_dpi_mem_read_mode(mem, 1));
 *   ROW_INSTEAD from, to: row from selects row to instead, so the cells of row
 *     from are never reached through from;
 *   ROW_NONE from, value: row from selects nothing, a write is lost and a read
 *     returns value in every bit;
 *   COL_ALSO, COL_INSTEAD, COL_NONE: the same for a column select, in every row.
 * Decoder faults of one address apply in injection order.
 *
 * I/O stuck: physical bit position bit reads value in every word of every row
 * and column select, as a stuck sense amplifier would. Cells are still
 * written, so clearing the fault restores them.
 *
 * Weak cell: the cell reads value while the supply level of the memory is
 * below threshold, and is a good cell otherwise. Writes store at every level,
 * so the cell reads what was written once the supply is back above threshold.
 * For a March at one level this is a stuck cell while the level is below the
 * threshold.
 */

typedef enum {
  ABR_FAULT_STUCK = 0,
  ABR_FAULT_TRANSITION = 1,
  ABR_FAULT_CF_INV = 2,
  ABR_FAULT_CF_ID = 3,
  ABR_FAULT_CF_ST = 4,
  ABR_FAULT_ROW_ALSO = 5,
  ABR_FAULT_ROW_INSTEAD = 6,
  ABR_FAULT_ROW_NONE = 7,
  ABR_FAULT_COL_ALSO = 8,
  ABR_FAULT_COL_INSTEAD = 9,
  ABR_FAULT_COL_NONE = 10,
  ABR_FAULT_IO_STUCK = 11,
  ABR_FAULT_WEAK = 12
} abr_fault_kind_t;

typedef struct {
  int row;
  int col;
  int bit;
} abr_cell_t;

typedef struct {
  abr_fault_kind_t kind;
  abr_cell_t victim;    /* cell faults and coupling victim */
  abr_cell_t aggressor; /* coupling faults */
  int trigger;          /* transition direction or aggressor state */
  int value;            /* forced value, or read value of a NONE decoder fault */
  int from;             /* decoder faults */
  int to;
  int threshold;        /* weak cell: reads value below this supply level */
} abr_fault_t;

typedef struct {
  int id;
  const abr_geom_t *geom;
  uint8_t *cells; /* [phys_rows][4][phys_bits] */
  int wired_or;
  int level; /* supply level the cells see, ABR_LEVEL_NOMINAL above every threshold */
  int num_faults;
  abr_fault_t faults[ABR_MAX_FAULTS];
} abr_mem_t;

/* Memory state shared with the March prediction, which replays on a copy */
abr_mem_t *abr_mem_get(int mem);
void abr_mem_copy(abr_mem_t *dst, const abr_mem_t *src);
void abr_mem_free(abr_mem_t *mem);
void abr_mem_write(abr_mem_t *mem, int row, int col, const uint8_t *data);
void abr_mem_read(const abr_mem_t *mem, int row, int col, uint8_t *data);

/* DPI: ARRAY ACCESS
 * Rows outside the physical array are dropped (reads return zero) and counted. */
void abr_dpi_write(int mem, int row, int col, const svBitVecVal *data);
void abr_dpi_read(int mem, int row, int col, svBitVecVal *data);
int abr_dpi_bad_accesses(void);
long long abr_dpi_access_count(int mem);

/* DPI: CONTENTS
 * mode 0 all zero, 1 all one, 2 random from seed. Until a fill, every memory
 * starts random from a fixed seed of its own. A negative mem means all. */
void abr_dpi_mem_fill(int mem, int mode, int seed);
int abr_dpi_peek(int mem, int row, int col, int bit);
void abr_dpi_poke(int mem, int row, int col, int bit, int value);
void abr_dpi_mem_read_mode(int mem, int wired_or);

/* DPI: FAULT INJECTION
 * Each returns 0, or -1 for an argument outside the physical array or a full
 * fault list. */
void abr_dpi_fault_clear(int mem);
int abr_dpi_fault_count(int mem);
int abr_dpi_fault_stuck(int mem, int row, int col, int bit, int value);
int abr_dpi_fault_transition(int mem, int row, int col, int bit, int rising);
/* kind: 0 inversion, 1 idempotent, 2 state */
int abr_dpi_fault_coupling(int mem, int kind, int aggr_row, int aggr_col, int aggr_bit, int trigger,
                           int vict_row, int vict_col, int vict_bit, int value);
/* kind: 0 also, 1 instead, 2 none; col_select 0 for a row decoder fault */
int abr_dpi_fault_decoder(int mem, int col_select, int kind, int from, int to, int value);
int abr_dpi_fault_io_stuck(int mem, int bit, int value);
int abr_dpi_fault_weak(int mem, int row, int col, int bit, int threshold, int value);

/* DPI: SUPPLY
 * Level 0 to 63, or ABR_LEVEL_NOMINAL, seen by every memory from the call on.
 * Nominal after start-up. */
void abr_dpi_supply_level(int level);
int abr_mem_supply_level(void);
void abr_mem_set_level(abr_mem_t *mem, int level);

/* DPI: MARCH PREDICTION
 *
 * The prediction snapshots the contents and faults of the memory at the call
 * and replays a test pass (test = 1) or a retest (test = 0) on its own copy.
 * Spare state and the programmed area are set first. Records come back in
 * issue order, report commands excluded. cycle counts engine cycles from the
 * first program operation, pauses included, and elem counts executed
 * elements over all backgrounds from 0. */
void abr_dpi_march_clear_spares(void);
/* global = 0 local spare, 1 global spare */
int abr_dpi_march_row_spare(int global, int index, int enable, int row);
/* common = 0 local spare, 1 common spare (block names the served block) */
int abr_dpi_march_col_spare(int common, int index, int enable, int block, int bit);
void abr_dpi_march_program(int index, int elem);
int abr_dpi_march_predict(int mem, int algo, int fast_col, int complement, int bg_mask,
                          int retention, int test);
void abr_dpi_march_record(int index, int *row, int *col, int *test, int *lo, int *hi, int *multi,
                          int *cycle, int *elem);
int abr_dpi_march_cycles(void);
int abr_dpi_march_elems(void);
/* cells of the memory that differ from its last predicted final contents */
int abr_dpi_march_state_diff(int mem);

#ifdef __cplusplus
}
#endif

#endif
