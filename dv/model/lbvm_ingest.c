#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

/* CONTEXT FIELDS */
int lbvm_ctx_rounds(const struct lbvm_context *context) { return (int)((context->cfg0 >> 8) & 0x3Fu); }
int lbvm_ctx_commit(const struct lbvm_context *context) { return (int)((context->cfg0 >> 16) & 0x3Fu); }
int lbvm_ctx_phases(const struct lbvm_context *context) { return (int)((context->cfg0 >> 24) & 3u); }
int lbvm_ctx_dets(const struct lbvm_context *context) { return (int)(context->cfg1 & 0x3FFu); }
int lbvm_ctx_iter_limit(const struct lbvm_context *context) { return (int)((context->cfg1 >> 16) & 0xFFu); }

static int beats_per_round(const struct lbvm_context *context) { return (lbvm_ctx_dets(context) + 63) / 64; }

/* EXPERIMENT STORE */
static void clear_experiment(struct lbvm_context *context)
{
  int index;
  context->received = 0;
  context->next_start = 0;
  memset(context->previous, 0, sizeof(context->previous));
  for (index = 0; index < RING_ROUNDS; index++) {
    context->ring[index].round = -1;
    context->carry[index].round = -1;
  }
}

static void close_context(struct lbvm_context *context)
{
  context->open = 0;
  context->expected_round = 0;
  clear_experiment(context);
}

static void apply_carry(struct lbvm_context *context, const struct lbvm_carry *carry)
{
  int at = (int)(carry->round % RING_ROUNDS);
  int word;

  if (carry->round < context->received) {
    if (context->ring[at].round != carry->round) return;
    for (word = 0; word < DET_WORDS; word++) context->ring[at].det[word] ^= carry->bits[word];
    return;
  }
  if (context->carry[at].round != carry->round) {
    context->carry[at].round = carry->round;
    memset(context->carry[at].bits, 0, sizeof(context->carry[at].bits));
  }
  for (word = 0; word < DET_WORDS; word++) context->carry[at].bits[word] ^= carry->bits[word];
}

/* WINDOWS */
void lbvm_window_free(struct lbvm_window *window)
{
  if (window->alt) lbvm_window_free(window->alt);
  lbvm_graph_free(&window->graph);
  free(window->dec.decision);
  free(window);
}

static void decode_on_bank(struct lbvm_window *window, const struct lbvm_context *context)
{
  struct lbvm_legs legs;
  lbvm.read_bank = window->tbl_bank;
  lbvm_graph_build(&window->graph, context, window);
  lbvm_legs_sample(&legs, context);
  lbvm_decode_window(window, &legs);
  window->flips = lbvm_commit_flips(window, window->dec.decision);
  lbvm.read_bank = 0;
}

/* The window decoded again on the other bank, for a swap that may have met
   it. Its carry must not depend on the bank, and no stored word may have bad
   parity, because the model follows one bank only for those. */
static void add_alt(struct lbvm_window *window, const struct lbvm_context *context, int bank, unsigned number)
{
  struct lbvm_window *alt = (struct lbvm_window *)malloc(sizeof(struct lbvm_window));

  *alt = *window;
  memset(&alt->graph, 0, sizeof(alt->graph));
  memset(&alt->dec, 0, sizeof(alt->dec));
  alt->alt = NULL;
  alt->next = NULL;
  alt->tbl_bank = bank;
  window->alt = alt;
  window->swap_number = number;
  if (lbvm_parity_bad_words() > 0)
    lbvm_violation("ctx %d seq %u: formed while a swap may run, with bad parity words stored", window->ctx,
                   window->seq);
  decode_on_bank(alt, context);

  if (!window->exp_last) {
    struct lbvm_carry carry[3];
    struct lbvm_carry other[3];
    lbvm_commit_carry(window, window->dec.decision, carry);
    lbvm_commit_carry(alt, alt->dec.decision, other);
    if (memcmp(carry, other, sizeof(carry)) != 0)
      lbvm_violation("ctx %d seq %u: formed while a swap may run, and its carry depends on the bank", window->ctx,
                     window->seq);
  }
}

static void form_window(int ctx, long start, int rounds, int commit, int exp_last, int truncated)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];
  struct lbvm_window *window = (struct lbvm_window *)calloc(1, sizeof(struct lbvm_window));
  unsigned number;
  int round;

  window->ctx = ctx;
  window->seq = context->seq;
  context->seq = (context->seq + 1u) & 0xFFFFu;
  window->serial = ++lbvm.window_serial;
  window->exp_serial = context->exp_serial;
  window->start = start;
  window->rounds = rounds;
  window->commit = commit;
  window->dets = lbvm_ctx_dets(context);
  window->exp_first = start == 0;
  window->exp_last = exp_last;
  window->truncated = truncated;
  window->corr_at_form = (int)(lbvm.ctrl & 1u);
  window->tbl_bank = context->tbl_bank;
  for (round = 0; round < rounds; round++) {
    const struct lbvm_round *stored = &context->ring[(start + round) % RING_ROUNDS];
    memcpy(window->raw[round], stored->raw, sizeof(stored->raw));
    memcpy(window->syn[round], stored->det, sizeof(stored->det));
    window->sched[round] = (uint8_t)stored->sched;
  }

  /* A swap of the context that may have run unseen leaves the window on
     either bank, so it is decoded on both. */
  decode_on_bank(window, context);
  if (lbvm_swap_may_run(ctx, &number)) add_alt(window, context, !window->tbl_bank, number);

  if (!exp_last) {
    struct lbvm_carry carry[3];
    int k;
    lbvm_commit_carry(window, window->dec.decision, carry);
    for (k = 0; k < 3; k++) apply_carry(context, &carry[k]);
  }
  lbvm.read_bank = window->tbl_bank;

  if (context->tail)
    context->tail->next = window;
  else
    context->head = window;
  context->tail = window;
  context->pending++;
  lbvm_parity_window(window);
  lbvm.read_bank = 0;
  if (lbvm.on_window) lbvm.on_window(window);
}

/* SWAPS AGAINST WINDOWS FORMED UNSEEN
   The block assigns a window's sequence number some cycles after the tlast
   of its last round, and nothing bounds how many. A swap that may run
   therefore meets every held window that no SEQ read has yet shown formed. */
static int seq_shown(const struct lbvm_context *context, unsigned seq)
{
  unsigned ahead = (context->seq_seen - seq) & 0xFFFFu;
  return ahead != 0 && ahead < 0x8000u;
}

void lbvm_swap_reach(int ctx, int bank, unsigned number)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];
  struct lbvm_window *window;
  for (window = context->head; window; window = window->next)
    if (!window->alt && window->tbl_bank != bank && !seq_shown(context, window->seq))
      add_alt(window, context, bank, number);
}

/* A SEQ read returned this value. */
void lbvm_seq_seen(int ctx, unsigned value)
{
  struct lbvm_context *context;
  unsigned ahead;
  if (ctx < 0 || ctx >= lbvm.num_ctx) return;
  context = &lbvm.ctx[ctx];
  ahead = (value - context->seq) & 0xFFFFu;
  if (ahead != 0 && ahead < 0x8000u)
    lbvm_violation("ctx %d: SEQ reads %04x, ahead of the windows formed (%04x)", ctx, value & 0xFFFFu,
                   context->seq);
  context->seq_seen = value & 0xFFFFu;
}

/* The rounds since the pending window start form one last window. */
static void truncate_experiment(int ctx)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];
  long rounds = context->received - context->next_start;
  if (!context->open) return;
  if (rounds > 0) form_window(ctx, context->next_start, (int)rounds, (int)rounds, 1, 1);
  close_context(context);
}

static void commit_round(int ctx)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];
  struct lbvm_ingest *in = &lbvm.in;
  int dets = lbvm_ctx_dets(context);
  int rounds = lbvm_ctx_rounds(context);
  long round;
  struct lbvm_round *stored;
  int word;

  if (in->first) {
    context->exp_tag = (context->exp_tag + 1u) & 0xFu;
    context->exp_serial = ++lbvm.exp_serial;
    clear_experiment(context);
    context->open = 1;
  }

  round = context->received;
  stored = &context->ring[round % RING_ROUNDS];
  stored->round = round;
  stored->sched = in->sched;
  for (word = 0; word < DET_WORDS; word++) {
    uint64_t mask = 0;
    if (dets >= 64 * (word + 1))
      mask = ~(uint64_t)0;
    else if (dets > 64 * word)
      mask = ((uint64_t)1 << (dets - 64 * word)) - 1u;
    stored->raw[word] = (in->payload[word] & mask) ^ context->previous[word];
    stored->det[word] = stored->raw[word];
    context->previous[word] = in->payload[word] & mask;
  }
  if (context->carry[round % RING_ROUNDS].round == round) {
    for (word = 0; word < DET_WORDS; word++) stored->det[word] ^= context->carry[round % RING_ROUNDS].bits[word];
    context->carry[round % RING_ROUNDS].round = -1;
  }
  context->received = round + 1;
  context->expected_round = (in->round + 1u) & 0xFFFFu;

  if (in->final) {
    long count = context->received - context->next_start;
    form_window(ctx, context->next_start, (int)count, (int)count, 1, 0);
    close_context(context);
  } else if (round == context->next_start + rounds - 1) {
    form_window(ctx, context->next_start, rounds, lbvm_ctx_commit(context), 0, 0);
    context->next_start += lbvm_ctx_commit(context);
  }
}

/* PACKETS */
static int header_cause(int ctx, int first, unsigned round)
{
  const struct lbvm_context *context;
  if (ctx >= lbvm.num_ctx || !lbvm.ctx[ctx].enabled) return ERR_CTX_DISABLED;
  context = &lbvm.ctx[ctx];
  if (!context->open) return (first && round == 0) ? 0 : ERR_SEQUENCE;
  if (first) return ERR_FIRST_MID;
  return round == context->expected_round ? 0 : ERR_SEQUENCE;
}

static void end_packet(void)
{
  struct lbvm_ingest *in = &lbvm.in;
  int ctx = in->ctx;

  in->active = 0;
  if (in->cause) {
    lbvm.bad_packets++;
    lbvm.irq_status |= IRQ_INGEST_ERROR;
    if (!in->irq_cleared) lbvm.ingest_irq_known = 1;
    if (ctx < lbvm.num_ctx) {
      lbvm.ctx[ctx].last_error = in->cause;
      if (in->cause != ERR_CTX_DISABLED && lbvm.ctx[ctx].abort_epoch == in->abort_epoch) truncate_experiment(ctx);
    }
    return;
  }
  /* A clear that met this packet took effect, as the packet raised nothing. */
  if (in->irq_cleared) lbvm.ingest_irq_known = 1;

  /* A round whose context was aborted while it was staged is dropped. */
  if (lbvm.ctx[ctx].abort_epoch != in->abort_epoch) return;
  commit_round(ctx);
}

void lbvm_beat(unsigned long long data, int last)
{
  struct lbvm_ingest *in = &lbvm.in;

  if (!in->active) {
    memset(in, 0, sizeof(*in));
    in->active = 1;
    in->ctx = (int)(data & 7u);
    in->first = (int)((data >> 3) & 1u);
    in->final = (int)((data >> 4) & 1u);
    in->sched = (int)((data >> 8) & 0xFFu);
    in->round = (unsigned)((data >> 16) & 0xFFFFu);
    in->cause = header_cause(in->ctx, in->first, in->round);
    if (in->ctx < lbvm.num_ctx) {
      in->bpr = beats_per_round(&lbvm.ctx[in->ctx]);
      in->abort_epoch = lbvm.ctx[in->ctx].abort_epoch;
    }
    if (last) {
      if (!in->cause) in->cause = ERR_LENGTH;
      end_packet();
    }
    return;
  }

  in->beats++;
  if (!in->cause) {
    if (in->beats <= in->bpr) in->payload[in->beats - 1] = data;
    if (last && in->beats < in->bpr) in->cause = ERR_LENGTH;
    if (!last && in->beats == in->bpr) in->cause = ERR_LENGTH;
  }
  if (last) end_packet();
}

/* HOST ABORT AND ENABLE */
void lbvm_context_abort(int ctx)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];
  struct lbvm_window *window;

  context->abort_epoch++;
  for (window = context->head; window; window = window->next)
    if (!window->abort_epoch) window->abort_epoch = context->abort_epoch;
  close_context(context);
}

/* The testbench saw that a window met by the last abort had not read its
   detectors when the abort came, so its result must be aborted. Returns 0
   when the context holds no such window. */
int lbvm_abort_unread(int ctx, int seq)
{
  struct lbvm_window *window;
  int epoch;
  if (ctx < 0 || ctx >= lbvm.num_ctx) return 0;
  epoch = lbvm.ctx[ctx].abort_epoch;
  for (window = lbvm.ctx[ctx].head; window; window = window->next) {
    if (window->seq == ((unsigned)seq & 0xFFFFu) && epoch != 0 && window->abort_epoch == epoch) {
      window->unread = 1;
      return 1;
    }
  }
  return 0;
}

void lbvm_context_enable(int ctx, uint32_t cfg0)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];
  int rounds;
  int commit;
  int dets;
  int phases;

  if (context->enabled) {
    if (cfg0 & 1u) return;
    context->enabled = 0;
    context->cfg0 &= ~1u;
    lbvm_context_abort(ctx);
    return;
  }

  context->cfg0 = cfg0 & 0x033F3F00u;
  if (!(cfg0 & 1u)) return;
  rounds = lbvm_ctx_rounds(context);
  commit = lbvm_ctx_commit(context);
  dets = lbvm_ctx_dets(context);
  phases = lbvm_ctx_phases(context);
  if (rounds < 1 || rounds > MAX_ROUNDS || commit < 1 || commit > rounds || dets < 1 || dets > MAX_DETS ||
      rounds * ((dets + 63) / 64) > 64 || (phases != 2 && phases != 3) || lbvm_ctx_iter_limit(context) < 1) {
    context->config_error = 1;
    lbvm.irq_status |= IRQ_CONFIG_REFUSED;
    return;
  }
  context->enabled = 1;
  context->cfg0 |= 1u;
  context->config_error = 0;
  close_context(context);
}

void lbvm_ingest_reset(void)
{
  int ctx;

  memset(&lbvm.in, 0, sizeof(lbvm.in));
  for (ctx = 0; ctx < MAX_CTX; ctx++) {
    struct lbvm_context *context = &lbvm.ctx[ctx];
    while (context->head) {
      struct lbvm_window *next = context->head->next;
      lbvm_window_free(context->head);
      context->head = next;
    }
    memset(context, 0, sizeof(*context));
    clear_experiment(context);
  }
}
