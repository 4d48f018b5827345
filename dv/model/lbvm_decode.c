#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

/* SETTINGS SAMPLED AT DECODE START */
void lbvm_legs_sample(struct lbvm_legs *legs, const struct lbvm_context *context)
{
  int relay_on = lbvm.has_relay && ((lbvm.relay >> 8) & 1u);
  int extra = (int)(lbvm.relay & 7u);
  int leg;
  int bank;

  memset(legs, 0, sizeof(*legs));
  legs->alpha = (int)(lbvm.alpha_beta & 0x1Fu);
  legs->beta = (int)((lbvm.alpha_beta >> 8) & 0xFu);
  if (extra > MAX_LEGS - 1) extra = MAX_LEGS - 1;
  legs->count = relay_on ? 1 + extra : 1;
  legs->solutions = (int)((lbvm.relay >> 4) & 7u);
  if (legs->solutions == 0) legs->solutions = 1;

  for (leg = 0; leg < MAX_LEGS; leg++) {
    int parity_error = 0;
    for (bank = 0; bank < NUM_BANKS; bank++) {
      uint32_t word = lbvm_table_read(TBL_LEG, (unsigned)leg, (unsigned)(bank / 4), &parity_error);
      /* no memory term in a build without the relay controller */
      legs->gamma[leg][bank] = lbvm.has_relay ? lbvm_signed(word >> (8 * (bank % 4)), 6) : 0;
    }
    legs->limit[leg] = (int)(lbvm_table_read(TBL_LEG, (unsigned)leg, 32, &parity_error) & 0xFFu);
  }
  legs->limit[0] = lbvm_ctx_iter_limit(context);
  legs->osd_enable = (int)(lbvm.osd & 1u);
  legs->osd_grow = (int)((lbvm.osd >> 1) & 1u);
}

/* FIXED-POINT ENGINE */
struct fixed_state {
  const struct lbvm_graph *graph;
  int slots;
  int alpha;
  int beta;
  const int *gamma;
  int *prior;
  int *post;
  int *memory;
  unsigned *tag;
  int keys;
  int *n1;
  int *n2;
  int *idx;
  uint32_t *signs;
  int *syn;
};

static int parity32(uint32_t bits)
{
  bits ^= bits >> 16;
  bits ^= bits >> 8;
  bits ^= bits >> 4;
  bits ^= bits >> 2;
  bits ^= bits >> 1;
  return (int)(bits & 1u);
}

static void fixed_clear_checks(struct fixed_state *state)
{
  memset(state->n1, 0, (size_t)state->keys * sizeof(int));
  memset(state->n2, 0, (size_t)state->keys * sizeof(int));
  memset(state->idx, 0, (size_t)state->keys * sizeof(int));
  memset(state->signs, 0, (size_t)state->keys * sizeof(uint32_t));
  memset(state->syn, 0, (size_t)state->keys * sizeof(int));
}

static void fixed_load(void *opaque)
{
  struct fixed_state *state = (struct fixed_state *)opaque;
  int slot;
  for (slot = 0; slot < state->slots; slot++) {
    state->post[slot] = state->prior[slot];
    state->memory[slot] = 0;
    state->tag[slot] = 0;
  }
  fixed_clear_checks(state);
}

static void fixed_restart(void *opaque, const int *gamma)
{
  struct fixed_state *state = (struct fixed_state *)opaque;
  int slot;
  for (slot = 0; slot < state->slots; slot++) {
    int g = lbvm_floor_shift(gamma[slot % NUM_BANKS] * state->post[slot], 5);
    state->post[slot] = lbvm_sat10(state->prior[slot] + g);
    state->memory[slot] = g;
    state->tag[slot] = 0;
  }
  fixed_clear_checks(state);
}

static void fixed_use_gamma(void *opaque, const int *gamma)
{
  ((struct fixed_state *)opaque)->gamma = gamma;
}

static void fixed_row(void *opaque, const struct lbvm_row *row, int first_iter, unsigned stamp, int *satisfied,
                      int *flipped)
{
  struct fixed_state *state = (struct fixed_state *)opaque;
  const int *slots = &state->graph->edge_slot[row->first_edge];
  int key = row->key;
  int syn = first_iter ? row->syn : state->syn[key];
  int old_parity = parity32(state->signs[key]);
  int q_post[MAX_ROW_EDGES];
  int stored_neg[MAX_ROW_EDGES];
  uint32_t signs = 0;
  int decisions = syn;
  int min1 = 127;
  int min2 = 127;
  int idx = 0;
  int n1;
  int n2;
  int parity;
  int flip = 0;
  int e;

  /* read side */
  for (e = 0; e < row->edges; e++) {
    int slot = slots[e];
    int post = state->post[slot];
    int effective = post;
    int r_old = 0;
    int q;
    int magnitude;

    stored_neg[e] = post < 0;
    decisions ^= stored_neg[e];
    if (!first_iter && state->tag[slot] != stamp) {
      int g = lbvm_floor_shift(state->gamma[slot % NUM_BANKS] * post, 5);
      effective = lbvm_sat10(post - state->memory[slot] + g);
      state->memory[slot] = g;
    }
    state->tag[slot] = stamp;

    if (!first_iter) {
      int old_magnitude = e == state->idx[key] ? state->n2[key] : state->n1[key];
      int negative = syn ^ old_parity ^ (int)((state->signs[key] >> e) & 1u);
      r_old = negative ? -old_magnitude : old_magnitude;
    }
    q_post[e] = lbvm_sat10(effective - r_old);
    q = lbvm_sat8(q_post[e]);
    if (q < 0) signs |= 1u << e;
    magnitude = q < 0 ? -q : q;
    if (magnitude < min1) {
      min2 = min1;
      min1 = magnitude;
      idx = e;
    } else if (magnitude < min2) {
      min2 = magnitude;
    }
  }

  /* check update */
  n1 = lbvm_norm(min1, state->alpha, state->beta);
  n2 = lbvm_norm(min2, state->alpha, state->beta);
  parity = syn ^ parity32(signs);

  /* write side */
  for (e = 0; e < row->edges; e++) {
    int magnitude = e == idx ? n2 : n1;
    int negative = parity ^ (int)((signs >> e) & 1u);
    int post = lbvm_sat10(q_post[e] + (negative ? -magnitude : magnitude));
    if ((post < 0) != stored_neg[e]) flip = 1;
    state->post[slots[e]] = post;
  }
  state->n1[key] = n1;
  state->n2[key] = n2;
  state->idx[key] = idx;
  state->signs[key] = signs;
  state->syn[key] = syn;

  *satisfied = decisions == 0;
  *flipped = flip;
}

static void fixed_decisions(void *opaque, uint8_t *decision)
{
  struct fixed_state *state = (struct fixed_state *)opaque;
  int slot;
  for (slot = 0; slot < state->slots; slot++) decision[slot] = (uint8_t)(state->post[slot] < 0);
}

static double fixed_weight(void *opaque, const uint8_t *decision)
{
  struct fixed_state *state = (struct fixed_state *)opaque;
  long weight = 0;
  int slot;
  for (slot = 0; slot < state->slots; slot++)
    if (decision[slot]) weight += state->prior[slot];
  return (double)weight;
}

static double fixed_posterior(void *opaque, int slot)
{
  return ((struct fixed_state *)opaque)->post[slot];
}

static void fixed_release(void *opaque)
{
  struct fixed_state *state = (struct fixed_state *)opaque;
  free(state->prior);
  free(state->post);
  free(state->memory);
  free(state->tag);
  free(state->n1);
  free(state->n2);
  free(state->idx);
  free(state->signs);
  free(state->syn);
  free(state);
}

void lbvm_engine_fixed(struct lbvm_engine *engine, const struct lbvm_window *window, const struct lbvm_legs *legs)
{
  const struct lbvm_graph *graph = &window->graph;
  struct fixed_state *state = (struct fixed_state *)calloc(1, sizeof(struct fixed_state));
  size_t slots = (size_t)graph->total_words * NUM_BANKS + 1;
  size_t keys = (size_t)NUM_CNPS * (size_t)lbvm.cs_words * 2 + 2;
  int round;
  int word;
  int bank;

  engine->parity_error = 0;
  state->graph = graph;
  state->slots = graph->total_words * NUM_BANKS;
  state->alpha = legs->alpha;
  state->beta = legs->beta;
  state->gamma = legs->gamma[0];
  state->prior = (int *)calloc(slots, sizeof(int));
  state->post = (int *)calloc(slots, sizeof(int));
  state->memory = (int *)calloc(slots, sizeof(int));
  state->tag = (unsigned *)calloc(slots, sizeof(unsigned));
  state->keys = (int)keys;
  state->n1 = (int *)calloc(keys, sizeof(int));
  state->n2 = (int *)calloc(keys, sizeof(int));
  state->idx = (int *)calloc(keys, sizeof(int));
  state->signs = (uint32_t *)calloc(keys, sizeof(uint32_t));
  state->syn = (int *)calloc(keys, sizeof(int));

  for (round = 0; round < graph->rounds; round++)
    for (word = 0; word < graph->words[round]; word++)
      for (bank = 0; bank < NUM_BANKS; bank++)
        state->prior[(graph->base[round] + word) * NUM_BANKS + bank] =
            lbvm_prior_slot(graph->col_base[round] + NUM_BANKS * word + bank, window->sched[round],
                            &engine->parity_error);

  engine->state = state;
  engine->load = fixed_load;
  engine->restart = fixed_restart;
  engine->use_gamma = fixed_use_gamma;
  engine->row = fixed_row;
  engine->decisions = fixed_decisions;
  engine->weight = fixed_weight;
  engine->posterior = fixed_posterior;
  engine->release = fixed_release;
}

/* LEGS, ITERATIONS AND CONVERGENCE */
void lbvm_decode_window(struct lbvm_window *window, const struct lbvm_legs *legs)
{
  struct lbvm_graph *graph = &window->graph;
  struct lbvm_decode *dec = &window->dec;
  struct lbvm_engine engine;
  size_t slots = (size_t)graph->total_words * NUM_BANKS;
  uint8_t *candidate;
  int have_best = 0;
  int solutions = 0;
  unsigned stamp = 0;
  int leg;

  memset(dec, 0, sizeof(*dec));
  dec->committed_leg = -1;
  dec->decision = (uint8_t *)calloc(slots + 1, 1);
  dec->parity_error = graph->parity_error;
  if (graph->overflow) {
    dec->graph_error = 1;
    return;
  }
  dec->decoded = 1;

  if (lbvm.use_double)
    lbvm_engine_double(&engine, window, legs);
  else
    lbvm_engine_fixed(&engine, window, legs);
  if (engine.parity_error) dec->parity_error = 1;
  candidate = (uint8_t *)calloc(slots + 1, 1);

  for (leg = 0; leg < legs->count; leg++) {
    int count = 0;
    int converged = 0;
    int before = dec->iterations;
    int iteration;

    if (leg == 0)
      engine.load(engine.state);
    else
      engine.restart(engine.state, legs->gamma[leg]);
    engine.use_gamma(engine.state, legs->gamma[leg]);
    dec->legs++;

    for (iteration = 0; iteration < legs->limit[leg] && !converged; iteration++) {
      int issued = 0;
      int group;

      stamp++;
      for (group = 0; group < graph->num_groups && !converged; group++) {
        const struct lbvm_group *current = &graph->group[group];
        int row;
        issued = 1;
        for (row = 0; row < current->rows; row++) {
          int satisfied;
          int flipped;
          engine.row(engine.state, &graph->row[current->first_row + row], iteration == 0, stamp, &satisfied,
                     &flipped);
          if (satisfied && !flipped)
            count = count < graph->row_count ? count + 1 : count;
          else
            count = 0;
        }
        if (count == graph->row_count) converged = 1;
      }
      if (issued) dec->iterations++;
      if (!converged && graph->error) {
        dec->graph_error = 1;
        break;
      }
    }

    dec->leg_iterations[leg] = dec->iterations - before;
    if (dec->graph_error) {
      engine.decisions(engine.state, dec->decision);
      dec->committed_leg = leg;
      have_best = 0;
      break;
    }
    engine.decisions(engine.state, candidate);
    if (converged) {
      double weight = engine.weight(engine.state, candidate);
      size_t committed = (size_t)graph->base[window->commit] * NUM_BANKS;
      dec->leg_converged[leg] = 1;
      dec->leg_weight[leg] = weight;
      dec->leg_differs[leg] = have_best && memcmp(dec->decision, candidate, committed) != 0;
      solutions++;
      if (!have_best || weight < dec->weight) {
        memcpy(dec->decision, candidate, slots);
        dec->weight = weight;
        dec->committed_leg = leg;
        have_best = 1;
      }
      if (solutions >= legs->solutions) break;
    } else if (!have_best) {
      memcpy(dec->decision, candidate, slots);
      dec->committed_leg = leg;
    }
  }
  dec->converged = have_best;
  if (legs->osd_enable && !have_best && !dec->graph_error)
    lbvm_osd_window(dec, graph, &engine, legs->osd_grow);

  free(candidate);
  engine.release(engine.state);
}
