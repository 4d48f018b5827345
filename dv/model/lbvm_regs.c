#include <string.h>
#include "lbvm_internal.h"

struct lbvm_state lbvm;

/* BUILD AND RESET */
void lbvm_init(int num_ctx, int slot_words, int cs_words, int num_records, int has_relay, int has_heat,
               int has_corr)
{
  lbvm_ingest_reset();
  lbvm.num_ctx = num_ctx < 1 ? 1 : (num_ctx > MAX_CTX ? MAX_CTX : num_ctx);
  lbvm.slot_words = slot_words;
  lbvm.cs_words = cs_words;
  lbvm.num_records = num_records < 0 ? 0 : num_records;
  lbvm.has_relay = has_relay != 0;
  lbvm.has_heat = has_heat != 0;
  lbvm.has_corr = has_corr != 0;
  lbvm_tables_init();
  lbvm.violations = 0;
  lbvm.violation[0] = 0;
  lbvm_reset();
}

void lbvm_reset(void)
{
  lbvm_ingest_reset();
  lbvm_results_reset();
  lbvm_tables_clear_stage();
  lbvm.ctrl = 0;
  lbvm.alpha_beta = 0x0Cu;
  lbvm.irq_status = 0;
  lbvm.irq_enable = 0;
  lbvm.ingest_irq_known = 1;
  lbvm.graph_irq_known = 1;
  lbvm.relay = 0x114u;
  lbvm.pwl_shift = 0;
  lbvm.tbl_sel = 0;
  lbvm.tbl_entry = 0;
  lbvm.tbl_word = 0;
  lbvm.tbl_err = 0;
  lbvm.results = 0;
  lbvm.bad_packets = 0;
  lbvm.windows = 0;
  lbvm.iterations = 0;
  lbvm.legs = 0;
  lbvm.unconverged = 0;
  lbvm.osd = 0;
  memset(lbvm.osd_count, 0, sizeof(lbvm.osd_count));
  lbvm.read_bank = 0;
  lbvm.write_bank = 0;
  lbvm_host_reset();
  lbvm_parity_reset();
}

/* TABLE WINDOW */
static void table_data(uint32_t data)
{
  int table_id = (int)(lbvm.tbl_sel & 0x1Fu);
  int words = lbvm_table_words(table_id);

  if (words == 0 || lbvm.tbl_word >= (uint32_t)words) return;
  lbvm.write_bank = (int)((lbvm.tbl_sel >> 8) & 1u);
  if (lbvm_host_table_refused(table_id)) {
    lbvm_table_refuse(table_id);
    lbvm.irq_status |= IRQ_TABLE_REFUSED;
  } else if (!lbvm_table_write(table_id, lbvm.tbl_entry, lbvm.tbl_word, data)) {
    return;
  }
  if (lbvm.tbl_word + 1u >= (uint32_t)words) {
    lbvm.tbl_word = 0;
    lbvm.tbl_entry = (lbvm.tbl_entry + 1u) & 0xFFFFu;
  } else {
    lbvm.tbl_word++;
  }
}

/* WRITES */
static void irq_clear(uint32_t bits)
{
  bits &= IRQ_ALL;
  lbvm.irq_status &= ~bits;
  if (bits & IRQ_INGEST_ERROR) {
    if (lbvm.in.active) {
      lbvm.ingest_irq_known = 0;
      lbvm.in.irq_cleared = 1;
    } else {
      lbvm.ingest_irq_known = 1;
    }
  }
  if (bits & IRQ_GRAPH_ERROR) lbvm.graph_irq_known = !lbvm_pending_graph_errors();
  if (bits & IRQ_PARITY_ERROR) lbvm_parity_irq_cleared();
}

static void context_write(int ctx, unsigned offset, uint32_t data)
{
  struct lbvm_context *context = &lbvm.ctx[ctx];

  if (offset == CTX_CFG0) {
    lbvm_context_enable(ctx, data);
    return;
  }
  if (offset == CTX_CMD) {
    if (data & 1u) lbvm_context_abort(ctx);
    return;
  }
  if (context->enabled) return;
  switch (offset) {
    case CTX_CFG1: context->cfg1 = data & 0x00FF03FFu; break;
    case CTX_BUDGET: context->budget = data; break;
    case CTX_POSMAP0: context->posmap[0] = data; break;
    case CTX_POSMAP1: context->posmap[1] = data; break;
    case CTX_POSMAP2: context->posmap[2] = data & 0xFFu; break;
    default: break;
  }
}

static void reg_write(unsigned addr, unsigned data)
{
  if (lbvm_host_write(addr, data)) return;
  if (addr >= REG_CTX_BASE) {
    unsigned ctx = (addr - REG_CTX_BASE) / REG_CTX_STRIDE;
    if (ctx < (unsigned)lbvm.num_ctx) context_write((int)ctx, (addr - REG_CTX_BASE) % REG_CTX_STRIDE, data);
    return;
  }
  switch (addr) {
    case REG_CTRL: lbvm.ctrl = data & 3u; break;
    case REG_ALPHA_BETA: lbvm.alpha_beta = data & 0xF1Fu; break;
    case REG_IRQ_STATUS: irq_clear(data); break;
    case REG_IRQ_ENABLE: lbvm.irq_enable = data & IRQ_ALL; break;
    case REG_RELAY: lbvm.relay = data & 0x177u; break;
    case REG_PWL_SHIFT: lbvm.pwl_shift = data & 0xFu; break;
    case REG_OSD: lbvm.osd = data & 3u; break;
    case REG_TBL_SEL: lbvm.tbl_sel = data & 0x11Fu; break;
    case REG_TBL_ENTRY: lbvm.tbl_entry = data & 0xFFFFu; break;
    case REG_TBL_WORD: lbvm.tbl_word = data & 0x7Fu; break;
    case REG_TBL_DATA: table_data(data); break;
    case REG_TBL_ERR:
      lbvm.tbl_err = 0;
      lbvm_parity_err_cleared();
      break;
    default: break;
  }
}

void lbvm_reg_write(unsigned addr, unsigned data)
{
  reg_write(addr & 0xFFFCu, data);
  lbvm_host_watch();
}

/* READ PREDICTION */
static int outstanding_all(void)
{
  return lbvm_outstanding(-1);
}

static int context_predict(int ctx, unsigned offset, uint32_t *data)
{
  const struct lbvm_context *context = &lbvm.ctx[ctx];

  switch (offset) {
    case CTX_CFG0: *data = context->cfg0; return 1;
    case CTX_CFG1: *data = context->cfg1; return 1;
    case CTX_BUDGET: *data = context->budget; return 1;
    case CTX_POSMAP0: *data = context->posmap[0]; return 1;
    case CTX_POSMAP1: *data = context->posmap[1]; return 1;
    case CTX_POSMAP2: *data = context->posmap[2]; return 1;
    case CTX_CMD: return 0;
    case CTX_STATUS:
      if (lbvm.in.active) return 0;
      *data = (uint32_t)context->open | ((uint32_t)context->config_error << 1) |
              ((uint32_t)context->last_error << 2) | ((context->open ? context->expected_round : 0u) << 16);
      return 1;
    case CTX_SEQ:
      /* The block forms a window only once the carry before it is applied,
         so the sequence number is exact only with nothing outstanding. */
      if (lbvm.in.active || lbvm_outstanding(ctx) != 0) return 0;
      *data = (context->seq & 0xFFFFu) | ((context->exp_tag & 0xFu) << 16);
      return 1;
    case CTX_TBLBANK:
      if (lbvm_swap_may_run(ctx, NULL)) return 0;
      *data = (uint32_t)context->tbl_bank;
      return 1;
    default: *data = 0; return 1;
  }
}

int lbvm_reg_predict(unsigned addr, unsigned *data)
{
  uint32_t value = 0;
  int known = 1;

  addr &= 0xFFFCu;
  if (lbvm_host_predict(addr, &value, &known)) {
    if (known) *data = value;
    return known;
  }
  if (addr >= REG_CTX_BASE) {
    unsigned ctx = (addr - REG_CTX_BASE) / REG_CTX_STRIDE;
    if (ctx >= (unsigned)lbvm.num_ctx) {
      *data = 0;
      return 1;
    }
    known = context_predict((int)ctx, (addr - REG_CTX_BASE) % REG_CTX_STRIDE, &value);
    if (known) *data = value;
    return known;
  }

  switch (addr) {
    case REG_ID: value = ID_VALUE; break;
    case REG_BUILD:
      value = (uint32_t)lbvm.has_relay | ((uint32_t)lbvm.has_heat << 1) | ((uint32_t)lbvm.has_corr << 2) |
              8u | ((uint32_t)(lbvm.num_ctx - 1) << 4) | (((uint32_t)lbvm.slot_words & 0xFFFFu) << 8);
      break;
    case REG_VERSION: value = VERSION_VALUE; break;
    case REG_CTRL: value = lbvm.ctrl; break;
    case REG_ALPHA_BETA: value = lbvm.alpha_beta; break;
    case REG_IRQ_STATUS:
      if (lbvm.in.active || !lbvm.ingest_irq_known || !lbvm.graph_irq_known || lbvm_pending_graph_errors() ||
          !lbvm_parity_irq_known())
        known = 0;
      value = lbvm.irq_status;
      break;
    case REG_IRQ_ENABLE: value = lbvm.irq_enable; break;
    case REG_RELAY: value = lbvm.relay; break;
    case REG_PWL_SHIFT: value = lbvm.pwl_shift; break;
    case REG_OSD: value = lbvm.osd; break;
    case REG_TBL_SEL: value = lbvm.tbl_sel; break;
    case REG_TBL_ENTRY: value = lbvm.tbl_entry; break;
    case REG_TBL_WORD: value = lbvm.tbl_word; break;
    case REG_TBL_DATA: known = 0; break;
    case REG_TBL_ERR: known = lbvm_parity_err_predict(&value); break;
    case REG_RESULTS:
      known = lbvm.rx_beats == 0;
      value = lbvm.results;
      break;
    case REG_BAD_PACKETS:
      known = !lbvm.in.active;
      value = lbvm.bad_packets;
      break;
    case REG_DECODE_CYCLES:
    case REG_RECORDS:
    case REG_EDGES:
    case REG_STALLS:
    case REG_IDLE_PRIOR:
    case REG_IDLE_INGEST:
    case REG_IDLE_CARRY:
    case REG_FIRST_PRIOR:
    case REG_OSD_CYCLES: known = 0; break;
    case REG_WINDOWS:
      known = outstanding_all() == 0;
      value = lbvm.windows;
      break;
    case REG_ITERATIONS:
      known = outstanding_all() == 0;
      value = lbvm.iterations;
      break;
    case REG_LEGS:
      known = outstanding_all() == 0;
      value = lbvm.legs;
      break;
    case REG_UNCONVERGED:
      known = outstanding_all() == 0;
      value = lbvm.unconverged;
      break;
    case REG_OSD_WINDOWS:
    case REG_OSD_SOLVED:
    case REG_OSD_OVERFLOW:
    case REG_OSD_FAILED:
      known = outstanding_all() == 0;
      value = lbvm.osd_count[(addr - REG_OSD_WINDOWS) / 4];
      break;
    default: value = 0; break;
  }
  if (known) *data = value;
  return known;
}
