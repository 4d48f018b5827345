#ifndef LBV_MODEL_H
#define LBV_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* BUILD AND RESET */
void lbvm_init(int num_ctx, int slot_words, int cs_words, int num_records,
               int has_relay, int has_heat, int has_corr);
void lbvm_reset(void);

/* HOST PORT */
void lbvm_reg_write(unsigned addr, unsigned data);
int lbvm_reg_predict(unsigned addr, unsigned *data);

/* SYNDROME STREAM */
void lbvm_beat(unsigned long long data, int last);

/* RESULT CHECKING
   msg_out_256 is written with up to 256 bytes, so the import must pass a
   writable buffer (output byte msg[256]), never a string. NULL is allowed. */
void lbvm_res_beat(unsigned long long data, int last);
int lbvm_res_check(char *msg_out_256);
int lbvm_outstanding(int ctx);
/* Most iterations of one normal result checked so far, before the header's
   modulo 256 */
int lbvm_most_iterations(void);
int lbvm_violations(char *msg_out_256);

/* TABLE PARITY
   A flip is armed for the next write of one table word (the bank counts for
   banked tables only), and that word is stored with bad parity.
   lbvm_parity_tbl_err returns 0 when a TBL_ERR value read now fits the
   model, 1 when it does not and 2 when nothing can be said yet. */
void lbvm_parity_arm(int table_id, int bank, unsigned entry, unsigned word);
int lbvm_parity_armed(void);
int lbvm_parity_tbl_err(unsigned value, char *msg_out_256);
void lbvm_parity_summary(int *flagged, int *count, int *candidates);

/* The testbench has seen TBL_ERR count the prior reads of the first
   `windows` held windows of a context that read a bad word there, so if
   they come back aborted they have read the prior tables. Returns how many
   such windows the context holds. lbvm_parity_aborted_reads gives the
   number of aborted windows whose prior reads were counted. */
int lbvm_parity_prior_seen(int ctx, int windows);
int lbvm_parity_aborted_reads(void);

/* Windows formed while a swap of their context may have run unseen come
   back on the old bank, on the new one, or on either when both give the
   same result. */
void lbvm_swap_summary(int *old_bank, int *new_bank, int *either);

/* A SEQ read returned this value, so the windows below it are formed. */
void lbvm_seq_seen(int ctx, unsigned value);

/* The window of the context with this sequence number had not read its
   detectors when the last abort came, so it must come back aborted.
   Returns 0 when the context holds no such window. */
int lbvm_abort_unread(int ctx, int seq);

/* The last message of lbvm_res_check or lbvm_violations, for an import that
   returns string */
const char *lbvm_message(void);

#ifdef __cplusplus
}
#endif

#endif
