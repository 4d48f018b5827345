#include <math.h>
#include "lbvm_internal.h"

static const int corr_table[8] = {5, 3, 2, 1, 1, 0, 0, 0};

/* SATURATION */
int lbvm_sat8(int value)
{
  if (value > 127) return 127;
  if (value < -127) return -127;
  return value;
}

int lbvm_sat10(int value)
{
  if (value > 511) return 511;
  if (value < -511) return -511;
  return value;
}

int lbvm_signed(uint32_t raw, int width)
{
  uint32_t mask = (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u);
  uint32_t sign = 1u << (width - 1);
  raw &= mask;
  if (raw & sign) return (int)raw - (int)(mask + 1u);
  return (int)raw;
}

int lbvm_llr8(uint32_t raw)
{
  int value = lbvm_signed(raw, 8);
  return value == -128 ? -127 : value;
}

int lbvm_floor_shift(int value, int shift)
{
  if (value >= 0) return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

/* NORMALIZED OFFSET */
int lbvm_norm(int magnitude, int alpha, int beta)
{
  int value = (alpha * magnitude) / 16 - beta;
  if (value < 0) value = 0;
  if (value > 127) value = 127;
  return value;
}

/* BOX-PLUS */
int lbvm_corr(int x)
{
  int step = x / 4;
  return corr_table[step > 7 ? 7 : step];
}

int lbvm_boxplus(int a, int b)
{
  int negative = (a < 0) != (b < 0);
  int abs_a = a < 0 ? -a : a;
  int abs_b = b < 0 ? -b : b;
  int sum = abs_a + abs_b;
  int diff = abs_a - abs_b;
  int t = (abs_a < abs_b ? abs_a : abs_b);
  t += lbvm_corr(sum) - lbvm_corr(diff < 0 ? -diff : diff);
  if (t < 0) t = 0;
  return lbvm_sat8(negative ? -t : t);
}

/* Arguments and result are in LSBs of the fixed-point format (1/8). */
double lbvm_boxplus_exact(double a, double b)
{
  double product = tanh(a / 16.0) * tanh(b / 16.0);
  double limit = 1.0 - 1e-15;
  if (product > limit) product = limit;
  if (product < -limit) product = -limit;
  return 16.0 * atanh(product);
}

/* SCHEDULE LOOKUP */
static void ion_slot(int sched, int slot, int *ticks, int *transports, int *parity_error)
{
  uint32_t directory = lbvm_table_read(TBL_SCHED_DIR, (unsigned)sched, 0, parity_error);
  unsigned first = directory & 0xFFFFu;
  int count = (int)((directory >> 16) & 0x1FFu);
  uint32_t entry;

  *ticks = 0;
  *transports = 0;
  if (slot >= count) return;
  entry = lbvm_table_read(TBL_SCHED, (first + (unsigned)slot) & 0xFFFFu, 0, parity_error);
  *ticks = (int)(entry & 0xFFFFu);
  *transports = (int)((entry >> 16) & 0xFFu);
}

static int idle_llr(int ticks, int *parity_error)
{
  int shift = (int)(lbvm.pwl_shift & 0xFu);
  int step = ticks >> shift;
  uint32_t entry;
  int llr;
  int slope;

  if (step > 63) {
    entry = lbvm_table_read(TBL_PWL, 63, 0, parity_error);
    return lbvm_sat8(lbvm_llr8(entry) + lbvm_signed(entry >> 8, 8));
  }
  entry = lbvm_table_read(TBL_PWL, (unsigned)step, 0, parity_error);
  llr = lbvm_llr8(entry);
  slope = lbvm_signed(entry >> 8, 8);
  return lbvm_sat8(llr + lbvm_floor_shift(slope * (ticks & ((1 << shift) - 1)), shift));
}

static double idle_llr_exact(int ticks, int *parity_error)
{
  int shift = (int)(lbvm.pwl_shift & 0xFu);
  int step = ticks >> shift;
  uint32_t entry;

  if (step > 63) {
    entry = lbvm_table_read(TBL_PWL, 63, 0, parity_error);
    return (double)(lbvm_llr8(entry) + lbvm_signed(entry >> 8, 8));
  }
  entry = lbvm_table_read(TBL_PWL, (unsigned)step, 0, parity_error);
  return lbvm_llr8(entry) +
         lbvm_signed(entry >> 8, 8) * (double)(ticks & ((1 << shift) - 1)) / (double)(1 << shift);
}

/* MECHANISM MERGE */
int lbvm_prior_slot(int col_entry, int sched, int *parity_error)
{
  uint32_t word0 = lbvm_table_read(TBL_MECH, (unsigned)col_entry, 0, parity_error);
  uint32_t word1 = lbvm_table_read(TBL_MECH, (unsigned)col_entry, 1, parity_error);
  uint64_t bits = ((uint64_t)word1 << 32) | word0;
  int have = 0;
  int prior = 127;
  int i;

  for (i = 0; i < 4; i++) {
    int kind = (int)((bits >> (10 * i + 8)) & 3u);
    int arg = (int)((bits >> (10 * i)) & 0xFFu);
    int ticks;
    int transports;
    int llr;

    if (kind == 0) continue;
    if (kind == 1) {
      llr = lbvm_llr8((uint32_t)arg);
    } else if (kind == 2) {
      ion_slot(sched, arg, &ticks, &transports, parity_error);
      llr = idle_llr(ticks, parity_error);
    } else {
      if (!lbvm.has_heat) continue;
      ion_slot(sched, arg, &ticks, &transports, parity_error);
      llr = lbvm_llr8(lbvm_table_read(TBL_HEAT, (unsigned)transports, 0, parity_error));
    }
    prior = have ? lbvm_boxplus(prior, llr) : llr;
    have = 1;
  }
  return prior;
}

double lbvm_prior_slot_exact(int col_entry, int sched, int *parity_error)
{
  uint32_t word0 = lbvm_table_read(TBL_MECH, (unsigned)col_entry, 0, parity_error);
  uint32_t word1 = lbvm_table_read(TBL_MECH, (unsigned)col_entry, 1, parity_error);
  uint64_t bits = ((uint64_t)word1 << 32) | word0;
  int have = 0;
  double prior = 127.0;
  int i;

  for (i = 0; i < 4; i++) {
    int kind = (int)((bits >> (10 * i + 8)) & 3u);
    int arg = (int)((bits >> (10 * i)) & 0xFFu);
    int ticks;
    int transports;
    double llr;

    if (kind == 0) continue;
    if (kind == 1) {
      llr = lbvm_llr8((uint32_t)arg);
    } else if (kind == 2) {
      ion_slot(sched, arg, &ticks, &transports, parity_error);
      llr = idle_llr_exact(ticks, parity_error);
    } else {
      if (!lbvm.has_heat) continue;
      ion_slot(sched, arg, &ticks, &transports, parity_error);
      llr = lbvm_llr8(lbvm_table_read(TBL_HEAT, (unsigned)transports, 0, parity_error));
    }
    prior = have ? lbvm_boxplus_exact(prior, llr) : llr;
    have = 1;
  }
  return prior;
}
