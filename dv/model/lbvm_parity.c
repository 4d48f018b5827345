#include <stdio.h>
#include <string.h>
#include "lbvm_internal.h"

#define MAX_ARMED 8
#define MAX_BAD 64
#define MAX_CANDIDATES 32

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

/* TBL_ERR SINCE ITS LAST CLEAR */
static int err_count;
static struct lbvm_parity_event candidate[MAX_CANDIDATES]; /* possible first errors */
static int candidate_count;
static int err_fuzzy; /* cleared while windows with bad reads were in flight */
static int irq_known = 1;

/* TOTALS FOR THE TESTS */
static int flagged_windows;
static int aborted_reads;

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

int lbvm_parity_bad_words(void) { return bad_count; }

void lbvm_parity_clear(void)
{
  bad_count = 0;
  armed_count = 0;
  flagged_windows = 0;
  aborted_reads = 0;
  memset(stage_flip, 0, sizeof(stage_flip));
}

void lbvm_parity_reset(void)
{
  memset(stage_flip, 0, sizeof(stage_flip));
  err_count = 0;
  candidate_count = 0;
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
static void note(struct lbvm_window *window, int unit, int table_id, unsigned entry, int first, int flag)
{
  struct lbvm_parity_event *event;
  int i;

  for (i = 0; i < window->parity_events; i++) {
    event = &window->parity_event[i];
    if (event->table_id == table_id && event->entry == entry) {
      event->first |= first;
      event->flag |= flag;
      return;
    }
  }
  if (window->parity_events >= MAX_PARITY_EVENTS) {
    lbvm_violation("window %u reads more than %d entries with bad parity", window->seq, MAX_PARITY_EVENTS);
    return;
  }
  event = &window->parity_event[window->parity_events++];
  event->unit = unit;
  event->table_id = table_id;
  event->entry = entry;
  event->first = first;
  event->flag = flag;
}

static uint32_t word_of(int table_id, unsigned entry, unsigned word)
{
  int ignored = 0;
  return lbvm_table_read(table_id, entry, word, &ignored);
}

static int bad_leg(int bank, int leg)
{
  unsigned word;
  for (word = 0; word < 32; word++)
    if (bad_word(TBL_LEG, bank, (unsigned)leg, word)) return 1;
  return leg > 0 && bad_word(TBL_LEG, bank, (unsigned)leg, 32);
}

/* Every group up to a graph error issues in the first iteration, in the
   order of the graph builder, and later iterations and legs read the same
   records. Only the first group with a bad record can hold the first error.
   A window without rows converges after its first group. */
static void engine_reads(struct lbvm_window *window)
{
  const struct lbvm_graph *graph = &window->graph;
  const struct lbvm_decode *dec = &window->dec;
  struct lbvm_tmpl tmpl[MAX_ROUNDS];
  int next[MAX_ROUNDS];
  int groups = graph->row_count == 0 && graph->num_groups > 0 ? 1 : graph->num_groups;
  int issued_groups = 0;
  int graph_bad = 0;
  int leg_bad = 0;
  int round;
  int phase;
  int leg;

  for (round = 0; round < graph->rounds; round++) {
    lbvm_tmpl_read(graph->tmpl[round], &tmpl[round]);
    next[round] = 0;
  }

  /* graph records in issue order */
  for (phase = 0; phase < graph->phases && issued_groups < groups; phase++) {
    int issued = 1;
    while (issued && issued_groups < groups) {
      issued = 0;
      for (round = phase; round < graph->rounds && issued_groups < groups; round += graph->phases) {
        int at = next[round];
        int record = tmpl[round].rec_base + at;
        int count;
        int k;
        int bad_here = 0;

        if (at >= tmpl[round].rec_count) continue;
        count = lbvm_record(record)->group_last ? 1 : 2;
        for (k = 0; k < count; k++) {
          if (!bad_entry(TBL_GRAPH, 0, (unsigned)(record + k))) continue;
          note(window, PARITY_UNIT_ENGINE, TBL_GRAPH, (unsigned)(record + k), !graph_bad, 1);
          bad_here = 1;
        }
        graph_bad |= bad_here;
        next[round] = at + count;
        issued_groups++;
        issued = 1;
      }
    }
  }

  /* Leg 0 may read its gammas before or after the first group, a later leg
     only after leg 0 has issued every group. */
  if (!lbvm.has_relay) return;
  for (leg = 0; leg < dec->legs && leg < MAX_LEGS; leg++) {
    if (!bad_leg(window->tbl_bank, leg)) continue;
    note(window, PARITY_UNIT_ENGINE, TBL_LEG, (unsigned)leg, !leg_bad && (leg == 0 || !graph_bad), 1);
    leg_bad = 1;
  }
}

/* Every round with column words reads its directory entry, and the
   schedule, PWL and heating words of every ion slot below the directory's
   count, whether or not a mechanism uses the slot (heating only with the
   heating term). A round without words reads none of them. A bad word
   flags the window only where a mechanism's LLR depends on it: an idle
   mechanism on the slot's schedule and PWL words, a transport mechanism on
   its schedule and heating words. A mechanism whose slot lies at or beyond
   the count takes zero ticks and transports, so PWL entry 0 and heating
   entry 0. The order of the slots is not specified, so every bad read may
   be the first. When the blocks need more words than the build holds, the
   prior generator stops at a full buffer and works a round ahead of the
   block it writes: it reads the mechanism entries of the words that fit,
   and the schedule of round j only while base[j-1] is below the build's
   words, always that of round 0. */
#define ION_SLOTS 512

static void prior_reads(struct lbvm_window *window)
{
  const struct lbvm_graph *graph = &window->graph;
  int bank = window->tbl_bank;
  int schedules = lbvm.host.entries[TBL_SCHED_DIR] > 0 ? lbvm.host.entries[TBL_SCHED_DIR] : 256;
  int sched_entries = lbvm.host.entries[TBL_SCHED] > 0 ? lbvm.host.entries[TBL_SCHED] : 65536;
  int shift = (int)(lbvm.pwl_shift & 0xFu);
  static uint8_t idle_used[ION_SLOTS];
  static uint8_t transport_used[ION_SLOTS];
  int round;
  int word;
  int b;
  int i;
  unsigned slot;

  for (round = 0; round < graph->rounds; round++) {
    unsigned sched = (unsigned)(window->sched[round] % schedules);
    uint32_t directory = word_of(TBL_SCHED_DIR, sched, 0);
    unsigned first = directory & 0xFFFFu;
    unsigned count = (directory >> 16) & 0x1FFu;
    int directory_used = 0;
    int beyond_idle = 0;
    int beyond_transport = 0;

    if (graph->words[round] == 0) continue;
    if (round > 0 && graph->base[round - 1] >= lbvm.slot_words) break;

    memset(idle_used, 0, sizeof(idle_used));
    memset(transport_used, 0, sizeof(transport_used));

    /* mechanism lists */
    for (word = 0; word < graph->words[round] && graph->base[round] + word < lbvm.slot_words; word++) {
      for (b = 0; b < NUM_BANKS; b++) {
        unsigned entry = (unsigned)(graph->col_base[round] + NUM_BANKS * word + b);
        uint64_t bits = ((uint64_t)word_of(TBL_MECH, entry, 1) << 32) | word_of(TBL_MECH, entry, 0);

        if (bad_entry(TBL_MECH, 0, entry)) note(window, PARITY_UNIT_PRIOR, TBL_MECH, entry, 1, 1);
        for (i = 0; i < 4; i++) {
          int kind = (int)((bits >> (10 * i + 8)) & 3u);
          unsigned arg = (unsigned)((bits >> (10 * i)) & 0xFFu);

          if (kind < 2 || (kind == 3 && !lbvm.has_heat)) continue;
          directory_used = 1;
          if (arg >= count) {
            if (kind == 2) beyond_idle = 1;
            else beyond_transport = 1;
          } else if (kind == 2) {
            idle_used[arg] = 1;
          } else {
            transport_used[arg] = 1;
          }
        }
      }
    }

    /* directory and every ion slot */
    if (bad_word(TBL_SCHED_DIR, bank, sched, 0))
      note(window, PARITY_UNIT_PRIOR, TBL_SCHED_DIR, sched, 1, directory_used);
    for (slot = 0; slot < count; slot++) {
      unsigned entry = (first + slot) % (unsigned)sched_entries;
      uint32_t entry_word = word_of(TBL_SCHED, entry, 0);
      unsigned step = (entry_word & 0xFFFFu) >> shift;
      unsigned level = (entry_word >> 16) & 0xFFu;

      if (step > 63) step = 63;
      if (bad_word(TBL_SCHED, bank, entry, 0))
        note(window, PARITY_UNIT_PRIOR, TBL_SCHED, entry, 1, idle_used[slot] || transport_used[slot]);
      if (bad_word(TBL_PWL, bank, step, 0)) note(window, PARITY_UNIT_PRIOR, TBL_PWL, step, 1, idle_used[slot]);
      if (lbvm.has_heat && bad_word(TBL_HEAT, bank, level, 0))
        note(window, PARITY_UNIT_PRIOR, TBL_HEAT, level, 1, transport_used[slot]);
    }
    if (beyond_idle && bad_word(TBL_PWL, bank, 0, 0)) note(window, PARITY_UNIT_PRIOR, TBL_PWL, 0, 1, 1);
    if (beyond_transport && bad_word(TBL_HEAT, bank, 0, 0)) note(window, PARITY_UNIT_PRIOR, TBL_HEAT, 0, 1, 1);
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
        uint32_t column;

        if (!decision[(graph->base[round] + word) * NUM_BANKS + b]) continue;
        column = word_of(TBL_COL_CMT, entry, 0);
        if (bad_entry(TBL_COL_CMT, 0, entry)) note(window, PARITY_UNIT_COMMIT, TBL_COL_CMT, entry, 1, 1);
        for (i = 0; i < ((column >> 12) & 0xFu); i++)
          if (bad_entry(TBL_OBS, 0, (column & 0xFFFu) + i))
            note(window, PARITY_UNIT_COMMIT, TBL_OBS, (column & 0xFFFu) + i, 1, 1);
        if (window->exp_last) continue;
        for (i = 0; i < ((column >> 28) & 0xFu); i++)
          if (bad_entry(TBL_BND, 0, ((column >> 16) & 0xFFFu) + i))
            note(window, PARITY_UNIT_COMMIT, TBL_BND, ((column >> 16) & 0xFFFu) + i, 1, 1);
      }
    }
  }
}

/* Called when a window is formed and decoded. A window flagged before
   decode reads only the prior tables. One whose result comes back aborted
   has read only its prior tables, and only if its prior generation was seen
   to run before the abort (lbvm_parity_done). */
void lbvm_parity_window(struct lbvm_window *window)
{
  int read_bank = lbvm.read_bank;
  int early = 0;
  int i;

  window->parity_events = 0;
  lbvm.read_bank = window->tbl_bank;
  if (bad_count > 0 && window->dec.decoded) {
    engine_reads(window);
    prior_reads(window);
    commit_reads(window);
  } else if (bad_count > 0) {
    prior_reads(window);
  }

  /* commit runs on the decisions, so after every other read of the window */
  for (i = 0; i < window->parity_events; i++) early |= window->parity_event[i].unit != PARITY_UNIT_COMMIT;
  for (i = 0; i < window->parity_events && early; i++)
    if (window->parity_event[i].unit == PARITY_UNIT_COMMIT) window->parity_event[i].first = 0;

  window->dec.parity_error = 0;
  for (i = 0; i < window->parity_events; i++) window->dec.parity_error |= window->parity_event[i].flag;
  lbvm.read_bank = read_bank;
}

/* RESULTS */
static int pending(void)
{
  int ctx;
  for (ctx = 0; ctx < lbvm.num_ctx; ctx++) {
    const struct lbvm_window *window;
    for (window = lbvm.ctx[ctx].head; window; window = window->next)
      if (window->parity_events > 0) return 1;
  }
  return 0;
}

/* Each table that the window read a bad word of counts once in each unit.
   An aborted window counts its prior reads only when its prior generation
   was seen to run before the abort. Otherwise the reads cannot be told, so
   TBL_ERR and the interrupt are left unpredicted until the next clear. */
void lbvm_parity_done(const struct lbvm_window *window, int aborted)
{
  int tables[3][NUM_TABLES];
  int prior_events = 0;
  int i;
  int k;

  for (i = 0; i < window->parity_events; i++) prior_events |= window->parity_event[i].unit == PARITY_UNIT_PRIOR;
  if (window->parity_events == 0 || (aborted && !prior_events)) return;
  if (aborted && !window->prior_seen) {
    err_fuzzy = 1;
    irq_known = 0;
    return;
  }
  if (aborted)
    aborted_reads++;
  else if (window->dec.parity_error)
    flagged_windows++;
  if (irq_known) lbvm.irq_status |= IRQ_PARITY_ERROR;

  memset(tables, 0, sizeof(tables));
  for (i = 0; i < window->parity_events; i++) {
    const struct lbvm_parity_event *event = &window->parity_event[i];
    if (aborted && event->unit != PARITY_UNIT_PRIOR) continue;
    if (!tables[event->unit][event->table_id]) {
      tables[event->unit][event->table_id] = 1;
      if (err_count < 255) err_count++;
    }
    if (!event->first) continue;
    for (k = 0; k < candidate_count; k++)
      if (candidate[k].table_id == event->table_id && candidate[k].entry == event->entry) break;
    if (k < candidate_count) continue;
    if (candidate_count >= MAX_CANDIDATES) {
      lbvm_violation("more than %d candidates for the first parity error", MAX_CANDIDATES);
      continue;
    }
    candidate[candidate_count++] = *event;
  }
}

int lbvm_parity_prior_seen(int ctx, int windows)
{
  struct lbvm_window *window;
  int held = 0;
  int i;

  if (ctx < 0 || ctx >= lbvm.num_ctx) return 0;
  for (window = lbvm.ctx[ctx].head; window; window = window->next) {
    int prior = 0;
    for (i = 0; i < window->parity_events; i++) prior |= window->parity_event[i].unit == PARITY_UNIT_PRIOR;
    if (!prior) continue;
    if (held < windows) window->prior_seen = 1;
    held++;
  }
  return held;
}

int lbvm_parity_aborted_reads(void) { return aborted_reads; }

/* REGISTERS */
void lbvm_parity_irq_cleared(void) { irq_known = !pending(); }

void lbvm_parity_err_cleared(void)
{
  err_count = 0;
  candidate_count = 0;
  err_fuzzy = pending();
}

int lbvm_parity_irq_known(void) { return irq_known && !pending(); }

/* Known while the first error is a single candidate */
int lbvm_parity_err_predict(uint32_t *value)
{
  *value = 0;
  if (err_fuzzy || pending() || candidate_count > 1) return 0;
  if (candidate_count == 1)
    *value = (candidate[0].entry << 16) | ((unsigned)err_count << 8) | (unsigned)candidate[0].table_id;
  return 1;
}

/* The count must match, and the capture must be one of the candidates. */
int lbvm_parity_tbl_err(unsigned value, char *msg_out_256)
{
  unsigned count = (value >> 8) & 0xFFu;
  unsigned table_id = value & 0x1Fu;
  unsigned entry = value >> 16;
  int member = 0;
  int verdict;
  char list[160];
  size_t used = 0;
  int k;

  list[0] = 0;
  if (pending() || err_fuzzy) {
    snprintf(lbvm.message, sizeof(lbvm.message), "TBL_ERR cannot be predicted while windows with bad reads are in flight");
    if (msg_out_256) snprintf(msg_out_256, 256, "%s", lbvm.message);
    return 2;
  }
  for (k = 0; k < candidate_count; k++) {
    if (candidate[k].table_id == (int)table_id && candidate[k].entry == entry) member = 1;
    if (used < sizeof(list) - 24)
      used += (size_t)snprintf(list + used, sizeof(list) - used, " %d/%u", candidate[k].table_id, candidate[k].entry);
  }

  if (value & 0xE0u)
    verdict = 1;
  else if (err_count == 0)
    verdict = value != 0;
  else
    verdict = (int)count != err_count || !member;

  snprintf(lbvm.message, sizeof(lbvm.message),
           "TBL_ERR %08x: count %u, table %u, entry %u; model: count %d, first error %s%s", value, count, table_id,
           entry, err_count, candidate_count > 1 ? "one of table/entry" : "table/entry",
           candidate_count ? list : " none");
  if (msg_out_256) snprintf(msg_out_256, 256, "%s", lbvm.message);
  return verdict;
}

void lbvm_parity_summary(int *flagged, int *count, int *candidates)
{
  *flagged = flagged_windows;
  *count = err_count;
  *candidates = candidate_count;
}
