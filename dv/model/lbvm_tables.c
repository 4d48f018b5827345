#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

static const int table_words[NUM_TABLES] = {GRAPH_REC_WORDS, 2, 2, 1, 1, 1, 33, 1, 1, 1, 1};

static int table_entries(int table_id)
{
  switch (table_id) {
    case TBL_GRAPH: return lbvm.num_records;
    case TBL_TMPL_DIR: return MAX_TEMPLATES;
    case TBL_MECH: return 32768;
    case TBL_COL_CMT: return 32768;
    case TBL_OBS: return 4096;
    case TBL_BND: return 4096;
    case TBL_LEG: return MAX_LEGS;
    case TBL_SCHED: return 65536;
    case TBL_SCHED_DIR: return 256;
    case TBL_PWL: return 64;
    default: return 256;
  }
}

static int even_parity(uint32_t data)
{
  int parity = 0;
  while (data) {
    parity ^= (int)(data & 1u);
    data >>= 1;
  }
  return parity;
}

/* STORAGE */
void lbvm_tables_init(void)
{
  int id;

  for (id = 0; id < NUM_TABLES; id++) {
    struct lbvm_table *table = &lbvm.table[id];
    size_t size;

    free(table->data);
    free(table->parity);
    table->entries = table_entries(id);
    table->words = table_words[id];
    table->banked = id >= TBL_LEG;
    size = (size_t)table->entries * (size_t)table->words * (table->banked ? 2u : 1u);
    table->data = (uint32_t *)calloc(size ? size : 1, sizeof(uint32_t));
    table->parity = (uint8_t *)calloc(size ? size : 1, 1);
  }
  free(lbvm.record);
  free(lbvm.record_stale);
  lbvm.record = (struct lbvm_record *)calloc((size_t)(lbvm.num_records + 1), sizeof(struct lbvm_record));
  lbvm.record_stale = (uint8_t *)calloc((size_t)(lbvm.num_records + 1), 1);
  lbvm_tables_clear();
}

void lbvm_tables_clear(void)
{
  int id;
  int index;

  for (id = 0; id < NUM_TABLES; id++) {
    struct lbvm_table *table = &lbvm.table[id];
    size_t size = (size_t)table->entries * (size_t)table->words * (table->banked ? 2u : 1u);
    memset(table->data, 0, size * sizeof(uint32_t));
    memset(table->parity, 0, size);
  }
  for (index = 0; index <= lbvm.num_records; index++) lbvm.record_stale[index] = 1;
  lbvm_tables_clear_stage();
  lbvm_parity_clear();
}

void lbvm_tables_clear_stage(void)
{
  int id;
  for (id = 0; id < NUM_TABLES; id++) {
    memset(lbvm.table[id].stage, 0, sizeof(lbvm.table[id].stage));
    lbvm.table[id].stage_broken = 0;
  }
}

int lbvm_table_words(int table_id)
{
  if (table_id < 0 || table_id >= NUM_TABLES) return 0;
  return table_words[table_id];
}

static size_t bank_offset(const struct lbvm_table *table, int bank)
{
  if (!table->banked || !bank) return 0;
  return (size_t)table->entries * (size_t)table->words;
}

/* A refused word breaks the entry being staged: its last word then stores
   nothing. */
void lbvm_table_refuse(int table_id)
{
  if (table_id >= 0 && table_id < NUM_TABLES) lbvm.table[table_id].stage_broken = 1;
}

/* ENTRY ASSEMBLY
   Returns 1 when the word belongs to a known table and word position. */
int lbvm_table_write(int table_id, unsigned entry, unsigned word, uint32_t data)
{
  struct lbvm_table *table;
  int index;

  if (table_id < 0 || table_id >= NUM_TABLES) return 0;
  table = &lbvm.table[table_id];
  if (word >= (unsigned)table->words) return 0;

  if (word == 0) {
    memset(table->stage, 0, sizeof(table->stage));
    table->stage_broken = 0;
  }
  table->stage[word] = data;
  lbvm_parity_stage(table_id, entry, word);
  if (word != (unsigned)table->words - 1) return 1;
  if (entry >= (unsigned)table->entries || table->stage_broken) return 1;

  for (index = 0; index < table->words; index++) {
    size_t at = bank_offset(table, lbvm.write_bank) + (size_t)entry * (size_t)table->words + (size_t)index;
    table->data[at] = table->stage[index];
    table->parity[at] = (uint8_t)(even_parity(table->stage[index]) ^ lbvm_parity_staged(table_id, (unsigned)index));
  }
  lbvm_parity_stored(table_id, lbvm.write_bank, entry);
  if (table_id == TBL_GRAPH) lbvm.record_stale[entry] = 1;
  return 1;
}

uint32_t lbvm_table_read(int table_id, unsigned entry, unsigned word, int *parity_error)
{
  struct lbvm_table *table = &lbvm.table[table_id];
  size_t at;

  if (entry >= (unsigned)table->entries || word >= (unsigned)table->words) return 0;
  at = bank_offset(table, lbvm.read_bank) + (size_t)entry * (size_t)table->words + (size_t)word;
  if (table->parity[at] != even_parity(table->data[at])) *parity_error = 1;
  return table->data[at];
}

/* GRAPH RECORDS */
static uint32_t field(const uint32_t *words, int low, int width)
{
  uint64_t pair = words[low >> 5];
  if ((low >> 5) + 1 < GRAPH_REC_WORDS) pair |= (uint64_t)words[(low >> 5) + 1] << 32;
  return (uint32_t)((pair >> (low & 31)) & ((1u << width) - 1u));
}

static void record_decode(int index, struct lbvm_record *record)
{
  uint32_t words[GRAPH_REC_WORDS];
  uint8_t control[BENES_STAGES * BENES_SWITCHES];
  int parity_error = 0;
  int bank;
  int stage;
  int switch_index;
  int cnp;
  int half;
  int word;

  memset(record, 0, sizeof(*record));
  for (word = 0; word < GRAPH_REC_WORDS; word++)
    words[word] = lbvm_table_read(TBL_GRAPH, (unsigned)index, (unsigned)word, &parity_error);
  record->parity_error = parity_error;

  for (bank = 0; bank < NUM_BANKS; bank++) {
    record->bank_word[bank] = (uint8_t)field(words, 11 * bank, 8);
    record->bank_offset[bank] = (uint8_t)field(words, 11 * bank + 8, 2);
    record->bank_valid[bank] = (uint8_t)field(words, 11 * bank + 10, 1);
  }
  for (stage = 0; stage < BENES_STAGES; stage++)
    for (switch_index = 0; switch_index < BENES_SWITCHES; switch_index++)
      control[stage * BENES_SWITCHES + switch_index] =
          (uint8_t)field(words, 1408 + 64 * stage + switch_index, 1);
  lbvm_benes_lanes(control, record->lane_bank);

  for (cnp = 0; cnp < NUM_CNPS; cnp++) {
    for (half = 0; half < 2; half++) {
      int low = 2240 + 43 * cnp + 21 * half;
      struct lbvm_seg *seg = &record->seg[cnp][half];
      seg->det = (int)field(words, low, 9);
      seg->slot = (int)field(words, low + 9, 9);
      seg->last = (int)field(words, low + 18, 1);
      seg->first = (int)field(words, low + 19, 1);
      seg->valid = (int)field(words, low + 20, 1);
    }
    record->pair[cnp] = (int)field(words, 2240 + 43 * cnp + 42, 1);
  }
  record->group_last = (int)field(words, 2584, 1);
}

/* A record beyond the build's pool reads as all zero. The graph checks keep
   a window from reaching one. */
const struct lbvm_record *lbvm_record(int index)
{
  if (index < 0 || index >= lbvm.num_records) index = lbvm.num_records;
  if (lbvm.record_stale[index]) {
    record_decode(index, &lbvm.record[index]);
    lbvm.record_stale[index] = 0;
  }
  return &lbvm.record[index];
}

void lbvm_tmpl_read(int index, struct lbvm_tmpl *tmpl)
{
  int parity_error = 0;
  uint32_t low = lbvm_table_read(TBL_TMPL_DIR, (unsigned)index, 0, &parity_error);
  uint32_t high = lbvm_table_read(TBL_TMPL_DIR, (unsigned)index, 1, &parity_error);
  uint64_t bits = ((uint64_t)high << 32) | low;

  tmpl->rec_base = (int)(bits & 0x3FFu);
  tmpl->rec_count = (int)((bits >> 10) & 0x3FFu);
  tmpl->words = (int)((bits >> 20) & 0xFFu);
  tmpl->rows = (int)((bits >> 28) & 0xFFFu);
  tmpl->cs_words = (int)((bits >> 40) & 0x1FFu);
  tmpl->col_base = (int)((bits >> 49) & 0x7FFFu);
  tmpl->parity_error = parity_error;
}

/* BENES NETWORK
   control holds one byte per switch, stage s switch i at s * ports/2 + i. */
static int route(const uint8_t *control, int log2_ports, int depth, int network, int port)
{
  int switches = 1 << (log2_ports - 1);
  int size = 1 << (log2_ports - depth);
  int per_network = switches >> depth;
  int last_stage = 2 * log2_ports - 2 - depth;
  int lower;
  int output;

  if (size == 2) return port ^ control[(log2_ports - 1) * switches + network];

  lower = (port & 1) ^ control[depth * switches + network * per_network + (port >> 1)];
  output = route(control, log2_ports, depth + 1, 2 * network + lower, port >> 1);
  return 2 * output + (lower ^ control[last_stage * switches + network * per_network + output]);
}

int lbvm_benes_route(const uint8_t *control, int log2_ports, int port)
{
  return route(control, log2_ports, 0, 0, port);
}

void lbvm_benes_lanes(const uint8_t *control, uint8_t *lane_bank)
{
  int bank;
  for (bank = 0; bank < NUM_BANKS; bank++)
    lane_bank[lbvm_benes_route(control, BANK_BITS, bank)] = (uint8_t)bank;
}
