/* Fuse image and expected results for the gate-level test. The image is
 * written with the reference model's encoder, the spare state comes from the
 * model's power-up walk, the bench's repair from the model's allocator, the
 * programmed store from the model's programming, and the run-time repair from
 * the models of the ECC log and of a run-time repair, the Vmin sweep from
 * the sweep model on the spare state of the second power-up, and the ROM
 * images and group 12 results from the ROM and CAM model. Every file is read
 * by $readmemh. */
#include <stdio.h>
#include <string.h>

#include "abr_alloc.h"
#include "abr_ecc_repair.h"
#include "abr_fuse.h"
#include "abr_model.h"
#include "abr_romcam_model.h"
#include "abr_vmin_model.h"

/* FIRST INSERTION */
static const abr_rep_t first_recs[] = {
    {ABR_REP_LOC_ROW, 41, 0, 0, 17},  /* tracker */
    {ABR_REP_LOC_COL, 43, 1, 0, 90},  /* tracker */
    {ABR_REP_LOC_ROW, 5, 1, 0, 300},  /* tag bank */
    {ABR_REP_LOC_COL, 35, 0, 0, 140}, /* data buffer */
    {ABR_REP_GLB_ROW, 2, 0, 0, 123},
    {ABR_REP_COM_COL, 6, 1, 2, 77},
};

/* SECOND INSERTION
 * Its first record names a spare of the first insertion, which the bus
 * refuses, so the earlier address stays. */
static const abr_rep_t second_recs[] = {
    {ABR_REP_LOC_ROW, 41, 0, 0, 20},
    {ABR_REP_LOC_ROW, 41, 1, 0, 33},
};

/* QUERIES
 * Every spare of the image, free spares beside them, and spares that do not
 * exist (a second local column on a tag bank, a global row of group 9). */
static const abr_rep_t queries[] = {
    {ABR_REP_LOC_ROW, 41, 0, 0, 0}, {ABR_REP_LOC_ROW, 41, 1, 0, 0}, {ABR_REP_LOC_COL, 43, 1, 0, 0},
    {ABR_REP_LOC_ROW, 5, 1, 0, 0},  {ABR_REP_LOC_COL, 35, 0, 0, 0}, {ABR_REP_GLB_ROW, 2, 0, 0, 0},
    {ABR_REP_COM_COL, 6, 1, 0, 0},  {ABR_REP_LOC_ROW, 40, 0, 0, 0}, {ABR_REP_LOC_COL, 43, 0, 0, 0},
    {ABR_REP_LOC_ROW, 5, 0, 0, 0},  {ABR_REP_GLB_ROW, 2, 1, 0, 0},  {ABR_REP_COM_COL, 6, 0, 0, 0},
    {ABR_REP_LOC_COL, 42, 0, 0, 0}, {ABR_REP_LOC_COL, 5, 1, 0, 0},  {ABR_REP_GLB_ROW, 9, 0, 0, 0},
};

/* BENCH FAULT
 * One cell of tracker 42 stuck at 1, as the bench places it */
enum { FAULT_MEM = 42, FAULT_ROW = 21, FAULT_COL = 2, FAULT_BIT = 50 };

/* Spares of the fault memory, queried after the repair and after programming */
static const abr_rep_t fault_queries[] = {
    {ABR_REP_LOC_ROW, FAULT_MEM, 0, 0, 0},
    {ABR_REP_LOC_ROW, FAULT_MEM, 1, 0, 0},
    {ABR_REP_LOC_COL, FAULT_MEM, 0, 0, 0},
    {ABR_REP_LOC_COL, FAULT_MEM, 1, 0, 0},
};

#define COUNT(a) ((int)(sizeof(a) / sizeof((a)[0])))

/* Queries the bench has room for; the file is padded to that size */
enum { MAX_QUERIES = 32 };

/* REP_STATUS after a query: VALID, EN, BLOCK, FUSED and ADDR. FUSED reads
 * zero for a free spare, whose block and address carry no meaning. */
static void expected_status(abr_spares_t *spares, const abr_rep_t *query, unsigned *value,
                            unsigned *mask) {
  abr_spare_t *spare = abr_spare_find(spares, query);
  *mask = 0x01FF007Fu;
  if (spare == NULL) {
    *value = 0;
    return;
  }
  *value = 1u << 2;
  if (!spare->en) {
    *mask = 0x0000004Fu;
    return;
  }
  *value |= (1u << 3) | ((unsigned)spare->block << 4) | ((unsigned)spare->fused << 6) |
            ((unsigned)spare->addr << 16);
}

/* FUSE_STATUS without BUSY: records of the last walk, append pointer and the
 * error bits of the last programming */
static unsigned fuse_status(int records, int append, const abr_fuse_prog_t *prog) {
  unsigned value = ((unsigned)(records > 255 ? 255 : records) << 16) | ((unsigned)append << 8);
  if (prog != NULL)
    value |= ((unsigned)prog->verify_fail << 1) | ((unsigned)prog->full << 2) |
             ((unsigned)(prog->header_retry != 0) << 3);
  return value;
}

static void put_status(FILE *out, abr_spares_t *spares, const abr_rep_t *query) {
  unsigned value, mask;
  expected_status(spares, query, &value, &mask);
  fprintf(out, "%08x\n%08x\n", value, mask);
}

/* REPAIR FILE
 * The bench's repair as the model allocates and writes it, the chain image
 * after it, one programming of the store and the power-up walk after that.
 * Words 0 to 2 the fault memory, row and bit, 3 to 62 the image and 63 to 122
 * its mask, 123 FUSE_STATUS after programming, 124 the program strobes, 125
 * to 127 the insertion's records, start and length, 128 to 255 the store after
 * programming, 256 FUSE_STATUS after the second power-up, 257 the query count,
 * then per query the REP_SEL record and three REP_STATUS values with their
 * masks: after the repair, after programming, after the second power-up. The
 * file is padded to the queries the bench has room for. */
static int write_repair(const char *name, uint32_t *store, int append, abr_spares_t *spares,
                        abr_spares_t *second) {
  abr_spares_t repaired, programmed;
  abr_fm_map_t map;
  abr_alloc_local_t sol;
  abr_fuse_prog_t prog;
  abr_fuse_walk_t walk;
  uint32_t image[ABR_CHAIN_WORDS], mask[ABR_CHAIN_WORDS], weak[ABR_FUSE_WORDS];
  int free_rows = 0, free_cols = 0, walked, i;
  FILE *out;

  /* ALLOCATION
   * Local spares of the fault memory that are free, rows then columns, each
   * kind lowest index first, written unfused as the lane sends them */
  memset(&map, 0, sizeof(map));
  map.shape = ABR_FM_TRK;
  map.blocks = 1;
  map.count = 1;
  map.cell[0].row = FAULT_ROW;
  map.cell[0].col = FAULT_COL;
  map.cell[0].bit = FAULT_BIT;
  map.cell[0].stuck = 1;
  for (i = 0; i < 2; i++) free_rows += !spares->loc_row[FAULT_MEM][i].en;
  for (i = 0; i < 2; i++) free_cols += !spares->loc_col[FAULT_MEM][i].en;
  if (free_rows != 2 || free_cols != 2) return 1;
  if (!abr_alloc_local(&map, 0, free_rows, free_cols, &sol)) return 1;
  repaired = *spares;
  for (i = 0; i < sol.rows; i++) {
    abr_rep_t rec = {ABR_REP_LOC_ROW, FAULT_MEM, i, 0, sol.row[i]};
    if (abr_spare_write(&repaired, &rec, 0) != 0) return 1;
  }
  for (i = 0; i < sol.cols; i++) {
    abr_rep_t rec = {ABR_REP_LOC_COL, FAULT_MEM, i, 0, sol.col[i]};
    if (abr_spare_write(&repaired, &rec, 0) != 0) return 1;
  }
  abr_chain_image(&repaired, image, mask);

  /* PROGRAMMING, no weak bit
   * FUSE_STATUS.RECORDS keeps the count of the last power-up walk */
  abr_fuse_walk(store, &walk);
  walked = walk.num_recs;
  programmed = repaired;
  memset(weak, 0, sizeof(weak));
  abr_fuse_program(store, weak, append, &programmed, &prog);
  if (prog.records == 0) return 1;

  /* SECOND POWER-UP */
  abr_fuse_walk(store, &walk);
  memset(second, 0, sizeof(*second));
  for (i = 0; i < walk.num_recs; i++) abr_spare_write(second, &walk.rec[i], 1);

  out = fopen(name, "w");
  if (out == NULL) return 1;
  fprintf(out, "%08x\n%08x\n%08x\n", FAULT_MEM, FAULT_ROW, FAULT_BIT);
  for (i = 0; i < ABR_CHAIN_WORDS; i++) fprintf(out, "%08x\n", image[i]);
  for (i = 0; i < ABR_CHAIN_WORDS; i++) fprintf(out, "%08x\n", mask[i]);
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n", fuse_status(walked, prog.append, &prog),
          prog.pulses, prog.records, prog.start, prog.len);
  for (i = 0; i < ABR_FUSE_WORDS; i++) fprintf(out, "%08x\n", store[i]);
  fprintf(out, "%08x\n%08x\n", fuse_status(walk.num_recs, walk.append, NULL),
          COUNT(fault_queries) + COUNT(queries));
  for (i = 0; i < COUNT(fault_queries) + COUNT(queries); i++) {
    const abr_rep_t *query =
        i < COUNT(fault_queries) ? &fault_queries[i] : &queries[i - COUNT(fault_queries)];
    fprintf(out, "%08x\n", abr_rep_pack(query));
    put_status(out, &repaired, query);
    put_status(out, &programmed, query);
    put_status(out, second, query);
  }
  for (; i < MAX_QUERIES; i++) fprintf(out, "0\n0\n0\n0\n0\n0\n0\n");
  fclose(out);
  printf("repair: %d rows, %d columns, insertion of %d records at word %d, %d strobes\n", sol.rows,
         sol.cols, prog.records, prog.start, prog.pulses);
  return 0;
}

/* RUN-TIME REPAIR
 * Corrected records for one cell of tracker 40 until the threshold confirms
 * it, then automatic repair on the spare state of the second power-up. One
 * record for tracker 41 arrives during the repair. */
enum {
  ECC_CELL_MEM = 40,
  ECC_CELL_ROW = 37,
  ECC_CELL_COL = 3,
  ECC_CELL_BIT = 61,
  ECC_THRESHOLD = 3,
  ECC_BUSY_MEM = 41,
  ECC_BUSY_ADDR = 4 * 12 + 1,
  ECC_BUSY_BIT = 7
};

/* Outcomes the bench has room for, the words of each, and the spares tried */
enum { MAX_OUTCOMES = 4, MAX_OPTIONS = 16, OUTCOME_WORDS = 53 };

static unsigned entry0(const abr_ecclog_entry_t *e) {
  return (unsigned)e->state | ((unsigned)e->kind << 4) | ((unsigned)e->count << 8) |
         ((unsigned)e->mem << 16);
}

static unsigned entry1(const abr_ecclog_entry_t *e) {
  return (unsigned)e->addr | ((unsigned)e->bit << 16);
}

static unsigned count0(const abr_ecclog_t *log) {
  return (unsigned)log->taken | ((unsigned)log->dropped << 16);
}

static unsigned count1(const abr_ecclog_t *log) {
  return (unsigned)log->confirmed | ((unsigned)log->repairs << 8) | ((unsigned)log->unrep << 16);
}

/* ECC_STATUS with STEP 0 while busy, since the model has no steps */
static unsigned ecc_status(const abr_ecclog_t *log) {
  int due = abr_ecclog_model_due(log, 1), oldest = abr_ecclog_model_oldest(log), group = 0;
  if (log->busy) group = log->group;
  else if (oldest >= 0) group = log->entry[oldest].mem >> 2;
  return (unsigned)log->busy | ((unsigned)due << 1) | ((unsigned)log->held << 2) |
         ((unsigned)log->pending << 3) | ((unsigned)(due && !log->busy) << 4) |
         ((unsigned)group << 8);
}

static void ecc_record(abr_ecclog_t *log, int mem, int addr, int bit) {
  abr_ecclog_edge_t edge;
  memset(&edge, 0, sizeof(edge));
  edge.rec_valid = 1;
  edge.rec_ready = 1;
  edge.mem = mem;
  edge.addr = addr;
  edge.bit = bit;
  abr_ecclog_model_edge(log, &edge);
}

/* Spare state of one test group as the run-time repair model holds it, with
 * no defect since the bench places none in a spare */
static void group_state(const abr_spares_t *spares, int group, abr_eccrep_group_t *state) {
  int block, i;
  memset(state, 0, sizeof(*state));
  for (block = 0; block < ABR_ECCREP_BLOCKS; block++)
    for (i = 0; i < 2; i++) {
      const abr_spare_t *row = &spares->loc_row[4 * group + block][i];
      const abr_spare_t *col = &spares->loc_col[4 * group + block][i];
      state->loc_row[block][i].en = row->en;
      state->loc_row[block][i].addr = row->addr;
      state->loc_col[block][i].en = col->en;
      state->loc_col[block][i].addr = col->addr;
    }
  if (group >= ABR_TAG_GROUPS) return;
  for (i = 0; i < 2; i++) {
    state->glb_row[i].en = spares->glb_row[group][i].en;
    state->glb_row[i].addr = spares->glb_row[group][i].addr;
    state->com_col[i].en = spares->com_col[group][i].en;
    state->com_col[i].addr = spares->com_col[group][i].addr;
    state->com_col[i].block = spares->com_col[group][i].block;
  }
}

static void put_entries(FILE *out, const abr_ecclog_t *log) {
  int i;
  for (i = 0; i < ABR_ECCLOG_MAX_ENTRIES; i++)
    fprintf(out, "%08x\n%08x\n", entry0(&log->entry[i]), entry1(&log->entry[i]));
}

/* One outcome that the model accepts: its new spares act on a copy of the log
 * at the end of the repair, and the scrub-pending entry is then released */
static int put_outcome(FILE *out, const abr_ecclog_t *log, const abr_spares_t *powerup,
                       abr_eccrep_new_t *spare, int num, int unrep, int events) {
  abr_ecclog_t done = *log;
  abr_spares_t repaired = *powerup;
  abr_ecclog_edge_t edge;
  int i, scrub = -1, group = log->group;

  abr_eccrep_sort(spare, num);
  events |= abr_eccrep_apply(&done, spare, num, unrep);
  for (i = 0; i < num; i++) {
    abr_rep_t rec = {spare[i].kind, spare[i].target, spare[i].index, spare[i].block,
                     spare[i].addr};
    if (abr_spare_write(&repaired, &rec, 0) != 0) return 1;
    printf("ecc: outcome with %s %d of memory %d at %d\n",
           spare[i].kind == ABR_ECCLOG_SPARE_LOC_ROW ? "local row" : "local column",
           spare[i].index, spare[i].target, spare[i].addr);
  }
  for (i = 0; i < 4; i++) {
    abr_rep_t query = {i < 2 ? ABR_REP_LOC_ROW : ABR_REP_LOC_COL, ECC_CELL_MEM, i % 2, 0, 0};
    fprintf(out, "%08x\n", abr_rep_pack(&query));
    put_status(out, &repaired, &query);
  }
  put_entries(out, &done);
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n", count0(&done), count1(&done), ecc_status(&done),
          (unsigned)events << 4);
  for (i = 0; i < 4; i++) fprintf(out, "%08x\n", done.mem_spares[4 * group + i]);

  for (i = ABR_ECCLOG_MAX_ENTRIES - 1; i >= 0; i--)
    if (done.entry[i].state == ABR_ECCLOG_SCRUB) scrub = i;
  if (scrub < 0) return 1;
  memset(&edge, 0, sizeof(edge));
  edge.cmd_valid = 1;
  edge.cmd = ABR_ECCLOG_CMD_RELEASE;
  edge.cmd_index = scrub;
  abr_ecclog_model_edge(&done, &edge);
  fprintf(out, "%08x\n", scrub);
  put_entries(out, &done);
  return 0;
}

/* ECC FILE
 * Words 0 to 4 the cell (memory, word address, bit), the threshold and the
 * records that reach it. 5 to 9 after every record but the last: entry 0
 * (ECC_ENTRY0 and ECC_ENTRY1), ECC_COUNT0, ECC_COUNT1 and ECC_STATUS. 10 to
 * 15 the same after the last record, then the ECC causes of IRQ_STATUS. 16
 * and 17 ECC_STATUS during the repair and its mask. 18 to 20 the record sent
 * during the repair (memory, word address, bit). 21 the fewest new spares, 22
 * the outcomes the model accepts. Then per outcome: the four spares of the
 * cell's memory (REP_SEL record, REP_STATUS value and mask), the eight entries
 * after the end, ECC_COUNT0, ECC_COUNT1, ECC_STATUS, the ECC causes, ECC_MEM
 * of the group's four memories, the scrub-pending entry and the eight entries
 * after its ECC_CMD.RELEASE. The file is padded to the outcomes the bench has
 * room for. */
static int write_ecc(const char *name, const abr_spares_t *powerup) {
  static abr_eccrep_result_t res;
  abr_eccrep_group_t before;
  abr_eccrep_new_t option[MAX_OPTIONS], chosen[MAX_OPTIONS];
  abr_ecclog_t log;
  abr_ecclog_edge_t edge;
  int addr = 4 * ECC_CELL_ROW + ECC_CELL_COL;
  int options = 0, outcomes = 0, events = 0, set, kind, index, i, detail;
  FILE *out;

  out = fopen(name, "w");
  if (out == NULL) return 1;
  abr_ecclog_model_reset(&log, ABR_ECCLOG_MAX_ENTRIES);
  log.threshold = ECC_THRESHOLD;
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n", ECC_CELL_MEM, addr, ECC_CELL_BIT, ECC_THRESHOLD,
          ECC_THRESHOLD);

  /* RECORDS, automatic repair off */
  for (i = 0; i < ECC_THRESHOLD - 1; i++) {
    ecc_record(&log, ECC_CELL_MEM, addr, ECC_CELL_BIT);
    events |= log.events;
  }
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n", entry0(&log.entry[0]), entry1(&log.entry[0]),
          count0(&log), count1(&log), ecc_status(&log));
  ecc_record(&log, ECC_CELL_MEM, addr, ECC_CELL_BIT);
  events |= log.events;
  if (log.entry[0].state != ABR_ECCLOG_CONFIRMED) return 1;
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n", entry0(&log.entry[0]),
          entry1(&log.entry[0]), count0(&log), count1(&log), ecc_status(&log),
          (unsigned)events << 4);

  /* START
   * Automatic repair on, then a record of the group under repair */
  log.auto_en = 1;
  if (!abr_ecclog_model_due(&log, 1)) return 1;
  memset(&edge, 0, sizeof(edge));
  edge.start = 1;
  abr_ecclog_model_edge(&log, &edge);
  events |= log.events;
  ecc_record(&log, ECC_BUSY_MEM, ECC_BUSY_ADDR, ECC_BUSY_BIT);
  events |= log.events;
  if (log.rec_outcome != ABR_ECCLOG_REC_IN_REPAIR) return 1;
  fprintf(out, "%08x\n%08x\n", ecc_status(&log), ~(unsigned)(0x7 << 4) & 0xFFFu);
  fprintf(out, "%08x\n%08x\n%08x\n", ECC_BUSY_MEM, ECC_BUSY_ADDR, ECC_BUSY_BIT);

  /* ANALYSIS
   * Every set of the memory's free local spares on the lines of the repair's
   * locations, with the fewest spares, that the model's check accepts */
  abr_eccrep_fails_from_log(&log, log.group, &res);
  group_state(powerup, log.group, &before);
  abr_eccrep_solve(&before, &res);
  if (res.unrep != 0 || res.min_spares < 1) return 1;
  for (kind = ABR_ECCLOG_SPARE_LOC_ROW; kind <= ABR_ECCLOG_SPARE_LOC_COL; kind++)
    for (index = 0; index < 2; index++)
      for (i = 0; i < res.fails; i++) {
        abr_eccrep_new_t *n;
        if (res.fail[i].block != (ECC_CELL_MEM & 3)) continue;
        if (kind == ABR_ECCLOG_SPARE_LOC_COL && res.fail[i].word) continue;
        if (options == MAX_OPTIONS) return 1;
        n = &option[options++];
        n->kind = kind;
        n->target = ECC_CELL_MEM;
        n->index = index;
        n->block = 0;
        n->addr = kind == ABR_ECCLOG_SPARE_LOC_ROW ? res.fail[i].row : res.fail[i].bit;
      }
  fprintf(out, "%08x\n", res.min_spares);
  for (set = 1; set < (1 << options); set++) {
    int num = 0;
    for (i = 0; i < options; i++)
      if ((set >> i) & 1) chosen[num++] = option[i];
    if (num != res.min_spares) continue;
    if (abr_eccrep_model_check(&before, &res, chosen, num, &detail) != ABR_ECCREP_OK) continue;
    outcomes++;
  }
  if (outcomes == 0 || outcomes > MAX_OUTCOMES) return 1;
  fprintf(out, "%08x\n", outcomes);
  for (set = 1; set < (1 << options); set++) {
    int num = 0;
    for (i = 0; i < options; i++)
      if ((set >> i) & 1) chosen[num++] = option[i];
    if (num != res.min_spares) continue;
    if (abr_eccrep_model_check(&before, &res, chosen, num, &detail) != ABR_ECCREP_OK) continue;
    if (put_outcome(out, &log, powerup, chosen, num, res.unrep, events) != 0) return 1;
  }
  for (i = outcomes * OUTCOME_WORDS; i < MAX_OUTCOMES * OUTCOME_WORDS; i++) fprintf(out, "0\n");
  fclose(out);
  printf("ecc: cell of memory %d word %d bit %d, %d records, %d spare, %d outcomes\n", ECC_CELL_MEM,
         addr, ECC_CELL_BIT, ECC_THRESHOLD, res.min_spares, outcomes);
  return 0;
}

/* VMIN SWEEP
 * Trackers 41 to 43 under a checkerboard, one weak cell each in 41 and 43 on
 * rows and bits that no spare serves, so logical and physical cells agree.
 * Tracker 41 fails at 20, tracker 43 at the first level, and tracker 42
 * passes every level. */
enum {
  VMIN_FIRST = 40,
  VMIN_LAST = 20,
  VMIN_STEP = 10,
  VMIN_TIMEOUT = 7,
  VMIN_ALGO = 2,
  VMIN_BG = 1,
  VMIN_MAX_WEAK = 2,
  VMIN_MAX_LEVELS = 8,
  VMIN_MAX_MEMS = 4
};

static const abr_fault_t vmin_weak[] = {
    {.kind = ABR_FAULT_WEAK, .victim = {5, 1, 20}, .threshold = 25, .value = 1},
    {.kind = ABR_FAULT_WEAK, .victim = {9, 2, 30}, .threshold = 45, .value = 0},
};
static const int vmin_weak_mem[] = {41, 43};

/* Memories whose log, state and summary the bench reads, the first outside
 * the sweep */
static const int vmin_mems[] = {40, 41, 42, 43};

/* Spares of one memory from a spare state, as the sweep model takes them */
static int vmin_spares(const abr_spares_t *spares, int mem) {
  int i;
  for (i = 0; i < 2; i++) {
    if (spares->loc_row[mem][i].en &&
        abr_vmin_model_spare(0, mem, i, 0, spares->loc_row[mem][i].addr) != 0)
      return 1;
    if (spares->loc_col[mem][i].en &&
        abr_vmin_model_spare(1, mem, i, 0, spares->loc_col[mem][i].addr) != 0)
      return 1;
  }
  return 0;
}

/* VMIN FILE
 * Words 0 and 1 MEM_EN0 and MEM_EN1, 2 VMIN_CTRL without START, 3 ALGO, 4
 * RUNOPT, 5 the weak cells, then per weak cell its memory, row, column select,
 * bit, threshold and read value. 17 the levels requested and 18 to 25 the
 * levels. 26 VMIN_STATUS after the sweep, 27 to 30 DONE0, DONE1, FAIL0 and
 * FAIL1, 31 the memories read, then per memory its number, VMIN_LOG and
 * MEM_STATUS.STATE. */
static int write_vmin(const char *name, const abr_spares_t *spares) {
  svBitVecVal mem_en[2] = {0, 0}, done[2], fail[2];
  unsigned ctrl, runopt, status;
  int outcome, i, count, state, level;
  FILE *out;

  abr_dpi_fault_clear(-1);
  abr_dpi_supply_level(ABR_LEVEL_NOMINAL);
  abr_vmin_model_reset();
  for (i = 41; i <= 43; i++) {
    mem_en[i / 32] |= (svBitVecVal)1 << (i % 32);
    if (vmin_spares(spares, i) != 0) return 1;
  }
  for (i = 0; i < COUNT(vmin_weak); i++) {
    const abr_fault_t *weak = &vmin_weak[i];
    const abr_spare_t *rows = spares->loc_row[vmin_weak_mem[i]];
    const abr_spare_t *cols = spares->loc_col[vmin_weak_mem[i]];
    if ((rows[0].en && rows[0].addr == weak->victim.row) ||
        (rows[1].en && rows[1].addr == weak->victim.row) ||
        (cols[0].en && cols[0].addr <= weak->victim.bit) ||
        (cols[1].en && cols[1].addr <= weak->victim.bit))
      return 1;
    if (abr_dpi_fault_weak(vmin_weak_mem[i], weak->victim.row, weak->victim.col, weak->victim.bit,
                           weak->threshold, weak->value) != 0)
      return 1;
  }
  outcome = abr_vmin_model_sweep(mem_en, VMIN_FIRST, VMIN_LAST, VMIN_STEP, VMIN_ALGO, 0, 0,
                                 VMIN_BG, -1, 0);
  count = abr_vmin_model_level_count();
  if (outcome < 0 || count > VMIN_MAX_LEVELS || count == 0) return 1;

  out = fopen(name, "w");
  if (out == NULL) return 1;
  ctrl = ((unsigned)VMIN_TIMEOUT << 24) | ((unsigned)VMIN_STEP << 16) | ((unsigned)VMIN_LAST << 8) |
         (unsigned)VMIN_FIRST;
  runopt = (unsigned)VMIN_BG << 4;
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n", mem_en[0], mem_en[1], ctrl, VMIN_ALGO,
          runopt, COUNT(vmin_weak));
  for (i = 0; i < VMIN_MAX_WEAK; i++) {
    if (i < COUNT(vmin_weak))
      fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n", vmin_weak_mem[i],
              vmin_weak[i].victim.row, vmin_weak[i].victim.col, vmin_weak[i].victim.bit,
              vmin_weak[i].threshold, vmin_weak[i].value);
    else
      fprintf(out, "0\n0\n0\n0\n0\n0\n");
  }
  fprintf(out, "%08x\n", count);
  for (i = 0; i < VMIN_MAX_LEVELS; i++)
    fprintf(out, "%08x\n", i < count ? abr_vmin_model_levels(i) : 0);

  /* COUNT, LEVEL, OUTCOME, idle step, NOMINAL, not busy */
  status = ((unsigned)abr_vmin_model_count() << 24) |
           ((unsigned)abr_vmin_model_last_level() << 16) | ((unsigned)outcome << 8) | (1u << 1);
  abr_vmin_model_summary(done, fail);
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n", status, done[0], done[1], fail[0], fail[1]);
  fprintf(out, "%08x\n", COUNT(vmin_mems));
  for (i = 0; i < VMIN_MAX_MEMS; i++) {
    if (i >= COUNT(vmin_mems)) {
      fprintf(out, "0\n0\n0\n");
      continue;
    }
    abr_vmin_model_entry(vmin_mems[i], &state, &level);
    fprintf(out, "%08x\n%08x\n%08x\n", vmin_mems[i], (unsigned)state | ((unsigned)level << 8),
            abr_vmin_model_mem_status(vmin_mems[i]));
    printf("vmin: memory %d log state %d level %d, MEM_STATUS state %d\n", vmin_mems[i], state,
           level, abr_vmin_model_mem_status(vmin_mems[i]));
  }
  fclose(out);
  printf("vmin: %d levels from %d, outcome %d, %d committed, last run %d cycles\n", count,
         VMIN_FIRST, outcome, abr_vmin_model_count(), abr_dpi_march_cycles());
  return 0;
}

/* ROM SIGNATURE AND CAM TESTS
 * The ROMs hold the model's named images, whose signatures the netlist is
 * built with. The bench clears every CAM entry at the functional port first.
 * One run tests both ROMs with a cell of ROM 1 read inverted, and a second
 * run tests CAMs 2 and 3 with a storage cell of CAM 3 stuck at 1. */
enum {
  RC_ROM_FAULT = 1,
  RC_ROM_FAULT_ADDR = 321,
  RC_ROM_FAULT_BIT = 13,
  RC_CAM_FAULT = 3,
  RC_CAM_FAULT_ENTRY = 37,
  RC_CAM_FAULT_BIT = 20,
  RC_CAM_FAULT_VALUE = 1,
  RC_ROM_RUN = 0x03,
  RC_CAM_RUN = 0x0C,
  RC_MAX_READS = 8
};

/* ROM port reads before the runs, the faulty word among them */
static const int rc_reads[][2] = {{0, 0}, {0, 5}, {0, 1023}, {1, 2}, {1, 320}, {1, 321}};

/* RC_STATUS, RC_FIRST, RC_COUNT, RC_SIG0 and RC_SIG1 after the last prediction */
static void put_rc_regs(FILE *out, int en) {
  int valid, inst, phase, elem, index, pos, rom, i;
  unsigned status = 0, first = 0;
  uint64_t sig;

  for (i = 0; i < ABR_RC_NUM_INSTS; i++) {
    int state = abr_rc_pred_status(i);
    if (state != ABR_RC_NOT_RUN) status |= 1u << i;
    if (state == ABR_RC_FAILED) status |= 1u << (8 + i);
  }
  abr_rc_pred_sig(&valid, &rom, &sig);
  if (!valid) sig = 0;
  if (valid) status |= (1u << 24) | ((unsigned)rom << 25);
  abr_rc_pred_first(&valid, &inst, &phase, &elem, &index, &pos);
  if (valid)
    first = (1u << 31) | ((unsigned)pos << 24) | ((unsigned)index << 16) | ((unsigned)elem << 8) |
            ((unsigned)phase << 4) | (unsigned)inst;
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n%08x\n", en, status, first, abr_rc_pred_count(),
          (unsigned)(sig & 0xFFFFFFFFu), (unsigned)(sig >> 32));
  printf("romcam: enable 0x%02x, RC_STATUS 0x%08x, RC_FIRST 0x%08x, RC_COUNT %d, signature "
         "0x%016llx\n",
         en, status, first, abr_rc_pred_count(), (unsigned long long)sig);
}

/* ROM FILE
 * The words of ROM 0 and then ROM 1, one a line.
 * ROM AND CAM FILE
 * Words 0 to 2 the ROM fault (ROM, address, bit), 3 to 7 the CAM fault
 * (instance, model fault kind, entry, bit, value), 8 the port reads, then per
 * read its ROM, address and word as low and high halves. 41 to 46 the ROM run
 * (RC_EN, RC_STATUS, RC_FIRST, RC_COUNT, RC_SIG0, RC_SIG1), 47 to 52 the CAM
 * run, and 53 to 60 the match vector of a port search of zero in each CAM
 * after the runs, as low and high halves. */
static int write_romcam(const char *rom_name, const char *name) {
  uint64_t match;
  int i, e;
  FILE *out;

  abr_rc_reset();
  for (i = ABR_RC_NUM_ROMS; i < ABR_RC_NUM_INSTS; i++) abr_rc_cam_fill(i, 0, 0);
  if (abr_rc_fault_rom_flip(RC_ROM_FAULT, RC_ROM_FAULT_ADDR, RC_ROM_FAULT_BIT) != 0) return 1;
  if (abr_rc_fault_cam_cell(RC_CAM_FAULT, RC_CAM_FAULT_ENTRY, RC_CAM_FAULT_BIT,
                            RC_CAM_FAULT_VALUE) != 0)
    return 1;

  out = fopen(rom_name, "w");
  if (out == NULL) return 1;
  for (i = 0; i < ABR_RC_NUM_ROMS; i++)
    for (e = 0; e < ABR_RC_ROM_WORDS; e++)
      fprintf(out, "%016llx\n", (unsigned long long)abr_rc_rom_word(i, e));
  fclose(out);

  out = fopen(name, "w");
  if (out == NULL) return 1;
  fprintf(out, "%08x\n%08x\n%08x\n", RC_ROM_FAULT, RC_ROM_FAULT_ADDR, RC_ROM_FAULT_BIT);
  fprintf(out, "%08x\n%08x\n%08x\n%08x\n%08x\n", RC_CAM_FAULT, ABR_RC_FAULT_CAM_CELL,
          RC_CAM_FAULT_ENTRY, RC_CAM_FAULT_BIT, RC_CAM_FAULT_VALUE);
  fprintf(out, "%08x\n", COUNT(rc_reads));
  for (i = 0; i < RC_MAX_READS; i++) {
    uint64_t word = 0;
    if (i < COUNT(rc_reads)) word = abr_rc_rom_expect(rc_reads[i][0], rc_reads[i][1]);
    fprintf(out, "%08x\n%08x\n%08x\n%08x\n", i < COUNT(rc_reads) ? rc_reads[i][0] : 0,
            i < COUNT(rc_reads) ? rc_reads[i][1] : 0, (unsigned)(word & 0xFFFFFFFFu),
            (unsigned)(word >> 32));
  }

  /* RUNS
   * Each CAM of a run is left as the model's replay leaves it. */
  abr_rc_run_begin();
  if (abr_rc_predict(RC_ROM_RUN, -1, 0) < 0) return 1;
  put_rc_regs(out, RC_ROM_RUN);
  abr_rc_run_end();
  abr_rc_run_begin();
  if (abr_rc_predict(RC_CAM_RUN, -1, 0) < 0) return 1;
  put_rc_regs(out, RC_CAM_RUN);
  abr_rc_run_end();
  for (i = ABR_RC_NUM_ROMS; i < ABR_RC_NUM_INSTS; i++) {
    if ((RC_CAM_RUN >> i) & 1)
      for (e = 0; e < ABR_RC_CAM_ENTRIES; e++) {
        uint64_t word = abr_rc_pred_cam(i, e);
        abr_rc_cam_write(i, e, word & ABR_RC_DATA_MASK, (word & ABR_RC_VALID_BIT) != 0);
      }
    match = abr_rc_cam_expect_search(i, 0);
    fprintf(out, "%08x\n%08x\n", (unsigned)(match & 0xFFFFFFFFu), (unsigned)(match >> 32));
  }
  fclose(out);
  if (abr_rc_bad_accesses() != 0) return 1;
  return 0;
}

int main(int argc, char **argv) {
  uint32_t store[ABR_FUSE_WORDS];
  abr_fuse_walk_t walk;
  abr_spares_t spares, second;
  FILE *out;
  int pos, len, i;

  if (COUNT(queries) > MAX_QUERIES) return 1;
  if (COUNT(queries) + COUNT(fault_queries) > MAX_QUERIES) return 1;
  if (COUNT(rc_reads) > RC_MAX_READS) return 1;
  if (argc != 8) {
    fprintf(stderr, "usage: %s FUSE_HEX EXPECT_HEX REPAIR_HEX ECC_HEX VMIN_HEX ROM_HEX ROMCAM_HEX\n",
            argv[0]);
    return 2;
  }

  /* IMAGE
   * First insertion at word 0, a word that is not a good header, then the
   * second insertion. */
  memset(store, 0, sizeof(store));
  len = abr_fuse_encode(first_recs, COUNT(first_recs), &store[0]);
  if (len < 0) return 1;
  pos = len;
  store[pos++] = 0x5A5A0F0Fu;
  len = abr_fuse_encode(second_recs, COUNT(second_recs), &store[pos]);
  if (len < 0) return 1;
  if (abr_dpi_fuse_selftest() != 0) return 1;

  /* POWER-UP
   * Every decoded record written fused in walk order, refusals included. */
  abr_fuse_walk(store, &walk);
  memset(&spares, 0, sizeof(spares));
  for (i = 0; i < walk.num_recs; i++) abr_spare_write(&spares, &walk.rec[i], 1);

  out = fopen(argv[1], "w");
  if (out == NULL) return 1;
  for (i = 0; i < ABR_FUSE_WORDS; i++) fprintf(out, "%08x\n", store[i]);
  fclose(out);

  /* EXPECTATIONS
   * Word 0 the records broadcast, 1 the append pointer, 2 the query count,
   * then per query the REP_SEL record, the REP_STATUS value and its mask. */
  out = fopen(argv[2], "w");
  if (out == NULL) return 1;
  fprintf(out, "%08x\n%08x\n%08x\n", walk.num_recs, walk.append, COUNT(queries));
  for (i = 0; i < COUNT(queries); i++) {
    unsigned value, mask;
    expected_status(&spares, &queries[i], &value, &mask);
    fprintf(out, "%08x\n%08x\n%08x\n", abr_rep_pack(&queries[i]), value, mask);
  }
  for (; i < MAX_QUERIES; i++) fprintf(out, "0\n0\n0\n");
  fclose(out);
  printf("fuse image: %d insertions, %d records, append %d\n", walk.num_ins, walk.num_recs,
         walk.append);
  if (write_repair(argv[3], store, walk.append, &spares, &second) != 0) return 1;
  if (write_ecc(argv[4], &second) != 0) return 1;
  if (write_vmin(argv[5], &second) != 0) return 1;
  return write_romcam(argv[6], argv[7]);
}
