/* Built only as a program, because the testbench compiles every C file here. */
#ifdef LBVM_MAIN
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "lbvm_internal.h"

static int passed;
static int failed;

static void check(int condition, const char *name)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static void check_value(long got, long expected, const char *name)
{
  if (got == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got %ld, expected %ld\n", name, got, expected);
  }
}

/* ARITHMETIC */
static void test_numbers(void)
{
  check_value(lbvm_sat8(200), 127, "sat8 high");
  check_value(lbvm_sat8(-128), -127, "sat8 low is symmetric");
  check_value(lbvm_sat8(-127), -127, "sat8 at bound");
  check_value(lbvm_sat10(600), 511, "sat10 high");
  check_value(lbvm_sat10(-512), -511, "sat10 low is symmetric");
  check_value(lbvm_llr8(0x80), -127, "table LLR -128 reads as -127");
  check_value(lbvm_llr8(0x81), -127, "table LLR -127");
  check_value(lbvm_llr8(0x7F), 127, "table LLR 127");
  check_value(lbvm_signed(0x20, 6), -32, "gamma -32");
  check_value(lbvm_signed(0x1F, 6), 31, "gamma 31");
  check_value(lbvm_floor_shift(-5, 5), -1, "floor(-5/32)");
  check_value(lbvm_floor_shift(-32, 5), -1, "floor(-32/32)");
  check_value(lbvm_floor_shift(-33, 5), -2, "floor(-33/32)");
  check_value(lbvm_floor_shift(31, 5), 0, "floor(31/32)");
}

static void test_norm(void)
{
  check_value(lbvm_norm(10, 12, 0), 7, "norm 0.75 x 10");
  check_value(lbvm_norm(127, 31, 0), 127, "norm clamps at 127");
  check_value(lbvm_norm(5, 12, 4), 0, "norm offset floors at 0");
  check_value(lbvm_norm(127, 16, 15), 112, "norm alpha 1, beta 15");
  check_value(lbvm_norm(127, 0, 0), 0, "norm alpha 0");
  check_value(lbvm_norm(0, 31, 0), 0, "norm of 0");
  check_value(lbvm_norm(3, 31, 0), 5, "norm rounds down");
}

static void test_boxplus(void)
{
  check_value(lbvm_corr(0), 5, "corr 0");
  check_value(lbvm_corr(3), 5, "corr 3");
  check_value(lbvm_corr(4), 3, "corr 4");
  check_value(lbvm_corr(8), 2, "corr 8");
  check_value(lbvm_corr(12), 1, "corr 12");
  check_value(lbvm_corr(16), 1, "corr 16");
  check_value(lbvm_corr(20), 0, "corr 20");
  check_value(lbvm_corr(254), 0, "corr 254");
  check_value(lbvm_boxplus(40, 40), 35, "boxplus 40 40");
  check_value(lbvm_boxplus(-40, 40), -35, "boxplus -40 40 (magnitudes in the correction)");
  check_value(lbvm_boxplus(0, 50), 0, "boxplus 0 50");
  check_value(lbvm_boxplus(-50, 0), 0, "boxplus -50 0 (zero counts as positive)");
  check_value(lbvm_boxplus(127, 127), 122, "boxplus 127 127");
  check_value(lbvm_boxplus(-127, -127), 122, "boxplus -127 -127");
  check_value(lbvm_boxplus(10, 3), 1, "boxplus 10 3");
  check_value(lbvm_boxplus(2, 2), 0, "boxplus 2 2");
  check_value(lbvm_boxplus(5, -100), -5, "boxplus 5 -100");
  check_value(lbvm_boxplus(20, 24), 17, "boxplus 20 24");
  check(fabs(lbvm_boxplus_exact(40, 40) - 34.4553) < 0.01, "exact boxplus 40 40");
  check(fabs(lbvm_boxplus_exact(-40, 40) + 34.4553) < 0.01, "exact boxplus -40 40");
}

/* BENES */
static void set_switch(uint8_t *control, int log2_ports, int stage, int index)
{
  control[stage * (1 << (log2_ports - 1)) + index] = 1;
}

/* Looping router, independent of the emulator: sets the switches that carry
   input i to output target[i]. */
static void loop_route(uint8_t *control, int log2_ports, int depth, int network, const int *target)
{
  int switches = 1 << (log2_ports - 1);
  int size = 1 << (log2_ports - depth);
  int per_network = switches >> depth;
  int first = depth;
  int last = 2 * log2_ports - 2 - depth;
  int *inverse = (int *)malloc(sizeof(int) * (size_t)size);
  int *in_set = (int *)calloc((size_t)size / 2, sizeof(int));
  int *in_cross = (int *)calloc((size_t)size / 2, sizeof(int));
  int *out_cross = (int *)calloc((size_t)size / 2, sizeof(int));
  int *upper = (int *)malloc(sizeof(int) * (size_t)size / 2);
  int *lower = (int *)malloc(sizeof(int) * (size_t)size / 2);
  int start;
  int index;

  if (size == 2) {
    control[(log2_ports - 1) * switches + network] = (uint8_t)(target[0] != 0);
    free(inverse);
    free(in_set);
    free(in_cross);
    free(out_cross);
    free(upper);
    free(lower);
    return;
  }
  for (index = 0; index < size; index++) inverse[target[index]] = index;

  for (start = 0; start < size / 2; start++) {
    int input;
    if (in_set[start]) continue;
    in_set[start] = 1;
    in_cross[start] = 0;
    input = 2 * start;
    for (;;) {
      int output = target[input];
      int partner_output = output ^ 1;
      int partner_input;
      out_cross[output / 2] = output & 1;
      partner_input = inverse[partner_output];
      if (in_set[partner_input / 2]) break;
      in_set[partner_input / 2] = 1;
      in_cross[partner_input / 2] = (partner_input & 1) ^ 1;
      input = partner_input ^ 1;
    }
  }

  for (index = 0; index < size / 2; index++) {
    int to_upper = 2 * index + in_cross[index];
    int to_lower = 2 * index + 1 - in_cross[index];
    upper[index] = target[to_upper] / 2;
    lower[index] = target[to_lower] / 2;
    control[first * switches + network * per_network + index] = (uint8_t)in_cross[index];
    control[last * switches + network * per_network + index] = (uint8_t)out_cross[index];
  }
  loop_route(control, log2_ports, depth + 1, 2 * network, upper);
  loop_route(control, log2_ports, depth + 1, 2 * network + 1, lower);

  free(inverse);
  free(in_set);
  free(in_cross);
  free(out_cross);
  free(upper);
  free(lower);
}

static unsigned long random_state = 12345;

static int random_below(int bound)
{
  random_state = random_state * 6364136223846793005UL + 1442695040888963407UL;
  return (int)((random_state >> 33) % (unsigned long)bound);
}

static void test_benes(void)
{
  uint8_t control[BENES_STAGES * BENES_SWITCHES];
  uint8_t lane_bank[NUM_BANKS];
  int target[NUM_BANKS];
  int trial;
  int port;
  int ok;

  memset(control, 0, sizeof(control));
  lbvm_benes_lanes(control, lane_bank);
  for (ok = 1, port = 0; port < NUM_BANKS; port++) ok &= lane_bank[port] == port;
  check(ok, "benes straight is the identity");

  set_switch(control, 7, 0, 0);
  lbvm_benes_lanes(control, lane_bank);
  check(lane_bank[0] == 1 && lane_bank[1] == 0 && lane_bank[2] == 2, "benes first stage switch 0 swaps banks 0 and 1");

  memset(control, 0, sizeof(control));
  set_switch(control, 7, 6, 0);
  lbvm_benes_lanes(control, lane_bank);
  check(lane_bank[0] == 64 && lane_bank[64] == 0 && lane_bank[1] == 1, "benes middle switch 0 swaps banks 0 and 64");

  memset(control, 0, sizeof(control));
  set_switch(control, 7, 12, 5);
  lbvm_benes_lanes(control, lane_bank);
  check(lane_bank[10] == 11 && lane_bank[11] == 10, "benes last stage switch 5 swaps lanes 10 and 11");

  for (trial = 0; trial < 200; trial++) {
    for (port = 0; port < NUM_BANKS; port++) target[port] = port;
    if (trial == 1) {
      for (port = 0; port < NUM_BANKS; port++) target[port] = NUM_BANKS - 1 - port;
    } else if (trial > 1) {
      for (port = NUM_BANKS - 1; port > 0; port--) {
        int other = random_below(port + 1);
        int swap = target[port];
        target[port] = target[other];
        target[other] = swap;
      }
    }
    memset(control, 0, sizeof(control));
    loop_route(control, 7, 0, 0, target);
    lbvm_benes_lanes(control, lane_bank);
    for (ok = 1, port = 0; port < NUM_BANKS; port++) ok &= lane_bank[target[port]] == port;
    if (!ok) break;
  }
  check(trial == 200, "benes emulation matches 200 routed permutations");

  {
    /* Every setting of the 8-port network (5 stages of 4 switches) */
    static uint8_t seen[40320];
    uint8_t small[5 * 4];
    long setting;
    int distinct = 0;
    memset(seen, 0, sizeof(seen));
    for (setting = 0; setting < (1L << 20); setting++) {
      int output[8];
      int code = 0;
      int used = 0;
      int bit;
      for (bit = 0; bit < 20; bit++) small[bit] = (uint8_t)((setting >> bit) & 1);
      for (port = 0; port < 8; port++) output[port] = lbvm_benes_route(small, 3, port);
      for (port = 0; port < 8; port++) {
        int smaller = 0;
        int later;
        used |= 1 << output[port];
        for (later = port + 1; later < 8; later++) smaller += output[later] < output[port];
        code = code * (8 - port) + smaller;
      }
      if (used != 0xFF) break;
      if (!seen[code]) distinct++;
      seen[code] = 1;
    }
    check(setting == (1L << 20) && distinct == 40320, "8-port network reaches all 40320 permutations");
  }
}

/* HOST HELPERS */
static void table_entry(int table_id, int entry, const uint32_t *words, int count)
{
  int word;
  lbvm_reg_write(REG_TBL_SEL, (unsigned)table_id);
  lbvm_reg_write(REG_TBL_ENTRY, (unsigned)entry);
  lbvm_reg_write(REG_TBL_WORD, 0);
  for (word = 0; word < count; word++) lbvm_reg_write(REG_TBL_DATA, words[word]);
}

static void set_bits(uint32_t *words, int low, int width, uint32_t value)
{
  int bit;
  for (bit = 0; bit < width; bit++) {
    int at = low + bit;
    if ((value >> bit) & 1u)
      words[at >> 5] |= 1u << (at & 31);
    else
      words[at >> 5] &= ~(1u << (at & 31));
  }
}

static unsigned ctx_reg(int ctx, unsigned offset)
{
  return REG_CTX_BASE + REG_CTX_STRIDE * (unsigned)ctx + offset;
}

static unsigned predict(unsigned addr, int *known)
{
  unsigned data = 0xDEADBEEFu;
  *known = lbvm_reg_predict(addr, &data);
  return data;
}

static void expect_register(unsigned addr, unsigned expected, const char *name)
{
  int known;
  unsigned value = predict(addr, &known);
  check(known && value == expected, name);
}

static void expect_open(unsigned addr, const char *name)
{
  int known;
  predict(addr, &known);
  check(!known, name);
}

static void send_round(int ctx, int first, int final, unsigned round, uint64_t measurement)
{
  lbvm_beat((unsigned long long)ctx | ((unsigned long long)first << 3) | ((unsigned long long)final << 4) |
                ((unsigned long long)round << 16),
            0);
  lbvm_beat(measurement, 1);
}

static int receive(const uint64_t *beats, int count, char *message)
{
  int beat;
  for (beat = 0; beat < count; beat++) lbvm_res_beat(beats[beat], beat == count - 1);
  return lbvm_res_check(message);
}

static uint64_t header(int ctx, int converged, int truncated, int aborted, int iterations, int legs, int exp_last,
                       int commit, unsigned first_round, unsigned seq)
{
  return (uint64_t)ctx | ((uint64_t)converged << 3) | ((uint64_t)truncated << 4) | ((uint64_t)aborted << 5) |
         ((uint64_t)iterations << 8) | ((uint64_t)legs << 16) | ((uint64_t)exp_last << 19) |
         ((uint64_t)commit << 20) | ((uint64_t)first_round << 32) | ((uint64_t)seq << 48);
}

/* Result of a converged one-round window of the tiny graph: two iterations,
   one leg, column 1 set and observable 5 flipped */
static int receive_column_one(int exp_last, unsigned first_round, unsigned seq, uint64_t correction, char *message)
{
  uint64_t expected[4];
  expected[0] = header(0, 1, 0, 0, 2, 1, exp_last, 1, first_round, seq);
  expected[1] = (uint64_t)1 << 5;
  expected[2] = correction;
  expected[3] = 0;
  return receive(expected, 4, message);
}

/* TINY GRAPH
   Three columns (banks 0 to 2 of one word) and two rows: row 0 on columns 0
   and 1 (detector 0), row 1 on columns 1 and 2 (detector 1). Each row is a
   one-record group on processor 0. Priors are +20, +10 and +20. Column 1
   flips observable 5 and, through its boundary list, detector 0 of the next
   round and detector 1 of the round after. */
static void load_tiny_graph(int gamma)
{
  uint32_t record[GRAPH_REC_WORDS];
  uint32_t words[33];
  int row;
  int bank;

  for (row = 0; row < 2; row++) {
    memset(record, 0, sizeof(record));
    for (bank = row; bank < row + 2; bank++) set_bits(record, 11 * bank + 10, 1, 1);
    set_bits(record, 2240 + 0, 9, (uint32_t)row);
    set_bits(record, 2240 + 9, 9, (uint32_t)row);
    set_bits(record, 2240 + 18, 1, 1);
    set_bits(record, 2240 + 19, 1, 1);
    set_bits(record, 2240 + 20, 1, 1);
    set_bits(record, 2584, 1, 1);
    table_entry(TBL_GRAPH, row, record, GRAPH_REC_WORDS);
  }

  words[0] = 0u | (2u << 10) | (1u << 20) | (2u << 28);
  words[1] = 2u << 8;
  table_entry(TBL_TMPL_DIR, 0, words, 2);

  words[1] = 0;
  words[0] = (1u << 8) | 20u;
  table_entry(TBL_MECH, 0, words, 2);
  words[0] = (1u << 8) | 10u;
  table_entry(TBL_MECH, 1, words, 2);
  words[0] = (1u << 8) | 20u;
  table_entry(TBL_MECH, 2, words, 2);

  words[0] = 0u | (1u << 12) | (0u << 16) | (2u << 28);
  table_entry(TBL_COL_CMT, 1, words, 1);
  words[0] = 5;
  table_entry(TBL_OBS, 0, words, 1);
  words[0] = 0u | (1u << 9);
  table_entry(TBL_BND, 0, words, 1);
  words[0] = 1u | (2u << 9);
  table_entry(TBL_BND, 1, words, 1);

  for (bank = 0; bank < 32; bank++) {
    uint32_t g = (uint32_t)gamma & 0x3Fu;
    words[bank] = g | (g << 8) | (g << 16) | (g << 24);
  }
  words[32] = 5;
  table_entry(TBL_LEG, 0, words, 33);
}

/* The small block with the tiny graph loaded */
static void init_tiny(int has_corr)
{
  lbvm_init(4, 24, 64, 128, 1, 1, has_corr);
  load_tiny_graph(0);
}

static void enable_ctx(int ctx, int rounds, int commit, int dets, int limit)
{
  lbvm_reg_write(ctx_reg(ctx, CTX_CFG1), (unsigned)dets | ((unsigned)limit << 16));
  lbvm_reg_write(ctx_reg(ctx, CTX_CFG0),
                 1u | ((unsigned)rounds << 8) | ((unsigned)commit << 16) | (2u << 24));
}

static void test_tiny_decode(void)
{
  char message[256];

  init_tiny(1);
  lbvm_reg_write(REG_CTRL, 1);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  check_value(lbvm_outstanding(0), 1, "tiny: one window formed");

  check_value(receive_column_one(1, 0, 0, 0x2, message), 0, "tiny: converged in two iterations on column 1");
  if (message[0]) printf("  %s\n", message);
  check_value(lbvm_outstanding(-1), 0, "tiny: nothing outstanding");
  check_value(lbvm_violations(message), 0, "tiny: no invariant violation");

  expect_register(REG_WINDOWS, 1, "tiny: WINDOWS");
  expect_register(REG_ITERATIONS, 2, "tiny: ITERATIONS");
  expect_register(REG_RESULTS, 1, "tiny: RESULTS");
  expect_register(ctx_reg(0, CTX_SEQ), (1u | (1u << 16)), "tiny: SEQ after one window of experiment 1");
  expect_register(ctx_reg(0, CTX_STATUS), 0, "tiny: STATUS closed after the final round");

  /* the block's reset keeps the tables */
  lbvm_reset();
  lbvm_reg_write(REG_CTRL, 1);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  check_value(receive_column_one(1, 0, 0, 0x2, message), 0, "tiny: same result after reset");

  /* a wrong correction vector is a mismatch and breaks H e = s */
  send_round(0, 1, 1, 0, 0x3);
  check_value(receive_column_one(1, 0, 1, 0x4, message), 1, "tiny: wrong correction vector is a mismatch");
  check(lbvm_violations(message) > 0, "tiny: wrong correction vector violates H e = s");
}

static void test_memory_term(void)
{
  struct lbvm_window *window = (struct lbvm_window *)calloc(1, sizeof(struct lbvm_window));
  struct lbvm_context *context = &lbvm.ctx[0];
  struct lbvm_legs legs;
  struct lbvm_engine engine;
  int satisfied;
  int flipped;

  lbvm_init(4, 24, 64, 128, 1, 1, 1);
  load_tiny_graph(16);
  context->cfg0 = (1u << 8) | (1u << 16) | (2u << 24);
  context->cfg1 = 2u | (5u << 16);
  window->rounds = 1;
  window->commit = 1;
  window->dets = 2;
  window->exp_first = 1;
  window->exp_last = 1;
  window->syn[0][0] = 3;
  lbvm_graph_build(&window->graph, context, window);
  check_value(window->graph.num_groups, 2, "memory term: two groups");
  lbvm_legs_sample(&legs, context);
  lbvm_engine_fixed(&engine, window, &legs);
  engine.load(engine.state);
  engine.use_gamma(engine.state, legs.gamma[0]);

  engine.row(engine.state, &window->graph.row[0], 1, 1, &satisfied, &flipped);
  check(!satisfied && flipped, "memory term: iteration 1 row 0");
  engine.row(engine.state, &window->graph.row[1], 1, 1, &satisfied, &flipped);
  check(satisfied && !flipped, "memory term: iteration 1 row 1");
  check(engine.posterior(engine.state, 0) == 13 && engine.posterior(engine.state, 1) == -20 &&
            engine.posterior(engine.state, 2) == 23,
        "memory term: posteriors after iteration 1");

  engine.row(engine.state, &window->graph.row[0], 0, 2, &satisfied, &flipped);
  check(engine.posterior(engine.state, 0) == 37 && engine.posterior(engine.state, 1) == -34,
        "memory term: gamma 0.5 at the first reads of iteration 2");
  engine.row(engine.state, &window->graph.row[1], 0, 2, &satisfied, &flipped);
  check(engine.posterior(engine.state, 1) == -42 && engine.posterior(engine.state, 2) == 45,
        "memory term: second read of column 1 in iteration 2 uses P");

  engine.release(engine.state);
  lbvm_window_free(window);
}

/* INGEST, WINDOWS AND CARRIES */
static void test_carry(void)
{
  char message[256];

  init_tiny(1);
  lbvm_reg_write(REG_CTRL, 1);
  enable_ctx(0, 1, 1, 2, 5);

  send_round(0, 1, 0, 0, 0x3);
  check_value(receive_column_one(0, 0, 0, 0x2, message), 0, "carry: first window corrects column 1");

  /* round 1 has raw detector 1 only; the carry adds detector 0 */
  send_round(0, 0, 1, 1, 0x1);
  check_value(lbvm.ctx[0].head ? (long)lbvm.ctx[0].head->raw[0][0] : -1, 2, "carry: raw detectors of round 1");
  check_value(lbvm.ctx[0].head ? (long)lbvm.ctx[0].head->syn[0][0] : -1, 3, "carry: toggles detector 0 of round 1");
  check_value(receive_column_one(1, 1, 1, 0x2, message), 0, "carry: second window corrects column 1 again");
  if (message[0]) printf("  %s\n", message);
  check_value(lbvm_violations(message), 0, "carry: invariant holds with received corrections");

  /* a received correction that drops column 1 breaks H e = s in its own
     window and, through the missing carry, the invariant in the next */
  init_tiny(1);
  lbvm_reg_write(REG_CTRL, 1);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 0, 0, 0x3);
  send_round(0, 0, 1, 1, 0x1);
  check_value(receive_column_one(0, 0, 0, 0x1, message), 1, "carry: wrong correction is a mismatch");
  check_value(lbvm_violations(message), 1, "carry: wrong correction breaks H e = s");
  check_value(receive_column_one(1, 1, 1, 0x2, message), 0, "carry: next window matches the model");
  check_value(lbvm_violations(message), 2, "carry: received carries no longer reproduce the detectors");

  /* carry that arrives before its round: W = 2, C = 1 puts a toggle on a
     round that is not yet written */
  init_tiny(0);
  enable_ctx(0, 2, 1, 2, 5);
  send_round(0, 1, 0, 0, 0x3);
  send_round(0, 0, 0, 1, 0x3);
  check_value(lbvm_outstanding(0), 1, "carry: window of rounds 0 and 1 formed");
  send_round(0, 0, 1, 2, 0x3);
  check_value(lbvm_outstanding(0), 2, "carry: last window of rounds 1 and 2 formed");
  check(lbvm.ctx[0].tail->start == 1 && lbvm.ctx[0].tail->rounds == 2 && lbvm.ctx[0].tail->commit == 2,
        "carry: last window commits both of its rounds");
  check(lbvm.ctx[0].tail->syn[0][0] == 1 && lbvm.ctx[0].tail->syn[1][0] == 2,
        "carry: toggles applied to a present round and to a round written later");
}

static void test_bad_packets(void)
{
  char message[256];
  int known;
  unsigned value;
  uint64_t expected[2];

  init_tiny(0);
  lbvm_reg_write(REG_RELAY, 0x014);
  enable_ctx(0, 2, 1, 2, 5);

  /* disabled context */
  send_round(1, 1, 0, 0, 0);
  expect_register(REG_BAD_PACKETS, 1, "bad: disabled context counted");
  expect_register(ctx_reg(1, CTX_STATUS), (1u << 2), "bad: disabled context cause 1");
  expect_register(REG_IRQ_STATUS, IRQ_INGEST_ERROR, "bad: ingest_error raised");
  lbvm_reg_write(REG_IRQ_STATUS, IRQ_INGEST_ERROR);
  expect_register(REG_IRQ_STATUS, 0, "bad: ingest_error cleared");

  /* closed context without first_round */
  send_round(0, 0, 0, 0, 0);
  expect_register(ctx_reg(0, CTX_STATUS), (2u << 2), "bad: closed context cause 2");

  /* first round not 0 */
  send_round(0, 1, 0, 4, 0);
  check_value(lbvm.bad_packets, 3, "bad: first round 4 refused");

  /* open, then a round out of sequence truncates one round */
  send_round(0, 1, 0, 0, 0x1);
  expect_register(ctx_reg(0, CTX_STATUS), (1u | (2u << 2) | (1u << 16)), "bad: open after round 0");
  send_round(0, 0, 0, 2, 0x1);
  check_value(lbvm_outstanding(0), 1, "bad: sequence error truncates");
  check(lbvm.ctx[0].head->truncated && lbvm.ctx[0].head->exp_last && lbvm.ctx[0].head->rounds == 1,
        "bad: truncated window of one round");
  expect_register(ctx_reg(0, CTX_STATUS), (2u << 2), "bad: closed after truncation");

  /* wrong length: tlast early on the header, then missing on the payload */
  send_round(0, 1, 0, 0, 0x1);
  lbvm_beat(1u << 16, 1);
  check_value(lbvm_outstanding(0), 2, "bad: early tlast truncates");
  expect_register(ctx_reg(0, CTX_STATUS), (3u << 2), "bad: early tlast cause 3");
  send_round(0, 1, 0, 0, 0x1);
  lbvm_beat(1u << 16, 0);
  lbvm_beat(0, 0);
  expect_open(REG_BAD_PACKETS, "bad: counter not predicted mid-packet");
  lbvm_beat(0, 0);
  lbvm_beat(0, 1);
  value = predict(ctx_reg(0, CTX_STATUS), &known);
  check(known && value == (3u << 2) && lbvm_outstanding(0) == 3, "bad: missing tlast cause 3");

  /* first_round mid-experiment */
  send_round(0, 1, 0, 0, 0x1);
  send_round(0, 1, 0, 0, 0x1);
  value = predict(ctx_reg(0, CTX_STATUS), &known);
  check(known && value == (4u << 2) && lbvm_outstanding(0) == 4, "bad: first_round on an open context cause 4");

  expect_register(REG_BAD_PACKETS, 7, "bad: seven packets dropped");
  expect_open(ctx_reg(0, CTX_SEQ), "bad: SEQ not predicted while results are outstanding");

  /* the truncated windows come back flagged */
  expected[0] = header(0, 0, 1, 0, 5, 1, 1, 1, 0, 0);
  expected[1] = 0;
  check_value(receive(expected, 2, message), 0, "bad: truncated one-round window result");
  if (message[0]) printf("  %s\n", message);
}

static void test_abort(void)
{
  char message[256];
  uint64_t normal[2];
  uint64_t aborted[2];
  struct lbvm_window *window;
  int known;

  init_tiny(0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 0, 0, 0x3);
  send_round(0, 0, 0, 1, 0x3);
  send_round(0, 0, 0, 2, 0x3);
  check_value(lbvm_outstanding(0), 3, "abort: three windows formed");
  lbvm_reg_write(ctx_reg(0, CTX_CMD), 1);
  check(!lbvm.ctx[0].open, "abort: context closed");

  window = lbvm.ctx[0].head;
  lbvm_result_beats(window, 0, 0, normal);
  check_value(receive(normal, 2, message), 0, "abort: first window may finish normally");
  window = lbvm.ctx[0].head;
  lbvm_result_beats(window, 1, 0, aborted);
  check_value(receive(aborted, 2, message), 0, "abort: second window may be aborted");
  check_value(lbvm.windows, 1, "abort: WINDOWS counts decoded windows only");
  window = lbvm.ctx[0].head;
  lbvm_result_beats(window, 0, 0, normal);
  check_value(receive(normal, 2, message), 1, "abort: third window must then be aborted");
  check_value(lbvm_outstanding(-1), 0, "abort: all results taken");
  predict(REG_WINDOWS, &known);
  check(known, "abort: WINDOWS predicted with nothing outstanding");

  /* the context takes a new experiment after the abort */
  send_round(0, 1, 1, 0, 0x3);
  check_value(lbvm_outstanding(0), 1, "abort: new experiment accepted");
  check_value(lbvm.ctx[0].head->abort_epoch, 0, "abort: new window is not abortable");
}

/* A round beat taken in the cycle of a closing write goes ahead of it, so a
   tlast there forms a window that the write then aborts. */
static void test_abort_tlast(void)
{
  char message[256];
  uint64_t beats[2];
  int window;

  init_tiny(0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 0, 0, 0x3);
  send_round(0, 0, 0, 1, 0x3);
  send_round(0, 0, 0, 2, 0x3);
  lbvm_reg_write(ctx_reg(0, CTX_CMD), 1);
  check_value(lbvm_outstanding(0), 3, "abort tlast: three windows formed, the last at the abort");
  check_value(lbvm.bad_packets, 0, "abort tlast: no bad packet");
  for (window = 0; window < 2; window++) {
    lbvm_result_beats(lbvm.ctx[0].head, 0, 0, beats);
    check_value(receive(beats, 2, message), 0, "abort tlast: windows before the last may finish normally");
  }
  check(lbvm.ctx[0].head->abort_epoch != 0, "abort tlast: the window formed at the abort is flagged by it");
  lbvm_result_beats(lbvm.ctx[0].head, 1, 0, beats);
  check_value(receive(beats, 2, message), 0, "abort tlast: the window formed at the abort comes back aborted");
  check_value(lbvm_outstanding(-1), 0, "abort tlast: all results taken");

  /* a tlast after the write drops its round */
  init_tiny(0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 0, 0, 0x3);
  lbvm_beat((1ull << 16), 0);
  lbvm_reg_write(ctx_reg(0, CTX_CMD), 1);
  lbvm_beat(0x3, 1);
  check_value(lbvm_outstanding(0), 1, "abort tlast: a round still received at the abort forms no window");
  check_value(lbvm.bad_packets, 0, "abort tlast: the dropped round is no bad packet");

  /* enable clear takes the same order */
  init_tiny(0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 0, 0, 0x3);
  send_round(0, 0, 0, 1, 0x3);
  lbvm_reg_write(ctx_reg(0, CTX_CFG0), 0);
  check_value(lbvm_outstanding(0), 2, "enable clear tlast: two windows formed");
  for (window = 0; window < 2; window++) {
    lbvm_result_beats(lbvm.ctx[0].head, 1, 0, beats);
    check_value(receive(beats, 2, message), 0, "enable clear tlast: windows aborted");
  }
  check_value(lbvm_outstanding(-1), 0, "enable clear tlast: all results taken");
}

static void test_registers(void)
{
  int known;
  unsigned value;

  lbvm_init(4, 24, 64, 128, 1, 0, 1);
  expect_register(REG_ID, ID_VALUE, "regs: ID");
  expect_register(REG_BUILD, (1u | 4u | 8u | (3u << 4) | (24u << 8)), "regs: BUILD with the post-processor");
  lbvm_reg_write(REG_VERSION, 0);
  expect_register(REG_VERSION, 0x00010100u, "regs: VERSION reads release 1.1.0 and ignores writes");
  expect_register(REG_ALPHA_BETA, 0x0C, "regs: ALPHA_BETA reset");
  expect_register(REG_RELAY, 0x114, "regs: RELAY reset");
  expect_open(REG_STALLS, "regs: STALLS not predicted");
  expect_register(0x3F0, 0, "regs: unlisted address reads zero");

  /* refused enable */
  lbvm_reg_write(ctx_reg(2, CTX_CFG1), 2u | (5u << 16));
  lbvm_reg_write(ctx_reg(2, CTX_CFG0), 1u | (4u << 8) | (5u << 16) | (2u << 24));
  expect_register(ctx_reg(2, CTX_CFG0), ((4u << 8) | (5u << 16) | (2u << 24)), "regs: C > W refused, fields kept");
  expect_register(ctx_reg(2, CTX_STATUS), 2u, "regs: config_error");
  expect_register(REG_IRQ_STATUS, IRQ_CONFIG_REFUSED, "regs: config_refused");
  lbvm_reg_write(ctx_reg(2, CTX_CFG0), 1u | (4u << 8) | (4u << 16) | (3u << 24));
  expect_register(ctx_reg(2, CTX_STATUS), 0, "regs: accepted enable clears config_error");
  lbvm_reg_write(ctx_reg(2, CTX_CFG1), 7u);
  expect_register(ctx_reg(2, CTX_CFG1), (2u | (5u << 16)), "regs: CFG1 ignored while enabled");
  lbvm_reg_write(ctx_reg(2, CTX_CFG0), 0);
  expect_register(ctx_reg(2, CTX_CFG0), ((4u << 8) | (4u << 16) | (3u << 24)), "regs: disable keeps fields");

  /* table window pointers */
  lbvm_reg_write(REG_TBL_SEL, TBL_TMPL_DIR);
  lbvm_reg_write(REG_TBL_ENTRY, 3);
  lbvm_reg_write(REG_TBL_WORD, 0);
  lbvm_reg_write(REG_TBL_DATA, 0x11);
  expect_register(REG_TBL_WORD, 1, "regs: TBL_WORD increments");
  lbvm_reg_write(REG_TBL_DATA, 0x22);
  value = predict(REG_TBL_WORD, &known);
  check(known && value == 0 && predict(REG_TBL_ENTRY, &known) == 4, "regs: entry done, TBL_ENTRY increments");
  {
    struct lbvm_tmpl tmpl;
    lbvm_tmpl_read(3, &tmpl);
    check(tmpl.rec_base == 0x11 && tmpl.cs_words == 0 && tmpl.col_base == 0, "regs: template entry stored");
  }
}

/* GRAPH ERRORS */
static void set_record(int index, int slot, int group_last)
{
  uint32_t record[GRAPH_REC_WORDS];
  int bank;

  memset(record, 0, sizeof(record));
  for (bank = index; bank < index + 2; bank++) set_bits(record, 11 * bank + 10, 1, 1);
  set_bits(record, 2240 + 0, 9, (uint32_t)index);
  set_bits(record, 2240 + 9, 9, (uint32_t)slot);
  set_bits(record, 2240 + 18, 1, 1);
  set_bits(record, 2240 + 19, 1, 1);
  set_bits(record, 2240 + 20, 1, 1);
  set_bits(record, 2584, 1, (uint32_t)group_last);
  table_entry(TBL_GRAPH, index, record, GRAPH_REC_WORDS);
}

static void set_group_last(int index, int group_last)
{
  set_record(index, index, group_last);
}

static void set_template(int rec_base, int rec_count, int words, int cs_words)
{
  uint32_t entry[2];
  entry[0] = (uint32_t)rec_base | ((uint32_t)rec_count << 10) | ((uint32_t)words << 20) | (2u << 28);
  entry[1] = (uint32_t)cs_words << 8;
  table_entry(TBL_TMPL_DIR, 0, entry, 2);
}

static int all_zero(const uint8_t *decision, int slots)
{
  int slot;
  for (slot = 0; slot < slots; slot++)
    if (decision[slot]) return 0;
  return 1;
}

static void test_graph_errors(void)
{
  struct lbvm_window *window;
  struct lbvm_legs legs;
  struct lbvm_decode *dec;

  /* the last record of the template has group_last clear */
  init_tiny(1);
  set_group_last(1, 0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  window = lbvm.ctx[0].head;
  dec = &window->dec;
  check_value(window->graph.num_groups, 1, "tail: the group before the open tail issues");
  check(dec->decoded && dec->graph_error && !dec->converged, "tail: graph_error, not converged");
  check(dec->iterations == 1 && dec->legs == 1, "tail: one iteration of one leg");
  check(dec->decision[1] == 1 && dec->decision[0] == 0 && dec->decision[2] == 0,
        "tail: decisions of row 0 as they stand");

  /* a one-record template whose record opens a group issues nothing */
  set_template(1, 1, 1, 2);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->graph_error && dec->iterations == 0 && dec->legs == 1, "tail: no group issued, no iteration counted");

  /* records beyond the pool */
  init_tiny(1);
  set_template(126, 2, 1, 2);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].head->dec;
  check(!dec->graph_error && dec->decoded, "pool: records up to the last of the pool decode");
  set_template(127, 2, 1, 2);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->graph_error && !dec->decoded && !dec->converged, "pool: record beyond the pool, not decoded");
  check(dec->iterations == 0 && dec->legs == 0, "pool: zero iterations and legs");
  check(all_zero(dec->decision, NUM_BANKS), "pool: all-zero decisions");

  /* blocks beyond the build's words */
  set_template(0, 2, 25, 2);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->graph_error && !dec->decoded && dec->iterations == 0 && dec->legs == 0, "words: 25 of 24, not decoded");
  check(all_zero(dec->decision, 25 * NUM_BANKS), "words: all-zero decisions");

  /* check-state words of all rounds past the capacity */
  set_template(0, 2, 1, 64);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(!dec->graph_error && dec->decoded, "cs: 64 check-state words decode");
  set_template(0, 2, 1, 65);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->graph_error && !dec->decoded && dec->iterations == 0 && dec->legs == 0,
        "cs: 65 check-state words, not decoded");

  /* more than 64 detector beats */
  set_template(0, 2, 1, 2);
  window = (struct lbvm_window *)calloc(1, sizeof(struct lbvm_window));
  lbvm.ctx[1].cfg0 = (8u << 8) | (8u << 16) | (2u << 24);
  lbvm.ctx[1].cfg1 = 512u | (5u << 16);
  window->rounds = 8;
  window->commit = 8;
  window->dets = 512;
  window->exp_first = 1;
  window->exp_last = 1;
  lbvm_graph_build(&window->graph, &lbvm.ctx[1], window);
  check(!window->graph.overflow && window->graph.num_groups == 16, "beats: 64 detector beats decode");
  lbvm_graph_free(&window->graph);
  window->rounds = 9;
  window->commit = 9;
  window->dets = 449;
  lbvm_graph_build(&window->graph, &lbvm.ctx[1], window);
  lbvm_legs_sample(&legs, &lbvm.ctx[1]);
  lbvm_decode_window(window, &legs);
  check(window->graph.overflow && window->dec.graph_error && !window->dec.decoded, "beats: 72 detector beats refused");
  check(window->dec.iterations == 0 && window->dec.legs == 0, "beats: zero iterations and legs");
  lbvm_window_free(window);

  /* a record's slot at or past its template's cs_words */
  set_record(1, 1, 1);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(!dec->graph_error && dec->decoded, "cs: slot 1 of 2 words decodes");
  set_record(1, 2, 1);
  send_round(0, 1, 1, 0, 0x3);
  window = lbvm.ctx[0].tail;
  check(window->dec.graph_error && window->dec.decoded && !window->dec.converged,
        "cs: slot 2 of 2 words stops before its group, far under the capacity");
  check_value(window->graph.num_groups, 1, "cs: the group before it issues");
}

/* RELAY LEGS */
static void test_relay_solutions(void)
{
  uint32_t words[33];
  struct lbvm_decode *dec;
  int word;

  init_tiny(1);
  for (word = 0; word < 32; word++) words[word] = 0;
  words[32] = 5;
  table_entry(TBL_LEG, 1, words, 33);
  enable_ctx(0, 1, 1, 2, 5);

  lbvm_reg_write(REG_RELAY, 0x111);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->converged && dec->legs == 1 && dec->iterations == 2, "relay: one solution wanted, leg 0 ends it");

  lbvm_reg_write(REG_RELAY, 0x121);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->converged && dec->legs == 2 && dec->iterations == 4, "relay: two solutions wanted, leg 1 runs");
  check(dec->decision[1] == 1 && dec->decision[0] == 0, "relay: committed solution");

  lbvm_reg_write(REG_RELAY, 0x021);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->converged && dec->legs == 1 && dec->iterations == 2, "relay: disabled relay runs leg 0 only");
}

/* PARITY OF THE SCHEDULE PATH */
static void corrupt(int table_id, int entry)
{
  lbvm.table[table_id].data[(size_t)entry * (size_t)lbvm.table[table_id].words] ^= 0x80000000u;
}

static void rewrite_flipped(int table_id, int entry, uint32_t data)
{
  lbvm_parity_arm(table_id, 0, (unsigned)entry, 0);
  table_entry(table_id, entry, &data, 1);
}

static void rewrite_good(int table_id, int entry, uint32_t data)
{
  table_entry(table_id, entry, &data, 1);
}

static int prior_parity(int col_entry, int *prior)
{
  int parity_error = 0;
  *prior = lbvm_prior_slot(col_entry, 0, &parity_error);
  return parity_error;
}

static void test_schedule_parity(void)
{
  uint32_t words[2];
  int prior;

  init_tiny(1);
  words[1] = 0;
  words[0] = 0u | (1u << 16);
  table_entry(TBL_SCHED_DIR, 0, words, 1);
  words[0] = 0u | (2u << 16);
  table_entry(TBL_SCHED, 0, words, 1);
  words[0] = 30;
  table_entry(TBL_PWL, 0, words, 1);
  words[0] = 40;
  table_entry(TBL_HEAT, 2, words, 1);

  /* Mechanism entries 210 to 213 lie outside the one-word block of the
     window decoded below, so they reach only the direct prior checks. */
  words[0] = (2u << 8) | 0u;
  table_entry(TBL_MECH, 210, words, 2);
  words[0] = (1u << 8) | 20u;
  table_entry(TBL_MECH, 211, words, 2);
  words[0] = (3u << 8) | 0u;
  table_entry(TBL_MECH, 212, words, 2);
  words[0] = (2u << 8) | 1u;
  table_entry(TBL_MECH, 213, words, 2);

  check(!prior_parity(210, &prior) && prior == 30, "parity: idle prior from the PWL table");
  check(!prior_parity(212, &prior) && prior == 40, "parity: transport prior from the heating table");

  corrupt(TBL_SCHED_DIR, 0);
  check(prior_parity(210, &prior) && prior == 30, "parity: directory entry behind an idle prior");
  check(prior_parity(213, &prior), "parity: directory entry read for a slot beyond the count");
  check(!prior_parity(211, &prior), "parity: static prior uses no directory entry");
  corrupt(TBL_SCHED_DIR, 0);

  corrupt(TBL_SCHED, 0);
  check(prior_parity(210, &prior), "parity: schedule entry below the count");
  check(prior_parity(212, &prior), "parity: schedule entry behind a transport prior");
  check(!prior_parity(213, &prior), "parity: slot at the count reads no schedule entry");
  corrupt(TBL_SCHED, 0);

  corrupt(TBL_PWL, 0);
  check(prior_parity(210, &prior) && prior == 30, "parity: PWL entry used");
  check(!prior_parity(212, &prior), "parity: PWL entry unused by a transport prior");
  corrupt(TBL_PWL, 0);

  corrupt(TBL_HEAT, 2);
  check(prior_parity(212, &prior), "parity: heating entry used");
  check(!prior_parity(210, &prior), "parity: heating entry unused by an idle prior");
  lbvm.has_heat = 0;
  check(!prior_parity(212, &prior) && prior == 127, "parity: no heating term, transport skipped");
  lbvm.has_heat = 1;
  corrupt(TBL_HEAT, 2);
  corrupt(TBL_HEAT, 3);
  check(!prior_parity(212, &prior), "parity: bad heating entry that no prior uses");
  corrupt(TBL_HEAT, 3);

  /* the window that merged the bad word reports it */
  words[0] = (1u << 8) | 20u;
  words[0] |= ((2u << 8) | 0u) << 10;
  table_entry(TBL_MECH, 0, words, 2);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  check(!lbvm.ctx[0].tail->dec.parity_error, "parity: clean window");
  rewrite_flipped(TBL_PWL, 0, 30);
  send_round(0, 1, 1, 0, 0x3);
  check(lbvm.ctx[0].tail->dec.parity_error, "parity: window flagged by its PWL entry");
  rewrite_flipped(TBL_PWL, 0, 30);
  rewrite_good(TBL_PWL, 0, 30);
  rewrite_flipped(TBL_SCHED, 0, 2u << 16);
  send_round(0, 1, 1, 0, 0x3);
  check(lbvm.ctx[0].tail->dec.parity_error, "parity: window flagged by its schedule entry");
  rewrite_good(TBL_SCHED, 0, 2u << 16);
  rewrite_flipped(TBL_HEAT, 2, 40);
  send_round(0, 1, 1, 0, 0x3);
  check(!lbvm.ctx[0].tail->dec.parity_error, "parity: window without a transport prior ignores the heating table");
  rewrite_good(TBL_HEAT, 2, 40);
}

/* PARITY MARKS, WINDOW FLAGS AND TBL_ERR */
static void result_of_tail(int ctx, char *message)
{
  static uint64_t beats[MAX_RESULT_BEATS];
  const struct lbvm_window *window = lbvm.ctx[ctx].head;
  int count = lbvm_result_beats(window, 0, window->corr_at_form, beats);
  receive(beats, count, message);
}

/* One window of the tiny graph on context 0 that reads no bad word */
static void expect_clean_window(const char *name, char *message)
{
  send_round(0, 1, 1, 0, 0x3);
  check(!lbvm.ctx[0].tail->dec.parity_error && lbvm.ctx[0].tail->parity_events == 0, name);
  result_of_tail(0, message);
}

static void test_parity_reads(void)
{
  char message[256];
  uint32_t words[33];
  unsigned value;
  int known;
  int word;

  init_tiny(1);
  enable_ctx(0, 1, 1, 2, 5);
  expect_register(REG_TBL_ERR, 0, "parity: TBL_ERR clear after reset");

  /* two bad words of one record, both marks dropped by a good rewrite */
  lbvm_parity_arm(TBL_GRAPH, 0, 1, 80);
  lbvm_parity_arm(TBL_GRAPH, 0, 1, 3);
  load_tiny_graph(0);
  check_value(lbvm_parity_armed(), 0, "parity: both flips taken by the record's writes");
  send_round(0, 1, 1, 0, 0x3);
  check(lbvm.ctx[0].tail->dec.parity_error, "parity: window flagged by its graph record");
  check_value(lbvm.ctx[0].tail->parity_events, 1, "parity: two bad words of one record are one read");
  expect_open(REG_IRQ_STATUS, "parity: IRQ_STATUS open while the window is in flight");
  check_value(lbvm_parity_tbl_err(0x00010100u, message), 2, "parity: TBL_ERR open while the window is in flight");
  result_of_tail(0, message);
  value = predict(REG_IRQ_STATUS, &known);
  check(known && (value & IRQ_PARITY_ERROR), "parity: IRQ_STATUS.parity_error after the result");
  expect_register(REG_TBL_ERR, 0x00010100u, "parity: TBL_ERR predicted with one candidate");
  check_value(lbvm_parity_tbl_err(0x00010100u, message), 0, "parity: TBL_ERR table 0, entry 1, count 1");
  check_value(lbvm_parity_tbl_err(0x00010300u, message), 1, "parity: TBL_ERR count too high");
  check_value(lbvm_parity_tbl_err(0x00000100u, message), 1, "parity: TBL_ERR wrong entry");
  check_value(lbvm_parity_tbl_err(0x00010101u, message), 1, "parity: TBL_ERR wrong table");
  check_value(lbvm_parity_tbl_err(0u, message), 1, "parity: TBL_ERR without a count");
  lbvm_reg_write(REG_TBL_ERR, 0);
  expect_register(REG_TBL_ERR, 0, "parity: TBL_ERR cleared by a write");
  lbvm_reg_write(REG_IRQ_STATUS, IRQ_PARITY_ERROR);
  value = predict(REG_IRQ_STATUS, &known);
  check(known && !(value & IRQ_PARITY_ERROR), "parity: IRQ_STATUS.parity_error cleared");

  load_tiny_graph(0);
  expect_clean_window("parity: rewritten record is good again", message);

  /* the template directory keeps no parity */
  lbvm_parity_arm(TBL_TMPL_DIR, 0, 0, 1);
  load_tiny_graph(0);
  expect_clean_window("parity: template directory never flags", message);

  /* commit: column 1 decides 1, so its entry and observable are read, but
     not its boundary list in a window that ends the experiment */
  lbvm_parity_arm(TBL_OBS, 0, 0, 0);
  lbvm_parity_arm(TBL_BND, 0, 1, 0);
  load_tiny_graph(0);
  send_round(0, 1, 1, 0, 0x3);
  check(lbvm.ctx[0].tail->dec.decision[1] && lbvm.ctx[0].tail->dec.parity_error,
        "parity: observable of a committed 1 flags the window");
  check_value(lbvm.ctx[0].tail->parity_events, 1, "parity: boundary list of the last window unread");
  result_of_tail(0, message);
  check_value(lbvm_parity_tbl_err(0x00010505u, message), 1, "parity: TBL_ERR of the unread boundary entry");
  check_value(lbvm_parity_tbl_err(0x00000104u, message), 0, "parity: TBL_ERR captures the observable");
  check_value(lbvm_parity_tbl_err(0x00000103u, message), 1, "parity: TBL_ERR of an unread table");
  lbvm_reg_write(REG_TBL_ERR, 0);

  /* a bad record and the bad observable in each of two windows: two tables
     per window, and the engine reads before commit */
  lbvm_parity_arm(TBL_GRAPH, 0, 1, 40);
  lbvm_parity_arm(TBL_OBS, 0, 0, 0);
  load_tiny_graph(0);
  send_round(0, 1, 1, 0, 0x3);
  result_of_tail(0, message);
  send_round(0, 1, 1, 0, 0x3);
  result_of_tail(0, message);
  expect_register(REG_TBL_ERR, 0x00010400u, "parity: two tables in each of two windows count four");
  lbvm_reg_write(REG_TBL_ERR, 0);
  load_tiny_graph(0);

  /* leg table: leg 0 reads its gamma words only */
  lbvm_parity_arm(TBL_LEG, 0, 0, 32);
  load_tiny_graph(0);
  expect_clean_window("parity: limit word of leg 0 is not read", message);
  lbvm_parity_arm(TBL_LEG, 0, 0, 7);
  load_tiny_graph(0);
  send_round(0, 1, 1, 0, 0x3);
  check(lbvm.ctx[0].tail->dec.parity_error, "parity: gamma word of leg 0 flags the window");
  result_of_tail(0, message);
  load_tiny_graph(0);

  /* a bad word in the bank no window uses */
  for (word = 0; word < 33; word++) words[word] = 0;
  lbvm_parity_arm(TBL_LEG, 1, 0, 7);
  lbvm_reg_write(REG_TBL_SEL, (unsigned)TBL_LEG | 0x100u);
  lbvm_reg_write(REG_TBL_ENTRY, 0);
  lbvm_reg_write(REG_TBL_WORD, 0);
  for (word = 0; word < 33; word++) lbvm_reg_write(REG_TBL_DATA, words[word]);
  check_value(lbvm_parity_armed(), 0, "parity: bank 1 write takes the flip");
  expect_clean_window("parity: bank 1 is not read by a bank 0 window", message);
  check_value(lbvm_violations(message), 0, "parity: no invariant violation");
}

/* HOST SIDE */
static void push_desc(unsigned desc0, unsigned desc1, unsigned desc2)
{
  lbvm_reg_write(REG_DESC0, desc0);
  lbvm_reg_write(REG_DESC1, desc1);
  lbvm_reg_write(REG_DESC2, desc2);
  lbvm_reg_write(REG_DESC_PUSH, 0);
}

/* As the testbench drains the queue: the block is seen settled first. */
static unsigned pop_done(void)
{
  unsigned value;
  lbvm_desc_settled();
  lbvm_desc_done_pop(&value);
  return value;
}

static void test_host(void)
{
  unsigned value;
  int parity_error = 0;
  int waiting;
  int completions;
  int known;
  int n;

  lbvm_init(2, 24, 64, 128, 1, 1, 1);
  lbvm_host_init(4096, 1024, 1024, 65536, 256);

  /* Structural writes outside the grant */
  lbvm_reg_write(REG_TBL_SEL, TBL_TMPL_DIR);
  lbvm_reg_write(REG_TBL_DATA, 0x11);
  lbvm_reg_write(REG_TBL_DATA, 0x22);
  check_value(lbvm_table_read(TBL_TMPL_DIR, 0, 0, &parity_error), 0, "structural write without the grant dropped");
  check_value(lbvm.tbl_entry, 1, "refused words advance the entry");
  check(lbvm.irq_status & IRQ_TABLE_REFUSED, "refused write raises table_refused");
  lbvm_reg_write(REG_CTRL, 2);
  lbvm_struct_granted();
  lbvm_reg_write(REG_TBL_DATA, 0x33);
  lbvm_reg_write(REG_TBL_DATA, 0x44);
  check_value(lbvm_table_read(TBL_TMPL_DIR, 1, 1, &parity_error), 0x44, "structural write inside the grant");
  lbvm_reg_write(REG_CTRL, 0);
  check(!lbvm_struct_granted_now(), "clearing struct_update ends the grant");

  /* Window writes name their bank */
  lbvm_reg_write(REG_TBL_SEL, TBL_PWL | (1u << 8));
  lbvm_reg_write(REG_TBL_ENTRY, 9);
  lbvm_reg_write(REG_TBL_WORD, 0);
  lbvm_reg_write(REG_TBL_DATA, 0x55);
  lbvm.read_bank = 1;
  check_value(lbvm_table_read(TBL_PWL, 9, 0, &parity_error), 0x55, "window write into bank 1");
  lbvm.read_bank = 0;
  check_value(lbvm.tbl_entry, 10, "a window write into bank 1 advances the entry");

  /* Loads into bank 1 and a read error */
  for (n = 0; n < 8; n++) lbvm_mem_write(0x1000u + 4u * (unsigned)n, 0x100u + (unsigned)n);
  push_desc(1u | (9u << 8) | (1u << 16), 0u | (8u << 16), 0x1000);
  check_value(pop_done(), 0x90000000, "load 0 done");
  lbvm.read_bank = 1;
  check_value(lbvm_table_read(TBL_PWL, 7, 0, &parity_error), 0x107, "load writes bank 1");
  lbvm.read_bank = 0;
  check_value(lbvm_table_read(TBL_PWL, 7, 0, &parity_error), 0, "bank 0 untouched");
  lbvm_mem_error(0x2010, 2);
  push_desc(1u | (9u << 8), 0u | (8u << 16), 0x2000);
  check_value(pop_done(), 0xA0000001, "load 1 ends in error");
  check(lbvm.irq_status & IRQ_DMA_ERROR, "read error raises dma_error");
  push_desc(2u | (0u << 16) | (1u << 24), 0, 0);
  check_value(pop_done(), 0xB0000002, "swap to a failed bank refused");
  check_value(lbvm.ctx[0].tbl_bank, 0, "refused swap leaves the bank");
  push_desc(2u | (1u << 16) | (3u << 24), 0, 0);
  check_value(pop_done(), 0x90000003, "swap to bank 1");
  check_value(lbvm.ctx[1].tbl_bank, 1, "swap moves every named context");
  push_desc(1u | (9u << 8) | (1u << 16), 0u | (65u << 16), 0x1000);
  check_value(pop_done(), 0xB0000004, "load past the table refused");

  /* Full queue */
  for (n = 0; n < 16; n++) push_desc(2u | (1u << 16), 0, 0);
  lbvm_desc_settled();
  for (n = 0; n < 16; n++) push_desc(2u | (1u << 16), 0, 0);
  check_value(lbvm_violations(NULL), 0, "pushes behind a full completion queue are certain");
  lbvm_desc_expect(&waiting, &completions);
  check_value(waiting, 16, "sixteen waiting behind a full completion queue");
  check_value(completions, 16, "sixteen completions");
  lbvm.irq_status = 0;
  push_desc(2u | (1u << 16), 0, 0);
  check(lbvm.irq_status & IRQ_DESC_FULL, "push into a full queue raises desc_full");
  lbvm_desc_done_pop(&value);
  check_value(value, 0x90000005, "oldest completion first");
  lbvm_desc_expect(&waiting, &completions);
  check_value(waiting, 15, "a completion read lets one descriptor run");
  lbvm_desc_settled();
  check_value(lbvm_reg_predict(REG_GSTATUS, (unsigned *)&known) && known == (15 << 8 | 16 << 16), 1,
              "GSTATUS once settled");
  for (n = 0; n < 31; n++) pop_done();
  check_value(pop_done(), 0, "no completion left");
  push_desc(2u | (1u << 16), 0, 0);
  check_value(pop_done(), 0x80000000u | (1u << 28) | 37u, "the dropped push took no number");
  lbvm.host.rules = 0;
}

/* Words kept by a load that ends in a read error: the beats before the error
   beat, and of those only complete entries. */
static void test_failed_load(void)
{
  int parity_error = 0;
  unsigned k;
  int entry;

  lbvm_init(2, 24, 64, 128, 1, 1, 1);
  lbvm_host_init(4096, 1024, 1024, 65536, 256);
  lbvm.read_bank = 1;

  /* Leg table, 33 words an entry: the error on beat 12 cuts entry 1 */
  for (k = 0; k < 99; k++) lbvm_mem_write(0x4000u + 4u * k, 0x1000u + k);
  push_desc(1u | (TBL_LEG << 8) | (1u << 16), 0u | (3u << 16), 0x4000);
  check_value(pop_done(), 0x90000000, "clean leg load done");
  for (k = 0; k < 99; k++) lbvm_mem_write(0x5000u + 4u * k, 0x2000u + k);
  lbvm_mem_error(0x5000u + 16u * 12u, 2);
  push_desc(1u | (TBL_LEG << 8) | (1u << 16), 0u | (3u << 16), 0x5000);
  check_value(pop_done(), 0xA0000001, "leg load ends in error");
  for (entry = 0; entry < 3; entry++)
    for (k = 0; k < 33; k++) {
      unsigned base = entry == 0 ? 0x2000u : 0x1000u;
      check_value(lbvm_table_read(TBL_LEG, (unsigned)entry, k, &parity_error), (int)(base + 33u * (unsigned)entry + k),
                  entry == 0 ? "entry before the error beat written" : "entry cut by the error beat keeps its words");
    }

  /* PWL table, error on the last beat: the three beats before it stay */
  for (k = 0; k < 16; k++) lbvm_mem_write(0x6000u + 4u * k, 0x300u + k);
  lbvm_mem_error(0x6000u + 16u * 3u, 3);
  push_desc(1u | (TBL_PWL << 8) | (1u << 16), 0u | (16u << 16), 0x6000);
  check_value(pop_done(), 0xA0000002, "PWL load ends in error on its last beat");
  for (k = 0; k < 16; k++)
    check_value(lbvm_table_read(TBL_PWL, k, 0, &parity_error), k < 12 ? (int)(0x300u + k) : 0,
                k < 12 ? "words of the beats before the error written" : "words of the error beat dropped");

  /* Error on the first beat: nothing written */
  lbvm_mem_error(0x6000u, 2);
  for (k = 0; k < 16; k++) lbvm_mem_write(0x6000u + 4u * k, 0x400u + k);
  push_desc(1u | (TBL_PWL << 8) | (1u << 16), 0u | (16u << 16), 0x6000);
  check_value(pop_done(), 0xA0000003, "PWL load ends in error on its first beat");
  check_value(lbvm_table_read(TBL_PWL, 0, 0, &parity_error), 0x300, "no word written");
  lbvm.read_bank = 0;
  lbvm.host.rules = 0;
}

/* Descriptors at their turn: a load runs when its first burst is seen or
   the queue is seen settled, and the window and the grant follow it. */
static void test_desc_turn(void)
{
  int parity_error = 0;
  unsigned value = 0;
  unsigned n;

  lbvm_init(2, 24, 64, 128, 1, 1, 1);
  lbvm_host_init(4096, 1024, 1024, 65536, 256);
  for (n = 0; n < 8; n++) lbvm_mem_write(0x7000u + 4u * n, 0x700u + n);
  for (n = 0; n < 8; n++) lbvm_mem_write(0x8000u + 4u * n, 0x800u + n);

  /* A window write meets a running load */
  push_desc(1u | (TBL_PWL << 8) | (1u << 16), 0u | (8u << 16), 0x7000);
  lbvm.read_bank = 1;
  check_value(lbvm_table_read(TBL_PWL, 3, 0, &parity_error), 0, "a pushed load waits for its turn");
  lbvm_dma_request(0x7000);
  check_value(lbvm_table_read(TBL_PWL, 3, 0, &parity_error), 0x703, "the first burst shows the load running");
  check_value(lbvm_reg_predict(REG_GSTATUS, &value), 1, "GSTATUS predicted while the load certainly runs");
  check_value(value, 2, "one descriptor running, none waiting, no completion yet");
  lbvm_reg_write(REG_TBL_SEL, TBL_PWL | (1u << 8));
  lbvm_reg_write(REG_TBL_ENTRY, 0);
  lbvm_reg_write(REG_TBL_WORD, 0);
  lbvm_reg_write(REG_TBL_DATA, 0x55);
  check_value(lbvm_table_read(TBL_PWL, 0, 0, &parity_error), 0x700, "the load wins over the window");
  check(lbvm.irq_status & IRQ_TABLE_REFUSED, "the dropped write raises table_refused");
  check_value(lbvm.tbl_entry, 1, "the dropped write advances the entry");
  lbvm_dma_beat(0, 0);
  lbvm_dma_beat(0, 1);
  check_value(lbvm_reg_predict(REG_GSTATUS, &value), 0, "GSTATUS unknown once the last beat is in");
  check_value(pop_done(), 0x90000000, "the load completes");
  check_value(lbvm_violations(NULL), 0, "no violation so far");

  /* Clearing struct_update while a structural load runs and one waits */
  lbvm_reg_write(REG_CTRL, 2);
  lbvm_struct_granted();
  push_desc(1u | (TBL_OBS << 8), 0u | (8u << 16), 0x8000);
  push_desc(1u | (TBL_BND << 8), 0u | (8u << 16), 0x7000);
  lbvm_dma_request(0x8000);
  lbvm_reg_write(REG_CTRL, 0);
  check_value(lbvm_reg_predict(REG_GSTATUS, &value), 1, "GSTATUS predicted after the clear");
  check_value(value, 1u | 2u | (1u << 8), "the grant holds while the structural load runs");
  lbvm_dma_beat(0, 0);
  lbvm_dma_beat(0, 1);
  check_value(pop_done(), 0x90000001, "the running structural load completes");
  check_value(pop_done(), 0xB0000002, "the structural load behind it is refused");
  lbvm.read_bank = 0;
  check_value(lbvm_table_read(TBL_OBS, 7, 0, &parity_error), 0x807, "the running load wrote every word");
  check_value(lbvm_table_read(TBL_BND, 0, 0, &parity_error), 0, "the refused load wrote nothing");
  check_value(lbvm_reg_predict(REG_GSTATUS, &value) && value == 0, 1, "the grant ends with the load");
  check_value(lbvm_violations(NULL), 0, "no violation in the grant hold");

  /* A load whose refusal changes before it is seen to run */
  push_desc(1u | (TBL_PWL << 8), 0u | (8u << 16), 0x7000);
  lbvm_reg_write(REG_CTX_BASE + CTX_CFG1, 10u | (5u << 16));
  lbvm_reg_write(REG_CTX_BASE + CTX_CFG0, 1u | (2u << 8) | (1u << 16) | (2u << 24));
  pop_done();
  check(lbvm_violations(NULL) > 0, "a load into a bank that came into use may have started unseen");

  /* A window write while a pushed load may run */
  lbvm_init(2, 24, 64, 128, 1, 1, 1);
  lbvm_host_init(4096, 1024, 1024, 65536, 256);
  push_desc(1u | (TBL_PWL << 8) | (1u << 16), 0u | (8u << 16), 0x7000);
  lbvm_reg_write(REG_TBL_SEL, TBL_HEAT | (1u << 8));
  lbvm_reg_write(REG_TBL_DATA, 0x55);
  check(lbvm_violations(NULL) > 0, "a window write while a load may run unseen");
  lbvm.host.rules = 0;
}

/* Windows held when a swap may run, and those a SEQ read shows formed */
static void test_swap_reach(void)
{
  struct lbvm_window *window;

  init_tiny(0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  send_round(0, 1, 1, 0, 0x1);
  send_round(0, 1, 1, 0, 0x2);
  lbvm_seq_seen(0, 1);
  check_value(lbvm_violations(NULL), 0, "swap reach: SEQ behind the model");
  push_desc(2u | (1u << 16) | (1u << 24), 0, 0);
  window = lbvm.ctx[0].head;
  check(window->alt == NULL, "swap reach: a window shown formed keeps its bank");
  check(window->next->alt != NULL && window->next->alt->tbl_bank == 1, "swap reach: a held window may take bank 1");
  check(window->next->next->alt != NULL, "swap reach: every unshown window may take bank 1");
  check_value(pop_done(), 0x90000000, "swap reach: swap done");
  send_round(0, 1, 1, 0, 0x3);
  check(lbvm.ctx[0].tail->alt == NULL && lbvm.ctx[0].tail->tbl_bank == 1, "swap reach: a later window takes bank 1");
  lbvm_seq_seen(0, 7);
  check(lbvm_violations(NULL) > 0, "swap reach: SEQ ahead of the model is a violation");
}

/* A window seen unread at the abort must come back aborted */
static void test_abort_unread(void)
{
  char message[256];
  uint64_t beats[2];

  init_tiny(0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  send_round(0, 1, 1, 0, 0x1);
  check_value(lbvm_abort_unread(0, 0), 0, "abort unread: no abort has met window 0");
  lbvm_reg_write(ctx_reg(0, CTX_CMD), 1);
  check_value(lbvm_abort_unread(0, 1), 1, "abort unread: window 1 met by the abort");
  check_value(lbvm_abort_unread(0, 9), 0, "abort unread: no window 9");
  lbvm_result_beats(lbvm.ctx[0].head, 0, 0, beats);
  check_value(receive(beats, 2, message), 0, "abort unread: window 0 may finish normally");
  lbvm_result_beats(lbvm.ctx[0].head, 0, 0, beats);
  check_value(receive(beats, 2, message), 1, "abort unread: a normal result of window 1 is refused");
}

/* POST-PROCESSOR ON THE TINY GRAPH
   With one iteration and detector 0 alone, BP leaves row 0 unsatisfied with
   posteriors 13, 10 and 17. The solve takes column 1 first (reliability 10),
   whose pivot row ends with residual 0, and flips column 0. */
static uint64_t osd_header(int converged, int outcome, int iterations, int legs, unsigned seq)
{
  uint64_t value = header(0, converged, 0, 0, iterations, legs, 1, 1, 0, seq);
  if (outcome) value |= (uint64_t)1 << (25 + outcome);
  return value;
}

static void expect_osd_result(uint64_t head, uint64_t flips, uint64_t correction, const char *name)
{
  char message[256];
  uint64_t expected[4];
  expected[0] = head;
  expected[1] = flips;
  expected[2] = correction;
  expected[3] = 0;
  check_value(receive(expected, 4, message), 0, name);
  if (message[0]) printf("  %s\n", message);
}

static void test_osd_decode(void)
{
  struct lbvm_decode *dec;
  int known;

  init_tiny(1);
  lbvm_reg_write(REG_CTRL, 1);
  lbvm_reg_write(REG_RELAY, 0x014);
  enable_ctx(0, 1, 1, 2, 1);
  expect_register(REG_OSD, 0, "osd: OSD reset");
  lbvm_reg_write(REG_OSD, 0xFFFFFFFFu);
  expect_register(REG_OSD, 3, "osd: OSD holds enable and grow");

  /* disabled */
  lbvm_reg_write(REG_OSD, 2);
  send_round(0, 1, 1, 0, 0x1);
  dec = &lbvm.ctx[0].tail->dec;
  check(!dec->converged && dec->osd == OSD_NONE, "osd: grow alone does not run it");
  expect_osd_result(osd_header(0, 0, 1, 1, 0), 0, 0, "osd: disabled, last leg's decisions unconverged");

  /* BP fails, the post-processor solves */
  lbvm_reg_write(REG_OSD, 1);
  send_round(0, 1, 1, 0, 0x1);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->osd == OSD_SOLVED && dec->converged && dec->osd_flips == 1, "osd: solved with one flip");
  check(dec->decision[0] == 1 && dec->decision[1] == 0 && dec->decision[2] == 0, "osd: column 0 flipped");
  lbvm_reg_write(REG_OSD, 0);
  expect_osd_result(osd_header(1, OSD_SOLVED, 1, 1, 1), 0, 0x1, "osd: converged with osd");

  /* BP leaves every row satisfied but has not counted them all */
  lbvm_reg_write(REG_OSD, 1);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->osd == OSD_SOLVED && dec->osd_flips == 0, "osd: no residual row, no flip");
  expect_osd_result(osd_header(1, OSD_SOLVED, 1, 1, 2), (uint64_t)1 << 5, 0x2, "osd: no residual row result");

  /* a converged leg keeps it from running */
  enable_ctx(0, 1, 1, 2, 1);
  lbvm_reg_write(ctx_reg(0, CTX_CFG0), 0);
  enable_ctx(0, 1, 1, 2, 5);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->converged && dec->osd == OSD_NONE, "osd: BP converged, not run");
  expect_osd_result(osd_header(1, 0, 2, 1, 3), (uint64_t)1 << 5, 0x2, "osd: BP converged result");

  expect_register(REG_OSD_WINDOWS, 2, "osd: OSD_WINDOWS");
  expect_register(REG_OSD_SOLVED, 2, "osd: OSD_SOLVED");
  expect_register(REG_OSD_FAILED, 0, "osd: OSD_FAILED");
  expect_open(REG_OSD_CYCLES, "osd: OSD_CYCLES not predicted");
  expect_register(REG_UNCONVERGED, 1, "osd: UNCONVERGED counts the disabled window only");
  send_round(0, 1, 1, 0, 0x3);
  predict(REG_OSD_WINDOWS, &known);
  check(!known, "osd: OSD_WINDOWS open while a window is outstanding");
  expect_osd_result(osd_header(1, 0, 2, 1, 4), (uint64_t)1 << 5, 0x2, "osd: drained");
  check_value(lbvm_violations(NULL), 0, "osd: no invariant violation");
}

/* Relay legs: the last leg's decisions, and a held solution */
static void test_osd_relay(void)
{
  uint32_t words[33];
  struct lbvm_decode *dec;
  int word;

  init_tiny(1);
  for (word = 0; word < 32; word++) words[word] = 0;
  words[32] = 0;
  table_entry(TBL_LEG, 1, words, 33);
  lbvm_reg_write(REG_OSD, 1);

  /* leg 1 runs no iteration and restarts from the priors */
  lbvm_reg_write(REG_RELAY, 0x111);
  enable_ctx(0, 1, 1, 2, 1);
  send_round(0, 1, 1, 0, 0x1);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->legs == 2 && dec->osd == OSD_SOLVED && dec->converged && dec->decision[0] == 1,
        "osd relay: runs after the last leg");

  /* two solutions wanted, leg 0 converged and leg 1 did not */
  lbvm_reg_write(ctx_reg(0, CTX_CFG0), 0);
  enable_ctx(0, 1, 1, 2, 5);
  lbvm_reg_write(REG_RELAY, 0x121);
  send_round(0, 1, 1, 0, 0x3);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->legs == 2 && dec->converged && dec->osd == OSD_NONE, "osd relay: a held solution keeps it off");

  /* graph error */
  lbvm_reg_write(REG_RELAY, 0x014);
  set_group_last(1, 0);
  send_round(0, 1, 1, 0, 0x1);
  dec = &lbvm.ctx[0].tail->dec;
  check(dec->graph_error && !dec->converged && dec->osd == OSD_NONE, "osd relay: a graph error keeps it off");
}

/* POST-PROCESSOR ON HAND-MADE SYSTEMS
   Rows in credit order on one word of 128 slots, or more words for the
   column limit. Every decision starts at 0. */
struct osd_case {
  struct lbvm_graph graph;
  uint8_t decision[8 * NUM_BANKS];
  int reliability[8 * NUM_BANKS];
};

static void osd_case_init(struct osd_case *test, int words)
{
  int slot;
  lbvm_graph_free(&test->graph);
  memset(&test->graph, 0, sizeof(test->graph));
  test->graph.total_words = words;
  test->graph.row = (struct lbvm_row *)calloc(600, sizeof(struct lbvm_row));
  test->graph.edge_slot = (int *)calloc(600 * MAX_ROW_EDGES, sizeof(int));
  memset(test->decision, 0, sizeof(test->decision));
  for (slot = 0; slot < 8 * NUM_BANKS; slot++) test->reliability[slot] = 50;
}

static void osd_row(struct osd_case *test, int syn, int edges, const int *slots)
{
  struct lbvm_graph *graph = &test->graph;
  struct lbvm_row *row = &graph->row[graph->num_rows++];
  int e;
  row->syn = syn;
  row->edges = edges;
  row->first_edge = graph->num_edges;
  for (e = 0; e < edges; e++) graph->edge_slot[graph->num_edges++] = slots[e];
}

static void osd_row2(struct osd_case *test, int syn, int a, int b)
{
  int slots[2];
  slots[0] = a;
  slots[1] = b;
  osd_row(test, syn, b < 0 ? 1 : 2, slots);
}

static int osd_run(struct osd_case *test, int grow, int *flips)
{
  int limit;
  return lbvm_osd_solve(&test->graph, test->decision, test->reliability, grow, flips, &limit);
}

static int rows_hold(const struct osd_case *test)
{
  int row;
  for (row = 0; row < test->graph.num_rows; row++) {
    const struct lbvm_row *current = &test->graph.row[row];
    int parity = current->syn;
    int e;
    for (e = 0; e < current->edges; e++) parity ^= test->decision[test->graph.edge_slot[current->first_edge + e]];
    if (parity) return 0;
  }
  return 1;
}

/* Random systems against an exhaustive search over the marked columns */
static int osd_marks(const struct osd_case *test, uint8_t *gen, int grow)
{
  const struct lbvm_graph *graph = &test->graph;
  int row;
  int e;

  memset(gen, 0xFF, 16);
  for (row = 0; row < graph->num_rows; row++) {
    const struct lbvm_row *current = &graph->row[row];
    const int *slots = &graph->edge_slot[current->first_edge];
    int parity = current->syn;
    for (e = 0; e < current->edges; e++) parity ^= test->decision[slots[e]];
    if (parity)
      for (e = 0; e < current->edges; e++) gen[slots[e]] = 0;
  }
  if (!grow) return 0;
  for (row = 0; row < graph->num_rows; row++) {
    const struct lbvm_row *current = &graph->row[row];
    const int *slots = &graph->edge_slot[current->first_edge];
    int touches = 0;
    for (e = 0; e < current->edges; e++) touches |= gen[slots[e]] == 0;
    if (touches)
      for (e = 0; e < current->edges; e++)
        if (gen[slots[e]] == 0xFF) gen[slots[e]] = 1;
  }
  return 1;
}

static int osd_solvable(const struct osd_case *test, const uint8_t *gen)
{
  const struct lbvm_graph *graph = &test->graph;
  unsigned marked = 0;
  unsigned pattern;
  int slot;

  for (slot = 0; slot < 16; slot++)
    if (gen[slot] != 0xFF) marked |= 1u << slot;
  for (pattern = 0; pattern < 0x10000u; pattern++) {
    int row;
    int holds = 1;
    if (pattern & ~marked) continue;
    for (row = 0; row < graph->num_rows && holds; row++) {
      const struct lbvm_row *current = &graph->row[row];
      int parity = current->syn;
      int e;
      for (e = 0; e < current->edges; e++) {
        int at = graph->edge_slot[current->first_edge + e];
        parity ^= test->decision[at] ^ (int)((pattern >> at) & 1u);
      }
      holds = !parity;
    }
    if (holds) return 1;
  }
  return 0;
}

static void test_osd_random(struct osd_case *test)
{
  uint8_t before[16];
  uint8_t gen[16];
  int mismatch = 0;
  int solved = 0;
  int trial;

  for (trial = 0; trial < 400 && !mismatch; trial++) {
    int grow = trial & 1;
    int rows = 3 + random_below(8);
    int outcome;
    int expected;
    int flips;
    int slot;
    int row;

    osd_case_init(test, 1);
    for (slot = 0; slot < 16; slot++) {
      test->decision[slot] = (uint8_t)random_below(2);
      test->reliability[slot] = random_below(6);
    }
    for (row = 0; row < rows; row++) {
      int slots[4];
      int edges = 1 + random_below(4);
      int e;
      for (e = 0; e < edges; e++) {
        int other;
        do {
          slots[e] = random_below(16);
          for (other = 0; other < e && slots[other] != slots[e]; other++) continue;
        } while (other < e);
      }
      osd_row(test, random_below(2), edges, slots);
    }
    memcpy(before, test->decision, 16);
    osd_marks(test, gen, grow);
    expected = osd_solvable(test, gen) ? OSD_SOLVED : OSD_FAILED;
    outcome = osd_run(test, grow, &flips);
    if (outcome != expected) mismatch = 1;
    if (outcome == OSD_SOLVED) {
      solved++;
      if (!rows_hold(test)) mismatch = 1;
      for (slot = 0; slot < 16; slot++)
        if (test->decision[slot] != before[slot] && gen[slot] == 0xFF) mismatch = 1;
    } else if (memcmp(before, test->decision, 16) != 0) {
      mismatch = 1;
    }
  }
  check(!mismatch, "osd systems: 400 random systems agree with an exhaustive search");
  check(solved > 50 && solved < 350, "osd systems: random systems both solved and failed");
}

static void test_osd_systems(void)
{
  static struct osd_case test;
  int slots[MAX_ROW_EDGES];
  int flips;
  int row;
  int e;

  /* solve order by reliability, ties by index */
  osd_case_init(&test, 1);
  osd_row2(&test, 1, 9, 5);
  test.reliability[5] = 30;
  test.reliability[9] = 10;
  check(osd_run(&test, 0, &flips) == OSD_SOLVED && flips == 1 && test.decision[9] && !test.decision[5],
        "osd systems: the least reliable column flips");
  osd_case_init(&test, 1);
  osd_row2(&test, 1, 9, 5);
  check(osd_run(&test, 0, &flips) == OSD_SOLVED && test.decision[5] && !test.decision[9],
        "osd systems: equal reliability, the lower index flips");

  /* no residual row */
  osd_case_init(&test, 1);
  osd_row2(&test, 0, 1, 2);
  test.decision[1] = 1;
  test.decision[2] = 1;
  check(osd_run(&test, 1, &flips) == OSD_SOLVED && flips == 0 && test.decision[1], "osd systems: no residual row");

  /* inconsistent, solved by growth */
  osd_case_init(&test, 1);
  osd_row2(&test, 1, 1, -1);
  osd_row2(&test, 0, 1, 2);
  check(osd_run(&test, 0, &flips) == OSD_FAILED && !test.decision[1], "osd systems: inconsistent without grow");
  check(osd_run(&test, 1, &flips) == OSD_SOLVED && flips == 2 && test.decision[1] && test.decision[2] &&
            rows_hold(&test),
        "osd systems: grow adds column 2");

  /* a column marked in the grow pass does not count as generation 0 */
  osd_case_init(&test, 1);
  osd_row2(&test, 1, 1, -1);
  osd_row2(&test, 0, 1, 2);
  osd_row2(&test, 0, 2, 3);
  check(osd_run(&test, 1, &flips) == OSD_FAILED && !test.decision[1] && !test.decision[2],
        "osd systems: grow reaches no column through a generation-1 column");
  osd_case_init(&test, 1);
  osd_row2(&test, 0, 2, 3);
  osd_row2(&test, 1, 1, -1);
  osd_row2(&test, 0, 1, 2);
  check(osd_run(&test, 1, &flips) == OSD_FAILED, "osd systems: one grow pass, whatever the row order");

  /* column limit: 8 rows of 16 disjoint columns fit, a ninth overflows */
  osd_case_init(&test, 2);
  for (row = 0; row < 9; row++) {
    for (e = 0; e < 16; e++) slots[e] = 16 * row + e;
    osd_row(&test, 1, 16, slots);
    test.reliability[16 * row + 15] = 20;
  }
  check(osd_run(&test, 0, &flips) == OSD_OVERFLOW && rows_hold(&test) == 0 && test.decision[15] == 0,
        "osd systems: 144 columns overflow");
  test.graph.num_rows = 8;
  test.graph.num_edges = 8 * 16;
  check(osd_run(&test, 0, &flips) == OSD_SOLVED && flips == 8 && test.decision[15] && test.decision[127] &&
            rows_hold(&test),
        "osd systems: 128 columns solve");

  /* row limit: 256 system rows are solved, 257 overflow */
  osd_case_init(&test, 3);
  osd_row2(&test, 1, 0, -1);
  for (row = 0; row < 255; row++) osd_row2(&test, 0, 0, 1 + row);
  check(osd_run(&test, 0, &flips) == OSD_FAILED, "osd systems: 256 rows reach the solve");
  osd_row2(&test, 0, 301, 302);
  check(osd_run(&test, 0, &flips) == OSD_FAILED, "osd systems: a row that reads no indexed column does not count");
  osd_row2(&test, 0, 0, 300);
  check(osd_run(&test, 0, &flips) == OSD_OVERFLOW, "osd systems: 257 rows overflow");

  /* limits of the grow step */
  osd_case_init(&test, 2);
  osd_row2(&test, 1, 0, -1);
  for (row = 0; row < 9; row++) {
    slots[0] = 0;
    for (e = 1; e < 16; e++) slots[e] = 1 + 15 * row + e;
    osd_row(&test, 0, 16, slots);
  }
  check(osd_run(&test, 0, &flips) == OSD_FAILED, "osd systems: inconsistent first system");
  check(osd_run(&test, 1, &flips) == OSD_OVERFLOW && !test.decision[0], "osd systems: 136 columns after growth");
  osd_case_init(&test, 3);
  osd_row2(&test, 1, 0, -1);
  osd_row2(&test, 0, 0, 1);
  for (row = 0; row < 254; row++) osd_row2(&test, 0, 1, 2 + row);
  check(osd_run(&test, 1, &flips) == OSD_FAILED, "osd systems: 256 rows after growth reach the solve");
  osd_row2(&test, 0, 1, 300);
  check(osd_run(&test, 1, &flips) == OSD_OVERFLOW && !test.decision[0], "osd systems: 257 rows after growth overflow");

  test_osd_random(&test);
  lbvm_graph_free(&test.graph);
}

int main(void)
{
  test_numbers();
  test_norm();
  test_boxplus();
  test_benes();
  test_tiny_decode();
  test_memory_term();
  test_carry();
  test_bad_packets();
  test_abort();
  test_abort_tlast();
  test_registers();
  test_graph_errors();
  test_relay_solutions();
  test_schedule_parity();
  test_parity_reads();
  test_host();
  test_failed_load();
  test_desc_turn();
  test_swap_reach();
  test_abort_unread();
  test_osd_decode();
  test_osd_relay();
  test_osd_systems();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
#endif
