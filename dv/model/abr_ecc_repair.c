#include "abr_ecc_repair.h"

#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* RUN-TIME REPAIR OF ONE TEST GROUP
 *
 * The in-repair entries of the log become the analysis' locations. Every
 * assignment of new spares is tried: a spare can take a line only when it is
 * free, passes the spare test and outranks the spare already serving that
 * line (rows: local 0, local 1, global 0, global 1; tag columns: local,
 * common 0, common 1; data-buffer and tracker columns: local 0, local 1).
 * A tag group is allocated as a whole, so it is repaired or every block with
 * a failure is unrepairable: a block with a location, or with a spare that
 * fails the spare test. A data buffer or tracker stands alone. */

enum { TAG_GROUPS = 8, MAX_OPTS = ABR_ECCREP_MAX_FAILS, MAX_SLOTS = 16, NO_LINE = -1 };

typedef struct {
  int kind;
  int index;
  int block; /* local spares; -1 for a global row, chosen per option for a common column */
  int prio;
  int opts;
  int opt_block[MAX_OPTS];
  int opt_addr[MAX_OPTS];
} slot_t;

typedef struct {
  const abr_eccrep_group_t *state;
  const abr_eccrep_result_t *res;
  int tag;
} ctx_t;

int abr_eccrep_group_is_tag(int group) { return group >= 0 && group < TAG_GROUPS; }

/* Logical rows: the word address less its two column-select bits */
static int group_rows(int group) { return 1 << (abr_ecclog_mem_addr_bits(4 * group) - 2); }

static int group_bits(int group) { return abr_ecclog_mem_bits(4 * group); }

/* PRIORITY OF THE SPARE SERVING A LINE, -1 for none */

static int row_priority(const abr_eccrep_group_t *s, int tag, int block, int row) {
  int prio = -1, i;
  for (i = 0; i < 2; i++)
    if (s->loc_row[block][i].en && s->loc_row[block][i].addr == row) prio = i;
  if (tag)
    for (i = 0; i < 2; i++)
      if (s->glb_row[i].en && s->glb_row[i].addr == row) prio = 2 + i;
  return prio;
}

static int col_priority(const abr_eccrep_group_t *s, int tag, int block, int bit) {
  int prio = -1, i;
  if (!tag) {
    for (i = 0; i < 2; i++)
      if (s->loc_col[block][i].en && s->loc_col[block][i].addr == bit) prio = i;
    return prio;
  }
  if (s->loc_col[block][0].en && s->loc_col[block][0].addr == bit) prio = 0;
  for (i = 0; i < 2; i++)
    if (s->com_col[i].en && s->com_col[i].block == block && s->com_col[i].addr == bit) prio = 1 + i;
  return prio;
}

static int is_row_kind(int kind) {
  return kind == ABR_ECCLOG_SPARE_LOC_ROW || kind == ABR_ECCLOG_SPARE_GLB_ROW;
}

static int spare_prio(int tag, int kind, int index) {
  switch (kind) {
    case ABR_ECCLOG_SPARE_LOC_ROW:
      return index;
    case ABR_ECCLOG_SPARE_GLB_ROW:
      return 2 + index;
    case ABR_ECCLOG_SPARE_COM_COL:
      return 1 + index;
    default:
      return tag ? 0 : index;
  }
}

/* A new spare at a line takes a location. block is the block served (-1 for a
 * global row, which serves all four). */
static int takes(const ctx_t *c, int kind, int index, int block, int addr,
                 const abr_eccrep_fail_t *f) {
  int prio = spare_prio(c->tag, kind, index);
  if (is_row_kind(kind)) {
    if (block >= 0 && block != f->block) return 0;
    return f->row == addr && prio > row_priority(c->state, c->tag, f->block, f->row);
  }
  if (block != f->block || f->word) return 0;
  return f->bit == addr && prio > col_priority(c->state, c->tag, f->block, f->bit);
}

static unsigned cover_mask(const ctx_t *c, int kind, int index, int block, int addr) {
  unsigned mask = 0;
  int i;
  for (i = 0; i < c->res->fails; i++)
    if (takes(c, kind, index, block, addr, &c->res->fail[i])) mask |= 1u << i;
  return mask;
}

/* SLOTS AND THEIR LINES */

static void add_option(slot_t *slot, int block, int addr) {
  int i;
  for (i = 0; i < slot->opts; i++)
    if (slot->opt_block[i] == block && slot->opt_addr[i] == addr) return;
  if (slot->opts == MAX_OPTS) return;
  slot->opt_block[slot->opts] = block;
  slot->opt_addr[slot->opts] = addr;
  slot->opts++;
}

static void slot_options(const ctx_t *c, slot_t *slot) {
  int i;
  slot->opts = 0;
  slot->prio = spare_prio(c->tag, slot->kind, slot->index);
  for (i = 0; i < c->res->fails; i++) {
    const abr_eccrep_fail_t *f = &c->res->fail[i];
    int block = slot->kind == ABR_ECCLOG_SPARE_COM_COL ? f->block : slot->block;
    int addr = is_row_kind(slot->kind) ? f->row : f->bit;
    if (slot->kind == ABR_ECCLOG_SPARE_COM_COL && ((c->state->com_bad[slot->index] >> f->block) & 1))
      continue;
    if (takes(c, slot->kind, slot->index, block, addr, f)) add_option(slot, block, addr);
  }
}

static int spare_usable(const abr_eccrep_spare_t *spare) { return !spare->en && !spare->bad; }

/* Blocks in which the spare test fails an unused spare */
static int defect_blocks(const abr_eccrep_group_t *s) {
  int blocks = 0, block, i;
  for (block = 0; block < ABR_ECCREP_BLOCKS; block++)
    for (i = 0; i < 2; i++)
      if ((s->loc_row[block][i].bad && !s->loc_row[block][i].en) ||
          (s->loc_col[block][i].bad && !s->loc_col[block][i].en))
        blocks |= 1 << block;
  for (i = 0; i < 2; i++) {
    if (!s->glb_row[i].en) blocks |= s->glb_bad[i];
    blocks |= s->com_bad[i] & ~(s->com_col[i].en ? 1 << s->com_col[i].block : 0);
  }
  return blocks & ((1 << ABR_ECCREP_BLOCKS) - 1);
}

/* Shared slots of a tag group (global rows, then common columns) */
static int shared_slots(const ctx_t *c, slot_t *slot) {
  int n = 0, i;
  if (!c->tag) return 0;
  for (i = 0; i < 2; i++) {
    if (!spare_usable(&c->state->glb_row[i])) continue;
    slot[n].kind = ABR_ECCLOG_SPARE_GLB_ROW;
    slot[n].index = i;
    slot[n].block = -1;
    slot_options(c, &slot[n]);
    n++;
  }
  for (i = 0; i < 2; i++) {
    if (c->state->com_col[i].en) continue;
    slot[n].kind = ABR_ECCLOG_SPARE_COM_COL;
    slot[n].index = i;
    slot[n].block = -1;
    slot_options(c, &slot[n]);
    n++;
  }
  return n;
}

static int block_slots(const ctx_t *c, int block, slot_t *slot) {
  int n = 0, i;
  for (i = 0; i < 2; i++) {
    if (!spare_usable(&c->state->loc_row[block][i])) continue;
    slot[n].kind = ABR_ECCLOG_SPARE_LOC_ROW;
    slot[n].index = i;
    slot[n].block = block;
    slot_options(c, &slot[n]);
    n++;
  }
  for (i = 0; i < (c->tag ? 1 : 2); i++) {
    if (!spare_usable(&c->state->loc_col[block][i])) continue;
    slot[n].kind = ABR_ECCLOG_SPARE_LOC_COL;
    slot[n].index = i;
    slot[n].block = block;
    slot_options(c, &slot[n]);
    n++;
  }
  return n;
}

/* SEARCH
 * Each slot stays unused or takes one of its lines. The fewest spares that
 * cover every wanted location win, the first found on a tie. Slots come in
 * index order and a local slot is tried used before unused, so the lowest
 * local indexes are taken first. Among equal counts the assignment with the
 * fewest global rows and common columns, and then their lowest indexes, wins,
 * so a line that local spares can take stays local. */

typedef struct {
  const ctx_t *c;
  const slot_t *slot;
  int slots;
  unsigned want;
  int pick[MAX_SLOTS];
  int best_pick[MAX_SLOTS];
  int best_cost;
} search_t;

static unsigned slot_cover(const search_t *s, int k, int opt) {
  const slot_t *slot = &s->slot[k];
  return cover_mask(s->c, slot->kind, slot->index, slot->opt_block[opt], slot->opt_addr[opt]);
}

static void search(search_t *s, int k, unsigned covered, int cost) {
  int opt;
  if (s->best_cost >= 0 && cost >= s->best_cost) return;
  if (k == s->slots) {
    if ((covered & s->want) != s->want) return;
    if (s->best_cost < 0 || cost < s->best_cost) {
      s->best_cost = cost;
      memcpy(s->best_pick, s->pick, sizeof(s->pick));
    }
    return;
  }
  for (opt = 0; opt < s->slot[k].opts; opt++) {
    s->pick[k] = opt;
    search(s, k + 1, covered | slot_cover(s, k, opt), cost + 1);
  }
  s->pick[k] = NO_LINE;
  search(s, k + 1, covered, cost);
}

static void add_new(abr_eccrep_result_t *res, const slot_t *slot, int opt) {
  abr_eccrep_new_t *n;
  if (res->spares == ABR_ECCREP_MAX_NEW) return;
  n = &res->spare[res->spares++];
  n->kind = slot->kind;
  n->index = slot->index;
  n->block = slot->kind == ABR_ECCLOG_SPARE_COM_COL ? slot->opt_block[opt] : 0;
  n->addr = slot->opt_addr[opt];
  n->target = (slot->kind == ABR_ECCLOG_SPARE_LOC_ROW || slot->kind == ABR_ECCLOG_SPARE_LOC_COL)
                  ? 4 * res->group + slot->block
                  : res->group;
}

static unsigned block_fails(const abr_eccrep_result_t *res, int block) {
  unsigned mask = 0;
  int i;
  for (i = 0; i < res->fails; i++)
    if (res->fail[i].block == block) mask |= 1u << i;
  return mask;
}

/* Cheapest local spares of a block for the locations the shared spares left,
 * -1 when none fit */
static int block_search(const ctx_t *c, int block, unsigned covered, search_t *s, slot_t *slot) {
  s->c = c;
  s->slot = slot;
  s->slots = block_slots(c, block, slot);
  s->want = block_fails(c->res, block);
  s->best_cost = -1;
  search(s, 0, covered, 0);
  return s->best_cost;
}

typedef struct {
  const ctx_t *c;
  slot_t slot[MAX_SLOTS];
  int slots;
  int pick[MAX_SLOTS];
  int best_cost;
  int best_rank;
  int best_pick[MAX_SLOTS];
} shared_t;

/* Among equal counts, fewer shared spares and then lower indexes */
static int shared_rank(const shared_t *g) {
  int rank = 0, k;
  for (k = 0; k < g->slots; k++)
    if (g->pick[k] != NO_LINE) rank += 100 + g->slot[k].index;
  return rank;
}

static void shared_search(shared_t *g, int k, unsigned covered, int cost) {
  int opt;
  if (k == g->slots) {
    int total = cost, block;
    for (block = 0; block < ABR_ECCREP_BLOCKS; block++) {
      search_t s;
      slot_t slot[MAX_SLOTS];
      int part;
      if (!(g->c->res->failing >> block & 1)) continue;
      part = block_search(g->c, block, covered, &s, slot);
      if (part < 0) return;
      total += part;
    }
    if (g->best_cost < 0 || total < g->best_cost ||
        (total == g->best_cost && shared_rank(g) < g->best_rank)) {
      g->best_cost = total;
      g->best_rank = shared_rank(g);
      memcpy(g->best_pick, g->pick, sizeof(g->pick));
    }
    return;
  }
  for (opt = 0; opt < g->slot[k].opts; opt++) {
    const slot_t *slot = &g->slot[k];
    g->pick[k] = opt;
    shared_search(g, k + 1,
                  covered | cover_mask(g->c, slot->kind, slot->index, slot->opt_block[opt],
                                       slot->opt_addr[opt]),
                  cost + 1);
  }
  g->pick[k] = NO_LINE;
  shared_search(g, k + 1, covered, cost);
}

void abr_eccrep_solve(const abr_eccrep_group_t *state, abr_eccrep_result_t *res) {
  ctx_t c;
  int block, k;
  c.state = state;
  c.res = res;
  c.tag = res->tag;
  res->unrep = 0;
  res->spares = 0;
  res->min_spares = 0;

  if (c.tag) {
    static shared_t g;
    unsigned covered = 0;
    g.c = &c;
    g.slots = shared_slots(&c, g.slot);
    g.best_cost = -1;
    shared_search(&g, 0, 0, 0);
    if (g.best_cost < 0) {
      res->unrep = res->failing | defect_blocks(state);
      return;
    }
    res->min_spares = g.best_cost;
    for (k = 0; k < g.slots; k++) {
      const slot_t *slot = &g.slot[k];
      int opt = g.best_pick[k];
      if (opt == NO_LINE) continue;
      add_new(res, slot, opt);
      covered |= cover_mask(&c, slot->kind, slot->index, slot->opt_block[opt], slot->opt_addr[opt]);
    }
    for (block = 0; block < ABR_ECCREP_BLOCKS; block++) {
      search_t s;
      slot_t slot[MAX_SLOTS];
      if (!(res->failing >> block & 1)) continue;
      block_search(&c, block, covered, &s, slot);
      for (k = 0; k < s.slots; k++)
        if (s.best_pick[k] != NO_LINE) add_new(res, &slot[k], s.best_pick[k]);
    }
    return;
  }

  for (block = 0; block < ABR_ECCREP_BLOCKS; block++) {
    search_t s;
    slot_t slot[MAX_SLOTS];
    if (!(res->failing >> block & 1)) continue;
    if (block_search(&c, block, 0, &s, slot) < 0) {
      res->unrep |= 1 << block;
      continue;
    }
    res->min_spares += s.best_cost;
    for (k = 0; k < s.slots; k++)
      if (s.best_pick[k] != NO_LINE) add_new(res, &slot[k], s.best_pick[k]);
  }
}

/* LOCATIONS OF A REPAIR
 * Every in-repair entry of the group, by entry index, as the log feeds them */
void abr_eccrep_fails_from_log(const abr_ecclog_t *log, int group, abr_eccrep_result_t *res) {
  int i;
  memset(res, 0, sizeof(*res));
  res->group = group;
  res->tag = abr_eccrep_group_is_tag(group);
  for (i = 0; i < log->entries; i++) {
    const abr_ecclog_entry_t *e = &log->entry[i];
    abr_eccrep_fail_t *f;
    if (e->state != ABR_ECCLOG_IN_REPAIR || (e->mem >> 2) != group) continue;
    f = &res->fail[res->fails++];
    f->block = e->mem & 3;
    f->row = e->addr >> 2;
    f->bit = e->kind == ABR_ECCLOG_CELL ? e->bit : 0;
    f->word = e->kind == ABR_ECCLOG_WORD;
    f->entry = i;
    res->failing |= 1 << f->block;
  }
}

/* CHECK OF THE SPARES A REPAIR ENABLED */

static const abr_eccrep_spare_t *spare_of(const abr_eccrep_group_t *s, const abr_eccrep_new_t *n,
                                          int group) {
  int tag = abr_eccrep_group_is_tag(group);
  switch (n->kind) {
    case ABR_ECCLOG_SPARE_LOC_ROW:
      if ((n->target >> 2) != group || n->index < 0 || n->index > 1) return 0;
      return &s->loc_row[n->target & 3][n->index];
    case ABR_ECCLOG_SPARE_LOC_COL:
      if ((n->target >> 2) != group || n->index < 0 || n->index > (tag ? 0 : 1)) return 0;
      return &s->loc_col[n->target & 3][n->index];
    case ABR_ECCLOG_SPARE_GLB_ROW:
      if (!tag || n->target != group || n->index < 0 || n->index > 1) return 0;
      return &s->glb_row[n->index];
    case ABR_ECCLOG_SPARE_COM_COL:
      if (!tag || n->target != group || n->index < 0 || n->index > 1 || n->block < 0 ||
          n->block > 3)
        return 0;
      return &s->com_col[n->index];
    default:
      return 0;
  }
}

static int served_block(const abr_eccrep_new_t *n) {
  switch (n->kind) {
    case ABR_ECCLOG_SPARE_LOC_ROW:
    case ABR_ECCLOG_SPARE_LOC_COL:
      return n->target & 3;
    case ABR_ECCLOG_SPARE_COM_COL:
      return n->block;
    default:
      return -1;
  }
}

static int is_defective(const abr_eccrep_group_t *s, const abr_eccrep_new_t *n,
                        const abr_eccrep_spare_t *spare) {
  if (n->kind == ABR_ECCLOG_SPARE_COM_COL) return (s->com_bad[n->index] >> n->block) & 1;
  return spare->bad;
}

int abr_eccrep_model_check(const abr_eccrep_group_t *before, const abr_eccrep_result_t *res,
                           const abr_eccrep_new_t *got, int num_got, int *detail) {
  ctx_t c;
  unsigned covered = 0;
  int i, j;
  c.state = before;
  c.res = res;
  c.tag = res->tag;
  *detail = -1;

  for (i = 0; i < num_got; i++) {
    const abr_eccrep_new_t *n = &got[i];
    const abr_eccrep_spare_t *spare = spare_of(before, n, res->group);
    int limit = is_row_kind(n->kind) ? group_rows(res->group) : group_bits(res->group);
    *detail = i;
    if (!spare || n->addr < 0 || n->addr >= limit) return ABR_ECCREP_BAD_SPARE;
    if (spare->en) return ABR_ECCREP_NOT_FREE;
    if (is_defective(before, n, spare)) return ABR_ECCREP_DEFECTIVE;
    for (j = 0; j < i; j++)
      if (got[j].kind == n->kind && got[j].target == n->target && got[j].index == n->index)
        return ABR_ECCREP_TWICE;
    if (c.tag ? res->unrep != 0 : ((res->unrep >> served_block(n)) & 1))
      return ABR_ECCREP_UNREP_SPARE;
  }

  for (i = 0; i < num_got; i++) {
    const abr_eccrep_new_t *n = &got[i];
    unsigned mask = cover_mask(&c, n->kind, n->index, served_block(n), n->addr);
    *detail = i;
    if (!mask) return ABR_ECCREP_USELESS;
    covered |= mask;

    // A lower index of the same kind that was free, sound and outranks every
    // line this spare takes should have been taken first
    for (j = 0; j < n->index; j++) {
      abr_eccrep_new_t lower = *n;
      const abr_eccrep_spare_t *spare;
      int k, taken = 0;
      lower.index = j;
      spare = spare_of(before, &lower, res->group);
      if (!spare || spare->en || is_defective(before, &lower, spare)) continue;
      for (k = 0; k < num_got; k++)
        if (got[k].kind == n->kind && got[k].target == n->target && got[k].index == j) taken = 1;
      if (taken) continue;
      if ((cover_mask(&c, lower.kind, j, served_block(&lower), lower.addr) & mask) == mask)
        return ABR_ECCREP_ORDER;
    }
  }

  for (i = 0; i < res->fails; i++) {
    const abr_eccrep_fail_t *f = &res->fail[i];
    *detail = i;
    if ((res->unrep >> f->block) & 1) continue;
    if (!((covered >> i) & 1)) return ABR_ECCREP_UNCOVERED;
  }
  *detail = -1;
  return ABR_ECCREP_OK;
}

/* OUTCOME */

static int send_rank(const abr_eccrep_new_t *n) {
  switch (n->kind) {
    case ABR_ECCLOG_SPARE_LOC_ROW:
      return 100 * (n->target & 3) + n->index;
    case ABR_ECCLOG_SPARE_LOC_COL:
      return 100 * (n->target & 3) + 10 + n->index;
    case ABR_ECCLOG_SPARE_GLB_ROW:
      return 1000 + n->index;
    default:
      return 2000 + n->index;
  }
}

/* Send order of a repair: per block its local rows and local columns, then
 * the global rows, then the common columns */
void abr_eccrep_sort(abr_eccrep_new_t *spare, int num) {
  int i, j;
  for (i = 1; i < num; i++)
    for (j = i; j > 0 && send_rank(&spare[j - 1]) > send_rank(&spare[j]); j--) {
      abr_eccrep_new_t swap = spare[j];
      spare[j] = spare[j - 1];
      spare[j - 1] = swap;
    }
}

void abr_eccrep_enable(abr_eccrep_group_t *state, const abr_eccrep_new_t *n) {
  abr_eccrep_spare_t *spare;
  int group = (n->kind == ABR_ECCLOG_SPARE_LOC_ROW || n->kind == ABR_ECCLOG_SPARE_LOC_COL)
                  ? n->target >> 2
                  : n->target;
  spare = (abr_eccrep_spare_t *)spare_of(state, n, group);
  if (!spare) return;
  spare->en = 1;
  spare->addr = n->addr;
  spare->block = n->block;
}

/* Each spare acts at an edge of its own, then the end. Returns the causes
 * of all those edges. */
int abr_eccrep_apply(abr_ecclog_t *log, const abr_eccrep_new_t *spare, int num, int unrep) {
  abr_ecclog_edge_t edge;
  int i, events = 0;
  for (i = 0; i < num; i++) {
    memset(&edge, 0, sizeof(edge));
    edge.spare_valid = 1;
    edge.spare_kind = spare[i].kind;
    edge.spare_target = spare[i].target;
    edge.spare_block = spare[i].block;
    edge.spare_addr = spare[i].addr;
    abr_ecclog_model_edge(log, &edge);
    events |= log->events;
  }
  memset(&edge, 0, sizeof(edge));
  edge.end = 1;
  edge.end_unrep = unrep;
  abr_ecclog_model_edge(log, &edge);
  return events | log->events;
}

/* DPI */

static abr_eccrep_group_t state[ABR_ECCREP_GROUPS];
static abr_eccrep_group_t before;
static abr_eccrep_result_t result;
static abr_eccrep_new_t got[ABR_ECCREP_MAX_NEW];
static int num_got;
static int last_detail = -1;

void abr_eccrep_reset(void) {
  memset(state, 0, sizeof(state));
  memset(&result, 0, sizeof(result));
  num_got = 0;
}

static abr_eccrep_spare_t *dpi_spare(int kind, int target, int index, int block) {
  abr_eccrep_new_t n;
  int group = (kind == ABR_ECCLOG_SPARE_LOC_ROW || kind == ABR_ECCLOG_SPARE_LOC_COL) ? target >> 2
                                                                                      : target;
  if (group < 0 || group >= ABR_ECCREP_GROUPS) return 0;
  n.kind = kind;
  n.target = target;
  n.index = index;
  n.block = block;
  n.addr = 0;
  return (abr_eccrep_spare_t *)spare_of(&state[group], &n, group);
}

int abr_eccrep_set(int kind, int target, int index, int block, int addr, int en) {
  abr_eccrep_spare_t *spare = dpi_spare(kind, target, index, block);
  if (!spare) return -1;
  spare->en = en;
  spare->addr = en ? addr : 0;
  spare->block = en ? block : 0;
  return 0;
}

int abr_eccrep_defect(int kind, int target, int index, int block) {
  abr_eccrep_spare_t *spare = dpi_spare(kind, target, index, block);
  if (!spare) return -1;
  if (kind == ABR_ECCLOG_SPARE_COM_COL) state[target].com_bad[index] |= 1 << block;
  if (kind == ABR_ECCLOG_SPARE_GLB_ROW) state[target].glb_bad[index] |= 1 << block;
  if (kind != ABR_ECCLOG_SPARE_COM_COL) spare->bad = 1;
  return 0;
}

/* The repair starting now on the log model: its locations and the exhaustive
 * outcome. Returns the blocks found unrepairable. */
int abr_eccrep_predict(int group) {
  abr_ecclog_t *log = abr_ecclog_instance();
  if (group < 0 || group >= ABR_ECCREP_GROUPS) return -1;
  abr_eccrep_fails_from_log(log, group, &result);
  before = state[group];
  abr_eccrep_solve(&before, &result);
  num_got = 0;
  return result.unrep;
}

int abr_eccrep_predicted_spares(void) { return result.unrep != 0 && result.tag ? 0 : result.min_spares; }

int abr_eccrep_failing(void) { return result.failing; }

void abr_eccrep_got_clear(void) { num_got = 0; }

void abr_eccrep_got(int kind, int target, int index, int block, int addr) {
  abr_eccrep_new_t *n;
  if (num_got == ABR_ECCREP_MAX_NEW) return;
  n = &got[num_got++];
  n->kind = kind;
  n->target = target;
  n->index = index;
  n->block = kind == ABR_ECCLOG_SPARE_COM_COL ? block : 0;
  n->addr = addr;
}

int abr_eccrep_check(void) {
  return abr_eccrep_model_check(&before, &result, got, num_got, &last_detail);
}

int abr_eccrep_check_detail(void) { return last_detail; }

/* The spares the design enabled and the predicted verdicts act on the log
 * model and the spare state */
int abr_eccrep_commit(void) {
  int i, events;
  abr_eccrep_sort(got, num_got);
  events = abr_eccrep_apply(abr_ecclog_instance(), got, num_got, result.unrep);
  for (i = 0; i < num_got; i++) abr_eccrep_enable(&state[result.group], &got[i]);
  num_got = 0;
  return events;
}

/* Locations of the repair that lie on a spare in use */
int abr_eccrep_on_used(void) {
  int i, count = 0;
  for (i = 0; i < result.fails; i++) {
    const abr_eccrep_fail_t *f = &result.fail[i];
    if (row_priority(&before, result.tag, f->block, f->row) >= 0 ||
        (!f->word && col_priority(&before, result.tag, f->block, f->bit) >= 0))
      count++;
  }
  return count;
}

static const char *kind_name(int kind) {
  static const char *names[] = {"local row", "local column", "global row", "common column"};
  return kind >= 0 && kind < 4 ? names[kind] : "?";
}

static void print_new(const abr_eccrep_new_t *n) {
  int shared = n->kind == ABR_ECCLOG_SPARE_GLB_ROW || n->kind == ABR_ECCLOG_SPARE_COM_COL;
  printf(" %s %d of %s %d", kind_name(n->kind), n->index, shared ? "group" : "memory", n->target);
  if (n->kind == ABR_ECCLOG_SPARE_COM_COL) printf(" block %d", n->block);
  printf(" at %s %d;", is_row_kind(n->kind) ? "row" : "bit", n->addr);
}

void abr_eccrep_describe(void) {
  int i;
  printf("  group %d locations:", result.group);
  for (i = 0; i < result.fails; i++) {
    const abr_eccrep_fail_t *f = &result.fail[i];
    if (f->word) printf(" (entry %d block %d row %d word)", f->entry, f->block, f->row);
    else printf(" (entry %d block %d row %d bit %d)", f->entry, f->block, f->row, f->bit);
  }
  printf("\n  exhaustive: unrepairable blocks 0x%x, %d spares:", result.unrep, result.min_spares);
  for (i = 0; i < result.spares; i++) print_new(&result.spare[i]);
  printf("\n  design:");
  for (i = 0; i < num_got; i++) print_new(&got[i]);
  printf("\n");
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif
