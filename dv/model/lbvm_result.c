#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

/* PACKET IMAGE */
static int committed_words(const struct lbvm_window *window)
{
  return window->graph.base[window->commit];
}

int lbvm_result_beats(const struct lbvm_window *window, int aborted, int corr, uint64_t *beats)
{
  const struct lbvm_decode *dec = &window->dec;
  uint64_t header = (uint64_t)window->ctx;
  int count = 2;

  if (!aborted) {
    header |= (uint64_t)dec->converged << 3;
    header |= (uint64_t)dec->graph_error << 6;
    header |= (uint64_t)dec->parity_error << 7;
    header |= (uint64_t)(dec->iterations & 0xFF) << 8;
    header |= (uint64_t)(dec->legs & 7) << 16;
    if (dec->osd != OSD_NONE) header |= (uint64_t)1 << (25 + dec->osd); /* osd, osd_overflow, osd_failed */
  }
  header |= (uint64_t)window->truncated << 4;
  header |= (uint64_t)aborted << 5;
  header |= (uint64_t)window->exp_last << 19;
  header |= (uint64_t)(window->commit & 0x3F) << 20;
  header |= (uint64_t)(window->start & 0xFFFF) << 32;
  header |= (uint64_t)(window->seq & 0xFFFFu) << 48;
  beats[0] = header;
  beats[1] = aborted ? 0 : window->flips;

  if (!aborted && corr && lbvm.has_corr) {
    int slots = committed_words(window) * NUM_BANKS;
    int slot;
    for (slot = 0; slot < slots && count < MAX_RESULT_BEATS; slot += 64) {
      uint64_t bits = 0;
      int i;
      for (i = 0; i < 64; i++)
        if (dec->decision[slot + i]) bits |= (uint64_t)1 << i;
      beats[count++] = bits;
    }
  }
  return count;
}

/* STATE */
static int swap_met[3]; /* windows a swap may have met: old bank, new bank, either */

void lbvm_swap_summary(int *old_bank, int *new_bank, int *either)
{
  *old_bank = swap_met[0];
  *new_bank = swap_met[1];
  *either = swap_met[2];
}

void lbvm_results_reset(void)
{
  memset(swap_met, 0, sizeof(swap_met));
  lbvm.rx_beats = 0;
  lbvm.rx_complete = 0;
  lbvm.rx_overflow = 0;
  lbvm.message[0] = 0;
}

int lbvm_pending_graph_errors(void)
{
  int ctx;
  int count = 0;
  for (ctx = 0; ctx < lbvm.num_ctx; ctx++) {
    const struct lbvm_window *window;
    for (window = lbvm.ctx[ctx].head; window; window = window->next) count += window->dec.graph_error;
  }
  return count;
}

int lbvm_outstanding(int ctx)
{
  int total = 0;
  int index;
  if (ctx >= 0) return ctx < lbvm.num_ctx ? lbvm.ctx[ctx].pending : 0;
  for (index = 0; index < lbvm.num_ctx; index++) total += lbvm.ctx[index].pending;
  return total;
}

void lbvm_violation(const char *format, ...)
{
  va_list args;
  lbvm.violations++;
  if (lbvm.violations > 1) return;
  va_start(args, format);
  vsnprintf(lbvm.violation, sizeof(lbvm.violation), format, args);
  va_end(args);
}

int lbvm_violations(char *msg_out_256)
{
  if (lbvm.violations)
    snprintf(lbvm.message, sizeof(lbvm.message), "%d violation(s), first: %s", lbvm.violations, lbvm.violation);
  else
    lbvm.message[0] = 0;
  if (msg_out_256) snprintf(msg_out_256, 256, "%s", lbvm.message);
  return lbvm.violations;
}

const char *lbvm_message(void)
{
  return lbvm.message;
}

/* RECEIVE */
void lbvm_res_beat(unsigned long long data, int last)
{
  if (lbvm.rx_complete) {
    lbvm.rx_beats = 0;
    lbvm.rx_complete = 0;
    lbvm.rx_overflow = 0;
  }
  if (lbvm.rx_beats < MAX_RESULT_BEATS)
    lbvm.rx[lbvm.rx_beats++] = data;
  else
    lbvm.rx_overflow = 1;
  if (last) lbvm.rx_complete = 1;
}

static int same_packet(const uint64_t *expected, int count)
{
  int beat;
  if (lbvm.rx_overflow || count != lbvm.rx_beats) return 0;
  for (beat = 0; beat < count; beat++)
    if (expected[beat] != lbvm.rx[beat]) return 0;
  return 1;
}

static void describe(const struct lbvm_window *window, const uint64_t *expected, int count, const char *what)
{
  int beat;
  int limit = count < lbvm.rx_beats ? count : lbvm.rx_beats;
  for (beat = 0; beat < limit; beat++)
    if (expected[beat] != lbvm.rx[beat]) break;
  if (beat < limit)
    snprintf(lbvm.message, sizeof(lbvm.message),
             "ctx %d seq %u (%s): beat %d is %016llx, expected %016llx", window->ctx, window->seq, what, beat,
             (unsigned long long)lbvm.rx[beat], (unsigned long long)expected[beat]);
  else
    snprintf(lbvm.message, sizeof(lbvm.message), "ctx %d seq %u (%s): %d beats, expected %d", window->ctx,
             window->seq, what, lbvm.rx_beats, count);
}

/* INVARIANTS ON THE RECEIVED CORRECTION */
static void received_decisions(const struct lbvm_window *window, uint8_t *decision)
{
  int slots = committed_words(window) * NUM_BANKS;
  int slot;
  for (slot = 0; slot < slots; slot++)
    decision[slot] = (uint8_t)((lbvm.rx[2 + slot / 64] >> (slot % 64)) & 1u);
}

static int det_bit(const uint64_t *vector, int det)
{
  return (int)((vector[det >> 6] >> (det & 63)) & 1u);
}

static const uint64_t *received_carry(struct lbvm_context *context, long round)
{
  const struct lbvm_carry *carry = &context->rx_carry[round % RING_ROUNDS];
  return carry->round == round ? carry->bits : NULL;
}

static void check_received(struct lbvm_window *window, int converged, int corr_beats)
{
  struct lbvm_context *context = &lbvm.ctx[window->ctx];
  const struct lbvm_graph *graph = &window->graph;
  uint8_t *decision = (uint8_t *)calloc((size_t)graph->total_words * NUM_BANKS + 1, 1);
  int row;

  if (window->exp_first || context->rx_exp_serial != window->exp_serial) {
    int index;
    context->rx_exp_serial = window->exp_serial;
    context->rx_chain = window->exp_first;
    for (index = 0; index < RING_ROUNDS; index++) context->rx_carry[index].round = -1;
  }
  if (!corr_beats || graph->overflow) {
    context->rx_chain = 0;
    free(decision);
    return;
  }
  received_decisions(window, decision);

  /* H e = s over the committed rounds, and the carry invariant */
  if (converged) {
    for (row = 0; row < graph->num_rows; row++) {
      const struct lbvm_row *current = &graph->row[row];
      int parity = 0;
      int e;
      if (current->round >= window->commit) continue;
      for (e = 0; e < current->edges; e++) parity ^= decision[graph->edge_slot[current->first_edge + e]];
      if (parity != current->syn) {
        lbvm_violation("ctx %d seq %u: converged but round %d detector %d is not matched by the correction",
                       window->ctx, window->seq, current->round, current->det);
        break;
      }
      if (context->rx_chain && current->det < window->dets) {
        const uint64_t *carry = received_carry(context, window->start + current->round);
        int expected = det_bit(window->raw[current->round], current->det);
        if (carry) expected ^= det_bit(carry, current->det);
        if (parity != expected) {
          lbvm_violation("ctx %d seq %u: committed corrections and carries do not reproduce round %ld detector %d",
                         window->ctx, window->seq, window->start + current->round, current->det);
          break;
        }
      }
    }
  }

  if (!window->exp_last) {
    struct lbvm_carry carry[3];
    int k;
    lbvm_commit_carry(window, decision, carry);
    for (k = 0; k < 3; k++) {
      struct lbvm_carry *slot = &context->rx_carry[carry[k].round % RING_ROUNDS];
      int word;
      if (slot->round != carry[k].round) {
        slot->round = carry[k].round;
        memset(slot->bits, 0, sizeof(slot->bits));
      }
      for (word = 0; word < DET_WORDS; word++) slot->bits[word] ^= carry[k].bits[word];
    }
  }
  free(decision);
}

/* VERDICT */
static int most_iterations;

int lbvm_most_iterations(void) { return most_iterations; }

int lbvm_res_check(char *msg_out_256)
{
  static uint64_t normal[MAX_RESULT_BEATS];
  static uint64_t other[MAX_RESULT_BEATS];
  static uint64_t aborted[MAX_RESULT_BEATS];
  struct lbvm_context *context;
  struct lbvm_window *window;
  int normal_count;
  int other_count;
  int aborted_count;
  int ctx;
  int got_normal;
  int got_aborted;
  int mismatch = 0;
  const struct lbvm_window *decoded;

  lbvm.message[0] = 0;
  if (!lbvm.rx_complete) {
    snprintf(lbvm.message, sizeof(lbvm.message), "no complete result packet to check");
    mismatch = 1;
    goto done;
  }
  ctx = (int)(lbvm.rx[0] & 7u);
  if (ctx >= lbvm.num_ctx || !lbvm.ctx[ctx].head) {
    snprintf(lbvm.message, sizeof(lbvm.message), "result for ctx %d (header %016llx) when none is expected", ctx,
             (unsigned long long)lbvm.rx[0]);
    mismatch = 1;
    goto consumed;
  }
  context = &lbvm.ctx[ctx];
  window = context->head;
  decoded = window;

  /* CTRL.corr_out may have changed while the window waited, so either
     setting is accepted. */
  normal_count = lbvm_result_beats(window, 0, window->corr_at_form, normal);
  other_count = lbvm_result_beats(window, 0, (int)(lbvm.ctrl & 1u), other);
  aborted_count = lbvm_result_beats(window, 1, 0, aborted);
  got_normal = same_packet(normal, normal_count) || same_packet(other, other_count);
  got_aborted = same_packet(aborted, aborted_count);

  /* A window that a swap may have met takes the old bank or the new one,
     and a context's windows are formed in order, so once one came back on
     the new bank no later one may come back on the old. */
  if (window->alt && !got_aborted) {
    static uint64_t swapped[MAX_RESULT_BEATS];
    struct lbvm_window *alt = window->alt;
    int got_new = same_packet(swapped, lbvm_result_beats(alt, 0, alt->corr_at_form, swapped)) ||
                  same_packet(swapped, lbvm_result_beats(alt, 0, (int)(lbvm.ctrl & 1u), swapped));
    if (got_new && !got_normal) {
      context->swap_seen = 1;
      context->swap_number = window->swap_number;
      decoded = alt;
    } else if (got_normal && !got_new && context->swap_seen && context->swap_number == window->swap_number) {
      describe(window, normal, normal_count, "on the old bank after a window of the context on the new bank");
      mismatch = 1;
    }
    swap_met[got_normal && got_new ? 2 : (got_new ? 1 : 0)] += got_normal || got_new;
    got_normal |= got_new;
  }

  if (window->unread && !got_aborted) {
    describe(window, aborted, aborted_count, "must be aborted, its detectors were unread at the abort");
    mismatch = 1;
  } else if (window->abort_epoch && context->forced_abort_epoch == window->abort_epoch) {
    if (!got_aborted) {
      describe(window, aborted, aborted_count, "must be aborted after an earlier aborted result");
      mismatch = 1;
    }
  } else if (window->abort_epoch) {
    if (got_aborted)
      context->forced_abort_epoch = window->abort_epoch;
    else if (!got_normal) {
      describe(window, normal, normal_count, "normal or aborted");
      mismatch = 1;
    }
  } else if (!got_normal) {
    describe(window, normal, normal_count, "normal");
    mismatch = 1;
  }

  if (got_aborted) {
    context->rx_chain = 0;
  } else {
    if (decoded->dec.decoded) {
      lbvm.windows++;
    }
    lbvm.iterations += (uint32_t)decoded->dec.iterations;
    if (decoded->dec.iterations > most_iterations) most_iterations = decoded->dec.iterations;
    lbvm.legs += (uint32_t)decoded->dec.legs;
    if (decoded->dec.decoded && !decoded->dec.converged) lbvm.unconverged++;
    if (decoded->dec.osd != OSD_NONE) {
      lbvm.osd_count[0]++;
      lbvm.osd_count[decoded->dec.osd]++;
    }
    if (decoded->dec.graph_error && lbvm.graph_irq_known) lbvm.irq_status |= IRQ_GRAPH_ERROR;
    check_received(window, (int)((lbvm.rx[0] >> 3) & 1u),
                   committed_words(window) > 0 && !lbvm.rx_overflow &&
                       lbvm.rx_beats == 2 + 2 * committed_words(window));
  }

  lbvm_parity_done(window, got_aborted);
  context->head = window->next;
  if (!context->head) context->tail = NULL;
  context->pending--;
  lbvm_window_free(window);
  lbvm_host_watch();

consumed:
  lbvm.results++;
  lbvm.rx_beats = 0;
  lbvm.rx_complete = 0;
  lbvm.rx_overflow = 0;
done:
  if (msg_out_256) snprintf(msg_out_256, 256, "%s", lbvm.message);
  return mismatch;
}
