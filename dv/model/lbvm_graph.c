#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

struct builder {
  struct lbvm_graph *graph;
  int row_capacity;
  int edge_capacity;
  int group_capacity;
  int *slot_mark;
  int mark;
};

int lbvm_position(int round, int rounds, int exp_first, int exp_last)
{
  int start_kind = round != 0 ? 0 : (exp_first ? 2 : 1);
  int end_kind = round != rounds - 1 ? 0 : (exp_last ? 2 : 1);
  return 3 * start_kind + end_kind + 9 * (round & 1);
}

static int posmap_template(const struct lbvm_context *context, int position)
{
  return (int)((context->posmap[position / 8] >> (4 * (position % 8))) & 0xFu);
}

/* GROWTH */
static void reserve_rows(struct builder *build, int more)
{
  struct lbvm_graph *graph = build->graph;
  if (graph->num_rows + more <= build->row_capacity) return;
  build->row_capacity = 2 * build->row_capacity + more + 64;
  graph->row = (struct lbvm_row *)realloc(graph->row, (size_t)build->row_capacity * sizeof(struct lbvm_row));
}

static void reserve_edges(struct builder *build, int more)
{
  struct lbvm_graph *graph = build->graph;
  if (graph->num_edges + more <= build->edge_capacity) return;
  build->edge_capacity = 2 * build->edge_capacity + more + 256;
  graph->edge_slot = (int *)realloc(graph->edge_slot, (size_t)build->edge_capacity * sizeof(int));
}

static void reserve_groups(struct builder *build)
{
  struct lbvm_graph *graph = build->graph;
  if (graph->num_groups < build->group_capacity) return;
  build->group_capacity = 2 * build->group_capacity + 64;
  graph->group = (struct lbvm_group *)realloc(graph->group,
                                              (size_t)build->group_capacity * sizeof(struct lbvm_group));
}

/* SLOTS */
static int entry_slot(const struct lbvm_graph *graph, int round, const struct lbvm_record *record, int bank)
{
  int block = round - record->bank_offset[bank];
  return (graph->base[block] + record->bank_word[bank]) * NUM_BANKS + bank;
}

static int group_has_error(struct builder *build, int round, const struct lbvm_record **records, int count)
{
  struct lbvm_graph *graph = build->graph;
  int index;
  int bank;
  int cnp;
  int half;

  build->mark++;
  for (index = 0; index < count; index++) {
    const struct lbvm_record *record = records[index];
    for (bank = 0; bank < NUM_BANKS; bank++) {
      int block;
      int slot;
      if (!record->bank_valid[bank]) continue;
      block = round - record->bank_offset[bank];
      if (block < 0) return 1;
      if (record->bank_word[bank] >= graph->words[block]) return 1;
      slot = entry_slot(graph, round, record, bank);
      if (index == 0) {
        build->slot_mark[slot] = build->mark;
      } else if (build->slot_mark[slot] == build->mark) {
        return 1;
      }
    }
    for (cnp = 0; cnp < NUM_CNPS; cnp++) {
      for (half = 0; half < (record->pair[cnp] ? 2 : 1); half++) {
        const struct lbvm_seg *seg = &record->seg[cnp][half];
        if (seg->valid && seg->slot >= graph->cs_base[round + 1] - graph->cs_base[round]) return 1;
      }
    }
  }
  return 0;
}

/* ROWS */
static void add_lanes(struct builder *build, int round, const struct lbvm_record *record, int first_lane,
                      int lanes, struct lbvm_row *row)
{
  struct lbvm_graph *graph = build->graph;
  int lane;

  for (lane = first_lane; lane < first_lane + lanes; lane++) {
    int bank = record->lane_bank[lane];
    if (!record->bank_valid[bank]) continue;
    graph->edge_slot[graph->num_edges++] = entry_slot(graph, round, record, bank);
    row->edges++;
  }
}

static void add_row(struct builder *build, const struct lbvm_window *window, int round,
                    const struct lbvm_record *record, int cnp, int half, const struct lbvm_record *second)
{
  struct lbvm_graph *graph = build->graph;
  const struct lbvm_seg *seg = &record->seg[cnp][half];
  struct lbvm_row *row;

  reserve_rows(build, 1);
  reserve_edges(build, 2 * CNP_LANES);
  row = &graph->row[graph->num_rows++];
  row->round = round;
  row->det = seg->det;
  row->key = ((cnp * lbvm.cs_words) + graph->cs_base[round] + seg->slot) * 2 + (record->pair[cnp] ? half : 0);
  row->syn = seg->det < window->dets ? (int)((window->syn[round][seg->det >> 6] >> (seg->det & 63)) & 1u) : 0;
  row->edges = 0;
  row->first_edge = graph->num_edges;

  if (record->pair[cnp]) {
    add_lanes(build, round, record, cnp * CNP_LANES + half * SEG_LANES, SEG_LANES, row);
  } else {
    add_lanes(build, round, record, cnp * CNP_LANES, CNP_LANES, row);
    if (second) add_lanes(build, round, second, cnp * CNP_LANES, CNP_LANES, row);
  }
}

/* A row continues into the second record only with the exact two-record shape;
   any other half row stands alone. */
static int continues(const struct lbvm_record *first, const struct lbvm_record *second, int cnp)
{
  const struct lbvm_seg *head = &first->seg[cnp][0];
  const struct lbvm_seg *tail;
  if (!second || first->pair[cnp] || second->pair[cnp]) return 0;
  tail = &second->seg[cnp][0];
  return head->valid && !head->last && tail->valid && !tail->first;
}

static void add_group(struct builder *build, const struct lbvm_window *window, int round,
                      const struct lbvm_record **records, int count)
{
  struct lbvm_graph *graph = build->graph;
  struct lbvm_group *group;
  int joined[NUM_CNPS];
  int index;
  int cnp;
  int half;

  reserve_groups(build);
  group = &graph->group[graph->num_groups++];
  group->first_row = graph->num_rows;

  for (cnp = 0; cnp < NUM_CNPS; cnp++)
    joined[cnp] = count == 2 && continues(records[0], records[1], cnp);

  for (index = 0; index < count; index++) {
    const struct lbvm_record *record = records[index];
    for (cnp = 0; cnp < NUM_CNPS; cnp++) {
      for (half = 0; half < (record->pair[cnp] ? 2 : 1); half++) {
        if (!record->seg[cnp][half].valid) continue;
        if (joined[cnp] && index == 0) continue;
        if (joined[cnp] && index == 1)
          add_row(build, window, round, records[0], cnp, 0, records[1]);
        else
          add_row(build, window, round, record, cnp, half, NULL);
      }
    }
  }
  group->rows = graph->num_rows - group->first_row;
}

/* STITCHING AND ISSUE ORDER */
void lbvm_graph_build(struct lbvm_graph *graph, const struct lbvm_context *context,
                      const struct lbvm_window *window)
{
  struct builder build;
  struct lbvm_tmpl tmpl[MAX_ROUNDS];
  int next_record[MAX_ROUNDS];
  int round;
  int phase;

  memset(graph, 0, sizeof(*graph));
  memset(&build, 0, sizeof(build));
  build.graph = graph;
  graph->rounds = window->rounds;
  graph->commit = window->commit;
  graph->phases = lbvm_ctx_phases(context);

  for (round = 0; round < window->rounds; round++) {
    int position = lbvm_position(round, window->rounds, window->exp_first, window->exp_last);
    graph->tmpl[round] = posmap_template(context, position);
    lbvm_tmpl_read(graph->tmpl[round], &tmpl[round]);
    graph->col_base[round] = tmpl[round].col_base;
    if (tmpl[round].parity_error) graph->parity_error = 1;
    graph->words[round] = tmpl[round].words;
    graph->base[round + 1] = graph->base[round] + tmpl[round].words;
    graph->cs_base[round + 1] = graph->cs_base[round] + tmpl[round].cs_words;
    graph->row_count += tmpl[round].rows;
    next_record[round] = 0;
  }
  graph->total_words = graph->base[window->rounds];
  if (graph->total_words > lbvm.slot_words) graph->overflow = 1;
  if (graph->cs_base[window->rounds] > lbvm.cs_words) graph->overflow = 1;
  for (round = 0; round < window->rounds; round++)
    if (tmpl[round].rec_base + tmpl[round].rec_count > lbvm.num_records) graph->overflow = 1;
  if (window->rounds * ((window->dets + 63) / 64) > MAX_DET_BEATS) graph->overflow = 1;
  if (graph->overflow) return;

  build.slot_mark = (int *)calloc((size_t)graph->total_words * NUM_BANKS + 1, sizeof(int));
  for (phase = 0; phase < graph->phases && !graph->error; phase++) {
    int issued = 1;
    while (issued && !graph->error) {
      issued = 0;
      for (round = phase; round < window->rounds && !graph->error; round += graph->phases) {
        const struct lbvm_record *records[2];
        int count = 1;
        int at = next_record[round];

        if (at >= tmpl[round].rec_count) continue;
        records[0] = lbvm_record(tmpl[round].rec_base + at);
        if (records[0]->parity_error) graph->parity_error = 1;
        if (!records[0]->group_last) {
          if (at + 1 >= tmpl[round].rec_count) {
            graph->error = 1;
            break;
          }
          records[1] = lbvm_record(tmpl[round].rec_base + at + 1);
          if (records[1]->parity_error) graph->parity_error = 1;
          count = 2;
        }
        next_record[round] = at + count;
        issued = 1;
        if (group_has_error(&build, round, records, count)) {
          graph->error = 1;
          break;
        }
        add_group(&build, window, round, records, count);
      }
    }
  }
  free(build.slot_mark);
}

void lbvm_graph_free(struct lbvm_graph *graph)
{
  free(graph->group);
  free(graph->row);
  free(graph->edge_slot);
  graph->group = NULL;
  graph->row = NULL;
  graph->edge_slot = NULL;
}
