#ifndef LBV_REGS_H
#define LBV_REGS_H

/* GLOBAL REGISTERS */
#define LBV_ID              0x000u
#define LBV_BUILD           0x004u
#define LBV_CTRL            0x008u
#define LBV_ALPHA_BETA      0x00Cu
#define LBV_IRQ_STATUS      0x010u
#define LBV_IRQ_ENABLE      0x014u
#define LBV_RELAY           0x018u
#define LBV_PWL_SHIFT       0x01Cu
#define LBV_TBL_SEL         0x020u
#define LBV_TBL_ENTRY       0x024u
#define LBV_TBL_WORD        0x028u
#define LBV_TBL_DATA        0x02Cu
#define LBV_TBL_ERR         0x030u
#define LBV_GSTATUS         0x034u
#define LBV_VERSION         0x038u
#define LBV_OSD             0x03Cu
#define LBV_DESC0           0x080u
#define LBV_DESC1           0x084u
#define LBV_DESC2           0x088u
#define LBV_DESC_PUSH       0x08Cu
#define LBV_DESC_DONE       0x090u

#define LBV_ID_VALUE        0x4C425044u
#define LBV_VERSION_VALUE   0x00010100u
#define LBV_VERSION_MAJOR(r)    LBV_GET(r, 16, 8)
#define LBV_VERSION_MINOR(r)    LBV_GET(r, 8, 8)
#define LBV_VERSION_PATCH(r)    LBV_GET(r, 0, 8)

/* counters, 32 bits, wrapping, cleared by reset only */
#define LBV_RESULTS         0x040u
#define LBV_BAD_PACKETS     0x044u
#define LBV_DECODE_CYCLES   0x048u
#define LBV_RECORDS         0x04Cu
#define LBV_EDGES           0x050u
#define LBV_STALLS          0x054u
#define LBV_IDLE_PRIOR      0x058u
#define LBV_IDLE_INGEST     0x05Cu
#define LBV_IDLE_CARRY      0x060u
#define LBV_FIRST_PRIOR     0x064u
#define LBV_WINDOWS         0x068u
#define LBV_ITERATIONS      0x06Cu
#define LBV_LEGS            0x070u
#define LBV_UNCONVERGED     0x074u
#define LBV_DMA_BEATS       0x078u
#define LBV_OSD_WINDOWS     0x0A0u
#define LBV_OSD_SOLVED      0x0A4u
#define LBV_OSD_OVERFLOW    0x0A8u
#define LBV_OSD_FAILED      0x0ACu
#define LBV_OSD_CYCLES      0x0B0u

/* CONTEXT REGISTERS */
#define LBV_CTX_BASE(ctx)   (0x100u + 0x40u * (unsigned)(ctx))
#define LBV_CFG0(ctx)       (LBV_CTX_BASE(ctx) + 0x00u)
#define LBV_CFG1(ctx)       (LBV_CTX_BASE(ctx) + 0x04u)
#define LBV_BUDGET(ctx)     (LBV_CTX_BASE(ctx) + 0x08u)
#define LBV_POSMAP0(ctx)    (LBV_CTX_BASE(ctx) + 0x0Cu)
#define LBV_POSMAP1(ctx)    (LBV_CTX_BASE(ctx) + 0x10u)
#define LBV_POSMAP2(ctx)    (LBV_CTX_BASE(ctx) + 0x14u)
#define LBV_CMD(ctx)        (LBV_CTX_BASE(ctx) + 0x18u)
#define LBV_STATUS(ctx)     (LBV_CTX_BASE(ctx) + 0x1Cu)
#define LBV_SEQ(ctx)        (LBV_CTX_BASE(ctx) + 0x20u)
#define LBV_TBLBANK(ctx)    (LBV_CTX_BASE(ctx) + 0x24u)

/* FIELDS: value of a field placed in its register */
#define LBV_FIELD(value, shift, width) \
  (((unsigned)(value) & ((1u << (width)) - 1u)) << (shift))
#define LBV_GET(reg, shift, width) (((unsigned)(reg) >> (shift)) & ((1u << (width)) - 1u))

/* BUILD */
#define LBV_BUILD_RELAY         (1u << 0)
#define LBV_BUILD_HEAT          (1u << 1)
#define LBV_BUILD_CORR          (1u << 2)
#define LBV_BUILD_OSD           (1u << 3)
#define LBV_BUILD_CONTEXTS(r)   (LBV_GET(r, 4, 4) + 1u)
#define LBV_BUILD_SLOT_WORDS(r) LBV_GET(r, 8, 16)

/* CTRL */
#define LBV_CTRL_CORR_OUT       (1u << 0)
#define LBV_CTRL_STRUCT_UPDATE  (1u << 1)

/* ALPHA_BETA: alpha has 4 fraction bits, beta is in LSBs */
#define LBV_ALPHA(a)            LBV_FIELD(a, 0, 5)
#define LBV_BETA(b)             LBV_FIELD(b, 8, 4)

/* IRQ_STATUS and IRQ_ENABLE (status bits clear on writing 1) */
#define LBV_IRQ_INGEST_ERROR    (1u << 0)
#define LBV_IRQ_PARITY_ERROR    (1u << 1)
#define LBV_IRQ_GRAPH_ERROR     (1u << 2)
#define LBV_IRQ_TABLE_REFUSED   (1u << 3)
#define LBV_IRQ_CONFIG_REFUSED  (1u << 4)
#define LBV_IRQ_DMA_ERROR       (1u << 5)
#define LBV_IRQ_DESC_DONE       (1u << 6)
#define LBV_IRQ_DESC_FULL       (1u << 7)

/* RELAY */
#define LBV_RELAY_LEGS(n)       LBV_FIELD(n, 0, 3)
#define LBV_RELAY_SOLUTIONS(n)  LBV_FIELD(n, 4, 3)
#define LBV_RELAY_ENABLE        (1u << 8)

/* OSD: sampled at the start of each window's decode */
#define LBV_OSD_ENABLE          (1u << 0)
#define LBV_OSD_GROW            (1u << 1)

/* TBL_SEL */
#define LBV_TBL_SEL_TABLE(id)   LBV_FIELD(id, 0, 5)
#define LBV_TBL_SEL_BANK(b)     LBV_FIELD(b, 8, 1)

/* TBL_ERR */
#define LBV_TBL_ERR_TABLE(r)    LBV_GET(r, 0, 5)
#define LBV_TBL_ERR_COUNT(r)    LBV_GET(r, 8, 8)
#define LBV_TBL_ERR_ENTRY(r)    LBV_GET(r, 16, 16)

/* GSTATUS */
#define LBV_GSTATUS_STRUCT_GRANT     (1u << 0)
#define LBV_GSTATUS_DESC_RUNNING     (1u << 1)
#define LBV_GSTATUS_DESC_WAITING(r)  LBV_GET(r, 8, 5)
#define LBV_GSTATUS_DONE_WAITING(r)  LBV_GET(r, 16, 5)

/* DESC0 to DESC2: staged descriptor, pushed by any write to DESC_PUSH */
#define LBV_DESC_DEPTH               16u
#define LBV_DESC_KIND_LOAD           1u
#define LBV_DESC_KIND_SWAP           2u
#define LBV_DESC0_KIND(k)            LBV_FIELD(k, 0, 2)
#define LBV_DESC0_TABLE(id)          LBV_FIELD(id, 8, 5)
#define LBV_DESC0_BANK(b)            LBV_FIELD(b, 16, 1)
#define LBV_DESC0_CTX_SET(mask)      LBV_FIELD(mask, 24, 8)
#define LBV_DESC1_FIRST(e)           LBV_FIELD(e, 0, 16)
#define LBV_DESC1_ENTRIES(n)         LBV_FIELD(n, 16, 16)

/* DESC_DONE: the read removes the completion it returns */
#define LBV_DESC_DONE_VALID          (1u << 31)
#define LBV_DESC_DONE_STATUS(r)      LBV_GET(r, 28, 2)
#define LBV_DESC_DONE_NUMBER(r)      LBV_GET(r, 0, 16)
#define LBV_DESC_STATUS_DONE         1u
#define LBV_DESC_STATUS_ERROR        2u
#define LBV_DESC_STATUS_REFUSED      3u

/* CFG0 and CFG1 */
#define LBV_CFG0_ENABLE         (1u << 0)
#define LBV_CFG0_ROUNDS(w)      LBV_FIELD(w, 8, 6)
#define LBV_CFG0_COMMIT(c)      LBV_FIELD(c, 16, 6)
#define LBV_CFG0_PHASES(p)      LBV_FIELD(p, 24, 2)
#define LBV_CFG1_DETS(m)        LBV_FIELD(m, 0, 10)
#define LBV_CFG1_ITER_LIMIT(n)  LBV_FIELD(n, 16, 8)

/* position maps: 18 positions of 4 bits over POSMAP0, POSMAP1 and POSMAP2 */
#define LBV_POSITIONS           18u
#define LBV_POS_INDEX(start, end, odd) (3u * (start) + (end) + 9u * (odd))
#define LBV_POS_INTERIOR        0u
#define LBV_POS_WINDOW_START    1u
#define LBV_POS_EXP_START       2u
#define LBV_POS_NOT_LAST        0u
#define LBV_POS_WINDOW_END      1u
#define LBV_POS_EXP_END         2u
#define LBV_POSMAP_REG(pos)     ((pos) / 8u)
#define LBV_POSMAP_SHIFT(pos)   (4u * ((pos) % 8u))

/* CMD */
#define LBV_CMD_ABORT           (1u << 0)

/* STATUS and SEQ */
#define LBV_STATUS_OPEN         (1u << 0)
#define LBV_STATUS_CONFIG_ERROR (1u << 1)
#define LBV_STATUS_LAST_ERROR(r)    LBV_GET(r, 2, 3)
#define LBV_STATUS_NEXT_ROUND(r)    LBV_GET(r, 16, 16)
#define LBV_SEQ_WINDOW(r)           LBV_GET(r, 0, 16)
#define LBV_SEQ_EXP_TAG(r)          LBV_GET(r, 16, 4)

/* TBLBANK */
#define LBV_TBLBANK_BANK(r)          LBV_GET(r, 0, 1)

/* STATUS.last_error codes */
#define LBV_ERR_NONE            0u
#define LBV_ERR_CTX_DISABLED    1u
#define LBV_ERR_SEQUENCE        2u
#define LBV_ERR_LENGTH          3u
#define LBV_ERR_FIRST_MID       4u

/* TABLES: id and 32-bit words per entry */
#define LBV_TBL_GRAPH           0u
#define LBV_TBL_TMPL_DIR        1u
#define LBV_TBL_MECH            2u
#define LBV_TBL_COL_CMT         3u
#define LBV_TBL_OBS             4u
#define LBV_TBL_BND             5u
#define LBV_TBL_LEG             6u
#define LBV_TBL_SCHED           7u
#define LBV_TBL_SCHED_DIR       8u
#define LBV_TBL_PWL             9u
#define LBV_TBL_HEAT            10u
#define LBV_TBL_BANKED(id)      ((id) >= LBV_TBL_LEG)

#define LBV_TBL_GRAPH_WORDS     81u
#define LBV_TBL_TMPL_DIR_WORDS  2u
#define LBV_TBL_MECH_WORDS      2u
#define LBV_TBL_COL_CMT_WORDS   1u
#define LBV_TBL_OBS_WORDS       1u
#define LBV_TBL_BND_WORDS       1u
#define LBV_TBL_LEG_WORDS       33u
#define LBV_TBL_SCHED_WORDS     1u
#define LBV_TBL_SCHED_DIR_WORDS 1u
#define LBV_TBL_PWL_WORDS       1u
#define LBV_TBL_HEAT_WORDS      1u

/* mechanism kinds, 10 bits per mechanism: kind in 9:8, argument in 7:0 */
#define LBV_MECH_NONE           0u
#define LBV_MECH_STATIC         1u
#define LBV_MECH_IDLE           2u
#define LBV_MECH_TRANSPORT      3u
#define LBV_MECH(kind, arg)     (LBV_FIELD(kind, 8, 2) | LBV_FIELD(arg, 0, 8))

#endif
