#ifndef LBVM_CASE_H
#define LBVM_CASE_H

#ifdef __cplusplus
extern "C" {
#endif

struct lbvm_case_options {
  int num_ctx;
  int slot_words;
  int cs_words;
  int num_records;
  int relay;
  int heat;
  int corr;
  int force_corr;
  int quiet;
  int truth;
  int leg_report;
  int osd; /* OSD value written after the configuration, -1 for none */
};

int lbvm_case_main(int argc, char **argv, int use_double);

#ifdef __cplusplus
}
#endif

#endif
