/* Fuse image and expected power-up results for the gate-level test. The image
 * is written with the reference model's encoder, and the expected spare state
 * comes from the model's power-up walk. Both files are read by $readmemh. */
#include <stdio.h>
#include <string.h>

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

int main(int argc, char **argv) {
  uint32_t store[ABR_FUSE_WORDS];
  abr_fuse_walk_t walk;
  abr_spares_t spares;
  FILE *out;
  int pos, len, i;

  if (COUNT(queries) > MAX_QUERIES) return 1;
  if (argc != 3) {
    fprintf(stderr, "usage: %s FUSE_HEX EXPECT_HEX\n", argv[0]);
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
  return 0;
}
