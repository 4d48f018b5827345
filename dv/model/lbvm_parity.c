#include <stdio.h>
#include <string.h>
#include "lbvm_internal.h"

#define MAX_ARMED 8
#define MAX_BAD 64
#define MAX_SEEN 32

struct word_key {
  int table_id;
  int bank;
  unsigned entry;
  unsigned word;
};

/* WORDS WITH BAD PARITY */
static struct word_key armed[MAX_ARMED];
static int armed_count;
static uint8_t stage_flip[NUM_TABLES][GRAPH_REC_WORDS];
static struct word_key bad[MAX_BAD];
static int bad_count;

/* READS SINCE THE LAST CLEAR OF TBL_ERR */
static struct lbvm_parity_event seen[MAX_SEEN];
static int seen_count;
static int seen_overflow;
static int err_fuzzy; /* cleared while windows with bad reads were in flight */
static int irq_known = 1;

/* TOTALS FOR THE TESTS */
static int flagged_windows;
static int open_windows;

static int banked(int table_id) { return table_id >= TBL_LEG; }

static int same_word(const struct word_key *key, int table_id, int bank, unsigned entry, unsigned word)
{
  return key->table_id == table_id && (!banked(table_id) || key->bank == bank) && key->entry == entry &&
         key->word == word;
}

static int bad_word(int table_id, int bank, unsigned entry, unsigned word)
{
  int i;
  for (i = 0; i < bad_count; i++)
    if (same_word(&bad[i], table_id, bank, entry, word)) return 1;
  return 0;
}

static int bad_entry(int table_id, int bank, unsigned entry)
{
  int i;
  for (i = 0; i < bad_count; i++)
    if (bad[i].table_id == table_id && (!banked(table_id) || bad[i].bank == bank) && bad[i].entry == entry)
      return 1;
  return 0;
}

/* ARMING AND STORING */
void lbvm_parity_arm(int table_id, int bank, unsigned entry, unsigned word)
{
  struct word_key *key;
  if (armed_count >= MAX_ARMED) {
    lbvm_violation("more than %d parity flips armed", MAX_ARMED);
    return;
  }
  key = &armed[armed_count++];
  key->table_id = table_id;
  key->bank = bank;
  key->entry = entry;
  key->word = word;
}

int lbvm_parity_armed(void) { return armed_count; }

void lbvm_parity_clear(void)
{
  bad_count = 0;
  armed_count = 0;
  flagged_windows = 0;
  open_windows = 0;
  memset(stage_flip, 0, sizeof(stage_flip));
}

void lbvm_parity_reset(void)
{
  memset(stage_flip, 0, sizeof(stage_flip));
  seen_count = 0;
  seen_overflow = 0;
  err_fuzzy = 0;
  irq_known = 1;
}

/* The first armed flip that matches the write takes it. */
void lbvm_parity_stage(int table_id, unsigned entry, unsigned word)
{
  int i;
  if (word == 0) memset(stage_flip[table_id], 0, sizeof(stage_flip[table_id]));
  stage_flip[table_id][word] = 0;
  for (i = 0; i < armed_count; i++) {
    if (!same_word(&armed[i], table_id, lbvm.write_bank, entry, word)) continue;
    stage_flip[table_id][word] = 1;
    memmove(&armed[i], &armed[i + 1], sizeof(armed[0]) * (size_t)(armed_count - i - 1));
    armed_count--;
    return;
  }
}

int lbvm_parity_staged(int table_id, unsigned word) { return stage_flip[table_id][word]; }

/* A stored entry replaces every mark of its old words. */
void lbvm_parity_stored(int table_id, int bank, unsigned entry)
{
  int words = lbvm_table_words(table_id);
  int i = 0;
  int word;

  while (i < bad_count) {
    if (bad[i].table_id == table_id && (!banked(table_id) || bad[i].bank == bank) && bad[i].entry == entry) {
      memmove(&bad[i], &bad[i + 1], sizeof(bad[0]) * (size_t)(bad_count - i - 1));
      bad_count--;
    } else {
      i++;
    }
  }
  for (word = 0; word < words; word++) {
    if (!stage_flip[table_id][word]) continue;
    if (bad_count >= MAX_BAD) {
      lbvm_violation("more than %d table words with bad parity", MAX_BAD);
      return;
    }
    bad[bad_count].table_id = table_id;
    bad[bad_count].bank = banked(table_id) ? bank : 0;
    bad[bad_count].entry = entry;
    bad[bad_count].word = (unsigned)word;
    bad_count++;
  }
}

/* READS OF ONE WINDOW */
static void note(struct lbvm_window *window, int unit, int table_id, unsigned entry, int certain, int reads)
{
  struct lbvm_parity_event *event;
  int i;

  for (i = 0; i < window->parity_events; i++) {
    event = &window->parity_event[i];
    if (event->unit == unit && event->table_id == table_id && event->entry == entry) {
      event->certain |= certain;
      event->reads += reads;
      return;
    }
  }
  if (window->parity_events >= MAX_PARITY_EVENTS) {
    window->parity_open = 1;
    return;
  }
  event = &window->parity_event[window->parity_events++];
  event->unit = unit;
  event->table_id = table_id;
  event->entry = entry;
  event->certain = certain;
  event->reads = reads;
}

static int unit_of(int table_id)
{
  switch (table_id) {
    case TBL_GRAPH:
    case TBL_LEG: return PARITY_UNIT_ENGINE;
    case TBL_COL_CMT:
    case TBL_OBS:
    case TBL_BND: return PARITY_UNIT_COMMIT;
    default: return PARITY_UNIT_PRIOR;
  }
}

static uint32_t word_of(int table_id, unsigned entry, unsigned word)
{
  int ignored = 0;
  return lbvm_table_read(table_id, entry, word, &ignored);
}

static void engine_reads(struct lbvm_window *window)
{
  const struct lbvm_graph *graph = &window->graph;
  const struct lbvm_decode *dec = &window->dec;
  int ran = dec->decoded && !dec->graph_error;
  int round;
  int leg;
  unsigned word;

  for (round = 0; round < graph->rounds; round++) {
    struct lbvm_tmpl tmpl;
    int record;
    lbvm_tmpl_read(graph->tmpl[round], &tmpl);
    for (record = tmpl.rec_base; record < tmpl.rec_base + tmpl.rec_count; record++)
      if (bad_entry(TBL_GRAPH, 0, (unsigned)record))
        note(window, PARITY_UNIT_ENGINE, TBL_GRAPH, (unsigned)record, ran, dec->iterations);
  }

  /* Leg 0 reads its gamma words, later legs also their limit. */
  for (leg = 0; leg < MAX_LEGS; leg++) {
    for (word = 0; word <= 32; word++) {
      int certain;
      if (!bad_word(TBL_LEG, window->tbl_bank, (unsigned)leg, word)) continue;
      certain = lbvm.has_relay && ran && leg < dec->legs && (word < 32 || leg > 0);
      note(window, PARITY_UNIT_ENGINE, TBL_LEG, (unsigned)leg, certain, 1);
    }
  }
}

/* Idle and transport mechanisms read the round's directory entry, the ion
   slot's schedule entry below the count, and the PWL or heating entry. A
   transport mechanism without the heating term is skipped. */
static void prior_reads(struct lbvm_window *window)
{
  const struct lbvm_graph *graph = &window->graph;
  int bank = window->tbl_bank;
  int schedules = lbvm.host.entries[TBL_SCHED_DIR] > 0 ? lbvm.host.entries[TBL_SCHED_DIR] : 256;
  int shift = (int)(lbvm.pwl_shift & 0xFu);
  int round;
  int word;
  int b;
  int i;

  for (round = 0; round < graph->rounds; round++) {
    unsigned sched = (unsigned)(window->sched[round] % schedules);
    uint32_t directory = word_of(TBL_SCHED_DIR, sched, 0);
    unsigned first = directory & 0xFFFFu;
    unsigned count = (directory >> 16) & 0x1FFu;
    int directory_used = 0;

    for (word = 0; word < graph->words[round]; word++) {
      for (b = 0; b < NUM_BANKS; b++) {
        unsigned entry = (unsigned)(graph->col_base[round] + NUM_BANKS * word + b);
        uint64_t bits = ((uint64_t)word_of(TBL_MECH, entry, 1) << 32) | word_of(TBL_MECH, entry, 0);

        if (bad_entry(TBL_MECH, 0, entry)) note(window, PARITY_UNIT_PRIOR, TBL_MECH, entry, 1, 1);
        for (i = 0; i < 4; i++) {
          int kind = (int)((bits >> (10 * i + 8)) & 3u);
          unsigned arg = (unsigned)((bits >> (10 * i)) & 0xFFu);
          int used = kind == 2 || (kind == 3 && lbvm.has_heat);
          unsigned ticks = 0;
          unsigned transports = 0;

          if (kind < 2) continue;
          directory_used |= used;
          if (arg < count) {
            unsigned slot = (first + arg) & 0xFFFFu;
            uint32_t entry_word = word_of(TBL_SCHED, slot, 0);
            ticks = entry_word & 0xFFFFu;
            transports = (entry_word >> 16) & 0xFFu;
            if (bad_word(TBL_SCHED, bank, slot, 0)) note(window, PARITY_UNIT_PRIOR, TBL_SCHED, slot, used, 1);
          }
          if (kind == 2) {
            unsigned step = ticks >> shift;
            if (step > 63) step = 63;
            if (bad_word(TBL_PWL, bank, step, 0)) note(window, PARITY_UNIT_PRIOR, TBL_PWL, step, 1, 1);
          } else if (used) {
            unsigned level = transports > 255 ? 255 : transports;
            if (bad_word(TBL_HEAT, bank, level, 0)) note(window, PARITY_UNIT_PRIOR, TBL_HEAT, level, 1, 1);
          }
        }
      }
    }
    if (bad_word(TBL_SCHED_DIR, bank, sched, 0))
      note(window, PARITY_UNIT_PRIOR, TBL_SCHED_DIR, sched, directory_used, directory_used);
  }
}

/* Commit reads the column entry of every committed slot whose decision is
   1, then its observables, and its boundary entries when a carry is due. */
static void commit_reads(struct lbvm_window *window)
{
  const struct lbvm_graph *graph = &window->graph;
  const uint8_t *decision = window->dec.decision;
  int round;
  int word;
  int b;
  unsigned i;

  for (round = 0; round < window->commit; round++) {
    for (word = 0; word < graph->words[round]; word++) {
      for (b = 0; b < NUM_BANKS; b++) {
        unsigned entry = (unsigned)(graph->col_base[round] + NUM_BANKS * word + b);
        int one = decision[(graph->base[round] + word) * NUM_BANKS + b];
        uint32_t column = word_of(TBL_COL_CMT, entry, 0);
        unsigned obs_start = column & 0xFFFu;
        unsigned obs_count = (column >> 12) & 0xFu;
        unsigned bnd_start = (column >> 16) & 0xFFFu;
        unsigned bnd_count = (column >> 28) & 0xFu;

        if (bad_entry(TBL_COL_CMT, 0, entry)) note(window, PARITY_UNIT_COMMIT, TBL_COL_CMT, entry, one, one);
        for (i = 0; i < obs_count; i++)
          if (bad_entry(TBL_OBS, 0, obs_start + i))
            note(window, PARITY_UNIT_COMMIT, TBL_OBS, obs_start + i, one, one);
        for (i = 0; i < bnd_count; i++)
          if (bad_entry(TBL_BND, 0, bnd_start + i))
            note(window, PARITY_UNIT_COMMIT, TBL_BND, bnd_start + i, one && !window->exp_last, one);
      }
    }
  }
}

/* Called when a window is formed, with the tables it will read. */
void lbvm_parity_window(struct lbvm_window *window)
{
  int read_bank = lbvm.read_bank;
  int certain = 0;
  int i;

  window->parity_events = 0;
  window->parity_open = 0;
  lbvm.read_bank = window->tbl_bank;

  if (bad_count > 0 && window->graph.overflow) {
    /* not decoded: the specification leaves open which words are read */
    for (i = 0; i < bad_count; i++)
      if (!banked(bad[i].table_id) || bad[i].bank == window->tbl_bank)
        if (bad[i].table_id != TBL_TMPL_DIR)
          note(window, unit_of(bad[i].table_id), bad[i].table_id, bad[i].entry, 0, 0);
  } else if (bad_count > 0) {
    engine_reads(window);
    prior_reads(window);
    commit_reads(window);
  }

  for (i = 0; i < window->parity_events; i++) certain |= window->parity_event[i].certain;
  window->dec.parity_error = certain;
  if (!certain && window->parity_events > 0) window->parity_open = 1;
  if (certain) window->parity_open = 0;
  lbvm.read_bank = read_bank;
}

/* RESULTS */
static int pending(void)
{
  int ctx;
  for (ctx = 0; ctx < lbvm.num_ctx; ctx++) {
    const struct lbvm_window *window;
    for (window = lbvm.ctx[ctx].head; window; window = window->next)
      if (window->parity_events > 0 || window->parity_open) return 1;
  }
  return 0;
}

/* The flag of a window whose only bad words are ones it may read is taken
   as received. */
void lbvm_parity_mask(const struct lbvm_window *window, uint64_t *header)
{
  uint64_t bit = (uint64_t)1 << 7;
  if (window->parity_open) *header = (*header & ~bit) | (lbvm.rx[0] & bit);
}

void lbvm_parity_done(const struct lbvm_window *window, int aborted)
{
  int i;

  if (window->parity_events == 0 && !window->parity_open) return;
  if (aborted || window->parity_open) irq_known = 0;
  if (!aborted && window->dec.parity_error && irq_known) lbvm.irq_status |= IRQ_PARITY_ERROR;
  if (!aborted && window->dec.parity_error) flagged_windows++;
  if (aborted || window->parity_open) open_windows++;

  for (i = 0; i < window->parity_events; i++) {
    const struct lbvm_parity_event *event = &window->parity_event[i];
    int certain = event->certain && !aborted;
    int k;
    for (k = 0; k < seen_count; k++) {
      if (seen[k].unit == event->unit && seen[k].table_id == event->table_id && seen[k].entry == event->entry) {
        seen[k].certain |= certain;
        seen[k].reads += certain ? event->reads : 0;
        break;
      }
    }
    if (k < seen_count) continue;
    if (seen_count >= MAX_SEEN) {
      seen_overflow = 1;
      continue;
    }
    seen[seen_count] = *event;
    seen[seen_count].certain = certain;
    seen[seen_count].reads = certain ? event->reads : 0;
    seen_count++;
  }
}

/* REGISTERS */
void lbvm_parity_irq_cleared(void) { irq_known = !pending(); }

void lbvm_parity_err_cleared(void)
{
  seen_count = 0;
  seen_overflow = 0;
  err_fuzzy = pending();
}

int lbvm_parity_irq_known(void) { return irq_known && !pending(); }

int lbvm_parity_err_predict(uint32_t *value)
{
  *value = 0;
  return !err_fuzzy && !seen_overflow && seen_count == 0 && !pending();
}

/* Each unit and table with a certain read counts at least once. The count
   and the first error's table and entry are otherwise left open. */
int lbvm_parity_tbl_err(unsigned value, char *msg_out_256)
{
  unsigned count = (value >> 8) & 0xFFu;
  unsigned table_id = value & 0x1Fu;
  unsigned entry = value >> 16;
  int pairs[3][NUM_TABLES];
  int lower = 0;
  int reads = 0;
  int certain = 0;
  int member = 0;
  int verdict = 0;
  char list[160];
  size_t used = 0;
  int k;

  list[0] = 0;
  if (pending() || err_fuzzy || seen_overflow) {
    snprintf(lbvm.message, sizeof(lbvm.message), "TBL_ERR cannot be predicted while windows with bad reads are in flight");
    if (msg_out_256) snprintf(msg_out_256, 256, "%s", lbvm.message);
    return 2;
  }
  memset(pairs, 0, sizeof(pairs));
  for (k = 0; k < seen_count; k++) {
    const struct lbvm_parity_event *event = &seen[k];
    if (event->certain && !pairs[event->unit][event->table_id]) {
      pairs[event->unit][event->table_id] = 1;
      lower++;
    }
    certain |= event->certain;
    reads += event->reads;
    if (event->table_id == (int)table_id && event->entry == entry) member = 1;
    if (used < sizeof(list) - 24)
      used += (size_t)snprintf(list + used, sizeof(list) - used, " %d/%u%s", event->table_id, event->entry,
                               event->certain ? "" : "?");
  }
  if (lower > 255) lower = 255;

  if (value & 0xE0u)
    verdict = 1;
  else if (count == 0)
    verdict = value != 0 || certain;
  else
    verdict = (int)count < lower || !member;

  snprintf(lbvm.message, sizeof(lbvm.message),
           "TBL_ERR %08x: count %u, table %u, entry %u; model: count at least %d (%d uses), first of table/entry%s",
           value, count, table_id, entry, lower, reads, seen_count ? list : " none");
  if (msg_out_256) snprintf(msg_out_256, 256, "%s", lbvm.message);
  return verdict;
}

void lbvm_parity_summary(int *flagged, int *open, int *certain, int *reads)
{
  int k;
  *flagged = flagged_windows;
  *open = open_windows;
  *certain = 0;
  *reads = 0;
  for (k = 0; k < seen_count; k++) {
    *certain += seen[k].certain;
    *reads += seen[k].reads;
  }
}
