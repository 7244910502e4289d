#include "abr_fuse.h"

#include <stdio.h>
#include <string.h>

/* SHAPES */

enum { NUM_MEMS = 48, FIRST_DBUF = 32, FIRST_TRK = 40 };

typedef struct {
  int rows;
  int bits;
  int row_width;
  int bit_width;
  int loc_cols;
} shape_t;

static const shape_t tag_shape = {512, 80, 9, 7, 1};
static const shape_t dbuf_shape = {128, 144, 7, 8, 2};
static const shape_t trk_shape = {64, 96, 6, 7, 2};

/* A memory above 47 takes the tracker widths, as the decoder does */
static const shape_t *mem_shape(int mem) {
  if (mem < FIRST_DBUF) return &tag_shape;
  if (mem < FIRST_TRK) return &dbuf_shape;
  return &trk_shape;
}

/* RECORDS */

uint32_t abr_rep_pack(const abr_rep_t *rec) {
  return ((uint32_t)(rec->kind & 3) << 18) | ((uint32_t)(rec->target & 63) << 12) |
         ((uint32_t)(rec->spare & 1) << 11) | ((uint32_t)(rec->block & 3) << 9) |
         (uint32_t)(rec->addr & 511);
}

void abr_rep_unpack(uint32_t word, abr_rep_t *rec) {
  rec->kind = (int)((word >> 18) & 3);
  rec->target = (int)((word >> 12) & 63);
  rec->spare = (int)((word >> 11) & 1);
  rec->block = (int)((word >> 9) & 3);
  rec->addr = (int)(word & 511);
}

static int addr_width(int kind, int target) {
  switch (kind) {
    case ABR_REP_LOC_ROW: return mem_shape(target)->row_width;
    case ABR_REP_LOC_COL: return mem_shape(target)->bit_width;
    case ABR_REP_GLB_ROW: return tag_shape.row_width;
    default: return tag_shape.bit_width;
  }
}

static int target_width(int kind) { return kind <= ABR_REP_LOC_COL ? 6 : 3; }

int abr_fuse_rec_width(const abr_rep_t *rec) {
  int width = 2 + target_width(rec->kind) + 1 + addr_width(rec->kind, rec->target);
  if (rec->kind == ABR_REP_COM_COL) width += 2;
  return width;
}

/* BIT STREAM */

typedef struct {
  uint32_t *words;
  int limit; /* bits */
  int pos;
} stream_t;

static void stream_put(stream_t *s, uint32_t value, int width) {
  int i;
  for (i = 0; i < width; i++, s->pos++) {
    if ((value >> i) & 1) s->words[s->pos / 32] |= 1u << (s->pos % 32);
  }
}

/* Returns -1 past the end of the stream */
static int stream_get(stream_t *s, int width) {
  int value = 0;
  int i;
  if (s->pos + width > s->limit) return -1;
  for (i = 0; i < width; i++, s->pos++) {
    if ((s->words[s->pos / 32] >> (s->pos % 32)) & 1) value |= 1 << i;
  }
  return value;
}

/* CRC AND FRAMING */

uint16_t abr_fuse_crc16(const uint32_t *words, int count) {
  uint16_t crc = 0xFFFF;
  int i, b, k;
  for (i = 0; i < count; i++) {
    for (b = 3; b >= 0; b--) {
      crc ^= (uint16_t)(((words[i] >> (8 * b)) & 0xFF) << 8);
      for (k = 0; k < 8; k++) crc = (uint16_t)((crc & 0x8000) ? (crc << 1) ^ 0x1021 : crc << 1);
    }
  }
  return crc;
}

static uint32_t header_word(int len, int count) {
  return (uint32_t)(len & 0xFF) | ((uint32_t)(~len & 0xFF) << 8) | ((uint32_t)(count & 0xFF) << 16) |
         ((uint32_t)(~count & 0xFF) << 24);
}

int abr_fuse_header_good(uint32_t word, int start) {
  int len = (int)(word & 0xFF);
  int count = (int)((word >> 16) & 0xFF);
  if (((word >> 8) & 0xFF) != (uint32_t)(~len & 0xFF)) return 0;
  if ((word >> 24) != (uint32_t)(~count & 0xFF)) return 0;
  return len >= ABR_FUSE_MIN_LEN && start + len <= ABR_FUSE_WORDS;
}

int abr_fuse_trailer_ok(const uint32_t *words, int len) {
  uint32_t trailer = words[len - 1];
  return (trailer & 0xFFFF) == abr_fuse_crc16(words, len - 1) &&
         (trailer >> 24) == ABR_FUSE_SIGNATURE;
}

int abr_fuse_encode(const abr_rep_t *recs, int count, uint32_t *words) {
  stream_t s;
  int bits = 0, payload, len, i;

  if (count < 1 || count > ABR_FUSE_MAX_RECS_PER_INS) return -1;
  for (i = 0; i < count; i++) bits += abr_fuse_rec_width(&recs[i]);
  payload = (bits + 31) / 32;
  len = payload + 2;
  if (len > ABR_FUSE_WORDS) return -1;

  memset(words, 0, sizeof(uint32_t) * (size_t)len);
  words[0] = header_word(len, count);
  s.words = &words[1];
  s.limit = payload * 32;
  s.pos = 0;
  for (i = 0; i < count; i++) {
    const abr_rep_t *rec = &recs[i];
    stream_put(&s, (uint32_t)rec->kind, 2);
    stream_put(&s, (uint32_t)rec->target, target_width(rec->kind));
    stream_put(&s, (uint32_t)rec->spare, 1);
    if (rec->kind == ABR_REP_COM_COL) stream_put(&s, (uint32_t)rec->block, 2);
    stream_put(&s, (uint32_t)rec->addr, addr_width(rec->kind, rec->target));
  }
  words[len - 1] = abr_fuse_crc16(words, len - 1) | ((uint32_t)ABR_FUSE_SIGNATURE << 24);
  return len;
}

int abr_fuse_decode(const uint32_t *words, int len, abr_rep_t *recs, int max) {
  stream_t s;
  int count = (int)((words[0] >> 16) & 0xFF);
  int decoded = 0;

  s.words = (uint32_t *)&words[1];
  s.limit = (len - 2) * 32;
  s.pos = 0;
  while (decoded < count && decoded < max) {
    abr_rep_t rec;
    int value;
    memset(&rec, 0, sizeof(rec));
    if ((value = stream_get(&s, 2)) < 0) break;
    rec.kind = value;
    if ((value = stream_get(&s, target_width(rec.kind))) < 0) break;
    rec.target = value;
    if ((value = stream_get(&s, 1)) < 0) break;
    rec.spare = value;
    if (rec.kind == ABR_REP_COM_COL) {
      if ((value = stream_get(&s, 2)) < 0) break;
      rec.block = value;
    }
    if ((value = stream_get(&s, addr_width(rec.kind, rec.target))) < 0) break;
    rec.addr = value;
    recs[decoded++] = rec;
  }
  return decoded;
}

/* POWER-UP WALK */

void abr_fuse_walk(const uint32_t *store, abr_fuse_walk_t *walk) {
  int pos = 0, last_blown = -1, good_extent = 0, i;

  memset(walk, 0, sizeof(*walk));
  for (i = 0; i < ABR_FUSE_WORDS; i++)
    if (store[i] != 0) last_blown = i;

  while (pos < ABR_FUSE_WORDS) {
    abr_fuse_ins_t *ins;
    uint32_t word = store[pos];
    if (word == 0) {
      pos++;
      continue;
    }
    if (!abr_fuse_header_good(word, pos)) {
      walk->skipped++;
      pos++;
      continue;
    }
    ins = &walk->ins[walk->num_ins++];
    ins->start = pos;
    ins->len = (int)(word & 0xFF);
    ins->trailer_ok = abr_fuse_trailer_ok(&store[pos], ins->len);
    ins->first_rec = walk->num_recs;
    if (ins->trailer_ok)
      ins->num_recs = abr_fuse_decode(&store[pos], ins->len, &walk->rec[walk->num_recs],
                                      ABR_FUSE_MAX_RECS - walk->num_recs);
    walk->num_recs += ins->num_recs;
    good_extent = pos + ins->len;
    pos += ins->len;
  }
  walk->append = last_blown + 1 > good_extent ? last_blown + 1 : good_extent;
}

/* SPARE STATE */

abr_spare_t *abr_spare_find(abr_spares_t *spares, const abr_rep_t *rec) {
  int spare = rec->spare & 1;
  switch (rec->kind) {
    case ABR_REP_LOC_ROW:
      return rec->target < NUM_MEMS ? &spares->loc_row[rec->target][spare] : NULL;
    case ABR_REP_LOC_COL:
      if (rec->target >= NUM_MEMS || spare >= mem_shape(rec->target)->loc_cols) return NULL;
      return &spares->loc_col[rec->target][spare];
    case ABR_REP_GLB_ROW:
      return rec->target < ABR_TAG_GROUPS ? &spares->glb_row[rec->target][spare] : NULL;
    default:
      return rec->target < ABR_TAG_GROUPS ? &spares->com_col[rec->target][spare] : NULL;
  }
}

int abr_spare_addr_ok(const abr_rep_t *rec) {
  switch (rec->kind) {
    case ABR_REP_LOC_ROW: return rec->addr < mem_shape(rec->target)->rows;
    case ABR_REP_LOC_COL: return rec->addr < mem_shape(rec->target)->bits;
    case ABR_REP_GLB_ROW: return rec->addr < tag_shape.rows;
    default: return rec->addr < tag_shape.bits;
  }
}

int abr_spare_write(abr_spares_t *spares, const abr_rep_t *rec, int fused) {
  abr_spare_t *spare = abr_spare_find(spares, rec);
  if (spare == NULL || spare->en || !abr_spare_addr_ok(rec)) return 1;
  spare->en = 1;
  spare->fused = fused ? 1 : 0;
  spare->block = rec->kind == ABR_REP_COM_COL ? rec->block : 0;
  spare->addr = rec->addr;
  return 0;
}

int abr_spare_mark(abr_spares_t *spares, const abr_rep_t *rec) {
  abr_spare_t *spare = abr_spare_find(spares, rec);
  if (spare == NULL || !spare->en || spare->fused) return 1;
  spare->fused = 1;
  return 0;
}

static int add_unfused(const abr_spare_t *spare, int kind, int target, int index, abr_rep_t *recs,
                       int count, int max) {
  if (!spare->en || spare->fused || count >= max) return count;
  recs[count].kind = kind;
  recs[count].target = target;
  recs[count].spare = index;
  recs[count].block = kind == ABR_REP_COM_COL ? spare->block : 0;
  recs[count].addr = spare->addr;
  return count + 1;
}

int abr_spare_unfused(const abr_spares_t *spares, abr_rep_t *recs, int max) {
  int count = 0, m, g, s;
  for (m = 0; m < NUM_MEMS; m++)
    for (s = 0; s < 2; s++)
      count = add_unfused(&spares->loc_row[m][s], ABR_REP_LOC_ROW, m, s, recs, count, max);
  for (m = 0; m < NUM_MEMS; m++)
    for (s = 0; s < mem_shape(m)->loc_cols; s++)
      count = add_unfused(&spares->loc_col[m][s], ABR_REP_LOC_COL, m, s, recs, count, max);
  for (g = 0; g < ABR_TAG_GROUPS; g++)
    for (s = 0; s < 2; s++)
      count = add_unfused(&spares->glb_row[g][s], ABR_REP_GLB_ROW, g, s, recs, count, max);
  for (g = 0; g < ABR_TAG_GROUPS; g++)
    for (s = 0; s < 2; s++)
      count = add_unfused(&spares->com_col[g][s], ABR_REP_COM_COL, g, s, recs, count, max);
  return count;
}

/* REPAIR CHAIN */

/* Visits every spare in image order with its field widths */
typedef void (*chain_visit_t)(abr_spare_t *spare, int block_width, int addr_width, void *ctx);

static void chain_walk(abr_spares_t *spares, chain_visit_t visit, void *ctx) {
  int m, g, s;
  for (m = 0; m < NUM_MEMS; m++) {
    const shape_t *shape = mem_shape(m);
    for (s = 0; s < 2; s++) visit(&spares->loc_row[m][s], 0, shape->row_width, ctx);
    for (s = 0; s < shape->loc_cols; s++) visit(&spares->loc_col[m][s], 0, shape->bit_width, ctx);
  }
  for (g = 0; g < ABR_TAG_GROUPS; g++) {
    for (s = 0; s < 2; s++) visit(&spares->glb_row[g][s], 0, tag_shape.row_width, ctx);
    for (s = 0; s < 2; s++) visit(&spares->com_col[g][s], 2, tag_shape.bit_width, ctx);
  }
}

typedef struct {
  uint32_t *words;
  uint32_t *mask;
  int pos;
} chain_ctx_t;

static void image_put(chain_ctx_t *ctx, int value, int meaningful) {
  if (value) ctx->words[ctx->pos / 32] |= 1u << (ctx->pos % 32);
  if (meaningful) ctx->mask[ctx->pos / 32] |= 1u << (ctx->pos % 32);
  ctx->pos++;
}

/* Fields most significant bit first */
static void image_field(chain_ctx_t *ctx, int value, int width, int meaningful) {
  int i;
  for (i = width - 1; i >= 0; i--) image_put(ctx, (value >> i) & 1, meaningful);
}

static void image_spare(abr_spare_t *spare, int block_width, int addr_width, void *opaque) {
  chain_ctx_t *ctx = (chain_ctx_t *)opaque;
  image_put(ctx, spare->en, 1);
  image_put(ctx, spare->fused, spare->en);
  image_field(ctx, spare->block, block_width, spare->en);
  image_field(ctx, spare->addr, addr_width, spare->en);
}

void abr_chain_image(const abr_spares_t *spares, uint32_t *words, uint32_t *mask) {
  chain_ctx_t ctx;
  memset(words, 0, sizeof(uint32_t) * ABR_CHAIN_WORDS);
  memset(mask, 0, sizeof(uint32_t) * ABR_CHAIN_WORDS);
  ctx.words = words;
  ctx.mask = mask;
  ctx.pos = 0;
  chain_walk((abr_spares_t *)spares, image_spare, &ctx);
}

static int image_get(chain_ctx_t *ctx) {
  int value = (int)((ctx->words[ctx->pos / 32] >> (ctx->pos % 32)) & 1);
  ctx->pos++;
  return value;
}

static int image_get_field(chain_ctx_t *ctx, int width) {
  int value = 0, i;
  for (i = 0; i < width; i++) value = (value << 1) | image_get(ctx);
  return value;
}

static void load_spare(abr_spare_t *spare, int block_width, int addr_width, void *opaque) {
  chain_ctx_t *ctx = (chain_ctx_t *)opaque;
  spare->en = image_get(ctx);
  spare->fused = image_get(ctx);
  spare->block = image_get_field(ctx, block_width);
  spare->addr = image_get_field(ctx, addr_width);
}

void abr_chain_load(abr_spares_t *spares, const uint32_t *words) {
  chain_ctx_t ctx;
  memset(spares, 0, sizeof(*spares));
  ctx.words = (uint32_t *)words;
  ctx.mask = NULL;
  ctx.pos = 0;
  chain_walk(spares, load_spare, &ctx);
}

/* PROGRAMMING */

static void blow(uint32_t *store, const uint32_t *weak, int addr, uint32_t bits) {
  store[addr] |= bits & ~weak[addr];
}

void abr_fuse_program(uint32_t *store, const uint32_t *weak, int append, abr_spares_t *spares,
                      abr_fuse_prog_t *res) {
  abr_rep_t recs[ABR_FUSE_MAX_RECS];
  uint32_t words[ABR_FUSE_WORDS];
  int count, len, pos = append, i;

  memset(res, 0, sizeof(*res));
  res->append = append;
  res->start = -1;
  count = abr_spare_unfused(spares, recs, ABR_FUSE_MAX_RECS);
  if (count == 0) return;
  res->records = count;
  len = abr_fuse_encode(recs, count, words);
  res->len = len;
  if (len < 0) {
    res->full = 1;
    return;
  }

  for (;;) {
    if (pos + len > ABR_FUSE_WORDS) {
      res->full = 1;
      res->append = pos;
      return;
    }
    blow(store, weak, pos, words[0]);
    res->pulses++;
    if (store[pos] == words[0]) break;
    res->header_retry++;
    pos++;
  }

  res->start = pos;
  for (i = 1; i < len; i++) {
    blow(store, weak, pos + i, words[i]);
    res->pulses++;
  }
  for (i = 0; i < len; i++)
    if (store[pos + i] != words[i]) res->verify_fail = 1;
  res->append = pos + len;
  if (!res->verify_fail)
    for (i = 0; i < count; i++) abr_spare_mark(spares, &recs[i]);
}

/* DPI STATE */

static uint32_t model_store[ABR_FUSE_WORDS];
static uint32_t model_weak[ABR_FUSE_WORDS];
static int model_append;
static abr_fuse_walk_t model_walk;
static abr_spares_t model_spares;
static abr_rep_t enc_recs[ABR_FUSE_MAX_RECS];
static int enc_count;
static uint32_t enc_words[ABR_FUSE_WORDS];
static int enc_len;
static uint32_t chain_words[ABR_CHAIN_WORDS];
static uint32_t chain_mask[ABR_CHAIN_WORDS];
static uint32_t chain_in[ABR_CHAIN_WORDS];

static int word_index_ok(int index, int limit) { return index >= 0 && index < limit; }

void abr_dpi_fuse_reset(void) {
  memset(model_store, 0, sizeof(model_store));
  memset(model_weak, 0, sizeof(model_weak));
  memset(&model_spares, 0, sizeof(model_spares));
  memset(&model_walk, 0, sizeof(model_walk));
  model_append = 0;
  enc_count = 0;
  enc_len = 0;
}

void abr_dpi_fuse_poke(int addr, int value) {
  if (word_index_ok(addr, ABR_FUSE_WORDS)) model_store[addr] = (uint32_t)value;
}

int abr_dpi_fuse_peek(int addr) {
  return word_index_ok(addr, ABR_FUSE_WORDS) ? (int)model_store[addr] : 0;
}

void abr_dpi_fuse_weak(int addr, int mask) {
  if (word_index_ok(addr, ABR_FUSE_WORDS)) model_weak[addr] = (uint32_t)mask;
}

/* A power-up: soft state cleared, then every decoded record written fused */
int abr_dpi_fuse_walk(void) {
  int i;
  abr_fuse_walk(model_store, &model_walk);
  memset(&model_spares, 0, sizeof(model_spares));
  for (i = 0; i < model_walk.num_recs; i++) abr_spare_write(&model_spares, &model_walk.rec[i], 1);
  model_append = model_walk.append;
  return model_walk.num_recs;
}

int abr_dpi_fuse_append(void) { return model_append; }

int abr_dpi_fuse_skipped(void) { return model_walk.skipped; }

int abr_dpi_fuse_insertions(void) { return model_walk.num_ins; }

void abr_dpi_fuse_insertion(int index, int *start, int *len, int *trailer_ok, int *num_recs) {
  const abr_fuse_ins_t *ins;
  if (!word_index_ok(index, model_walk.num_ins)) {
    *start = *len = *trailer_ok = *num_recs = -1;
    return;
  }
  ins = &model_walk.ins[index];
  *start = ins->start;
  *len = ins->len;
  *trailer_ok = ins->trailer_ok;
  *num_recs = ins->num_recs;
}

int abr_dpi_fuse_record(int index) {
  if (!word_index_ok(index, model_walk.num_recs)) return -1;
  return (int)abr_rep_pack(&model_walk.rec[index]);
}

void abr_dpi_fuse_enc_clear(void) {
  enc_count = 0;
  enc_len = 0;
}

void abr_dpi_fuse_enc_add(int rec) {
  if (enc_count < ABR_FUSE_MAX_RECS) abr_rep_unpack((uint32_t)rec, &enc_recs[enc_count++]);
}

int abr_dpi_fuse_enc_build(void) {
  enc_len = abr_fuse_encode(enc_recs, enc_count, enc_words);
  return enc_len;
}

int abr_dpi_fuse_enc_word(int index) {
  return word_index_ok(index, enc_len) ? (int)enc_words[index] : 0;
}

int abr_dpi_fuse_rec_width(int rec) {
  abr_rep_t r;
  abr_rep_unpack((uint32_t)rec, &r);
  return abr_fuse_rec_width(&r);
}

/* LARGEST RECORD MIX
 * The first insertion holds a record for every spare of the subsystem with
 * addresses from the seed. The words left are filled with insertions of the
 * narrowest record (a global row) up to 255 records each, which repeat spares
 * of the first insertion and are refused on the bus. The store ends full. */
static uint32_t mix_random(uint32_t *state) {
  *state = *state * 1664525u + 1013904223u;
  return *state >> 8;
}

int abr_dpi_fuse_build_full(int seed) {
  abr_spares_t all;
  abr_rep_t recs[ABR_FUSE_MAX_RECS];
  uint32_t state = (uint32_t)seed * 2654435761u + 1;
  int count, pos, total, m, g, s, len;

  memset(model_store, 0, sizeof(model_store));
  memset(&all, 0, sizeof(all));
  for (m = 0; m < NUM_MEMS; m++) {
    const shape_t *shape = mem_shape(m);
    for (s = 0; s < 2; s++) {
      all.loc_row[m][s].en = 1;
      all.loc_row[m][s].addr = (int)(mix_random(&state) % (uint32_t)shape->rows);
    }
    for (s = 0; s < shape->loc_cols; s++) {
      all.loc_col[m][s].en = 1;
      all.loc_col[m][s].addr = (int)(mix_random(&state) % (uint32_t)shape->bits);
    }
  }
  for (g = 0; g < ABR_TAG_GROUPS; g++) {
    for (s = 0; s < 2; s++) {
      all.glb_row[g][s].en = 1;
      all.glb_row[g][s].addr = (int)(mix_random(&state) % (uint32_t)tag_shape.rows);
      all.com_col[g][s].en = 1;
      all.com_col[g][s].block = (int)(mix_random(&state) % 4u);
      all.com_col[g][s].addr = (int)(mix_random(&state) % (uint32_t)tag_shape.bits);
    }
  }

  count = abr_spare_unfused(&all, recs, ABR_FUSE_MAX_RECS);
  len = abr_fuse_encode(recs, count, model_store);
  if (len < 0) return -1;
  pos = len;
  total = count;

  while (ABR_FUSE_WORDS - pos >= ABR_FUSE_MIN_LEN) {
    int payload_bits = (ABR_FUSE_WORDS - pos - 2) * 32;
    int fill = payload_bits / (2 + 3 + 1 + tag_shape.row_width);
    int i;
    if (fill > ABR_FUSE_MAX_RECS_PER_INS) fill = ABR_FUSE_MAX_RECS_PER_INS;
    if (fill < 1) break;
    for (i = 0; i < fill; i++) {
      recs[i].kind = ABR_REP_GLB_ROW;
      recs[i].target = (i / 2) % ABR_TAG_GROUPS;
      recs[i].spare = i % 2;
      recs[i].block = 0;
      recs[i].addr = all.glb_row[recs[i].target][recs[i].spare].addr;
    }
    len = abr_fuse_encode(recs, fill, &model_store[pos]);
    if (len < 0) break;
    pos += len;
    total += fill;
  }
  return total;
}

int abr_dpi_fuse_program(int *full, int *header_retry, int *verify_fail, int *start, int *len) {
  abr_fuse_prog_t res;
  abr_fuse_program(model_store, model_weak, model_append, &model_spares, &res);
  model_append = res.append;
  *full = res.full;
  *header_retry = res.header_retry;
  *verify_fail = res.verify_fail;
  *start = res.start;
  *len = res.len;
  return res.full ? 0 : res.records;
}

void abr_dpi_spare_clear(void) { memset(&model_spares, 0, sizeof(model_spares)); }

int abr_dpi_spare_write(int rec, int fused) {
  abr_rep_t r;
  abr_rep_unpack((uint32_t)rec, &r);
  return abr_spare_write(&model_spares, &r, fused);
}

int abr_dpi_spare_mark(int rec) {
  abr_rep_t r;
  abr_rep_unpack((uint32_t)rec, &r);
  return abr_spare_mark(&model_spares, &r);
}

int abr_dpi_spare_query(int rec, int *en, int *fused, int *block, int *addr) {
  abr_rep_t r;
  abr_spare_t *spare;
  abr_rep_unpack((uint32_t)rec, &r);
  spare = abr_spare_find(&model_spares, &r);
  if (spare == NULL) {
    *en = *fused = *block = *addr = 0;
    return 0;
  }
  *en = spare->en;
  *fused = spare->fused;
  *block = spare->block;
  *addr = spare->addr;
  return 1;
}

int abr_dpi_spare_enabled(void) {
  abr_spares_t copy = model_spares;
  abr_rep_t recs[ABR_FUSE_MAX_RECS];
  int m, g, s;
  /* every enabled spare counted once, fused or not */
  for (m = 0; m < NUM_MEMS; m++)
    for (s = 0; s < 2; s++) copy.loc_row[m][s].fused = copy.loc_col[m][s].fused = 0;
  for (g = 0; g < ABR_TAG_GROUPS; g++)
    for (s = 0; s < 2; s++) copy.glb_row[g][s].fused = copy.com_col[g][s].fused = 0;
  return abr_spare_unfused(&copy, recs, ABR_FUSE_MAX_RECS);
}

int abr_dpi_chain_word(int index) {
  abr_chain_image(&model_spares, chain_words, chain_mask);
  return word_index_ok(index, ABR_CHAIN_WORDS) ? (int)chain_words[index] : 0;
}

int abr_dpi_chain_mask(int index) {
  abr_chain_image(&model_spares, chain_words, chain_mask);
  return word_index_ok(index, ABR_CHAIN_WORDS) ? (int)chain_mask[index] : 0;
}

void abr_dpi_chain_set_word(int index, int value) {
  if (word_index_ok(index, ABR_CHAIN_WORDS)) chain_in[index] = (uint32_t)value;
}

void abr_dpi_chain_apply(void) { abr_chain_load(&model_spares, chain_in); }

static uint16_t crc_bytes(const char *text, int count) {
  uint16_t crc = 0xFFFF;
  int k, b;
  for (k = 0; k < count; k++) {
    crc ^= (uint16_t)((unsigned char)text[k] << 8);
    for (b = 0; b < 8; b++) crc = (uint16_t)((crc & 0x8000) ? (crc << 1) ^ 0x1021 : crc << 1);
  }
  return crc;
}

/* SELF-CHECK
 * The standard check value of CRC-16/CCITT-FALSE, the worked example of the
 * image numbering, and encode and decode of every record width. Returns the
 * number of mismatches and prints each. */
int abr_dpi_fuse_selftest(void) {
  static const uint32_t check_words[2] = {0x31323334u, 0x35363738u};
  abr_spares_t spares;
  uint32_t words[ABR_FUSE_WORDS], image[ABR_CHAIN_WORDS], mask[ABR_CHAIN_WORDS];
  abr_rep_t recs[8], back[8];
  int errors = 0, len, n, i;
  uint16_t crc;

  /* standard check value over "123456789" fed bytewise */
  if (crc_bytes("123456789", 9) != 0x29B1) {
    printf("fuse model: CRC check value 0x%04x, expected 0x29b1\n", crc_bytes("123456789", 9));
    errors++;
  }
  /* word form agrees with the bytewise form */
  crc = abr_fuse_crc16(check_words, 2);
  if (crc != crc_bytes("12345678", 8)) {
    printf("fuse model: word CRC 0x%04x, bytewise 0x%04x\n", crc, crc_bytes("12345678", 8));
    errors++;
  }

  /* one record of every width */
  n = 0;
  recs[n].kind = ABR_REP_LOC_ROW, recs[n].target = 5, recs[n].spare = 1, recs[n].block = 0,
  recs[n].addr = 511, n++;
  recs[n].kind = ABR_REP_LOC_ROW, recs[n].target = 33, recs[n].spare = 0, recs[n].block = 0,
  recs[n].addr = 127, n++;
  recs[n].kind = ABR_REP_LOC_ROW, recs[n].target = 47, recs[n].spare = 1, recs[n].block = 0,
  recs[n].addr = 63, n++;
  recs[n].kind = ABR_REP_LOC_COL, recs[n].target = 31, recs[n].spare = 0, recs[n].block = 0,
  recs[n].addr = 79, n++;
  recs[n].kind = ABR_REP_LOC_COL, recs[n].target = 39, recs[n].spare = 1, recs[n].block = 0,
  recs[n].addr = 143, n++;
  recs[n].kind = ABR_REP_LOC_COL, recs[n].target = 40, recs[n].spare = 1, recs[n].block = 0,
  recs[n].addr = 95, n++;
  recs[n].kind = ABR_REP_GLB_ROW, recs[n].target = 7, recs[n].spare = 1, recs[n].block = 0,
  recs[n].addr = 300, n++;
  recs[n].kind = ABR_REP_COM_COL, recs[n].target = 3, recs[n].spare = 0, recs[n].block = 2,
  recs[n].addr = 66, n++;
  {
    static const int widths[8] = {18, 16, 15, 16, 17, 16, 15, 15};
    for (i = 0; i < n; i++)
      if (abr_fuse_rec_width(&recs[i]) != widths[i]) {
        printf("fuse model: record %d is %d bits, expected %d\n", i, abr_fuse_rec_width(&recs[i]),
               widths[i]);
        errors++;
      }
  }
  len = abr_fuse_encode(recs, n, words);
  /* 128 bits of records, so four payload words */
  if (len != 6 || words[0] != header_word(6, 8) || !abr_fuse_header_good(words[0], 122) ||
      abr_fuse_header_good(words[0], 123) || !abr_fuse_trailer_ok(words, len)) {
    printf("fuse model: insertion of 8 records has length %d header 0x%08x\n", len, words[0]);
    errors++;
  }
  if ((words[1] & 3) != 0 || ((words[1] >> 2) & 63) != 5 || ((words[1] >> 8) & 1) != 1 ||
      ((words[1] >> 9) & 511) != 511) {
    printf("fuse model: first record packed as 0x%08x\n", words[1]);
    errors++;
  }
  if (abr_fuse_decode(words, len, back, 8) != n || memcmp(back, recs, sizeof(abr_rep_t) * 8) != 0) {
    printf("fuse model: decode differs from encode\n");
    errors++;
  }
  words[2] ^= 1u << 7;
  if (abr_fuse_trailer_ok(words, len)) {
    printf("fuse model: trailer checks after a payload bit flip\n");
    errors++;
  }

  /* image numbering example */
  memset(&spares, 0, sizeof(spares));
  spares.loc_row[0][0].en = 1;
  spares.loc_row[0][0].addr = 0x101;
  spares.com_col[7][1].en = 1;
  spares.com_col[7][1].fused = 1;
  spares.com_col[7][1].addr = 1;
  spares.loc_row[1][0].en = 1;
  spares.loc_row[32][0].en = 1;
  spares.loc_row[40][0].en = 1;
  spares.glb_row[0][0].en = 1;
  abr_chain_image(&spares, image, mask);
  /* first bits 0, 31, 992, 1296 and 1568; the last spare from bit 1909 */
  if ((image[0] & 0x7FF) != (1u | (1u << 2) | (1u << 10)) || image[0] >> 31 != 1 ||
      (image[31] & 1) != 1 || ((image[40] >> 16) & 1) != 1 || (image[49] & 1) != 1 ||
      image[59] != ((1u << 21) | (1u << 22) | (1u << 31)) || mask[59] != 0xFFE00400u) {
    printf("fuse model: image words 0x%08x 0x%08x\n", image[0], image[59]);
    errors++;
  }
  {
    abr_spares_t back_spares;
    abr_chain_load(&back_spares, image);
    if (memcmp(&back_spares, &spares, sizeof(spares)) != 0) {
      printf("fuse model: image load differs from the state it came from\n");
      errors++;
    }
  }
  return errors;
}
