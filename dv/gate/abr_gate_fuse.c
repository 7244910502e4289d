/* Fuse image and expected results for the gate-level test. The image is
 * written with the reference model's encoder, the spare state comes from the
 * model's power-up walk, the bench's repair from the model's allocator, and the
 * programmed store from the model's programming. Every file is read by
 * $readmemh. */
#include <stdio.h>
#include <string.h>

#include "abr_alloc.h"
#include "abr_fuse.h"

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
static int write_repair(const char *name, uint32_t *store, int append, abr_spares_t *spares) {
  abr_spares_t repaired, programmed, second;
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
  memset(&second, 0, sizeof(second));
  for (i = 0; i < walk.num_recs; i++) abr_spare_write(&second, &walk.rec[i], 1);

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
    put_status(out, &second, query);
  }
  for (; i < MAX_QUERIES; i++) fprintf(out, "0\n0\n0\n0\n0\n0\n0\n");
  fclose(out);
  printf("repair: %d rows, %d columns, insertion of %d records at word %d, %d strobes\n", sol.rows,
         sol.cols, prog.records, prog.start, prog.pulses);
  return 0;
}

int main(int argc, char **argv) {
  uint32_t store[ABR_FUSE_WORDS];
  abr_fuse_walk_t walk;
  abr_spares_t spares;
  FILE *out;
  int pos, len, i;

  if (COUNT(queries) > MAX_QUERIES) return 1;
  if (COUNT(queries) + COUNT(fault_queries) > MAX_QUERIES) return 1;
  if (argc != 4) {
    fprintf(stderr, "usage: %s FUSE_HEX EXPECT_HEX REPAIR_HEX\n", argv[0]);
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
  return write_repair(argv[3], store, walk.append, &spares);
}
