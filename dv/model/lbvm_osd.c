#include <math.h>
#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

#define UNMARKED (-1)

struct osd_work {
  const struct lbvm_graph *graph;
  const uint8_t *decision;
  const int *reliability;
  int slots;
  int *gen;   /* per slot: UNMARKED, 0 or 1 */
  int *index; /* per slot: -1 or the column index */
  int *resid; /* per row */
  int columns;
  int column_slot[OSD_COLUMNS];
  int rows;
  uint64_t matrix[OSD_ROWS][OSD_COLUMNS / 64];
  int rhs[OSD_ROWS];
};

static const int *row_slots(const struct osd_work *work, const struct lbvm_row *row)
{
  return &work->graph->edge_slot[row->first_edge];
}

/* PASSES */
static int residual_pass(struct osd_work *work)
{
  const struct lbvm_graph *graph = work->graph;
  int any = 0;
  int row;

  for (row = 0; row < graph->num_rows; row++) {
    const struct lbvm_row *current = &graph->row[row];
    const int *slots = row_slots(work, current);
    int parity = current->syn;
    int e;
    for (e = 0; e < current->edges; e++) parity ^= work->decision[slots[e]];
    work->resid[row] = parity;
    any |= parity;
  }
  return any;
}

static void mark_pass(struct osd_work *work)
{
  const struct lbvm_graph *graph = work->graph;
  int row;

  for (row = 0; row < graph->num_rows; row++) {
    const struct lbvm_row *current = &graph->row[row];
    const int *slots = row_slots(work, current);
    int e;
    if (!work->resid[row]) continue;
    for (e = 0; e < current->edges; e++)
      if (work->gen[slots[e]] == UNMARKED) work->gen[slots[e]] = 0;
  }
}

/* A mark made earlier in the pass is generation 1, so it never makes a later
   row count as reading a generation-0 column. */
static void grow_pass(struct osd_work *work)
{
  const struct lbvm_graph *graph = work->graph;
  int row;

  for (row = 0; row < graph->num_rows; row++) {
    const struct lbvm_row *current = &graph->row[row];
    const int *slots = row_slots(work, current);
    int reads_gen0 = 0;
    int e;
    for (e = 0; e < current->edges; e++) reads_gen0 |= work->gen[slots[e]] == 0;
    if (!reads_gen0) continue;
    for (e = 0; e < current->edges; e++)
      if (work->gen[slots[e]] == UNMARKED) work->gen[slots[e]] = 1;
  }
}

/* INDEX WALK AND GATHER */
static int index_walk(struct osd_work *work, int generation)
{
  int slot;
  for (slot = 0; slot < work->slots; slot++) {
    if (work->gen[slot] != generation) continue;
    if (work->columns == OSD_COLUMNS) return 0;
    work->index[slot] = work->columns;
    work->column_slot[work->columns++] = slot;
  }
  return 1;
}

static int gather(struct osd_work *work)
{
  const struct lbvm_graph *graph = work->graph;
  int row;

  work->rows = 0;
  for (row = 0; row < graph->num_rows; row++) {
    const struct lbvm_row *current = &graph->row[row];
    const int *slots = row_slots(work, current);
    uint64_t bits[OSD_COLUMNS / 64] = {0, 0};
    int reads = 0;
    int e;
    for (e = 0; e < current->edges; e++) {
      int column = work->index[slots[e]];
      if (column < 0) continue;
      bits[column / 64] |= (uint64_t)1 << (column % 64);
      reads = 1;
    }
    if (!reads) continue;
    if (work->rows == OSD_ROWS) return 0;
    memcpy(work->matrix[work->rows], bits, sizeof(bits));
    work->rhs[work->rows++] = work->resid[row];
  }
  return 1;
}

/* SOLVE */
static int column_before(const struct osd_work *work, int a, int b)
{
  int rel_a = work->reliability[work->column_slot[a]];
  int rel_b = work->reliability[work->column_slot[b]];
  return rel_a < rel_b || (rel_a == rel_b && a < b);
}

static int has_bit(const uint64_t *bits, int column)
{
  return (int)((bits[column / 64] >> (column % 64)) & 1u);
}

/* Gauss-Jordan over the columns in solve order. Returns 1 when consistent,
   with the columns to flip set in flip (by index). */
static int solve(struct osd_work *work, uint8_t *flip)
{
  int order[OSD_COLUMNS];
  int pivot_of[OSD_COLUMNS];
  uint8_t is_pivot[OSD_ROWS];
  int count = work->columns;
  int i;
  int j;

  for (i = 0; i < count; i++) {
    int column = i;
    for (j = i; j > 0 && column_before(work, column, order[j - 1]); j--) order[j] = order[j - 1];
    order[j] = column;
  }
  memset(is_pivot, 0, sizeof(is_pivot));

  for (i = 0; i < count; i++) {
    int column = order[i];
    int pivot = -1;
    int row;
    for (row = 0; row < work->rows; row++)
      if (!is_pivot[row] && has_bit(work->matrix[row], column)) {
        pivot = row;
        break;
      }
    pivot_of[column] = pivot;
    if (pivot < 0) continue;
    is_pivot[pivot] = 1;
    for (row = 0; row < work->rows; row++) {
      if (row == pivot || !has_bit(work->matrix[row], column)) continue;
      for (j = 0; j < OSD_COLUMNS / 64; j++) work->matrix[row][j] ^= work->matrix[pivot][j];
      work->rhs[row] ^= work->rhs[pivot];
    }
  }

  for (i = 0; i < work->rows; i++)
    if (!is_pivot[i] && work->rhs[i]) return 0;
  for (i = 0; i < count; i++) flip[i] = (uint8_t)(pivot_of[i] >= 0 && work->rhs[pivot_of[i]]);
  return 1;
}

/* POST-PROCESSOR
   decision holds the last leg's hard decisions and is changed only when the
   window is solved. */
int lbvm_osd_solve(const struct lbvm_graph *graph, uint8_t *decision, const int *reliability, int grow,
                   int *flips, int *limit)
{
  struct osd_work *work = (struct osd_work *)calloc(1, sizeof(struct osd_work));
  uint8_t flip[OSD_COLUMNS];
  int outcome = OSD_SOLVED;
  int slot;
  int i;

  *flips = 0;
  *limit = OSD_LIMIT_NONE;
  work->graph = graph;
  work->decision = decision;
  work->reliability = reliability;
  work->slots = graph->total_words * NUM_BANKS;
  work->gen = (int *)malloc(((size_t)work->slots + 1) * sizeof(int));
  work->index = (int *)malloc(((size_t)work->slots + 1) * sizeof(int));
  work->resid = (int *)calloc((size_t)graph->num_rows + 1, sizeof(int));
  for (slot = 0; slot < work->slots; slot++) {
    work->gen[slot] = UNMARKED;
    work->index[slot] = -1;
  }
  memset(flip, 0, sizeof(flip));

  if (!residual_pass(work)) goto done;
  mark_pass(work);
  if (!index_walk(work, 0)) {
    outcome = OSD_OVERFLOW;
    *limit = OSD_LIMIT_WALK0;
    goto done;
  }
  if (!gather(work)) {
    outcome = OSD_OVERFLOW;
    *limit = OSD_LIMIT_GATHER0;
    goto done;
  }
  if (!solve(work, flip)) {
    if (!grow) {
      outcome = OSD_FAILED;
      goto done;
    }
    grow_pass(work);
    if (!index_walk(work, 1)) {
      outcome = OSD_OVERFLOW;
      *limit = OSD_LIMIT_WALK1;
      goto done;
    }
    if (!gather(work)) {
      outcome = OSD_OVERFLOW;
      *limit = OSD_LIMIT_GATHER1;
      goto done;
    }
    if (!solve(work, flip)) {
      outcome = OSD_FAILED;
      goto done;
    }
  }
  for (i = 0; i < work->columns; i++) {
    if (!flip[i]) continue;
    decision[work->column_slot[i]] ^= 1u;
    (*flips)++;
  }

done:
  free(work->gen);
  free(work->index);
  free(work->resid);
  free(work);
  return outcome;
}

/* The double engine keeps its posteriors in LSBs of the fixed-point format,
   so floor(|P|) puts both engines' reliabilities on one scale, and is the
   plain |P| for the fixed-point engine. */
void lbvm_osd_window(struct lbvm_decode *dec, const struct lbvm_graph *graph, const struct lbvm_engine *engine,
                     int grow)
{
  int slots = graph->total_words * NUM_BANKS;
  int committed = graph->base[graph->commit] * NUM_BANKS;
  int *reliability = (int *)malloc(((size_t)slots + 1) * sizeof(int));
  uint8_t *before = (uint8_t *)malloc((size_t)committed + 1);
  int slot;

  for (slot = 0; slot < slots; slot++) {
    double magnitude = fabs(engine->posterior(engine->state, slot));
    reliability[slot] = magnitude >= 255.0 ? 255 : (int)floor(magnitude);
  }
  memcpy(before, dec->decision, (size_t)committed);
  dec->osd = lbvm_osd_solve(graph, dec->decision, reliability, grow, &dec->osd_flips, &dec->osd_limit);
  if (dec->osd == OSD_SOLVED) dec->converged = 1;

  dec->osd_committed_flips = 0;
  for (slot = 0; slot < committed; slot++) dec->osd_committed_flips += before[slot] != dec->decision[slot];
  free(before);
  free(reliability);
}
