#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "lbvm_case.h"
#include "lbvm_internal.h"

#define MAX_EXPERIMENTS 100000
#define DRAIN_LIMIT 64

struct frames {
  int count;
  uint64_t frame[MAX_EXPERIMENTS];
};

struct runner {
  const struct lbvm_case_options *options;
  FILE *out;
  int windows;
  int converged;
  int osd[4];
  int osd_flips;
  int osd_committed_flips;
  int aborted_alternatives;
  int mismatches;
  unsigned long exp_serial[MAX_CTX];
  struct frames *decoded[MAX_CTX];
};

/* OUTPUT AND FEEDBACK */
static void print_packet(FILE *out, const char *prefix, const struct lbvm_window *window, const uint64_t *beats,
                         int count)
{
  int beat;
  fprintf(out, "%s%x %04x", prefix, window->ctx, window->seq);
  for (beat = 0; beat < count; beat++) fprintf(out, " %016llx", (unsigned long long)beats[beat]);
  fputc('\n', out);
}

/* One line per leg run: iterations, converged, solution weight, whether the
   committed slots differ from the best solution found before it, and which
   leg's decisions the window commits. */
static void print_legs(FILE *out, const struct lbvm_window *window)
{
  const struct lbvm_decode *dec = &window->dec;
  int leg;
  for (leg = 0; leg < dec->legs; leg++) {
    fprintf(out, "# leg %x %04x %d iterations %d", window->ctx, window->seq, leg, dec->leg_iterations[leg]);
    if (dec->leg_converged[leg])
      fprintf(out, " converged weight %.0f%s", dec->leg_weight[leg], dec->leg_differs[leg] ? " differs" : "");
    fprintf(out, "%s\n", dec->committed_leg == leg ? " committed" : "");
  }
  if (dec->osd != OSD_NONE) {
    static const char *const outcome[] = {"", "solved", "overflow", "failed"};
    static const char *const limit[] = {"", " at 128 columns in walk 0", " at 256 rows in gather 0",
                                        " at 128 columns in walk 1", " at 256 rows in gather 1"};
    fprintf(out, "# osd %x %04x %s%s flips %d committed %d\n", window->ctx, window->seq, outcome[dec->osd],
            limit[dec->osd_limit], dec->osd_flips, dec->osd_committed_flips);
  }
}

/* Every window is taken with its normal result, as if no abort had caught it
   before its decode. */
static void drain_one(struct runner *run, struct lbvm_window *window)
{
  static uint64_t beats[MAX_RESULT_BEATS];
  struct frames *frames = run->decoded[window->ctx];
  char message[256];
  int count = lbvm_result_beats(window, 0, window->corr_at_form, beats);
  int beat;

  if (run->options->leg_report) print_legs(run->out, window);
  if (!run->options->quiet) {
    print_packet(run->out, "", window, beats, count);
    if (window->abort_epoch) {
      static uint64_t aborted[MAX_RESULT_BEATS];
      int aborted_count = lbvm_result_beats(window, 1, 0, aborted);
      print_packet(run->out, "# or ", window, aborted, aborted_count);
    }
  }
  run->windows++;
  run->converged += window->dec.converged;
  if (window->dec.osd != OSD_NONE) {
    run->osd[0]++;
    run->osd[window->dec.osd]++;
    run->osd_flips += window->dec.osd_flips;
    run->osd_committed_flips += window->dec.osd_committed_flips;
  }
  run->aborted_alternatives += window->abort_epoch != 0;

  if (window->exp_serial != run->exp_serial[window->ctx] && frames->count < MAX_EXPERIMENTS) {
    run->exp_serial[window->ctx] = window->exp_serial;
    frames->frame[frames->count++] = 0;
  }
  if (frames->count) frames->frame[frames->count - 1] ^= window->flips;

  for (beat = 0; beat < count; beat++) lbvm_res_beat(beats[beat], beat == count - 1);
  if (lbvm_res_check(message)) {
    run->mismatches++;
    fprintf(stderr, "feedback mismatch: %s\n", message);
  }
}

static void drain(struct runner *run, int keep)
{
  while (lbvm_outstanding(-1) > keep) {
    struct lbvm_window *oldest = NULL;
    int ctx;
    for (ctx = 0; ctx < lbvm.num_ctx; ctx++) {
      struct lbvm_window *head = lbvm.ctx[ctx].head;
      if (head && (!oldest || head->serial < oldest->serial)) oldest = head;
    }
    drain_one(run, oldest);
  }
}

/* CASE FILES */
static FILE *open_case_file(const char *dir, const char *name, int required)
{
  char path[4096];
  FILE *file;
  snprintf(path, sizeof(path), "%s/%s", dir, name);
  file = fopen(path, "r");
  if (!file && required) fprintf(stderr, "cannot open %s\n", path);
  return file;
}

static int skip_line(const char *line)
{
  while (*line == ' ' || *line == '\t') line++;
  return *line == '#' || *line == '\n' || *line == '\r' || *line == 0;
}

static int load_tables(const char *dir)
{
  FILE *file = open_case_file(dir, "tables.txt", 1);
  char line[512];
  if (!file) return 1;
  while (fgets(line, sizeof(line), file)) {
    unsigned table_id;
    unsigned entry;
    unsigned word;
    unsigned data;
    if (skip_line(line)) continue;
    if (sscanf(line, "%x %x %x %x", &table_id, &entry, &word, &data) != 4) {
      fprintf(stderr, "tables.txt: bad line: %s", line);
      fclose(file);
      return 1;
    }
    lbvm_reg_write(REG_TBL_SEL, table_id);
    lbvm_reg_write(REG_TBL_ENTRY, entry);
    lbvm_reg_write(REG_TBL_WORD, word);
    lbvm_reg_write(REG_TBL_DATA, data);
  }
  fclose(file);
  return 0;
}

static int load_config(const char *dir)
{
  FILE *file = open_case_file(dir, "config.txt", 1);
  char line[512];
  if (!file) return 1;
  while (fgets(line, sizeof(line), file)) {
    unsigned addr;
    unsigned data;
    if (skip_line(line)) continue;
    if (sscanf(line, "%x %x", &addr, &data) != 2) {
      fprintf(stderr, "config.txt: bad line: %s", line);
      fclose(file);
      return 1;
    }
    lbvm_reg_write(addr, data);
  }
  fclose(file);
  return 0;
}

static int run_stream(struct runner *run, const char *dir)
{
  FILE *file = open_case_file(dir, "stream.txt", 1);
  char line[512];
  if (!file) return 1;
  while (fgets(line, sizeof(line), file)) {
    unsigned long long data;
    unsigned addr;
    unsigned value;
    int last;
    if (skip_line(line)) continue;
    switch (line[0]) {
      case 'B':
        if (sscanf(line + 1, "%d %llx", &last, &data) != 2) goto bad;
        lbvm_beat(data, last);
        break;
      case 'W': break;
      case 'X':
        if (sscanf(line + 1, "%x %x", &addr, &value) != 2) goto bad;
        lbvm_reg_write(addr, value);
        break;
      case 'Q': drain(run, 0); break;
      default: goto bad;
    }
    drain(run, DRAIN_LIMIT);
  }
  fclose(file);
  drain(run, 0);
  return 0;
bad:
  fprintf(stderr, "stream.txt: bad line: %s", line);
  fclose(file);
  return 1;
}

/* LOGICAL FAILURES AGAINST THE SAMPLED ERRORS */
static int compare_truth(struct runner *run, const char *dir)
{
  FILE *file = open_case_file(dir, "truth.txt", 1);
  struct frames *truth[MAX_CTX];
  char line[512];
  int experiments = 0;
  int failures = 0;
  int ctx;

  if (!file) return 1;
  for (ctx = 0; ctx < MAX_CTX; ctx++) truth[ctx] = (struct frames *)calloc(1, sizeof(struct frames));
  while (fgets(line, sizeof(line), file)) {
    unsigned line_ctx;
    unsigned round;
    unsigned long long flips;
    if (skip_line(line)) continue;
    if (sscanf(line, "%u %u %llx", &line_ctx, &round, &flips) != 3 || line_ctx >= MAX_CTX) {
      fprintf(stderr, "truth.txt: bad line: %s", line);
      fclose(file);
      return 1;
    }
    if ((round == 0 || truth[line_ctx]->count == 0) && truth[line_ctx]->count < MAX_EXPERIMENTS)
      truth[line_ctx]->frame[truth[line_ctx]->count++] = 0;
    truth[line_ctx]->frame[truth[line_ctx]->count - 1] ^= flips;
  }
  fclose(file);

  for (ctx = 0; ctx < MAX_CTX; ctx++) {
    int index;
    int count = truth[ctx]->count;
    if (run->decoded[ctx]->count != count)
      fprintf(run->out, "# ctx %d: %d experiments decoded, %d in truth.txt\n", ctx, run->decoded[ctx]->count, count);
    for (index = 0; index < count; index++) {
      experiments++;
      if (index >= run->decoded[ctx]->count || run->decoded[ctx]->frame[index] != truth[ctx]->frame[index]) {
        fprintf(run->out, "# failure %d %d\n", ctx, index);
        failures++;
      }
    }
    free(truth[ctx]);
  }
  fprintf(run->out, "# experiments %d logical_failures %d\n", experiments, failures);
  return 0;
}

/* ENTRY */
static void usage(const char *program)
{
  fprintf(stderr,
          "usage: %s [-b contexts,slot_words,cs_words,records] [-o relay,heat,corr] [-c] [-d osd] [-l] [-q]\n"
          "          [-t] [-p table,bank,entry,word]... casedir\n"
          "  -b  build sizes (default 4,24,64,128)\n"
          "  -o  build options (default 1,1,1)\n"
          "  -c  turn CTRL.corr_out on after the case's configuration\n"
          "  -d  write OSD after the case's configuration (1 enable, 3 enable and grow)\n"
          "  -l  print each window's legs\n"
          "  -q  print the summary only\n"
          "  -t  count logical failures against truth.txt and list the failed experiments\n"
          "  -p  store that table word with bad parity, and report the windows it flags\n",
          program);
}

int lbvm_case_main(int argc, char **argv, int use_double)
{
  struct lbvm_case_options options;
  struct runner run;
  const char *dir = NULL;
  char message[256];
  int flips[8][4];
  int flip_count = 0;
  int status = 0;
  int index;
  int ctx;

  memset(&options, 0, sizeof(options));
  options.num_ctx = 4;
  options.slot_words = 24;
  options.cs_words = 64;
  options.num_records = 128;
  options.relay = 1;
  options.heat = 1;
  options.corr = 1;
  options.osd = -1;
  for (index = 1; index < argc; index++) {
    if (!strcmp(argv[index], "-b") && index + 1 < argc) {
      if (sscanf(argv[++index], "%d,%d,%d,%d", &options.num_ctx, &options.slot_words, &options.cs_words,
                 &options.num_records) != 4) {
        usage(argv[0]);
        return 2;
      }
    } else if (!strcmp(argv[index], "-o") && index + 1 < argc) {
      if (sscanf(argv[++index], "%d,%d,%d", &options.relay, &options.heat, &options.corr) != 3) {
        usage(argv[0]);
        return 2;
      }
    } else if (!strcmp(argv[index], "-c")) {
      options.force_corr = 1;
    } else if (!strcmp(argv[index], "-d") && index + 1 < argc) {
      if (sscanf(argv[++index], "%i", &options.osd) != 1 || options.osd < 0) {
        usage(argv[0]);
        return 2;
      }
    } else if (!strcmp(argv[index], "-l")) {
      options.leg_report = 1;
    } else if (!strcmp(argv[index], "-q")) {
      options.quiet = 1;
    } else if (!strcmp(argv[index], "-t")) {
      options.truth = 1;
    } else if (!strcmp(argv[index], "-p") && index + 1 < argc && flip_count < 8) {
      int *flip = flips[flip_count++];
      if (sscanf(argv[++index], "%i,%i,%i,%i", &flip[0], &flip[1], &flip[2], &flip[3]) != 4) {
        usage(argv[0]);
        return 2;
      }
    } else if (argv[index][0] == '-' || dir) {
      usage(argv[0]);
      return 2;
    } else {
      dir = argv[index];
    }
  }
  if (!dir) {
    usage(argv[0]);
    return 2;
  }

  memset(&run, 0, sizeof(run));
  run.options = &options;
  run.out = stdout;
  for (ctx = 0; ctx < MAX_CTX; ctx++) run.decoded[ctx] = (struct frames *)calloc(1, sizeof(struct frames));

  lbvm_init(options.num_ctx, options.slot_words, options.cs_words, options.num_records, options.relay,
            options.heat, options.corr);
  lbvm.use_double = use_double;
  for (index = 0; index < flip_count; index++)
    lbvm_parity_arm(flips[index][0], flips[index][1], (unsigned)flips[index][2], (unsigned)flips[index][3]);
  if (load_tables(dir) || load_config(dir)) status = 2;
  if (!status && options.force_corr) lbvm_reg_write(REG_CTRL, lbvm.ctrl | 1u);
  if (!status && options.osd >= 0) lbvm_reg_write(REG_OSD, (unsigned)options.osd);
  if (!status && run_stream(&run, dir)) status = 2;

  if (!status) {
    fprintf(run.out, "# windows %d converged %d abortable %d\n", run.windows, run.converged,
            run.aborted_alternatives);
    fprintf(run.out, "# osd windows %d solved %d overflow %d failed %d flips %d committed %d\n", run.osd[0],
            run.osd[OSD_SOLVED], run.osd[OSD_OVERFLOW], run.osd[OSD_FAILED], run.osd_flips, run.osd_committed_flips);
    if (flip_count) {
      int flagged;
      int count;
      int candidates;
      lbvm_parity_summary(&flagged, &count, &candidates);
      lbvm_parity_tbl_err(0, message);
      fprintf(run.out, "# parity: %d windows flagged, %d flips not taken; %s\n", flagged, lbvm_parity_armed(),
              message);
    }
    if (options.truth && compare_truth(&run, dir)) status = 2;
    if (lbvm_violations(message)) {
      fprintf(run.out, "# violations: %s\n", message);
      status = 1;
    }
    if (run.mismatches) status = 1;
  }
  for (ctx = 0; ctx < MAX_CTX; ctx++) free(run.decoded[ctx]);
  lbvm_init(1, 1, 1, 0, 0, 0, 0);
  return status;
}
