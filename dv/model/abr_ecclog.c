#include <string.h>

#include "abr_ecclog.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ECC ERROR LOG TABLE
 *
 * One edge of the unit at a time. The table after abr_ecclog_model_edge is
 * the table that the design shows from that edge on. */

enum { TAKEN_MAX = 65535, EVENT_COUNT_MAX = 255, TAG_MEMS = 32, DBUF_END = 40 };

typedef struct {
  int kind;
  int mem;
  int addr;
  int bit;
} location_t;

int abr_ecclog_mem_ok(int mem) { return mem >= 0 && mem < ABR_ECCLOG_MEMS; }

int abr_ecclog_mem_bits(int mem) {
  if (mem < TAG_MEMS) return 80;
  if (mem < DBUF_END) return 144;
  return 96;
}

int abr_ecclog_mem_addr_bits(int mem) {
  if (mem < TAG_MEMS) return 11;
  if (mem < DBUF_END) return 9;
  return 8;
}

static int group_of(int mem) { return mem >> 2; }

static int row_of(int addr) { return addr >> 2; }

static int saturate(int value, int max) { return value > max ? max : value; }

static location_t entry_location(const abr_ecclog_entry_t *e) {
  location_t loc;
  loc.kind = e->kind;
  loc.mem = e->mem;
  loc.addr = e->addr;
  loc.bit = e->bit;
  return loc;
}

/* Location a lies inside location b. Only the covering kinds (rows, columns
 * and memories) are ever asked for as b. */
static int inside(const location_t *a, const location_t *b) {
  switch (b->kind) {
    case ABR_ECCLOG_LOC_ROW:
      return a->mem == b->mem && row_of(a->addr) == row_of(b->addr) &&
             (a->kind == ABR_ECCLOG_CELL || a->kind == ABR_ECCLOG_WORD ||
              a->kind == ABR_ECCLOG_LOC_ROW);
    case ABR_ECCLOG_GLB_ROW:
      return group_of(a->mem) == group_of(b->mem) && row_of(a->addr) == row_of(b->addr) &&
             (a->kind == ABR_ECCLOG_CELL || a->kind == ABR_ECCLOG_WORD ||
              a->kind == ABR_ECCLOG_LOC_ROW || a->kind == ABR_ECCLOG_GLB_ROW);
    case ABR_ECCLOG_COLUMN:
      return a->mem == b->mem && a->bit == b->bit &&
             (a->kind == ABR_ECCLOG_CELL || a->kind == ABR_ECCLOG_COLUMN);
    case ABR_ECCLOG_MEMORY:
      return a->mem == b->mem && a->kind != ABR_ECCLOG_GLB_ROW;
    default:
      return 0;
  }
}

static int same_location(const location_t *a, const location_t *b) {
  if (a->kind != b->kind || a->mem != b->mem || a->addr != b->addr) return 0;
  if (a->kind == ABR_ECCLOG_CELL) return a->bit == b->bit;
  return a->kind == ABR_ECCLOG_WORD;
}

static int in_repair(const abr_ecclog_t *log, const abr_ecclog_entry_t *e) {
  return log->busy && e->state != ABR_ECCLOG_FREE && group_of(e->mem) == log->group;
}

static void free_entry(abr_ecclog_entry_t *e) { memset(e, 0, sizeof(*e)); }

void abr_ecclog_model_reset(abr_ecclog_t *log, int entries) {
  memset(log, 0, sizeof(*log));
  if (entries < 1 || entries > ABR_ECCLOG_MAX_ENTRIES) entries = ABR_ECCLOG_MAX_ENTRIES;
  log->entries = entries;
  log->log_en = 1;
  log->threshold = 2;
  log->rec_entry = -1;
}

/* Confirmed entry with the earliest touch time, or -1 */
int abr_ecclog_model_oldest(const abr_ecclog_t *log) {
  int i, best = -1;
  for (i = 0; i < log->entries; i++) {
    const abr_ecclog_entry_t *e = &log->entry[i];
    if (e->state != ABR_ECCLOG_CONFIRMED) continue;
    if (best < 0 || e->touch < log->entry[best].touch) best = i;
  }
  return best;
}

int abr_ecclog_model_due(const abr_ecclog_t *log, int ready) {
  if (!ready || log->busy || abr_ecclog_model_oldest(log) < 0) return 0;
  return (log->auto_en && !log->held) || log->pending;
}

/* START */

static void start_repair(abr_ecclog_t *log) {
  int i, oldest = abr_ecclog_model_oldest(log);
  if (oldest < 0) return;
  log->busy = 1;
  log->group = group_of(log->entry[oldest].mem);
  log->pending = 0;
  for (i = 0; i < log->entries; i++) {
    abr_ecclog_entry_t *e = &log->entry[i];
    if (e->state == ABR_ECCLOG_CONFIRMED && group_of(e->mem) == log->group)
      e->state = ABR_ECCLOG_IN_REPAIR;
  }
}

/* COMMAND */

static void command(abr_ecclog_t *log, int cmd, int index) {
  int i;
  abr_ecclog_entry_t *e = (index >= 0 && index < log->entries) ? &log->entry[index] : 0;
  switch (cmd) {
    case ABR_ECCLOG_CMD_REPAIR:
      log->held = 0;
      if (abr_ecclog_model_oldest(log) >= 0) log->pending = 1;
      break;
    case ABR_ECCLOG_CMD_CLEAR:
      for (i = 0; i < log->entries; i++)
        if (!in_repair(log, &log->entry[i])) free_entry(&log->entry[i]);
      log->taken = 0;
      log->dropped = 0;
      log->confirmed = 0;
      log->pending = 0;
      log->held = 0;
      break;
    case ABR_ECCLOG_CMD_RELEASE:
      if (e && e->state == ABR_ECCLOG_SCRUB) free_entry(e);
      break;
    case ABR_ECCLOG_CMD_UNBLOCK:
      if (e && e->state == ABR_ECCLOG_UNREP) free_entry(e);
      break;
    default:
      break;
  }
}

/* RECORD */

static int in_range(int mem, int addr, int bit, int uncorr) {
  if (!abr_ecclog_mem_ok(mem)) return 0;
  if (addr < 0 || addr >= (1 << abr_ecclog_mem_addr_bits(mem))) return 0;
  return uncorr || (bit >= 0 && bit < abr_ecclog_mem_bits(mem));
}

static void drop(abr_ecclog_t *log, int outcome) {
  log->dropped = saturate(log->dropped + 1, TAKEN_MAX);
  log->rec_outcome = outcome;
}

static void confirm(abr_ecclog_t *log, abr_ecclog_entry_t *e) {
  e->state = ABR_ECCLOG_CONFIRMED;
  log->confirmed = saturate(log->confirmed + 1, EVENT_COUNT_MAX);
  log->events |= ABR_ECCLOG_EV_CONFIRMED;
}

static void make_entry(abr_ecclog_t *log, abr_ecclog_entry_t *e, const location_t *loc) {
  e->kind = loc->kind;
  e->mem = loc->mem;
  e->addr = loc->addr;
  e->bit = loc->bit;
  e->count = 1;
  e->touch = log->time;
  e->state = ABR_ECCLOG_COUNTING;
  if (loc->kind == ABR_ECCLOG_WORD || e->count >= log->threshold) confirm(log, e);
}

static void record(abr_ecclog_t *log, const abr_ecclog_edge_t *edge) {
  location_t loc;
  int i, lru = -1;

  log->taken = saturate(log->taken + 1, TAKEN_MAX);
  if (!edge->rec_ready) {
    drop(log, ABR_ECCLOG_REC_NOT_READY);
    return;
  }
  if (!log->log_en) {
    drop(log, ABR_ECCLOG_REC_DISABLED);
    return;
  }
  if (!in_range(edge->mem, edge->addr, edge->bit, edge->uncorr)) {
    drop(log, ABR_ECCLOG_REC_RANGE);
    return;
  }
  if (log->busy && group_of(edge->mem) == log->group) {
    drop(log, ABR_ECCLOG_REC_IN_REPAIR);
    return;
  }

  loc.kind = edge->uncorr ? ABR_ECCLOG_WORD : ABR_ECCLOG_CELL;
  loc.mem = edge->mem;
  loc.addr = edge->addr;
  loc.bit = edge->uncorr ? 0 : edge->bit;

  for (i = 0; i < log->entries; i++) {
    abr_ecclog_entry_t *e = &log->entry[i];
    location_t cover = entry_location(e);
    if ((e->state == ABR_ECCLOG_SCRUB || e->state == ABR_ECCLOG_UNREP) && inside(&loc, &cover)) {
      e->count = saturate(e->count + 1, ABR_ECCLOG_COUNT_MAX);
      log->rec_outcome = ABR_ECCLOG_REC_ABSORBED;
      log->rec_entry = i;
      return;
    }
  }

  for (i = 0; i < log->entries; i++) {
    abr_ecclog_entry_t *e = &log->entry[i];
    location_t held = entry_location(e);
    if (e->state != ABR_ECCLOG_COUNTING && e->state != ABR_ECCLOG_CONFIRMED &&
        e->state != ABR_ECCLOG_IN_REPAIR)
      continue;
    if (!same_location(&loc, &held)) continue;
    e->count = saturate(e->count + 1, ABR_ECCLOG_COUNT_MAX);
    if (e->state == ABR_ECCLOG_COUNTING) {
      e->touch = log->time;
      if (e->count >= log->threshold) confirm(log, e);
    }
    log->rec_outcome = ABR_ECCLOG_REC_HIT;
    log->rec_entry = i;
    return;
  }

  for (i = 0; i < log->entries; i++) {
    if (log->entry[i].state != ABR_ECCLOG_FREE) continue;
    make_entry(log, &log->entry[i], &loc);
    log->rec_outcome = ABR_ECCLOG_REC_NEW;
    log->rec_entry = i;
    return;
  }

  for (i = 0; i < log->entries; i++) {
    const abr_ecclog_entry_t *e = &log->entry[i];
    if (e->state != ABR_ECCLOG_COUNTING || in_repair(log, e)) continue;
    if (lru < 0 || e->touch < log->entry[lru].touch) lru = i;
  }
  if (lru >= 0) {
    make_entry(log, &log->entry[lru], &loc);
    log->rec_outcome = ABR_ECCLOG_REC_REPLACED;
    log->rec_entry = lru;
    return;
  }

  log->events |= ABR_ECCLOG_EV_FULL;
  drop(log, ABR_ECCLOG_REC_FULL);
}

/* OUTCOME */

static location_t spare_location(const abr_ecclog_edge_t *edge) {
  location_t loc;
  memset(&loc, 0, sizeof(loc));
  switch (edge->spare_kind) {
    case ABR_ECCLOG_SPARE_LOC_ROW:
      loc.kind = ABR_ECCLOG_LOC_ROW;
      loc.mem = edge->spare_target;
      loc.addr = 4 * edge->spare_addr;
      break;
    case ABR_ECCLOG_SPARE_GLB_ROW:
      loc.kind = ABR_ECCLOG_GLB_ROW;
      loc.mem = 4 * edge->spare_target;
      loc.addr = 4 * edge->spare_addr;
      break;
    case ABR_ECCLOG_SPARE_LOC_COL:
      loc.kind = ABR_ECCLOG_COLUMN;
      loc.mem = edge->spare_target;
      loc.bit = edge->spare_addr;
      break;
    default:
      loc.kind = ABR_ECCLOG_COLUMN;
      loc.mem = 4 * edge->spare_target + edge->spare_block;
      loc.bit = edge->spare_addr;
      break;
  }
  return loc;
}

/* The lowest-indexed in-repair entry inside the cover takes it, and every
 * other live entry inside it is freed */
static void cover(abr_ecclog_t *log, const location_t *loc) {
  int i, marked = -1;
  for (i = 0; i < log->entries; i++) {
    abr_ecclog_entry_t *e = &log->entry[i];
    location_t at = entry_location(e);
    if (e->state != ABR_ECCLOG_IN_REPAIR || !inside(&at, loc)) continue;
    marked = i;
    break;
  }
  for (i = 0; i < log->entries; i++) {
    abr_ecclog_entry_t *e = &log->entry[i];
    location_t at = entry_location(e);
    if (i == marked || e->state == ABR_ECCLOG_FREE || !inside(&at, loc)) continue;
    free_entry(e);
  }
  if (marked >= 0) {
    abr_ecclog_entry_t *e = &log->entry[marked];
    e->state = ABR_ECCLOG_SCRUB;
    e->kind = loc->kind;
    e->mem = loc->mem;
    e->addr = loc->addr;
    e->bit = loc->bit;
    e->count = 0;
    e->touch = 0;
  }
}

static void mark_spare(abr_ecclog_t *log, const abr_ecclog_edge_t *edge) {
  location_t loc = spare_location(edge);
  int i;
  cover(log, &loc);

  if (edge->spare_kind == ABR_ECCLOG_SPARE_GLB_ROW) {
    for (i = 0; i < 4; i++) {
      int mem = loc.mem + i;
      log->mem_spares[mem] = saturate(log->mem_spares[mem] + 1, ABR_ECCLOG_SPARES_MAX);
    }
  } else {
    log->mem_spares[loc.mem] = saturate(log->mem_spares[loc.mem] + 1, ABR_ECCLOG_SPARES_MAX);
  }
}

static void end_repair(abr_ecclog_t *log, const abr_ecclog_edge_t *edge) {
  int i, block;
  if (edge->end_abandon) {
    for (i = 0; i < log->entries; i++)
      if (log->entry[i].state == ABR_ECCLOG_IN_REPAIR) log->entry[i].state = ABR_ECCLOG_CONFIRMED;
    log->held = 1;
    log->events |= ABR_ECCLOG_EV_ABANDONED;
    log->busy = 0;
    return;
  }

  for (block = 0; block < 4; block++) {
    location_t whole;
    int marked = -1, mem = 4 * log->group + block;
    if (!((edge->end_unrep >> block) & 1)) continue;
    log->unrep = saturate(log->unrep + 1, EVENT_COUNT_MAX);
    log->events |= ABR_ECCLOG_EV_UNREP;
    whole.kind = ABR_ECCLOG_MEMORY;
    whole.mem = mem;
    whole.addr = 0;
    whole.bit = 0;
    for (i = 0; i < log->entries && marked < 0; i++)
      if (log->entry[i].state == ABR_ECCLOG_IN_REPAIR && log->entry[i].mem == mem) marked = i;
    // Without an in-repair entry the memory gets no entry and keeps its others
    if (marked < 0) continue;
    for (i = 0; i < log->entries; i++) {
      abr_ecclog_entry_t *e = &log->entry[i];
      location_t at = entry_location(e);
      if (i == marked || e->state == ABR_ECCLOG_FREE || !inside(&at, &whole)) continue;
      free_entry(e);
    }
    log->entry[marked].state = ABR_ECCLOG_UNREP;
    log->entry[marked].kind = ABR_ECCLOG_MEMORY;
    log->entry[marked].mem = mem;
    log->entry[marked].addr = 0;
    log->entry[marked].bit = 0;
    log->entry[marked].count = 0;
    log->entry[marked].touch = 0;
  }

  for (i = 0; i < log->entries; i++)
    if (log->entry[i].state == ABR_ECCLOG_IN_REPAIR) free_entry(&log->entry[i]);
  log->repairs = saturate(log->repairs + 1, EVENT_COUNT_MAX);
  log->events |= ABR_ECCLOG_EV_DONE;
  log->busy = 0;
}

void abr_ecclog_model_edge(abr_ecclog_t *log, const abr_ecclog_edge_t *edge) {
  log->time++;
  log->events = 0;
  log->rec_outcome = ABR_ECCLOG_REC_NONE;
  log->rec_entry = -1;
  if (edge->start && !log->busy) start_repair(log);
  if (edge->cmd_valid) command(log, edge->cmd, edge->cmd_index);
  if (edge->rec_valid) record(log, edge);
  if (log->busy && edge->spare_valid) mark_spare(log, edge);
  if (log->busy && edge->end) end_repair(log, edge);
}

/* DPI */

static abr_ecclog_t model;

abr_ecclog_t *abr_ecclog_instance(void) { return &model; }

void abr_ecclog_reset(int entries) { abr_ecclog_model_reset(&model, entries); }

void abr_ecclog_ctrl(int log_en, int auto_en, int threshold) {
  model.log_en = log_en;
  model.auto_en = auto_en;
  model.threshold = threshold;
}

void abr_ecclog_edge(int start, int cmd_valid, int cmd, int cmd_index, int rec_valid,
                     int rec_ready, int mem, int addr, int bit, int uncorr, int spare_valid,
                     int spare_kind, int spare_target, int spare_block, int spare_addr, int end,
                     int end_abandon, int end_unrep) {
  abr_ecclog_edge_t edge;
  edge.start = start;
  edge.cmd_valid = cmd_valid;
  edge.cmd = cmd;
  edge.cmd_index = cmd_index;
  edge.rec_valid = rec_valid;
  edge.rec_ready = rec_ready;
  edge.mem = mem;
  edge.addr = addr;
  edge.bit = bit;
  edge.uncorr = uncorr;
  edge.spare_valid = spare_valid;
  edge.spare_kind = spare_kind;
  edge.spare_target = spare_target;
  edge.spare_block = spare_block;
  edge.spare_addr = spare_addr;
  edge.end = end;
  edge.end_abandon = end_abandon;
  edge.end_unrep = end_unrep;
  abr_ecclog_model_edge(&model, &edge);
}

int abr_ecclog_due(int ready) { return abr_ecclog_model_due(&model, ready); }

/* The rule that would handle a record reaching the table now, on a copy */
int abr_ecclog_probe(int rec_ready, int mem, int addr, int bit, int uncorr, int *entry) {
  static abr_ecclog_t copy;
  abr_ecclog_edge_t edge;
  copy = model;
  memset(&edge, 0, sizeof(edge));
  edge.rec_valid = 1;
  edge.rec_ready = rec_ready;
  edge.mem = mem;
  edge.addr = addr;
  edge.bit = bit;
  edge.uncorr = uncorr;
  abr_ecclog_model_edge(&copy, &edge);
  *entry = copy.rec_entry;
  return copy.rec_outcome;
}

int abr_ecclog_group(void) {
  int oldest;
  if (model.busy) return model.group;
  oldest = abr_ecclog_model_oldest(&model);
  return oldest < 0 ? 0 : group_of(model.entry[oldest].mem);
}

int abr_ecclog_busy(void) { return model.busy; }

int abr_ecclog_held(void) { return model.held; }

int abr_ecclog_pending(void) { return model.pending; }

int abr_ecclog_events(void) { return model.events; }

int abr_ecclog_outcome(void) { return model.rec_outcome; }

int abr_ecclog_outcome_entry(void) { return model.rec_entry; }

void abr_ecclog_entry(int index, int *state, int *kind, int *count, int *mem, int *addr,
                      int *bit) {
  const abr_ecclog_entry_t *e;
  if (index < 0 || index >= model.entries) {
    *state = *kind = *count = *mem = *addr = *bit = 0;
    return;
  }
  e = &model.entry[index];
  *state = e->state;
  *kind = e->kind;
  *count = e->count;
  *mem = e->mem;
  *addr = e->addr;
  *bit = e->bit;
}

void abr_ecclog_counts(int *taken, int *dropped, int *confirmed, int *repairs, int *unrep) {
  *taken = model.taken;
  *dropped = model.dropped;
  *confirmed = model.confirmed;
  *repairs = model.repairs;
  *unrep = model.unrep;
}

int abr_ecclog_spares(int mem) { return abr_ecclog_mem_ok(mem) ? model.mem_spares[mem] : 0; }

#ifdef __cplusplus
}
#endif
