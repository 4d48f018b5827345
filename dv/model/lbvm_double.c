#include <math.h>
#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

/* Real-valued twin of the fixed-point engine. Values stay in LSBs of the
   fixed-point format so that alpha, beta and gamma keep their meaning, and
   nothing is rounded or saturated. */
struct double_state {
  const struct lbvm_graph *graph;
  int slots;
  double alpha;
  double beta;
  const int *gamma;
  double *prior;
  double *post;
  double *memory;
  unsigned *tag;
  int keys;
  double *n1;
  double *n2;
  int *idx;
  uint32_t *signs;
  int *syn;
};

static int parity32(uint32_t bits)
{
  int parity = 0;
  while (bits) {
    parity ^= (int)(bits & 1u);
    bits >>= 1;
  }
  return parity;
}

static double norm_exact(double magnitude, double alpha, double beta)
{
  double value = alpha * magnitude - beta;
  return value > 0.0 ? value : 0.0;
}

static void double_clear_checks(struct double_state *state)
{
  memset(state->n1, 0, (size_t)state->keys * sizeof(double));
  memset(state->n2, 0, (size_t)state->keys * sizeof(double));
  memset(state->idx, 0, (size_t)state->keys * sizeof(int));
  memset(state->signs, 0, (size_t)state->keys * sizeof(uint32_t));
  memset(state->syn, 0, (size_t)state->keys * sizeof(int));
}

static void double_load(void *opaque)
{
  struct double_state *state = (struct double_state *)opaque;
  int slot;
  for (slot = 0; slot < state->slots; slot++) {
    state->post[slot] = state->prior[slot];
    state->memory[slot] = 0.0;
    state->tag[slot] = 0;
  }
  double_clear_checks(state);
}

static void double_restart(void *opaque, const int *gamma)
{
  struct double_state *state = (struct double_state *)opaque;
  int slot;
  for (slot = 0; slot < state->slots; slot++) {
    double g = gamma[slot % NUM_BANKS] * state->post[slot] / 32.0;
    state->post[slot] = state->prior[slot] + g;
    state->memory[slot] = g;
    state->tag[slot] = 0;
  }
  double_clear_checks(state);
}

static void double_use_gamma(void *opaque, const int *gamma)
{
  ((struct double_state *)opaque)->gamma = gamma;
}

static void double_row(void *opaque, const struct lbvm_row *row, int first_iter, unsigned stamp, int *satisfied,
                       int *flipped)
{
  struct double_state *state = (struct double_state *)opaque;
  const int *slots = &state->graph->edge_slot[row->first_edge];
  int key = row->key;
  int syn = first_iter ? row->syn : state->syn[key];
  int old_parity = parity32(state->signs[key]);
  double q_post[MAX_ROW_EDGES];
  int stored_neg[MAX_ROW_EDGES];
  uint32_t signs = 0;
  int decisions = syn;
  double min1 = HUGE_VAL;
  double min2 = HUGE_VAL;
  int idx = 0;
  double n1;
  double n2;
  int parity;
  int flip = 0;
  int e;

  for (e = 0; e < row->edges; e++) {
    int slot = slots[e];
    double post = state->post[slot];
    double effective = post;
    double r_old = 0.0;
    double magnitude;

    stored_neg[e] = post < 0.0;
    decisions ^= stored_neg[e];
    if (!first_iter && state->tag[slot] != stamp) {
      double g = state->gamma[slot % NUM_BANKS] * post / 32.0;
      effective = post - state->memory[slot] + g;
      state->memory[slot] = g;
    }
    state->tag[slot] = stamp;

    if (!first_iter) {
      double old_magnitude = e == state->idx[key] ? state->n2[key] : state->n1[key];
      int negative = syn ^ old_parity ^ (int)((state->signs[key] >> e) & 1u);
      r_old = negative ? -old_magnitude : old_magnitude;
    }
    q_post[e] = effective - r_old;
    if (q_post[e] < 0.0) signs |= 1u << e;
    magnitude = fabs(q_post[e]);
    if (magnitude < min1) {
      min2 = min1;
      min1 = magnitude;
      idx = e;
    } else if (magnitude < min2) {
      min2 = magnitude;
    }
  }

  /* A row of one edge has no second minimum; the format's largest magnitude
     stands in for it, as in the fixed-point engine. */
  if (min1 == HUGE_VAL) min1 = 127.0;
  if (min2 == HUGE_VAL) min2 = 127.0;
  n1 = norm_exact(min1, state->alpha, state->beta);
  n2 = norm_exact(min2, state->alpha, state->beta);
  parity = syn ^ parity32(signs);

  for (e = 0; e < row->edges; e++) {
    double magnitude = e == idx ? n2 : n1;
    int negative = parity ^ (int)((signs >> e) & 1u);
    double post = q_post[e] + (negative ? -magnitude : magnitude);
    if ((post < 0.0) != stored_neg[e]) flip = 1;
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

static void double_decisions(void *opaque, uint8_t *decision)
{
  struct double_state *state = (struct double_state *)opaque;
  int slot;
  for (slot = 0; slot < state->slots; slot++) decision[slot] = (uint8_t)(state->post[slot] < 0.0);
}

static double double_weight(void *opaque, const uint8_t *decision)
{
  struct double_state *state = (struct double_state *)opaque;
  double weight = 0.0;
  int slot;
  for (slot = 0; slot < state->slots; slot++)
    if (decision[slot]) weight += state->prior[slot];
  return weight;
}

static double double_posterior(void *opaque, int slot)
{
  return ((struct double_state *)opaque)->post[slot];
}

static void double_release(void *opaque)
{
  struct double_state *state = (struct double_state *)opaque;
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

void lbvm_engine_double(struct lbvm_engine *engine, const struct lbvm_window *window, const struct lbvm_legs *legs)
{
  const struct lbvm_graph *graph = &window->graph;
  struct double_state *state = (struct double_state *)calloc(1, sizeof(struct double_state));
  size_t slots = (size_t)graph->total_words * NUM_BANKS + 1;
  size_t keys = (size_t)NUM_CNPS * (size_t)lbvm.cs_words * 2 + 2;
  int round;
  int word;
  int bank;

  engine->parity_error = 0;
  state->graph = graph;
  state->slots = graph->total_words * NUM_BANKS;
  state->alpha = legs->alpha / 16.0;
  state->beta = (double)legs->beta;
  state->gamma = legs->gamma[0];
  state->prior = (double *)calloc(slots, sizeof(double));
  state->post = (double *)calloc(slots, sizeof(double));
  state->memory = (double *)calloc(slots, sizeof(double));
  state->tag = (unsigned *)calloc(slots, sizeof(unsigned));
  state->keys = (int)keys;
  state->n1 = (double *)calloc(keys, sizeof(double));
  state->n2 = (double *)calloc(keys, sizeof(double));
  state->idx = (int *)calloc(keys, sizeof(int));
  state->signs = (uint32_t *)calloc(keys, sizeof(uint32_t));
  state->syn = (int *)calloc(keys, sizeof(int));

  for (round = 0; round < graph->rounds; round++)
    for (word = 0; word < graph->words[round]; word++)
      for (bank = 0; bank < NUM_BANKS; bank++)
        state->prior[(graph->base[round] + word) * NUM_BANKS + bank] =
            lbvm_prior_slot_exact(graph->col_base[round] + NUM_BANKS * word + bank, window->sched[round],
                                  &engine->parity_error);

  engine->state = state;
  engine->load = double_load;
  engine->restart = double_restart;
  engine->use_gamma = double_use_gamma;
  engine->row = double_row;
  engine->decisions = double_decisions;
  engine->weight = double_weight;
  engine->posterior = double_posterior;
  engine->release = double_release;
}
