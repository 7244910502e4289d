#include <stdio.h>
#include <string.h>

#include "abr_alloc.h"
#include "abr_ecc_repair.h"

static int errors;
static int checks;

static void expect(int ok, const char *what) {
  checks++;
  if (ok) return;
  errors++;
  printf("ERROR %s\n", what);
}

/* CASE BUILDERS */

static abr_eccrep_group_t spares;
static abr_eccrep_result_t res;

static void start_case(int group) {
  memset(&spares, 0, sizeof(spares));
  memset(&res, 0, sizeof(res));
  res.group = group;
  res.tag = abr_eccrep_group_is_tag(group);
}

static void cell(int block, int row, int bit) {
  abr_eccrep_fail_t *f = &res.fail[res.fails];
  f->block = block;
  f->row = row;
  f->bit = bit;
  f->word = 0;
  f->entry = res.fails++;
  res.failing |= 1 << block;
}

static void word(int block, int row) {
  cell(block, row, 0);
  res.fail[res.fails - 1].word = 1;
}

static void used(abr_eccrep_spare_t *spare, int addr) {
  spare->en = 1;
  spare->addr = addr;
}

static int has_spare(int kind, int index, int block, int addr) {
  int i;
  for (i = 0; i < res.spares; i++) {
    const abr_eccrep_new_t *n = &res.spare[i];
    int served = kind == ABR_ECCLOG_SPARE_COM_COL ? n->block : n->target & 3;
    if (n->kind != kind || n->index != index || n->addr != addr) continue;
    if (kind != ABR_ECCLOG_SPARE_GLB_ROW && served != block) continue;
    return 1;
  }
  return 0;
}

static void solve_expect(int unrep, int min_spares, const char *what) {
  char text[200];
  int detail;
  abr_eccrep_solve(&spares, &res);
  snprintf(text, sizeof(text), "%s: unrepairable blocks 0x%x, expected 0x%x", what, res.unrep,
           unrep);
  expect(res.unrep == unrep, text);
  if (res.tag ? unrep != 0 : unrep == res.failing) return;
  snprintf(text, sizeof(text), "%s: %d spares, expected %d", what, res.min_spares, min_spares);
  expect(res.min_spares == min_spares && res.spares == min_spares, text);
  {
    int seen = abr_eccrep_model_check(&spares, &res, res.spare, res.spares, &detail);
    snprintf(text, sizeof(text), "%s: the solver's own assignment fails the check with %d at %d",
             what, seen, detail);
    expect(seen == ABR_ECCREP_OK, text);
  }
}

static abr_eccrep_new_t spare_rec(int kind, int target, int index, int block, int addr) {
  abr_eccrep_new_t n;
  n.kind = kind;
  n.target = target;
  n.index = index;
  n.block = block;
  n.addr = addr;
  return n;
}

/* SOLVER CASES
 * Each worked by hand from the tag-group allocation rules and the re-repair
 * table of the specification. */

static void solver_cases(void) {
  // A single cell takes a local row of its block, not a global row
  start_case(0);
  cell(1, 10, 5);
  solve_expect(0, 1, "single cell");
  expect(has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 0, 1, 10), "single cell on local row 0 of block 1");

  // A word needs a row; with both local rows in use it takes global row 0
  start_case(0);
  used(&spares.loc_row[0][0], 3);
  used(&spares.loc_row[0][1], 4);
  word(0, 7);
  solve_expect(0, 1, "word with local rows in use");
  expect(has_spare(ABR_ECCLOG_SPARE_GLB_ROW, 0, 0, 7), "word on global row 0");

  // Word line on local row 0 fails again: local row 1
  start_case(0);
  used(&spares.loc_row[2][0], 7);
  word(2, 7);
  solve_expect(0, 1, "word line on local row 0");
  expect(has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 1, 2, 7), "word line on local row 0 takes local row 1");

  // The same with local row 1 defective: a global row
  spares.loc_row[2][1].bad = 1;
  solve_expect(0, 1, "word line on local row 0, local row 1 defective");
  expect(has_spare(ABR_ECCLOG_SPARE_GLB_ROW, 0, 2, 7), "global row 0 instead");

  // And with the global rows defective too, a word cannot take columns
  spares.glb_row[0].bad = 1;
  spares.glb_row[1].bad = 1;
  solve_expect(0x4, 0, "word line on local row 0, no higher row left");

  // Word line on local row 1 with local row 0 free: local row 0 ranks lower
  start_case(0);
  used(&spares.loc_row[1][1], 30);
  word(1, 30);
  solve_expect(0, 1, "word line on local row 1");
  expect(has_spare(ABR_ECCLOG_SPARE_GLB_ROW, 0, 1, 30), "word line on local row 1 takes global 0");

  // Word line on global row 1: columns only, which a word cannot use
  start_case(0);
  used(&spares.glb_row[1], 9);
  word(0, 9);
  solve_expect(0x1, 0, "word on global row 1");

  // A cell on global row 1 takes the local column
  start_case(0);
  used(&spares.glb_row[1], 9);
  cell(0, 9, 3);
  solve_expect(0, 1, "cell on global row 1");
  expect(has_spare(ABR_ECCLOG_SPARE_LOC_COL, 0, 0, 3), "cell on global row 1 takes the column");

  // Word line on global row 0: global row 1
  start_case(0);
  used(&spares.glb_row[0], 9);
  word(3, 9);
  solve_expect(0, 1, "word on global row 0");
  expect(has_spare(ABR_ECCLOG_SPARE_GLB_ROW, 1, 3, 9), "word on global row 0 takes global row 1");

  // Bit on common column 1 of block 3: rows only
  start_case(0);
  used(&spares.com_col[1], 20);
  spares.com_col[1].block = 3;
  cell(3, 40, 20);
  solve_expect(0, 1, "bit on common column 1");
  expect(has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 0, 3, 40), "bit on common column 1 takes a row");

  // Bit on common column 0 of block 3 with no row left: common column 1
  start_case(0);
  used(&spares.com_col[0], 20);
  spares.com_col[0].block = 3;
  used(&spares.loc_row[3][0], 1);
  used(&spares.loc_row[3][1], 2);
  spares.glb_row[0].bad = 1;
  spares.glb_row[1].bad = 1;
  cell(3, 40, 20);
  solve_expect(0, 1, "bit on common column 0");
  expect(has_spare(ABR_ECCLOG_SPARE_COM_COL, 1, 3, 20), "bit on common column 0 takes common 1");

  // Bit on the local column of block 3 with no row left: a common column
  start_case(0);
  used(&spares.loc_col[3][0], 20);
  used(&spares.loc_row[3][0], 1);
  used(&spares.loc_row[3][1], 2);
  spares.glb_row[0].bad = 1;
  spares.glb_row[1].bad = 1;
  cell(3, 40, 20);
  solve_expect(0, 1, "bit on the local column");
  expect(has_spare(ABR_ECCLOG_SPARE_COM_COL, 0, 3, 20), "bit on the local column takes common 0");

  // Three rows of one bit in block 2, local column in use, slot 0 defective
  // in block 2: common column 1 beats three rows
  start_case(0);
  used(&spares.loc_col[2][0], 7);
  spares.com_bad[0] = 1 << 2;
  cell(2, 1, 40);
  cell(2, 2, 40);
  cell(2, 3, 40);
  solve_expect(0, 1, "bit line with slot 0 defective");
  expect(has_spare(ABR_ECCLOG_SPARE_COM_COL, 1, 2, 40), "common column 1 serves block 2");

  // Both slots defective in block 2: two local rows and a global row
  spares.com_bad[1] = 1 << 2;
  solve_expect(0, 3, "bit line with both slots defective");

  // A slot defective in another block does not count
  spares.com_bad[0] = 1 << 1;
  spares.com_bad[1] = 1 << 1;
  solve_expect(0, 1, "bit line with slots defective elsewhere");

  // Word line failing in all four blocks: one global row
  start_case(1);
  word(0, 12);
  word(1, 12);
  word(2, 12);
  word(3, 12);
  solve_expect(0, 1, "word line across four blocks");
  expect(has_spare(ABR_ECCLOG_SPARE_GLB_ROW, 0, 0, 12), "global row 0 at the word line");

  // A tag group is allocated as a whole: one block without a fit makes every
  // failing block unrepairable
  start_case(2);
  used(&spares.loc_row[0][0], 1);
  used(&spares.loc_row[0][1], 2);
  used(&spares.glb_row[0], 3);
  used(&spares.glb_row[1], 4);
  word(0, 5);
  cell(1, 8, 8);
  solve_expect(0x3, 0, "tag group unrepairable as a whole");

  // A block whose unused spare fails the spare test has failures too
  spares.loc_row[3][1].bad = 1;
  spares.com_bad[1] = 1 << 2;
  solve_expect(0xF, 0, "unrepairable tag group with spare defects in blocks 2 and 3");
  used(&spares.com_col[1], 9);
  spares.com_col[1].block = 2;
  solve_expect(0xB, 0, "a defective slot in use for its block is not tested");

  // Data buffers stand alone: three words fail block 1 only
  start_case(8);
  word(1, 1);
  word(1, 2);
  word(1, 3);
  cell(2, 4, 100);
  solve_expect(0x2, 1, "data buffer with three words");

  // Data-buffer bit on local column 1: rows only
  start_case(8);
  used(&spares.loc_col[0][1], 100);
  cell(0, 5, 100);
  solve_expect(0, 1, "bit on local column 1");
  expect(has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 0, 0, 5), "bit on local column 1 takes a row");

  // Tracker bit on local column 0 with both rows in use: local column 1
  start_case(10);
  used(&spares.loc_col[1][0], 50);
  used(&spares.loc_row[1][0], 6);
  used(&spares.loc_row[1][1], 7);
  cell(1, 5, 50);
  solve_expect(0, 1, "bit on local column 0");
  expect(has_spare(ABR_ECCLOG_SPARE_LOC_COL, 1, 1, 50), "bit on local column 0 takes column 1");

  // Two cells on two rows and two bits of a tracker: two spares
  start_case(11);
  cell(2, 3, 10);
  cell(2, 9, 11);
  solve_expect(0, 2, "two separate cells");
}

/* CHECKS OF A DESIGN ASSIGNMENT */

static void check_case(const abr_eccrep_new_t *got, int num, int want, const char *what) {
  char text[160];
  int detail, seen = abr_eccrep_model_check(&spares, &res, got, num, &detail);
  snprintf(text, sizeof(text), "%s: check gave %d, expected %d", what, seen, want);
  expect(seen == want, text);
}

static void checker_cases(void) {
  abr_eccrep_new_t got[4];

  start_case(0);
  used(&spares.loc_row[1][1], 30);
  spares.loc_row[1][0].bad = 0;
  word(1, 30);
  cell(2, 6, 9);
  abr_eccrep_solve(&spares, &res);

  got[0] = spare_rec(ABR_ECCLOG_SPARE_GLB_ROW, 0, 0, 0, 30);
  got[1] = spare_rec(ABR_ECCLOG_SPARE_LOC_ROW, 2, 0, 0, 6);
  check_case(got, 2, ABR_ECCREP_OK, "global row and local row");

  got[1] = spare_rec(ABR_ECCLOG_SPARE_LOC_COL, 2, 0, 0, 9);
  check_case(got, 2, ABR_ECCREP_OK, "global row and local column");

  got[1] = spare_rec(ABR_ECCLOG_SPARE_LOC_ROW, 2, 1, 0, 6);
  check_case(got, 2, ABR_ECCREP_ORDER, "local row 1 while local row 0 is free");

  got[1] = spare_rec(ABR_ECCLOG_SPARE_LOC_ROW, 2, 0, 0, 7);
  check_case(got, 2, ABR_ECCREP_USELESS, "local row on another row");

  check_case(got, 1, ABR_ECCREP_UNCOVERED, "a location left");

  got[0] = spare_rec(ABR_ECCLOG_SPARE_LOC_ROW, 1, 0, 0, 30);
  check_case(got, 1, ABR_ECCREP_USELESS, "local row 0 under local row 1");

  got[0] = spare_rec(ABR_ECCLOG_SPARE_LOC_ROW, 1, 1, 0, 30);
  check_case(got, 1, ABR_ECCREP_NOT_FREE, "a spare in use");

  got[0] = spare_rec(ABR_ECCLOG_SPARE_GLB_ROW, 0, 1, 0, 30);
  got[1] = spare_rec(ABR_ECCLOG_SPARE_LOC_ROW, 2, 0, 0, 6);
  check_case(got, 2, ABR_ECCREP_ORDER, "global row 1 while global row 0 is free");

  spares.glb_row[0].bad = 1;
  abr_eccrep_solve(&spares, &res);
  check_case(got, 2, ABR_ECCREP_OK, "global row 1 with global row 0 defective");
  got[0] = spare_rec(ABR_ECCLOG_SPARE_GLB_ROW, 0, 0, 0, 30);
  check_case(got, 2, ABR_ECCREP_DEFECTIVE, "a defective global row");

  got[0] = spare_rec(ABR_ECCLOG_SPARE_GLB_ROW, 0, 1, 0, 30);
  got[2] = got[1];
  check_case(got, 3, ABR_ECCREP_TWICE, "a spare twice");

  got[2] = spare_rec(ABR_ECCLOG_SPARE_COM_COL, 0, 1, 2, 80);
  check_case(got, 3, ABR_ECCREP_BAD_SPARE, "a bit outside the memory");

  got[2] = spare_rec(ABR_ECCLOG_SPARE_LOC_COL, 2, 1, 0, 9);
  check_case(got, 3, ABR_ECCREP_BAD_SPARE, "a second local column of a tag bank");

  // An unrepairable group gets no spare
  spares.glb_row[1].bad = 1;
  abr_eccrep_solve(&spares, &res);
  expect(res.unrep == 0x6, "word on local row 1 with no global row: blocks 1 and 2 unrepairable");
  check_case(got + 1, 1, ABR_ECCREP_UNREP_SPARE, "a spare in an unrepairable group");
  check_case(got, 0, ABR_ECCREP_OK, "nothing for an unrepairable group");
}

/* CROSS-CHECK WITH THE GROUP AND LOCAL SOLVERS
 * With every spare free the outcome and the spare count equal those of the
 * exhaustive solvers that the repair-rate bench uses. */

static void cross_check(void) {
  int index, mismatches = 0, repaired = 0, maps = 0;
  for (index = 0; index < 3000; index++) {
    int shape = index % 3, cells = 1 + index % 8, block, i;
    const abr_fm_geom_t *geom = abr_fm_geom(shape);
    abr_fm_map_t map;
    int want_unrep = 0, want_cost = 0;

    abr_fm_generate(&map, shape, 1 + index / 3 % 4, cells, 700000u + (unsigned)index);
    start_case(shape == ABR_FM_TAG ? index % 8 : shape == ABR_FM_DBUF ? 8 : 10);
    for (i = 0; i < map.count; i++) cell(map.cell[i].block, map.cell[i].row, map.cell[i].bit);
    abr_eccrep_solve(&spares, &res);

    if (shape == ABR_FM_TAG) {
      abr_alloc_group_t sol;
      if (abr_alloc_group(&map, geom->glb_rows, geom->com_cols, geom->loc_rows, geom->loc_cols,
                          &sol)) {
        want_cost = sol.glb_rows + sol.com_cols;
        for (block = 0; block < 4; block++) want_cost += sol.block[block].rows + sol.block[block].cols;
      } else {
        want_unrep = res.failing;
      }
    } else {
      for (block = 0; block < 4; block++) {
        abr_alloc_local_t sol;
        if (!((res.failing >> block) & 1)) continue;
        if (abr_alloc_local(&map, block, geom->loc_rows, geom->loc_cols, &sol))
          want_cost += sol.rows + sol.cols;
        else
          want_unrep |= 1 << block;
      }
    }
    maps++;
    if (res.unrep != want_unrep || (res.unrep != res.failing && res.min_spares != want_cost)) {
      mismatches++;
      if (mismatches <= 5)
        printf("  map %d shape %d: unrepairable 0x%x cost %d, solvers 0x%x cost %d\n", index,
               shape, res.unrep, res.min_spares, want_unrep, want_cost);
    }
    if (res.unrep != res.failing) repaired++;
  }
  printf("cross-check: %d maps, %d repaired, %d differ from the exhaustive solvers\n", maps,
         repaired, mismatches);
  expect(mismatches == 0, "cross-check with the exhaustive solvers");
  expect(repaired > maps / 4 && repaired < maps, "cross-check reaches both verdicts");
}

/* THE LOG TABLE WITH THE REPAIR
 * Records through the log model, the start, the exhaustive outcome and the
 * end, with the table worked by hand from the specification. */

static abr_ecclog_t log_model;

static void log_edge(int mem, int addr, int bit, int uncorr) {
  abr_ecclog_edge_t edge;
  memset(&edge, 0, sizeof(edge));
  edge.rec_valid = 1;
  edge.rec_ready = 1;
  edge.mem = mem;
  edge.addr = addr;
  edge.bit = bit;
  edge.uncorr = uncorr;
  abr_ecclog_model_edge(&log_model, &edge);
}

static void log_start(void) {
  abr_ecclog_edge_t edge;
  memset(&edge, 0, sizeof(edge));
  edge.start = 1;
  abr_ecclog_model_edge(&log_model, &edge);
}

static void log_command(int cmd, int index) {
  abr_ecclog_edge_t edge;
  memset(&edge, 0, sizeof(edge));
  edge.cmd_valid = 1;
  edge.cmd = cmd;
  edge.cmd_index = index;
  abr_ecclog_model_edge(&log_model, &edge);
}

static void entry_expect(int index, int state, int kind, int count, int mem, int addr, int bit,
                         const char *what) {
  const abr_ecclog_entry_t *e = &log_model.entry[index];
  char text[200];
  snprintf(text, sizeof(text),
           "%s: entry %d is state %d kind %d count %d mem %d addr %d bit %d, expected "
           "%d %d %d %d %d %d",
           what, index, e->state, e->kind, e->count, e->mem, e->addr, e->bit, state, kind, count,
           mem, addr, bit);
  expect(e->state == state && e->kind == kind && e->count == count && e->mem == mem &&
             e->addr == addr && e->bit == bit,
         text);
}

/* Repair of the group the model chose, with the solver's own assignment */
static void log_repair(void) {
  abr_eccrep_fails_from_log(&log_model, log_model.group, &res);
  abr_eccrep_solve(&spares, &res);
  abr_eccrep_sort(res.spare, res.spares);
  abr_eccrep_apply(&log_model, res.spare, res.spares, res.unrep);
  {
    int i;
    for (i = 0; i < res.spares; i++) abr_eccrep_enable(&spares, &res.spare[i]);
  }
}

static void log_cases(void) {
  abr_ecclog_model_reset(&log_model, 8);
  memset(&spares, 0, sizeof(spares));

  // Cell A twice, cell B of the same row once, word C of another block
  log_edge(5, 0x28, 3, 0);
  log_edge(5, 0x28, 3, 0);
  log_edge(5, 0x29, 60, 0);
  log_edge(6, 0x40, 0, 1);
  entry_expect(0, ABR_ECCLOG_CONFIRMED, ABR_ECCLOG_CELL, 2, 5, 0x28, 3, "cell A");
  entry_expect(1, ABR_ECCLOG_COUNTING, ABR_ECCLOG_CELL, 1, 5, 0x29, 60, "cell B");
  entry_expect(2, ABR_ECCLOG_CONFIRMED, ABR_ECCLOG_WORD, 1, 6, 0x40, 0, "word C");
  expect(abr_ecclog_model_due(&log_model, 1) == 0, "no repair due without AUTO or a command");
  log_model.auto_en = 1;
  expect(abr_ecclog_model_due(&log_model, 1) == 1, "repair due with AUTO");

  log_start();
  expect(log_model.busy && log_model.group == 1, "repair of group 1");
  abr_eccrep_fails_from_log(&log_model, 1, &res);
  expect(res.fails == 2 && res.fail[0].entry == 0 && res.fail[1].entry == 2 && res.fail[1].word,
         "the two confirmed entries are the locations");

  // A record of the group is dropped during the repair
  log_edge(7, 0x10, 1, 0);
  expect(log_model.rec_outcome == ABR_ECCLOG_REC_IN_REPAIR, "record of the group dropped");

  // A on local row 0 of memory 5 frees B, C on local row 0 of memory 6
  log_repair();
  expect(res.spares == 2 && has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 0, 1, 10) &&
             has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 0, 2, 16),
         "local rows of memories 5 and 6");
  entry_expect(0, ABR_ECCLOG_SCRUB, ABR_ECCLOG_LOC_ROW, 0, 5, 40, 0, "cell A scrub pending");
  entry_expect(1, ABR_ECCLOG_FREE, 0, 0, 0, 0, 0, "cell B freed");
  entry_expect(2, ABR_ECCLOG_SCRUB, ABR_ECCLOG_LOC_ROW, 0, 6, 64, 0, "word C scrub pending");
  expect(!log_model.busy && log_model.repairs == 1 && log_model.mem_spares[5] == 1 &&
             log_model.mem_spares[6] == 1 && log_model.unrep == 0,
         "repair ended with two spares");

  // The row absorbs its records until it is released
  log_edge(5, 0x2B, 7, 1);
  entry_expect(0, ABR_ECCLOG_SCRUB, ABR_ECCLOG_LOC_ROW, 1, 5, 40, 0, "record absorbed");
  log_command(ABR_ECCLOG_CMD_RELEASE, 0);
  entry_expect(0, ABR_ECCLOG_FREE, 0, 0, 0, 0, 0, "released");

  // The row on local row 0 fails again: local row 1
  log_edge(5, 0x2A, 11, 1);
  log_start();
  log_repair();
  expect(res.spares == 1 && has_spare(ABR_ECCLOG_SPARE_LOC_ROW, 1, 1, 10),
         "re-repair of the row on local row 1");
  entry_expect(0, ABR_ECCLOG_SCRUB, ABR_ECCLOG_LOC_ROW, 0, 5, 40, 0, "second scrub-pending row");
  expect(log_model.mem_spares[5] == 2, "memory 5 holds two run-time spares");

  // And again: a word cannot take columns, so the global row 0
  log_command(ABR_ECCLOG_CMD_RELEASE, 0);
  log_edge(5, 0x28, 0, 1);
  log_start();
  log_repair();
  expect(res.spares == 1 && has_spare(ABR_ECCLOG_SPARE_GLB_ROW, 0, 0, 10),
         "third failure of the row on global row 0");
  entry_expect(0, ABR_ECCLOG_SCRUB, ABR_ECCLOG_GLB_ROW, 0, 4, 40, 0, "scrub-pending global row");
  expect(log_model.mem_spares[4] == 1 && log_model.mem_spares[5] == 3 &&
             log_model.mem_spares[7] == 1,
         "a global row counts in all four blocks");

  // Three words of a tracker: unrepairable, one entry covers the memory
  log_edge(40, 0x04, 0, 1);
  log_edge(40, 0x08, 0, 1);
  log_edge(40, 0x0C, 0, 1);
  log_edge(41, 0x0C, 2, 0);
  log_start();
  expect(log_model.group == 10, "repair of group 10");
  log_repair();
  expect(res.unrep == 0x1, "tracker 40 unrepairable");
  entry_expect(1, ABR_ECCLOG_UNREP, ABR_ECCLOG_MEMORY, 0, 40, 0, 0, "memory entry");
  entry_expect(3, ABR_ECCLOG_FREE, 0, 0, 0, 0, 0, "second word freed");
  entry_expect(4, ABR_ECCLOG_FREE, 0, 0, 0, 0, 0, "third word freed");
  entry_expect(5, ABR_ECCLOG_COUNTING, ABR_ECCLOG_CELL, 1, 41, 0x0C, 2, "other tracker counting");
  expect(log_model.unrep == 1 && log_model.repairs == 4 && log_model.mem_spares[40] == 0,
         "unrepairable counted, no spare");

  // The memory entry absorbs later records, then unblock frees it
  log_edge(40, 0x20, 5, 0);
  entry_expect(1, ABR_ECCLOG_UNREP, ABR_ECCLOG_MEMORY, 1, 40, 0, 0, "absorbed by the memory");
  log_command(ABR_ECCLOG_CMD_UNBLOCK, 1);
  entry_expect(1, ABR_ECCLOG_FREE, 0, 0, 0, 0, 0, "unblocked");
}

int main(void) {
  solver_cases();
  checker_cases();
  cross_check();
  log_cases();
  printf("%d checks, %d errors\n", checks, errors);
  if (errors == 0) printf("TEST PASSED model_ecc_repair\n");
  else printf("TEST FAILED model_ecc_repair: %d errors\n", errors);
  return errors != 0;
}
