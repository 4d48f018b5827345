#ifndef LBVM_INTERNAL_H
#define LBVM_INTERNAL_H

#include <stdint.h>
#include "lbv_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ARRAY STRUCTURE */
#define NUM_BANKS 128
#define NUM_CNPS 8
#define CNP_LANES 16
#define SEG_LANES 8
#define BANK_BITS 7
#define BENES_STAGES 13
#define BENES_SWITCHES 64
#define MAX_ROW_EDGES 32

/* CAPACITIES */
#define MAX_CTX 8
#define MAX_ROUNDS 32
#define MAX_DETS 512
#define DET_WORDS 8 /* 64-bit words of one round's detectors */
#define NUM_POSITIONS 18
#define MAX_TEMPLATES 16
#define MAX_LEGS 5
#define RING_ROUNDS 64 /* rounds kept per context, indexed by round mod 64 */
#define MAX_RESULT_BEATS 16400 /* header, flips and 2 x 32 rounds x 255 words */
#define GRAPH_REC_WORDS 81
#define MAX_DET_BEATS 64 /* detector beats of one window */

/* TABLE IDS */
enum {
  TBL_GRAPH,
  TBL_TMPL_DIR,
  TBL_MECH,
  TBL_COL_CMT,
  TBL_OBS,
  TBL_BND,
  TBL_LEG,
  TBL_SCHED,
  TBL_SCHED_DIR,
  TBL_PWL,
  TBL_HEAT,
  NUM_TABLES
};

/* REGISTER OFFSETS */
#define REG_ID 0x000
#define REG_BUILD 0x004
#define REG_CTRL 0x008
#define REG_ALPHA_BETA 0x00C
#define REG_IRQ_STATUS 0x010
#define REG_IRQ_ENABLE 0x014
#define REG_RELAY 0x018
#define REG_PWL_SHIFT 0x01C
#define REG_TBL_SEL 0x020
#define REG_TBL_ENTRY 0x024
#define REG_TBL_WORD 0x028
#define REG_TBL_DATA 0x02C
#define REG_TBL_ERR 0x030
#define REG_VERSION 0x038
#define REG_OSD 0x03C
#define REG_RESULTS 0x040
#define REG_BAD_PACKETS 0x044
#define REG_DECODE_CYCLES 0x048
#define REG_RECORDS 0x04C
#define REG_EDGES 0x050
#define REG_STALLS 0x054
#define REG_IDLE_PRIOR 0x058
#define REG_IDLE_INGEST 0x05C
#define REG_IDLE_CARRY 0x060
#define REG_FIRST_PRIOR 0x064
#define REG_WINDOWS 0x068
#define REG_ITERATIONS 0x06C
#define REG_GSTATUS 0x034
#define REG_LEGS 0x070
#define REG_UNCONVERGED 0x074
#define REG_DMA_BEATS 0x078
#define REG_DESC0 0x080
#define REG_DESC1 0x084
#define REG_DESC2 0x088
#define REG_DESC_PUSH 0x08C
#define REG_DESC_DONE 0x090
#define REG_OSD_WINDOWS 0x0A0
#define REG_OSD_SOLVED 0x0A4
#define REG_OSD_OVERFLOW 0x0A8
#define REG_OSD_FAILED 0x0AC
#define REG_OSD_CYCLES 0x0B0
#define REG_CTX_BASE 0x100
#define REG_CTX_STRIDE 0x40
#define CTX_CFG0 0x00
#define CTX_CFG1 0x04
#define CTX_BUDGET 0x08
#define CTX_POSMAP0 0x0C
#define CTX_POSMAP1 0x10
#define CTX_POSMAP2 0x14
#define CTX_CMD 0x18
#define CTX_STATUS 0x1C
#define CTX_SEQ 0x20
#define CTX_TBLBANK 0x24

#define ID_VALUE 0x4C425044u
#define VERSION_VALUE 0x00010100u /* release 1.1.0 */

/* IRQ BITS */
#define IRQ_INGEST_ERROR 0x01u
#define IRQ_PARITY_ERROR 0x02u
#define IRQ_GRAPH_ERROR 0x04u
#define IRQ_TABLE_REFUSED 0x08u
#define IRQ_CONFIG_REFUSED 0x10u
#define IRQ_DMA_ERROR 0x20u
#define IRQ_DESC_DONE 0x40u
#define IRQ_DESC_FULL 0x80u
#define IRQ_ALL 0xFFu

/* BAD PACKET CAUSES */
#define ERR_CTX_DISABLED 1
#define ERR_SEQUENCE 2
#define ERR_LENGTH 3
#define ERR_FIRST_MID 4

/* TABLES */
struct lbvm_table {
  int entries;
  int words;
  int banked; /* two copies, bank 1 after bank 0 */
  uint32_t *data;
  uint8_t *parity;
  uint32_t stage[GRAPH_REC_WORDS];
  int stage_broken; /* a word of the staged entry was refused */
};

struct lbvm_seg {
  int valid;
  int first;
  int last;
  int slot;
  int det;
};

struct lbvm_record {
  uint8_t bank_valid[NUM_BANKS];
  uint8_t bank_offset[NUM_BANKS];
  uint8_t bank_word[NUM_BANKS];
  uint8_t lane_bank[NUM_BANKS]; /* bank routed to each lane */
  int pair[NUM_CNPS];
  struct lbvm_seg seg[NUM_CNPS][2];
  int group_last;
  int parity_error;
};

struct lbvm_tmpl {
  int rec_base;
  int rec_count;
  int words;
  int rows;
  int cs_words;
  int col_base;
  int parity_error;
};

/* WINDOW GRAPH */
struct lbvm_row {
  int round;
  int det;
  int key; /* (processor * capacity + check-state word) * 2 + half */
  int syn;
  int edges;
  int first_edge; /* index into the graph's edge pool */
};

struct lbvm_group {
  int first_row;
  int rows;
};

struct lbvm_graph {
  int rounds;
  int commit;
  int phases;
  int tmpl[MAX_ROUNDS];
  int col_base[MAX_ROUNDS];
  int words[MAX_ROUNDS];
  int base[MAX_ROUNDS + 1];
  int cs_base[MAX_ROUNDS + 1];
  int total_words;
  long row_count;
  int overflow; /* flagged before decode: words, record pool or detector beats */
  int error;    /* a graph error stops issue after the listed groups */
  int parity_error;
  int num_groups;
  struct lbvm_group *group;
  int num_rows;
  struct lbvm_row *row;
  int num_edges;
  int *edge_slot;
};

/* DECODE SETTINGS AND OUTCOME */
struct lbvm_legs {
  int count;     /* legs available, 1 without relay */
  int solutions; /* converged legs wanted */
  int limit[MAX_LEGS];
  int gamma[MAX_LEGS][NUM_BANKS];
  int alpha;
  int beta;
  int osd_enable;
  int osd_grow;
};

/* POST-PROCESSOR OUTCOME */
enum { OSD_NONE, OSD_SOLVED, OSD_OVERFLOW, OSD_FAILED };
#define OSD_COLUMNS 128
#define OSD_ROWS 256

/* Step of the post-processor that passed its column or row limit */
#define OSD_LIMIT_NONE 0
#define OSD_LIMIT_WALK0 1
#define OSD_LIMIT_GATHER0 2
#define OSD_LIMIT_WALK1 3
#define OSD_LIMIT_GATHER1 4

struct lbvm_decode {
  int decoded;
  int converged;
  int graph_error;
  int parity_error;
  int iterations;
  int legs;
  double weight;
  int osd;       /* OSD_NONE when the post-processor did not run */
  int osd_flips;
  int osd_committed_flips; /* of osd_flips, those in the committed rounds */
  int osd_limit; /* the step that passed a limit, for the case runner */
  uint8_t *decision; /* one byte per column slot of the window */
  /* per leg, for the case runner's leg report */
  int leg_iterations[MAX_LEGS];
  int leg_converged[MAX_LEGS];
  double leg_weight[MAX_LEGS];
  int leg_differs[MAX_LEGS]; /* committed slots differ from the best solution before this leg */
  int committed_leg;         /* -1 when undecoded */
};

/* TABLE WORD READ WITH BAD PARITY BY A WINDOW (lbvm_parity.c) */
#define PARITY_UNIT_ENGINE 0
#define PARITY_UNIT_COMMIT 1
#define PARITY_UNIT_PRIOR 2
#define MAX_PARITY_EVENTS 32

struct lbvm_parity_event {
  int unit;
  int table_id;
  unsigned entry;
  int first; /* may be the window's first bad read */
  int flag;  /* the window's result depends on the word */
};

/* WINDOW AWAITING ITS RESULT */
struct lbvm_window {
  int ctx;
  unsigned seq;
  unsigned long serial;
  unsigned long exp_serial;
  long start; /* experiment round index of round 0 */
  int rounds;
  int commit;
  int dets;
  int exp_first;
  int exp_last;
  int truncated;
  int corr_at_form;
  uint8_t sched[MAX_ROUNDS];
  uint64_t raw[MAX_ROUNDS][DET_WORDS];
  uint64_t syn[MAX_ROUNDS][DET_WORDS];
  struct lbvm_graph graph;
  struct lbvm_decode dec;
  uint64_t flips;
  int abort_epoch; /* 0 while no abort has met the window */
  int unread;      /* its detectors were seen unread after the abort */
  int tbl_bank;    /* latched at formation */
  struct lbvm_window *alt; /* the same window on the other bank, while a swap may have run */
  unsigned swap_number;    /* the swap that may have met the window */
  int prior_seen;  /* its prior generation was seen to read its bad words */
  int parity_events;
  struct lbvm_parity_event parity_event[MAX_PARITY_EVENTS];
  struct lbvm_window *next;
};

/* CONTEXT */
struct lbvm_round {
  long round;
  uint64_t raw[DET_WORDS];
  uint64_t det[DET_WORDS];
  int sched;
};

struct lbvm_carry {
  long round;
  uint64_t bits[DET_WORDS];
};

struct lbvm_context {
  uint32_t cfg0;
  uint32_t cfg1;
  uint32_t budget;
  uint32_t posmap[3];
  int enabled;
  int open;
  int config_error;
  int last_error;
  unsigned expected_round;
  unsigned seq;
  unsigned exp_tag;
  unsigned long exp_serial;
  long received; /* rounds of the running experiment */
  long next_start;
  uint64_t previous[DET_WORDS];
  struct lbvm_round ring[RING_ROUNDS];
  struct lbvm_carry carry[RING_ROUNDS];
  struct lbvm_window *head;
  struct lbvm_window *tail;
  int pending;
  int abort_epoch;
  int forced_abort_epoch;
  int tbl_bank;
  int swap_seen;          /* a window met by the swap below came back on its new bank */
  unsigned swap_number;
  unsigned seq_seen;      /* SEQ as last read: the windows below it are formed */
  /* received side, for the carry invariant */
  unsigned long rx_exp_serial;
  int rx_chain;
  struct lbvm_carry rx_carry[RING_ROUNDS];
};

/* INGEST */
struct lbvm_ingest {
  int active;
  int ctx;
  int cause;
  int beats;
  int bpr;
  int first;
  int final;
  int sched;
  unsigned round;
  int abort_epoch;
  uint64_t payload[DET_WORDS];
  int irq_cleared;
};

/* HOST SIDE: banks, structural grant, descriptors and DMA (lbvm_host.c) */
#define DESC_QUEUE 16
#define MEM_BUCKETS 4096

struct lbvm_mem_beat {
  uint32_t addr; /* beat address, a multiple of 16 */
  uint32_t word[4];
  int error;     /* response code on this beat, 0 for OKAY */
  struct lbvm_mem_beat *next;
};

struct lbvm_desc {
  uint32_t word[3];
  unsigned number;
  int watched; /* the refusal below was taken while the load could have started */
  int refused;
  int changed; /* and it changed before the load was seen to run */
  int reached; /* a swap that met the held windows of its contexts */
};

struct lbvm_host {
  int rules;         /* refusal rules on: set by the testbench, off for the model's own programs */
  int entries[NUM_TABLES];
  int grant_seen;    /* the grant was seen while struct_update is set */
  uint32_t desc[3];
  unsigned pushes;
  struct lbvm_desc waiting[DESC_QUEUE]; /* pushed, not yet seen to run */
  int waiting_count;
  uint32_t done[DESC_QUEUE];
  int done_count;
  unsigned long pops;
  int settled;       /* the block's queue was seen to match the model's */
  /* The load whose first burst was requested, until it is seen to complete.
     Before its last beat it certainly runs. */
  int load_active;
  int load_ending;
  int load_hold;     /* structural, started inside the grant */
  uint32_t load_addr;
  unsigned load_beats;
  unsigned load_beats_seen;
  uint32_t dma_beats;
  int dma_beats_known;
  int bank_failed[2];
  struct lbvm_mem_beat *bucket[MEM_BUCKETS];
};

/* MODEL STATE */
struct lbvm_state {
  int num_ctx;
  int slot_words;
  int cs_words;
  int num_records;
  int has_relay;
  int has_heat;
  int has_corr;
  int use_double; /* bp_double: the real-valued engine decodes */

  struct lbvm_table table[NUM_TABLES];
  struct lbvm_host host;
  struct lbvm_record *record;
  uint8_t *record_stale;

  uint32_t ctrl;
  uint32_t alpha_beta;
  uint32_t irq_status;
  uint32_t irq_enable;
  int ingest_irq_known;
  int graph_irq_known;
  uint32_t relay;
  uint32_t pwl_shift;
  uint32_t tbl_sel;
  uint32_t tbl_entry;
  uint32_t tbl_word;
  uint32_t tbl_err;
  uint32_t results;
  uint32_t bad_packets;
  uint32_t windows;
  uint32_t iterations;
  uint32_t legs;
  uint32_t unconverged;
  uint32_t osd;
  uint32_t osd_count[4]; /* windows that ran the post-processor, then by outcome */
  int read_bank;  /* bank of the banked tables for reads */
  int write_bank; /* bank of the banked tables for writes */

  struct lbvm_context ctx[MAX_CTX];
  struct lbvm_ingest in;
  unsigned long window_serial;
  unsigned long exp_serial;

  uint64_t rx[MAX_RESULT_BEATS];
  int rx_beats;
  int rx_complete;
  int rx_overflow;

  int violations;
  char violation[200];
  char message[256];

  /* programs: called with each window as it is formed */
  void (*on_window)(const struct lbvm_window *window);
};

extern struct lbvm_state lbvm;

/* HOST SIDE */
void lbvm_host_init(int mech_entries, int obs_entries, int bnd_entries, int sched_entries, int schedules);
void lbvm_struct_granted(void);
void lbvm_mem_write(unsigned addr, unsigned data);
void lbvm_mem_error(unsigned addr, int resp);
int lbvm_desc_done_pop(unsigned *value);
void lbvm_desc_expect(int *waiting, int *completions);
void lbvm_desc_settled(void);
int lbvm_desc_waiting(void);
void lbvm_gstatus_seen(unsigned value);
void lbvm_dma_request(unsigned addr);
void lbvm_dma_beat(int resp, int last);
int lbvm_swap_may_run(int ctx, unsigned *number);
void lbvm_swap_reach(int ctx, int bank, unsigned number);
void lbvm_host_watch(void);
int lbvm_ctx_seq(int ctx);
void lbvm_host_reset(void);
int lbvm_host_write(unsigned addr, uint32_t data);
int lbvm_host_predict(unsigned addr, uint32_t *data, int *known);
int lbvm_host_table_refused(int table_id);
int lbvm_bank_in_use(int bank);
int lbvm_struct_granted_now(void);

/* PARITY (lbvm_parity.c) */
void lbvm_parity_clear(void);
void lbvm_parity_reset(void);
void lbvm_parity_stage(int table_id, unsigned entry, unsigned word);
int lbvm_parity_staged(int table_id, unsigned word);
void lbvm_parity_stored(int table_id, int bank, unsigned entry);
void lbvm_parity_window(struct lbvm_window *window);
void lbvm_parity_done(const struct lbvm_window *window, int aborted);
void lbvm_parity_irq_cleared(void);
void lbvm_parity_err_cleared(void);
int lbvm_parity_irq_known(void);
int lbvm_parity_err_predict(uint32_t *value);
int lbvm_parity_bad_words(void);

/* ARITHMETIC */
int lbvm_sat8(int value);
int lbvm_sat10(int value);
int lbvm_llr8(uint32_t raw);
int lbvm_signed(uint32_t raw, int width);
int lbvm_floor_shift(int value, int shift);
int lbvm_norm(int magnitude, int alpha, int beta);
int lbvm_corr(int x);
int lbvm_boxplus(int a, int b);
double lbvm_boxplus_exact(double a, double b);

/* TABLES */
void lbvm_tables_init(void);
void lbvm_tables_clear(void);
void lbvm_tables_clear_stage(void);
int lbvm_table_words(int table_id);
int lbvm_table_write(int table_id, unsigned entry, unsigned word, uint32_t data);
void lbvm_table_refuse(int table_id);
uint32_t lbvm_table_read(int table_id, unsigned entry, unsigned word, int *parity_error);
const struct lbvm_record *lbvm_record(int index);
void lbvm_tmpl_read(int index, struct lbvm_tmpl *tmpl);
int lbvm_benes_route(const uint8_t *control, int log2_ports, int port);
void lbvm_benes_lanes(const uint8_t *control, uint8_t *lane_bank);

/* PRIORS */
int lbvm_prior_slot(int col_entry, int sched, int *parity_error);
double lbvm_prior_slot_exact(int col_entry, int sched, int *parity_error);

/* GRAPH */
int lbvm_position(int round, int rounds, int exp_first, int exp_last);
void lbvm_graph_build(struct lbvm_graph *graph, const struct lbvm_context *context,
                      const struct lbvm_window *window);
void lbvm_graph_free(struct lbvm_graph *graph);

/* DECODE */
struct lbvm_engine {
  void *state;
  int parity_error; /* a word behind a merged prior failed parity */
  void (*load)(void *state);
  void (*restart)(void *state, const int *gamma);
  void (*use_gamma)(void *state, const int *gamma);
  void (*row)(void *state, const struct lbvm_row *row, int first_iter, unsigned stamp, int *satisfied,
              int *flipped);
  void (*decisions)(void *state, uint8_t *decision);
  double (*weight)(void *state, const uint8_t *decision);
  double (*posterior)(void *state, int slot);
  void (*release)(void *state);
};

void lbvm_engine_fixed(struct lbvm_engine *engine, const struct lbvm_window *window, const struct lbvm_legs *legs);
void lbvm_engine_double(struct lbvm_engine *engine, const struct lbvm_window *window, const struct lbvm_legs *legs);
void lbvm_legs_sample(struct lbvm_legs *legs, const struct lbvm_context *context);
void lbvm_decode_window(struct lbvm_window *window, const struct lbvm_legs *legs);

/* POST-PROCESSOR */
int lbvm_osd_solve(const struct lbvm_graph *graph, uint8_t *decision, const int *reliability, int grow,
                   int *flips, int *limit);
void lbvm_osd_window(struct lbvm_decode *dec, const struct lbvm_graph *graph, const struct lbvm_engine *engine,
                     int grow);

/* INGEST AND WINDOWS */
void lbvm_ingest_reset(void);
void lbvm_context_abort(int ctx);
void lbvm_context_enable(int ctx, uint32_t cfg0);
int lbvm_ctx_rounds(const struct lbvm_context *context);
int lbvm_ctx_commit(const struct lbvm_context *context);
int lbvm_ctx_dets(const struct lbvm_context *context);
int lbvm_ctx_phases(const struct lbvm_context *context);
int lbvm_ctx_iter_limit(const struct lbvm_context *context);
void lbvm_window_free(struct lbvm_window *window);

/* COMMIT */
uint64_t lbvm_commit_flips(const struct lbvm_window *window, const uint8_t *decision);
void lbvm_commit_carry(const struct lbvm_window *window, const uint8_t *decision, struct lbvm_carry *carry);

/* RESULTS */
int lbvm_result_beats(const struct lbvm_window *window, int aborted, int corr, uint64_t *beats);
void lbvm_results_reset(void);
int lbvm_pending_graph_errors(void);
void lbvm_violation(const char *format, ...);

#ifdef __cplusplus
}
#endif

#endif
