#include <stdio.h>
#include <string.h>

#include "abr_model.h"
#include "abr_vmin_model.h"

static int errors;
static int checks;

static void expect(int ok, const char *what) {
  checks++;
  if (ok) return;
  errors++;
  printf("ERROR %s\n", what);
}

static void expect_int(int seen, int wanted, const char *what) {
  char text[200];
  snprintf(text, sizeof(text), "%s: %d, expected %d", what, seen, wanted);
  expect(seen == wanted, text);
}

/* CASE HELPERS */

enum { MARCH_C = 0, MARCH_SS = 1, SOLID = 1 };

static svBitVecVal mem_en[2];

static void start_case(void) {
  abr_dpi_fault_clear(-1);
  abr_dpi_supply_level(ABR_LEVEL_NOMINAL);
  abr_vmin_model_reset();
  memset(mem_en, 0, sizeof(mem_en));
}

static void enable(int mem) { mem_en[mem / 32] |= (svBitVecVal)1 << (mem % 32); }

static int sweep(int first, int last, int step, int commits, int abandon) {
  return abr_vmin_model_sweep(mem_en, first, last, step, MARCH_C, 0, 0, SOLID, commits, abandon);
}

static void expect_levels(const int *wanted, int count, const char *what) {
  char text[200];
  int i;
  expect_int(abr_vmin_model_level_count(), count, what);
  for (i = 0; i < count; i++) {
    snprintf(text, sizeof(text), "%s, level %d", what, i);
    expect_int(abr_vmin_model_levels(i), wanted[i], text);
  }
  snprintf(text, sizeof(text), "%s, past the last level", what);
  expect_int(abr_vmin_model_levels(count), -1, text);
}

static void expect_entry(int mem, int state, int level, const char *what) {
  char text[200];
  int seen_state, seen_level;
  abr_vmin_model_entry(mem, &seen_state, &seen_level);
  snprintf(text, sizeof(text), "%s, memory %d state", what, mem);
  expect_int(seen_state, state, text);
  snprintf(text, sizeof(text), "%s, memory %d level", what, mem);
  expect_int(seen_level, level, text);
}

static void expect_summary(uint64_t done, uint64_t fail, const char *what) {
  svBitVecVal seen_done[2], seen_fail[2];
  char text[200];
  abr_vmin_model_summary(seen_done, seen_fail);
  snprintf(text, sizeof(text), "%s, DONE 0x%x%08x expected 0x%llx", what, seen_done[1],
           seen_done[0], (unsigned long long)done);
  expect(seen_done[0] == (svBitVecVal)done && seen_done[1] == (svBitVecVal)(done >> 32), text);
  snprintf(text, sizeof(text), "%s, FAIL 0x%x%08x expected 0x%llx", what, seen_fail[1],
           seen_fail[0], (unsigned long long)fail);
  expect(seen_fail[0] == (svBitVecVal)fail && seen_fail[1] == (svBitVecVal)(fail >> 32), text);
}

static void expect_run(int index, uint64_t mems, const char *what) {
  svBitVecVal seen[2];
  char text[200];
  abr_vmin_model_run_set(index, seen);
  snprintf(text, sizeof(text), "%s, run 0x%x%08x expected 0x%llx", what, seen[1], seen[0],
           (unsigned long long)mems);
  expect(seen[0] == (svBitVecVal)mems && seen[1] == (svBitVecVal)(mems >> 32), text);
}

static int fails(int mem, int level) { return abr_vmin_model_fails(mem, level, MARCH_C, 0, 0, SOLID); }

#define BIT(m) ((uint64_t)1 << (m))

/* ARRAY MODEL */

static void check_weak_cell(void) {
  svBitVecVal word[ABR_DATA_WORDS];

  start_case();
  expect_int(abr_dpi_fault_weak(5, 10, 1, 7, 20, 1), 0, "weak cell accepted");
  expect_int(abr_dpi_fault_weak(5, 516, 0, 0, 20, 1), -1, "weak cell past the spare rows");
  expect_int(abr_dpi_fault_weak(5, 0, 0, 83, 20, 1), -1, "weak cell past the slots");
  expect_int(abr_dpi_fault_weak(5, 0, 0, 0, 65, 1), -1, "weak threshold above nominal");

  memset(word, 0, sizeof(word));
  abr_dpi_write(5, 10, 1, word);
  abr_dpi_read(5, 10, 1, word);
  expect_int((int)((word[0] >> 7) & 1), 0, "weak cell at nominal reads what was written");

  abr_dpi_supply_level(19);
  abr_dpi_read(5, 10, 1, word);
  expect_int((int)((word[0] >> 7) & 1), 1, "weak cell below its threshold reads its value");
  expect_int((int)(word[0] & ~(1u << 7)), 0, "other bits of the word are good below threshold");
  abr_dpi_read(5, 10, 0, word);
  expect_int((int)((word[0] >> 7) & 1), 0, "other column select unaffected");

  /* a write below threshold stores */
  memset(word, 0xff, sizeof(word));
  abr_dpi_write(5, 10, 1, word);
  expect_int(abr_dpi_peek(5, 10, 1, 7), 1, "write below threshold stores");
  memset(word, 0, sizeof(word));
  abr_dpi_write(5, 10, 1, word);
  expect_int(abr_dpi_peek(5, 10, 1, 7), 0, "write of 0 below threshold stores");

  abr_dpi_supply_level(20);
  abr_dpi_read(5, 10, 1, word);
  expect_int((int)((word[0] >> 7) & 1), 0, "weak cell at its threshold is good");

  abr_dpi_supply_level(0);
  abr_dpi_fault_clear(5);
  abr_dpi_read(5, 10, 1, word);
  expect_int((int)((word[0] >> 7) & 1), 0, "fault clear removes the weak cell");
  abr_dpi_supply_level(ABR_LEVEL_NOMINAL);
}

/* ONE LEVEL */

static void check_fails(void) {
  start_case();
  abr_dpi_fault_weak(0, 100, 2, 40, 20, 1);
  abr_dpi_fault_weak(33, 5, 3, 143, 41, 0);
  expect_int(fails(0, 20), 0, "tag weak cell at its threshold");
  expect_int(fails(0, 19), 1, "tag weak cell below its threshold");
  expect_int(fails(0, 0), 1, "tag weak cell at level 0");
  expect_int(fails(1, 0), 0, "neighbour of a weak memory");
  expect_int(fails(33, 41), 0, "data-buffer weak cell reading 0 at its threshold");
  expect_int(fails(33, 40), 1, "data-buffer weak cell reading 0 below its threshold");
  expect_int(abr_vmin_model_fails(33, 40, MARCH_SS, 1, 1, 0xf), 1, "March SS, every background");
}

/* SPARES */

static void check_spares(void) {
  start_case();
  expect_int(abr_vmin_model_spare(1, 0, 1, 0, 3), -1, "second local column of a tag bank");
  expect_int(abr_vmin_model_spare(2, 8, 0, 0, 3), -1, "global row outside the tag groups");
  expect_int(abr_vmin_model_spare(3, 8, 0, 0, 3), -1, "common column outside the tag groups");
  expect_int(abr_vmin_model_spare(0, 40, 0, 0, 64), -1, "tracker row past the logical rows");
  expect_int(abr_vmin_model_spare(1, 32, 1, 0, 144), -1, "data-buffer bit past the logical bits");
  expect_int(abr_vmin_model_spare(0, 48, 0, 0, 0), -1, "memory 48");
  expect_int(abr_vmin_model_spare(4, 0, 0, 0, 0), -1, "kind 4");
  expect_int(abr_vmin_model_spare(0, 40, 2, 0, 0), -1, "spare index 2");

  /* local row: weak in the unused spare, then in use, weak normal row hidden */
  abr_dpi_fault_weak(36, 128, 0, 10, 30, 1);
  abr_dpi_fault_weak(36, 7, 2, 11, 30, 1);
  expect_int(fails(36, 0), 1, "weak normal row 7 seen");
  expect_int(abr_vmin_model_spare(0, 36, 0, 0, 7), 0, "local row 0 on row 7");
  expect_int(abr_vmin_model_spare(0, 36, 0, 0, 9), -2, "local row 0 already in use");
  expect_int(fails(36, 0), 1, "weak cell of local row 0 serving row 7");
  start_case();
  abr_dpi_fault_weak(36, 128, 0, 10, 30, 1);
  expect_int(fails(36, 0), 0, "weak cell of an unused spare row");
  abr_dpi_fault_weak(36, 7, 2, 11, 30, 1);
  abr_vmin_model_spare(0, 36, 1, 0, 7);
  expect_int(fails(36, 0), 0, "weak normal row 7 replaced by a good local row 1");
  abr_vmin_model_spare(0, 36, 0, 0, 7);
  expect_int(fails(36, 0), 0, "local row 1 wins over a weak local row 0 on the same row");

  /* local column of a tracker */
  start_case();
  abr_dpi_fault_weak(40, 3, 1, 96, 30, 1);
  abr_dpi_fault_weak(40, 20, 0, 5, 30, 1);
  expect_int(fails(40, 29), 1, "weak normal bit 5 seen");
  abr_vmin_model_spare(1, 40, 1, 0, 5);
  expect_int(fails(40, 29), 0, "weak normal bit 5 replaced, weak slot 0 unused");
  abr_vmin_model_spare(1, 40, 0, 0, 60);
  expect_int(fails(40, 29), 1, "weak slot 0 serving bit 60");
  expect_int(fails(40, 30), 0, "weak slot 0 at its threshold");

  /* global row, all four blocks of the group */
  start_case();
  abr_dpi_fault_weak(9, 514, 3, 70, 25, 1);
  expect_int(fails(9, 0), 0, "weak cell of an unused global row");
  abr_vmin_model_spare(2, 2, 0, 0, 100);
  expect_int(fails(9, 24), 1, "weak cell of global row 0 in block 1");
  expect_int(fails(8, 0), 0, "block 0 of the group, its global row good");
  abr_vmin_model_spare(0, 9, 1, 0, 100);
  expect_int(fails(9, 0), 1, "global row wins over a local row on the same row");

  /* common column, one block */
  start_case();
  abr_dpi_fault_weak(14, 300, 0, 81, 25, 1);
  abr_dpi_fault_weak(13, 300, 0, 81, 25, 1);
  abr_vmin_model_spare(3, 3, 0, 2, 50);
  expect_int(fails(14, 0), 1, "weak cell of common column 0 serving block 2");
  expect_int(fails(13, 0), 0, "weak slot of common column 0 in block 1, not served");
  abr_vmin_model_spare(3, 3, 1, 2, 50);
  expect_int(fails(14, 0), 0, "common column 1 wins over a weak common column 0");
  abr_vmin_model_spare(1, 14, 0, 0, 50);
  expect_int(fails(14, 0), 0, "common columns win over the local column");
}

/* LEVEL SEQUENCE */

static void check_levels(void) {
  static const int borrow[] = {5, 3, 1};
  static const int even[] = {6, 4, 2, 0};
  static const int tens[] = {50, 40, 30, 20, 10};
  static const int single[] = {10};
  static const int equal[] = {7};
  static const int top[] = {63, 62};

  start_case();
  enable(44);
  expect_int(sweep(5, 0, 2, -1, 0), ABR_VMIN_DONE, "5/0/2 outcome");
  expect_levels(borrow, 3, "5/0/2, the borrow after level 1 ends the sweep");
  expect_int(abr_vmin_model_last_level(), 1, "5/0/2 last level");
  expect_int(abr_vmin_model_count(), 3, "5/0/2 commits");
  expect_entry(44, ABR_VMIN_PASSED, 1, "5/0/2");

  expect_int(sweep(6, 0, 2, -1, 0), ABR_VMIN_DONE, "6/0/2 outcome");
  expect_levels(even, 4, "6/0/2 ends at level 0");
  expect_int(sweep(50, 5, 10, -1, 0), ABR_VMIN_DONE, "50/5/10 outcome");
  expect_levels(tens, 5, "50/5/10 stops above the last level");
  expect_int(sweep(10, 5, 8, -1, 0), ABR_VMIN_DONE, "10/5/8 outcome");
  expect_levels(single, 1, "step larger than the range");
  expect_int(sweep(10, 0, 63, -1, 0), ABR_VMIN_DONE, "10/0/63 outcome");
  expect_levels(single, 1, "step larger than the first level");
  expect_int(sweep(7, 7, 1, -1, 0), ABR_VMIN_DONE, "7/7/1 outcome");
  expect_levels(equal, 1, "first equal to last");
  expect_entry(44, ABR_VMIN_PASSED, 7, "first equal to last");
  expect_int(sweep(63, 62, 1, -1, 0), ABR_VMIN_DONE, "63/62/1 outcome");
  expect_levels(top, 2, "63/62/1");
  expect_int(sweep(63, 0, 1, -1, 0), ABR_VMIN_DONE, "63/0/1 outcome");
  expect_int(abr_vmin_model_level_count(), 64, "63/0/1 level count");
  expect_int(abr_vmin_model_levels(63), 0, "63/0/1 last level");

  expect_int(sweep(5, 6, 1, -1, 0), -1, "last above first refused");
  expect_int(sweep(5, 0, 0, -1, 0), -1, "step 0 refused");
  expect_int(sweep(64, 0, 1, -1, 0), -1, "first level 64 refused");

  start_case();
  expect_int(sweep(5, 0, 1, -1, 0), ABR_VMIN_DONE, "no memory enabled, done");
  expect_int(abr_vmin_model_level_count(), 0, "no memory enabled, no level requested");
  expect_int(abr_vmin_model_last_level(), -1, "no memory enabled, no last level");
  expect_int(abr_vmin_model_count(), 0, "no memory enabled, no commit");
  expect_summary(0, 0, "no memory enabled");
}

/* SWEEPS */

static void check_sweeps(void) {
  static const int tens[] = {50, 40, 30, 20, 10};
  static const int early[] = {50, 40, 30, 20, 10};
  int m;

  /* memory 0 weak below 20, memory 33 below 40, memory 44 good, memory 1 below 60 */
  start_case();
  abr_dpi_fault_weak(0, 100, 2, 40, 20, 1);
  abr_dpi_fault_weak(33, 5, 3, 143, 40, 0);
  abr_dpi_fault_weak(1, 511, 3, 0, 60, 1);
  enable(0);
  enable(1);
  enable(33);
  enable(44);
  expect_int(sweep(50, 10, 10, -1, 0), ABR_VMIN_DONE, "four memories, outcome");
  expect_levels(tens, 5, "four memories");
  expect_int(abr_vmin_model_count(), 5, "four memories, commits");
  expect_entry(0, ABR_VMIN_FAILED, 20, "four memories");
  expect_entry(33, ABR_VMIN_FAILED, 40, "four memories");
  expect_entry(44, ABR_VMIN_PASSED, 10, "four memories");
  expect_entry(1, ABR_VMIN_FAILED_FIRST, 50, "failing at the first level");
  expect_entry(2, ABR_VMIN_NOT_RUN, 0, "four memories, memory outside MEM_EN");
  expect_summary(BIT(0) | BIT(44), BIT(0), "four memories, last level's run");
  expect_run(0, BIT(0) | BIT(1) | BIT(33) | BIT(44), "four memories, run of level 50");
  expect_run(1, BIT(0) | BIT(33) | BIT(44), "four memories, run of level 40");
  expect_run(3, BIT(0) | BIT(44), "four memories, run of level 20");
  expect_run(5, 0, "four memories, past the last level");
  expect_int(abr_vmin_model_mem_status(0), 5, "memory 0 fails the last run");
  expect_int(abr_vmin_model_mem_status(44), 1, "memory 44 passes the last run");
  expect_int(abr_vmin_model_mem_status(33), 0, "memory 33 not in the last run");
  expect_int(abr_vmin_model_mem_status(1), 0, "memory 1 not in the last run");

  /* early end: every memory still in the sweep failed at level 10 */
  memset(mem_en, 0, sizeof(mem_en));
  enable(0);
  enable(33);
  expect_int(sweep(50, 0, 10, -1, 0), ABR_VMIN_DONE, "early end, outcome");
  expect_levels(early, 5, "early end after level 10, level 0 not requested");
  expect_int(abr_vmin_model_count(), 5, "early end, commits");
  expect_entry(0, ABR_VMIN_FAILED, 20, "early end");
  expect_entry(33, ABR_VMIN_FAILED, 40, "early end");
  expect_summary(BIT(0), BIT(0), "early end, last level's run");

  /* every memory fails at the first level */
  memset(mem_en, 0, sizeof(mem_en));
  enable(1);
  expect_int(sweep(50, 0, 10, -1, 0), ABR_VMIN_DONE, "all failing at the first level, outcome");
  expect_int(abr_vmin_model_level_count(), 1, "all failing at the first level, one level");
  expect_int(abr_vmin_model_count(), 1, "all failing at the first level, one commit");
  expect_entry(1, ABR_VMIN_FAILED_FIRST, 50, "all failing at the first level");

  /* every memory passing */
  start_case();
  for (m = 0; m < ABR_NUM_MEMS; m++) enable(m);
  abr_dpi_fault_weak(47, 10, 0, 0, 3, 1);
  expect_int(sweep(9, 3, 3, -1, 0), ABR_VMIN_DONE, "every memory passing, outcome");
  expect_int(abr_vmin_model_level_count(), 3, "every memory passing, levels 9, 6, 3");
  for (m = 0; m < ABR_NUM_MEMS; m++) expect_entry(m, ABR_VMIN_PASSED, 3, "every memory passing");
  expect_summary(((uint64_t)1 << 48) - 1, 0, "every memory passing, last run");
}

/* ABANDONS */

static void check_abandons(void) {
  start_case();
  abr_dpi_fault_weak(0, 100, 2, 40, 20, 1);
  abr_dpi_fault_weak(33, 5, 3, 143, 40, 0);
  enable(0);
  enable(33);
  enable(44);

  /* before the first commit */
  expect_int(sweep(50, 10, 10, 0, ABR_VMIN_TIMEOUT), ABR_VMIN_TIMEOUT, "time-out at level 50");
  expect_int(abr_vmin_model_count(), 0, "time-out at level 50, no commit");
  expect_entry(0, ABR_VMIN_NOT_RUN, 0, "time-out at level 50");
  expect_entry(44, ABR_VMIN_NOT_RUN, 0, "time-out at level 50");
  expect_summary(0, 0, "time-out at level 50");
  expect_int(abr_vmin_model_level_count(), 5, "time-out at level 50, natural level count");

  /* after two commits, abandoned at level 30 */
  expect_int(sweep(50, 10, 10, 2, ABR_VMIN_STOPPED), ABR_VMIN_STOPPED, "stop at level 30");
  expect_int(abr_vmin_model_count(), 2, "stop at level 30, commits");
  expect_entry(0, ABR_VMIN_PASSED, 40, "stop at level 30");
  expect_entry(33, ABR_VMIN_PASSED, 40, "stop at level 30");
  expect_entry(44, ABR_VMIN_PASSED, 40, "stop at level 30");
  expect_summary(BIT(0) | BIT(33) | BIT(44), 0, "stop at level 30, run of level 40");

  /* supply lost at level 20, after memory 33 failed at 30 */
  expect_int(sweep(50, 10, 10, 3, ABR_VMIN_SUPPLY_LOST), ABR_VMIN_SUPPLY_LOST, "lost at 20");
  expect_entry(0, ABR_VMIN_PASSED, 30, "supply lost at level 20");
  expect_entry(33, ABR_VMIN_FAILED, 40, "supply lost at level 20");
  expect_summary(BIT(0) | BIT(33) | BIT(44), BIT(33), "supply lost at level 20, run of level 30");

  /* a stop in step 4 of the last level keeps every commit and ends stopped */
  expect_int(sweep(50, 10, 10, 5, ABR_VMIN_STOPPED), ABR_VMIN_STOPPED, "stop after the last commit");
  expect_int(abr_vmin_model_count(), 5, "stop after the last commit, commits");
  expect_entry(0, ABR_VMIN_FAILED, 20, "stop after the last commit");
  expect_entry(44, ABR_VMIN_PASSED, 10, "stop after the last commit");

  /* an abandon after the natural end is no abandon */
  expect_int(sweep(50, 10, 10, 6, ABR_VMIN_STOPPED), ABR_VMIN_DONE, "stop after the end");
  expect_int(abr_vmin_model_count(), 5, "stop after the end, commits");
}

int main(void) {
  check_weak_cell();
  check_fails();
  check_spares();
  check_levels();
  check_sweeps();
  check_abandons();
  printf("%d checks, %d errors\n", checks, errors);
  if (errors == 0) {
    printf("TEST PASSED model_vmin\n");
    return 0;
  }
  printf("TEST FAILED model_vmin\n");
  return 1;
}
