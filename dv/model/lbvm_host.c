#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

static struct lbvm_host *host(void) { return &lbvm.host; }

static int structural(int table_id) { return table_id >= TBL_GRAPH && table_id <= TBL_BND; }

static int may_start(int index);

/* BUILD AND RESET */
void lbvm_host_init(int mech_entries, int obs_entries, int bnd_entries, int sched_entries, int schedules)
{
  int id;
  host()->rules = 1;
  for (id = 0; id < NUM_TABLES; id++) host()->entries[id] = lbvm.table[id].entries;
  host()->entries[TBL_MECH] = mech_entries;
  host()->entries[TBL_COL_CMT] = mech_entries;
  host()->entries[TBL_OBS] = obs_entries;
  host()->entries[TBL_BND] = bnd_entries;
  host()->entries[TBL_SCHED] = sched_entries;
  host()->entries[TBL_SCHED_DIR] = schedules;
}

/* The memory image belongs to the subordinate and outlives a reset. */
void lbvm_host_reset(void)
{
  struct lbvm_host *state = host();
  state->grant_seen = 0;
  memset(state->desc, 0, sizeof(state->desc));
  state->pushes = 0;
  state->waiting_count = 0;
  state->done_count = 0;
  state->pops = 0;
  state->load_active = 0;
  state->load_ending = 0;
  state->load_hold = 0;
  state->settled = 1;
  state->dma_beats = 0;
  state->dma_beats_known = 1;
  state->bank_failed[0] = 0;
  state->bank_failed[1] = 0;
}

/* MEMORY IMAGE */
static struct lbvm_mem_beat *beat_at(uint32_t addr, int create)
{
  uint32_t beat = addr & ~15u;
  unsigned bucket = (beat >> 4) % MEM_BUCKETS;
  struct lbvm_mem_beat *item;
  int lane;

  for (item = host()->bucket[bucket]; item; item = item->next)
    if (item->addr == beat) return item;
  if (!create) return NULL;
  item = (struct lbvm_mem_beat *)calloc(1, sizeof(*item));
  item->addr = beat;
  for (lane = 0; lane < 4; lane++) item->word[lane] = (beat >> 4) ^ 0xA5A50000u;
  item->next = host()->bucket[bucket];
  host()->bucket[bucket] = item;
  return item;
}

void lbvm_mem_write(unsigned addr, unsigned data)
{
  beat_at(addr, 1)->word[(addr >> 2) & 3u] = data;
}

void lbvm_mem_error(unsigned addr, int resp)
{
  beat_at(addr, 1)->error = resp;
}

/* Unwritten memory reads as the beat index with 0xA5A5 in the high half,
   as the testbench's subordinate returns it. */
static uint32_t mem_word(uint32_t addr)
{
  const struct lbvm_mem_beat *beat = beat_at(addr, 0);
  if (!beat) return (addr >> 4) ^ 0xA5A50000u;
  return beat->word[(addr >> 2) & 3u];
}

static int mem_error(uint32_t addr)
{
  const struct lbvm_mem_beat *beat = beat_at(addr, 0);
  return beat ? beat->error : 0;
}

/* BANKS AND GRANT */
int lbvm_bank_in_use(int bank)
{
  int ctx;
  for (ctx = 0; ctx < lbvm.num_ctx; ctx++) {
    const struct lbvm_context *context = &lbvm.ctx[ctx];
    const struct lbvm_window *window;
    if (context->enabled && context->tbl_bank == bank) return 1;
    for (window = context->head; window; window = window->next)
      if (window->tbl_bank == bank || (window->alt && window->alt->tbl_bank == bank)) return 1;
  }
  return 0;
}

int lbvm_struct_granted_now(void)
{
  return (lbvm.ctrl & 2u) && host()->grant_seen;
}

void lbvm_struct_granted(void)
{
  if (!(lbvm.ctrl & 2u)) lbvm_violation("struct_grant seen while CTRL.struct_update is clear");
  host()->grant_seen = 1;
  lbvm_host_watch();
}

int lbvm_host_table_refused(int table_id)
{
  struct lbvm_host *state = host();
  if (!state->rules) return 0;
  if (state->load_active && !state->load_ending) return 1;
  if (state->load_active || may_start(0)) lbvm_violation("TBL_DATA write while a descriptor may run unseen");
  if (structural(table_id)) return !lbvm_struct_granted_now();
  return lbvm_bank_in_use(lbvm.write_bank);
}

/* DESCRIPTORS
   A descriptor runs at its turn in the block, which the ports show only
   through events: the first burst of a load, GSTATUS and DESC_DONE reads,
   and the queue seen settled. The model runs each descriptor when such an
   event proves that the block has run it, and checks that nothing that
   decides its outcome changed while it could have been running unseen. */
static int load_refused(int table_id, int bank, unsigned first, unsigned count, uint32_t addr)
{
  if (table_id >= NUM_TABLES || count == 0 || (addr & 15u)) return 1;
  if (first + count > (unsigned)host()->entries[table_id]) return 1;
  if (structural(table_id)) return !lbvm_struct_granted_now();
  return lbvm_bank_in_use(bank) != 0;
}

static int desc_refused(const struct lbvm_desc *desc)
{
  return load_refused((int)((desc->word[0] >> 8) & 0x1Fu), (int)((desc->word[0] >> 16) & 1u),
                      desc->word[1] & 0xFFFFu, desc->word[1] >> 16, desc->word[2]);
}

/* Refused whatever the state: unknown table, no entries, a bad address or
   past the table */
static int shape_refused(const struct lbvm_desc *desc)
{
  int table_id = (int)((desc->word[0] >> 8) & 0x1Fu);
  unsigned first = desc->word[1] & 0xFFFFu;
  unsigned count = desc->word[1] >> 16;
  if (table_id >= NUM_TABLES || count == 0 || (desc->word[2] & 15u)) return 1;
  return first + count > (unsigned)host()->entries[table_id];
}

static int is_load(const struct lbvm_desc *desc) { return (desc->word[0] & 3u) == 1u; }

static unsigned load_beats(const struct lbvm_desc *desc)
{
  unsigned words = (desc->word[1] >> 16) * (unsigned)lbvm_table_words((int)((desc->word[0] >> 8) & 0x1Fu));
  return (words + 3u) / 4u;
}

/* Descriptor index of the waiting list could have started in the block:
   every one before it may have completed, the completion queue has room
   for them, and no load ahead of it is certainly still running. */
static int may_start(int index)
{
  struct lbvm_host *state = host();
  if (index >= state->waiting_count) return 0;
  if (state->load_active && !state->load_ending) return 0;
  return state->done_count + index < DESC_QUEUE;
}

/* A read error keeps the words of the beats before the error beat, and an
   entry whose last word lies beyond them keeps its old contents. The block
   still takes the beats due on its outstanding bursts, which the model
   cannot count, so DMA_BEATS is left to the testbench's memory. */
static int run_load(const struct lbvm_desc *desc)
{
  int table_id = (int)((desc->word[0] >> 8) & 0x1Fu);
  int bank = (int)((desc->word[0] >> 16) & 1u);
  unsigned first = desc->word[1] & 0xFFFFu;
  unsigned count = desc->word[1] >> 16;
  uint32_t addr = desc->word[2];
  unsigned words;
  unsigned total;
  unsigned k;
  int error = 0;

  if (load_refused(table_id, bank, first, count, addr)) {
    lbvm.irq_status |= IRQ_TABLE_REFUSED;
    return 3;
  }
  words = (unsigned)lbvm_table_words(table_id);
  total = count * words;
  for (k = 0; k < total; k += 4) {
    if (mem_error(addr + 4u * k)) {
      total = k;
      error = 1;
      break;
    }
  }

  lbvm.write_bank = bank;
  for (k = 0; k < total; k++)
    lbvm_table_write(table_id, first + k / words, k % words, mem_word(addr + 4u * k));

  if (error) {
    lbvm.irq_status |= IRQ_DMA_ERROR;
    host()->dma_beats_known = 0;
    if (!structural(table_id)) host()->bank_failed[bank] = 1;
    return 2;
  }
  host()->dma_beats += (count * words * 4u + 15u) / 16u;
  if (!structural(table_id)) host()->bank_failed[bank] = 0;
  return 1;
}

/* The held windows of the swap's contexts that may still be formed unseen */
static void swap_reach(struct lbvm_desc *desc)
{
  int bank = (int)((desc->word[0] >> 16) & 1u);
  int ctx;
  desc->reached = 1;
  for (ctx = 0; ctx < lbvm.num_ctx; ctx++)
    if ((desc->word[0] >> (24 + ctx)) & 1u) lbvm_swap_reach(ctx, bank, desc->number);
}

static void reach_swaps(void)
{
  struct lbvm_host *state = host();
  int index;
  for (index = 0; index < state->waiting_count && may_start(index); index++) {
    struct lbvm_desc *desc = &state->waiting[index];
    if ((desc->word[0] & 3u) == 2u && !desc->reached && !state->bank_failed[(desc->word[0] >> 16) & 1u])
      swap_reach(desc);
  }
}

static int run_swap(struct lbvm_desc *desc)
{
  int bank = (int)((desc->word[0] >> 16) & 1u);
  unsigned set = desc->word[0] >> 24;
  int ctx;

  if (host()->bank_failed[bank]) {
    lbvm.irq_status |= IRQ_TABLE_REFUSED;
    return 3;
  }
  if (!desc->reached) swap_reach(desc);
  for (ctx = 0; ctx < lbvm.num_ctx; ctx++)
    if ((set >> ctx) & 1u) lbvm.ctx[ctx].tbl_bank = bank;
  return 1;
}

/* Runs the oldest waiting descriptor. Whatever ran before it has completed. */
static int run_next(void)
{
  struct lbvm_host *state = host();
  struct lbvm_desc desc;
  int status;

  if (state->waiting_count == 0 || state->done_count >= DESC_QUEUE) return 0;
  desc = state->waiting[0];
  memmove(&state->waiting[0], &state->waiting[1], sizeof(state->waiting[0]) * (size_t)(state->waiting_count - 1));
  state->waiting_count--;
  state->load_active = 0;
  state->load_ending = 0;
  state->load_hold = 0;

  switch (desc.word[0] & 3u) {
    case 1:
      if (desc.watched && (desc.changed || desc.refused != desc_refused(&desc)))
        lbvm_violation("descriptor %u: whether its load is refused changed while it could have started unseen",
                       desc.number);
      status = run_load(&desc);
      break;
    case 2: status = run_swap(&desc); break;
    default:
      lbvm.irq_status |= IRQ_TABLE_REFUSED;
      status = 3;
      break;
  }
  state->done[state->done_count++] = 0x80000000u | ((uint32_t)status << 28) | (desc.number & 0xFFFFu);
  lbvm.irq_status |= IRQ_DESC_DONE;
  lbvm_host_watch();
  return 1;
}

/* Called after every event that can change whether a load is refused. Only
   the oldest waiting load is watched: those behind it are taken as they
   stand when they run. */
void lbvm_host_watch(void)
{
  struct lbvm_desc *head = &host()->waiting[0];
  int refused;

  reach_swaps();
  if (!may_start(0) || !is_load(head)) return;
  refused = desc_refused(head);
  if (!head->watched) {
    head->watched = 1;
    head->refused = refused;
  } else if (refused != head->refused) {
    head->changed = 1;
  }
}

static void push(void)
{
  struct lbvm_host *state = host();
  struct lbvm_desc *desc;

  /* The block's queue holds the waiting descriptors that have not started. */
  if (state->waiting_count >= DESC_QUEUE) {
    if (may_start(0))
      lbvm_violation("descriptor push into a queue that is full unless a descriptor started unseen");
    lbvm.irq_status |= IRQ_DESC_FULL;
    return;
  }
  desc = &state->waiting[state->waiting_count++];
  memset(desc, 0, sizeof(*desc));
  memcpy(desc->word, state->desc, sizeof(desc->word));
  desc->number = state->pushes;
  state->pushes = (state->pushes + 1u) & 0xFFFFu;
  state->settled = 0;
  lbvm_host_watch();
}

/* EVENTS AT THE PORTS */
void lbvm_dma_request(unsigned addr)
{
  struct lbvm_host *state = host();
  int index;
  int hold;

  if (!host()->rules) return;
  if (state->load_active && addr >= state->load_addr && addr < state->load_addr + 16u * state->load_beats) return;
  for (index = 0; index < state->waiting_count; index++)
    if (is_load(&state->waiting[index]) && state->waiting[index].word[2] == addr &&
        !shape_refused(&state->waiting[index]))
      break;
  if (index == state->waiting_count) {
    lbvm_violation("m_axi burst at %08x starts no waiting load", addr);
    return;
  }
  while (index-- > 0) run_next();
  if (desc_refused(&state->waiting[0]))
    lbvm_violation("descriptor %u: the block reads a load that the model refuses", state->waiting[0].number);
  state->load_addr = addr;
  state->load_beats = load_beats(&state->waiting[0]);
  hold = structural((int)((state->waiting[0].word[0] >> 8) & 0x1Fu));
  run_next();
  if (state->waiting_count > 0) state->waiting[0].watched = 0;
  state->load_hold = hold;
  state->load_active = 1;
  state->load_ending = 0;
  state->load_beats_seen = 0;
}

void lbvm_dma_beat(int resp, int last)
{
  struct lbvm_host *state = host();
  (void)last;
  if (!state->load_active || state->load_ending) return;
  state->load_beats_seen++;
  if (resp != 0 || state->load_beats_seen >= state->load_beats) state->load_ending = 1;
  lbvm_host_watch();
}

/* A GSTATUS read shows how many descriptors have completed. */
void lbvm_gstatus_seen(unsigned value)
{
  struct lbvm_host *state = host();
  unsigned long completed = state->pops + ((value >> 16) & 0x1Fu);
  if (!state->rules) return;
  while (completed > state->pops + (unsigned long)state->done_count) {
    if (!run_next()) {
      lbvm_violation("GSTATUS %08x shows more completions than descriptors pushed", value);
      return;
    }
  }
  if (!(value & 2u) && state->load_active && completed == state->pops + (unsigned long)state->done_count) {
    state->load_active = 0;
    state->load_ending = 0;
    state->load_hold = 0;
    lbvm_host_watch();
  }
}

int lbvm_desc_done_pop(unsigned *value)
{
  struct lbvm_host *state = host();
  if (state->done_count == 0) {
    *value = 0;
    return 0;
  }
  *value = state->done[0];
  memmove(&state->done[0], &state->done[1], sizeof(state->done[0]) * (size_t)(state->done_count - 1));
  state->done_count--;
  state->pops++;
  if (state->waiting_count > 0) state->settled = 0;
  lbvm_host_watch();
  return 1;
}

/* The queue once every descriptor that can run has run */
void lbvm_desc_expect(int *waiting, int *completions)
{
  struct lbvm_host *state = host();
  int runs = DESC_QUEUE - state->done_count;
  if (runs > state->waiting_count) runs = state->waiting_count;
  *waiting = state->waiting_count - runs;
  *completions = state->done_count + runs;
}

/* The block showed that queue with no descriptor running. */
void lbvm_desc_settled(void)
{
  struct lbvm_host *state = host();
  while (run_next()) {
  }
  state->load_active = 0;
  state->load_ending = 0;
  state->load_hold = 0;
  state->settled = 1;
}

int lbvm_desc_waiting(void) { return host()->waiting_count; }

/* A swap naming the context may have run unseen. */
int lbvm_swap_may_run(int ctx, unsigned *number)
{
  struct lbvm_host *state = host();
  int index;
  for (index = 0; index < state->waiting_count && may_start(index); index++) {
    const struct lbvm_desc *desc = &state->waiting[index];
    if ((desc->word[0] & 3u) == 2u && ((desc->word[0] >> (24 + ctx)) & 1u)) {
      if (number) *number = desc->number;
      return 1;
    }
  }
  return 0;
}

int lbvm_ctx_seq(int ctx)
{
  if (ctx < 0 || ctx >= MAX_CTX) return 0;
  return (int)lbvm.ctx[ctx].seq;
}

/* REGISTERS
   Both return 1 when the address belongs to the host side. */
int lbvm_host_write(unsigned addr, uint32_t data)
{
  struct lbvm_host *state = host();
  switch (addr) {
    case REG_CTRL:
      if (!(data & 2u)) state->grant_seen = 0;
      return 0;
    case REG_DESC0: state->desc[0] = data & 0xFF011F03u; return 1;
    case REG_DESC1: state->desc[1] = data; return 1;
    case REG_DESC2: state->desc[2] = data; return 1;
    case REG_DESC_PUSH: push(); return 1;
    default: return 0;
  }
}

int lbvm_host_predict(unsigned addr, uint32_t *data, int *known)
{
  struct lbvm_host *state = host();
  *known = 1;
  switch (addr) {
    case REG_GSTATUS:
      /* A structural load that started inside the grant holds it to its end,
         and while a load certainly runs nothing behind it can start. */
      if (state->load_active && !state->load_ending) {
        *known = !(lbvm.ctrl & 2u) || state->grant_seen;
        *data = (uint32_t)(lbvm_struct_granted_now() || state->load_hold) | 2u |
                ((uint32_t)state->waiting_count << 8) | ((uint32_t)(state->done_count - 1) << 16);
        return 1;
      }
      *known = state->settled && (!(lbvm.ctrl & 2u) || state->grant_seen);
      *data = (uint32_t)lbvm_struct_granted_now() | ((uint32_t)state->waiting_count << 8) |
              ((uint32_t)state->done_count << 16);
      return 1;
    case REG_IRQ_STATUS:
      if (state->settled) return 0;
      *known = 0;
      return 1;
    case REG_DMA_BEATS:
      *known = state->settled && state->dma_beats_known;
      *data = state->dma_beats;
      return 1;
    case REG_DESC0: *data = state->desc[0]; return 1;
    case REG_DESC1: *data = state->desc[1]; return 1;
    case REG_DESC2: *data = state->desc[2]; return 1;
    case REG_DESC_PUSH: *data = 0; return 1;
    case REG_DESC_DONE: *known = 0; return 1;
    default: return 0;
  }
}
