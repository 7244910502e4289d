#ifndef ABR_FUSE_H
#define ABR_FUSE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum {
  ABR_FUSE_WORDS = 128,
  ABR_FUSE_MIN_LEN = 3,
  ABR_FUSE_MAX_RECS_PER_INS = 255,
  ABR_FUSE_SIGNATURE = 0xA5,
  ABR_FUSE_MAX_RECS = 1024, /* more than 126 payload words of 15-bit records */
  ABR_REP_LOC_ROW = 0,
  ABR_REP_LOC_COL = 1,
  ABR_REP_GLB_ROW = 2,
  ABR_REP_COM_COL = 3,
  ABR_TAG_GROUPS = 8,
  ABR_CHAIN_BITS = 1920,
  ABR_CHAIN_WORDS = 60
};

/* Repair record, packed as on the bus and in REP_WR: kind [19:18], target
 * [17:12], spare [11], block [10:9], addr [8:0] */
typedef struct {
  int kind;
  int target;
  int spare;
  int block;
  int addr;
} abr_rep_t;

uint32_t abr_rep_pack(const abr_rep_t *rec);
void abr_rep_unpack(uint32_t word, abr_rep_t *rec);

/* RECORD STREAM */

/* Bits of a record in the fuse payload */
int abr_fuse_rec_width(const abr_rep_t *rec);

/* CRC-16/CCITT-FALSE over words taken as four bytes, most significant first */
uint16_t abr_fuse_crc16(const uint32_t *words, int count);

/* One insertion for the records: header, payload and trailer. Returns its
 * length in words, or -1 when it cannot be written (no record, more than 255
 * records or longer than the store). */
int abr_fuse_encode(const abr_rep_t *recs, int count, uint32_t *words);

/* Header at store word start: both complements, length at least 3, fits */
int abr_fuse_header_good(uint32_t word, int start);

/* Trailer of the insertion of len words at words[0] */
int abr_fuse_trailer_ok(const uint32_t *words, int len);

/* Records of an insertion of len words: up to N, a record cut by the end of
 * the payload is dropped. Returns the number decoded. */
int abr_fuse_decode(const uint32_t *words, int len, abr_rep_t *recs, int max);

/* POWER-UP WALK */

typedef struct {
  int start;
  int len;
  int trailer_ok;
  int first_rec; /* index into the walk's records, trailer_ok only */
  int num_recs;
} abr_fuse_ins_t;

typedef struct {
  int num_ins; /* good headers met by the walk */
  abr_fuse_ins_t ins[ABR_FUSE_WORDS];
  int skipped; /* nonblank words skipped as one word */
  int num_recs; /* records broadcast, in broadcast order */
  abr_rep_t rec[ABR_FUSE_MAX_RECS];
  int append;
} abr_fuse_walk_t;

void abr_fuse_walk(const uint32_t *store, abr_fuse_walk_t *walk);

/* SPARE STATE */

typedef struct {
  int en;
  int fused;
  int block;
  int addr;
} abr_spare_t;

typedef struct {
  abr_spare_t loc_row[48][2];
  abr_spare_t loc_col[48][2];
  abr_spare_t glb_row[ABR_TAG_GROUPS][2];
  abr_spare_t com_col[ABR_TAG_GROUPS][2];
} abr_spares_t;

/* The spare a record names, or NULL when it does not exist */
abr_spare_t *abr_spare_find(abr_spares_t *spares, const abr_rep_t *rec);

/* Address inside the logical rows or bits the record's spare serves */
int abr_spare_addr_ok(const abr_rep_t *rec);

/* Bus write and mark. Each returns 0 when done and 1 when refused. */
int abr_spare_write(abr_spares_t *spares, const abr_rep_t *rec, int fused);
int abr_spare_mark(abr_spares_t *spares, const abr_rep_t *rec);

/* Records of every spare enabled and not fused, in the programming query
 * order. Returns the count. */
int abr_spare_unfused(const abr_spares_t *spares, abr_rep_t *recs, int max);

/* REPAIR CHAIN */

/* Image of the spare state, and the mask of its meaningful bits (the fused
 * flag, block and address of a free spare carry no meaning) */
void abr_chain_image(const abr_spares_t *spares, uint32_t *words, uint32_t *mask);

/* Spare state after a load of the image */
void abr_chain_load(abr_spares_t *spares, const uint32_t *words);

/* PROGRAMMING */

typedef struct {
  int records;      /* records of the insertion, 0 when nothing is written */
  int full;
  int header_retry; /* headers that read back wrong */
  int verify_fail;
  int start;        /* header word of the insertion */
  int len;
  int append;       /* pointer after the command */
  int pulses;       /* program strobes */
} abr_fuse_prog_t;

/* One FUSE_CTRL.PROGRAM on the store, with the bits in weak that never blow.
 * append is the pointer before the command. Spares are marked fused after a
 * clean verify. */
void abr_fuse_program(uint32_t *store, const uint32_t *weak, int append, abr_spares_t *spares,
                      abr_fuse_prog_t *res);

/* DPI-C */

void abr_dpi_fuse_reset(void);
void abr_dpi_fuse_poke(int addr, int value);
int abr_dpi_fuse_peek(int addr);
void abr_dpi_fuse_weak(int addr, int mask);
int abr_dpi_fuse_walk(void);
int abr_dpi_fuse_append(void);
int abr_dpi_fuse_skipped(void);
int abr_dpi_fuse_insertions(void);
void abr_dpi_fuse_insertion(int index, int *start, int *len, int *trailer_ok, int *num_recs);
int abr_dpi_fuse_record(int index);
void abr_dpi_fuse_enc_clear(void);
void abr_dpi_fuse_enc_add(int rec);
int abr_dpi_fuse_enc_build(void);
int abr_dpi_fuse_enc_word(int index);
int abr_dpi_fuse_rec_width(int rec);
int abr_dpi_fuse_build_full(int seed);
int abr_dpi_fuse_program(int *full, int *header_retry, int *verify_fail, int *start, int *len);
int abr_dpi_fuse_selftest(void);
void abr_dpi_spare_clear(void);
int abr_dpi_spare_write(int rec, int fused);
int abr_dpi_spare_mark(int rec);
int abr_dpi_spare_query(int rec, int *en, int *fused, int *block, int *addr);
int abr_dpi_spare_enabled(void);
int abr_dpi_chain_word(int index);
int abr_dpi_chain_mask(int index);
void abr_dpi_chain_set_word(int index, int value);
void abr_dpi_chain_apply(void);

#ifdef __cplusplus
}
#endif

#endif
