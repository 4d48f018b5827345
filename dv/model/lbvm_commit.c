#include <string.h>
#include "lbvm_internal.h"

static uint32_t column_entry(const struct lbvm_window *window, int round, int word, int bank)
{
  int parity_error = 0;
  unsigned entry = (unsigned)(window->graph.col_base[round] + NUM_BANKS * word + bank);
  return lbvm_table_read(TBL_COL_CMT, entry, 0, &parity_error);
}

/* FRAME FLIPS */
uint64_t lbvm_commit_flips(const struct lbvm_window *window, const uint8_t *decision)
{
  const struct lbvm_graph *graph = &window->graph;
  uint64_t frame = 0;
  int round;
  int word;
  int bank;
  unsigned i;

  if (graph->overflow) return 0;
  for (round = 0; round < window->commit; round++) {
    for (word = 0; word < graph->words[round]; word++) {
      for (bank = 0; bank < NUM_BANKS; bank++) {
        uint32_t entry;
        unsigned start;
        unsigned count;
        if (!decision[(graph->base[round] + word) * NUM_BANKS + bank]) continue;
        entry = column_entry(window, round, word, bank);
        start = entry & 0xFFFu;
        count = (entry >> 12) & 0xFu;
        for (i = 0; i < count; i++) {
          int parity_error = 0;
          uint32_t observable = lbvm_table_read(TBL_OBS, start + i, 0, &parity_error);
          frame ^= (uint64_t)1 << (observable & 63u);
        }
      }
    }
  }
  return frame;
}

/* CARRY
   carry[k] collects the toggles of round start + commit + k, k = 0 to 2. */
void lbvm_commit_carry(const struct lbvm_window *window, const uint8_t *decision, struct lbvm_carry *carry)
{
  const struct lbvm_graph *graph = &window->graph;
  int round;
  int word;
  int bank;
  unsigned i;

  for (i = 0; i < 3; i++) {
    carry[i].round = window->start + window->commit + (long)i;
    memset(carry[i].bits, 0, sizeof(carry[i].bits));
  }
  if (graph->overflow) return;
  for (round = 0; round < window->commit; round++) {
    for (word = 0; word < graph->words[round]; word++) {
      for (bank = 0; bank < NUM_BANKS; bank++) {
        uint32_t entry;
        unsigned start;
        unsigned count;
        if (!decision[(graph->base[round] + word) * NUM_BANKS + bank]) continue;
        entry = column_entry(window, round, word, bank);
        start = (entry >> 16) & 0xFFFu;
        count = (entry >> 28) & 0xFu;
        for (i = 0; i < count; i++) {
          int parity_error = 0;
          uint32_t boundary = lbvm_table_read(TBL_BND, start + i, 0, &parity_error);
          int det = (int)(boundary & 0x1FFu);
          int delta = (int)((boundary >> 9) & 3u);
          int target = round + delta;
          if (target < window->commit || det >= window->dets) continue;
          carry[target - window->commit].bits[det >> 6] ^= (uint64_t)1 << (det & 63);
        }
      }
    }
  }
}
