/* Cornettin-MBIST register map for software on the APB4 slave */
#ifndef CNM_MBIST_REGS_H
#define CNM_MBIST_REGS_H

/*
 * Offsets are byte offsets from the block's APB base. The TAP register
 * access instruction takes word addresses, which CNM_REG_WORD gives.
 */
#define CNM_REG_WORD(offset) ((offset) >> 2)

/* Registers */
#define CNM_REG_ID          0x000u
#define CNM_REG_CTRL        0x004u
#define CNM_REG_STATUS      0x008u
#define CNM_REG_BUDGET      0x00Cu
#define CNM_REG_ALGO        0x010u
#define CNM_REG_BGSEL       0x014u
#define CNM_REG_RANGE       0x018u
#define CNM_REG_POWERON     0x01Cu
#define CNM_REG_FUSE        0x020u
#define CNM_REG_SEL         0x024u
#define CNM_REG_RESULT      0x028u
#define CNM_REG_IMAGE_LO    0x02Cu
#define CNM_REG_IMAGE_HI    0x030u
#define CNM_REG_SPARE_MAP   0x034u
#define CNM_REG_ELEM(e)     (0x040u + 4u * (e))
#define CNM_NUM_ELEMS       16u
#define CNM_REG_IRQ_STATUS  0x080u
#define CNM_REG_IRQ_ENABLE  0x084u
#define CNM_REG_ONL_BASE    0x100u
#define CNM_REG_REC_BASE    0x180u
#define CNM_REG_LBIST_BASE  0x200u
#define CNM_UNIT_BLOCK_SIZE 0x080u
#define CNM_REG_RET_PAUSE   0x280u
#define CNM_REG_RET_LEVEL   0x284u
#define CNM_REG_RET_TIMEOUT 0x288u
#define CNM_REG_RET_STATUS  0x28Cu

#define CNM_ID_VALUE        0xC0A70100u

/* CTRL commands, self-clearing */
#define CNM_CTRL_RUN        (1u << 0)
#define CNM_CTRL_FUSE_PROG  (1u << 1)
#define CNM_CTRL_RELOAD     (1u << 2)
#define CNM_CTRL_LBIST      (1u << 3)

/* STATUS, sticky bits are cleared by writing 1 */
#define CNM_ST_BUSY          (1u << 0)
#define CNM_ST_FUNC_READY    (1u << 1)
#define CNM_ST_POWERON_DONE  (1u << 2)
#define CNM_ST_RUN_DONE      (1u << 3)
#define CNM_ST_UNREPAIRABLE  (1u << 4)
#define CNM_ST_TRANSIENT     (1u << 5)
#define CNM_ST_CHAIN_ERR     (1u << 6)
#define CNM_ST_FUSE_BUSY     (1u << 7)
#define CNM_ST_FUSE_DONE     (1u << 8)
#define CNM_ST_FUSE_ERR      (1u << 9)
#define CNM_ST_FUSE_FULL     (1u << 10)
#define CNM_ST_PORT_ERR      (1u << 11)
#define CNM_ST_CMD_ERR       (1u << 12)
#define CNM_ST_IN_USE_UNREP  (1u << 13)
#define CNM_ST_RET_ERR       (1u << 14)

/* IRQ_STATUS and IRQ_ENABLE */
#define CNM_IRQ_POWERON_DONE (1u << 0)
#define CNM_IRQ_RUN_DONE     (1u << 1)
#define CNM_IRQ_UNREPAIRABLE (1u << 2)
#define CNM_IRQ_CHAIN_ERR    (1u << 3)
#define CNM_IRQ_FUSE_DONE    (1u << 4)
#define CNM_IRQ_FUSE_ERR     (1u << 5)
#define CNM_IRQ_PORT_ERR     (1u << 6)
#define CNM_IRQ_CMD_ERR      (1u << 7)
#define CNM_IRQ_ONL_REPAIR   (1u << 8)
#define CNM_IRQ_ONL_ERROR    (1u << 9)
#define CNM_IRQ_REC_TRIGGER  (1u << 10)
#define CNM_IRQ_REC_FROZEN   (1u << 11)
#define CNM_IRQ_LBIST_DONE   (1u << 12)
#define CNM_IRQ_RET_ERR      (1u << 13)
#define CNM_NUM_IRQ          14u

/* BUDGET */
#define CNM_BUDGET_MASK      0x3Fu
#define CNM_BUDGET_MAX       32u

/* ALGO */
#define CNM_ALGO_ALG_MASK       0x7u
#define CNM_ALGO_ROW_FAST       (1u << 3)
#define CNM_ALGO_NUM_ELEMS_LSB  4u
#define CNM_ALGO_NUM_ELEMS_MASK (0x1Fu << 4)
#define CNM_ALG_MATS_PLUS       0u
#define CNM_ALG_MARCH_X         1u
#define CNM_ALG_MARCH_CM        2u
#define CNM_ALG_MARCH_B         3u
#define CNM_ALG_RETENTION       4u
#define CNM_ALG_INIT            5u
#define CNM_ALG_TABLE           7u

/* BGSEL, one bit per background code */
#define CNM_BG_SOLID       0u
#define CNM_BG_CHECKER     1u
#define CNM_BG_ROW_STRIPE  2u
#define CNM_BG_COL_STRIPE  3u
#define CNM_BG_INTRA       4u
#define CNM_NUM_BG         13u

/* RANGE */
#define CNM_RANGE_FIRST_LSB 0u
#define CNM_RANGE_LAST_LSB  8u
#define CNM_NUM_ARRAYS      176u
#define CNM_NUM_ALL_ARRAYS  180u

/* Shared spare arrays: spare p is array 176 + p and serves banks 2p and 2p + 1 */
#define CNM_NUM_SPARE_ARRAYS 4u
#define CNM_SPARE_ID_BASE    176u
#define CNM_IMG_MAP_BASE     180u
#define CNM_IMG_MAP_WORD(p)  (180u + (p))

/* SPARE_MAP, one byte per spare array */
#define CNM_SPARE_MAP_LSB(p)    (8u * (p))
#define CNM_SPARE_MAP_WAY_MASK  0xFu
#define CNM_SPARE_MAP_BANK      (1u << 4)
#define CNM_SPARE_MAP_VALID     (1u << 5)
#define CNM_SPARE_MAP_CAND      (1u << 6)
#define CNM_SPARE_MAP_BAD       (1u << 7)

/* Low-voltage retention screening: RET_PAUSE is count x 16^prescale cycles */
#define CNM_RET_PAUSE_COUNT_MASK     0xFFFFFFu
#define CNM_RET_PAUSE_PRESCALE_LSB   24u
#define CNM_RET_PAUSE_PRESCALE_MASK  (0x3u << 24)
#define CNM_RET_LEVEL_MASK           0x3u
#define CNM_RET_TIMEOUT_MASK         0xFFFFFFu
#define CNM_RET_TIMEOUT_MIN          64u
#define CNM_RET_ST_ID_MASK           0xFFu
#define CNM_RET_ST_CAUSE_LSB         8u
#define CNM_RET_ST_CAUSE_MASK        (0x7u << 8)
#define CNM_RET_ST_REQ               (1u << 16)
#define CNM_RET_ST_ACK               (1u << 17)
#define CNM_RET_ST_NOT_NOMINAL       (1u << 18)
#define CNM_RET_ST_HOLD_ACK          (1u << 19)
#define CNM_RET_NO_ARRAY             0xFFu
#define CNM_RET_CAUSE_NONE           0u
#define CNM_RET_CAUSE_RISE           1u
#define CNM_RET_CAUSE_FALL           2u
#define CNM_RET_CAUSE_WITHDRAW       3u
#define CNM_RET_CAUSE_SPURIOUS       4u

/* FUSE */
#define CNM_FUSE_USED_LSB   0u
#define CNM_FUSE_BAD_LSB    8u

/* ELEMn */
#define CNM_ELEM_NUM_OPS_MASK  0x7u
#define CNM_ELEM_DIR_LSB       3u
#define CNM_ELEM_DIR_UP        0u
#define CNM_ELEM_DIR_DOWN      1u
#define CNM_ELEM_DIR_EITHER    2u
#define CNM_ELEM_PAUSE         (1u << 5)
#define CNM_ELEM_OPS_LSB       6u
#define CNM_ELEM_LV            (1u << 6)
#define CNM_ELEM_OP_R0         0u
#define CNM_ELEM_OP_R1         1u
#define CNM_ELEM_OP_W0         2u
#define CNM_ELEM_OP_W1         3u
#define CNM_ELEM_PAUSE_LEN_LSB 18u

/* RESULT entry */
#define CNM_RES_TESTED         (1u << 0)
#define CNM_RES_FAILED         (1u << 1)
#define CNM_RES_UNREPAIRABLE   (1u << 2)
#define CNM_RES_TRANSIENT      (1u << 3)
#define CNM_RES_OVERFLOW       (1u << 4)
#define CNM_RES_REPAIRED       (1u << 5)
#define CNM_RES_ROWS_USED_LSB  6u
#define CNM_RES_SPIO_USED      (1u << 9)
#define CNM_RES_SPARE_BAD_LSB  10u
#define CNM_RES_SPIO_BAD       (1u << 14)
#define CNM_RES_HARD           (1u << 15)
#define CNM_RES_FAIL_COUNT_LSB 16u
#define CNM_RES_REPLACED       (1u << 24)
#define CNM_RES_SPARE_LSB      25u
#define CNM_RES_SPARE_MASK     (0x3u << 25)
#define CNM_RES_IN_USE         (1u << 27)

/* Repair image entry, bit positions in the 64-bit entry (IMAGE_HI holds 63:32) */
#define CNM_IMG_SPARE_LSB(i)      (12u * (i))
#define CNM_IMG_SPARE_CAND(i)     (12u * (i))
#define CNM_IMG_SPARE_FUSED(i)    (12u * (i) + 1u)
#define CNM_IMG_SPARE_ROW_LSB(i)  (12u * (i) + 2u)
#define CNM_IMG_SPARE_VALID(i)    (12u * (i) + 11u)
#define CNM_IMG_COL_CAND          48u
#define CNM_IMG_COL_FUSED         49u
#define CNM_IMG_COL_IDX_LSB       50u
#define CNM_IMG_COL_VALID         57u
#define CNM_IMG_RETIRED_LSB       58u
#define CNM_IMG_SPIO_RETIRED      62u

/* Map word of a spare array in the image (SEL 180 to 183), bit positions */
#define CNM_IMG_MAP_WAY_LSB       0u
#define CNM_IMG_MAP_BANK          4u
#define CNM_IMG_MAP_VALID         5u
#define CNM_IMG_MAP_FUSED         6u
#define CNM_IMG_MAP_CAND          7u
#define CNM_IMG_MAP_BAD           8u

/* eFuse record, as a word of the fuse macro */
#define CNM_FUSE_REC_SEAL         (1u << 31)
#define CNM_FUSE_REC_KIND_LSB     29u
#define CNM_FUSE_REC_ID_LSB       21u
#define CNM_FUSE_REC_SPARE_LSB    19u
#define CNM_FUSE_REC_ADDR_LSB     10u
#define CNM_FUSE_REC_CRC_MASK     0xFFu
#define CNM_FUSE_REC_MAP_BAD      (1u << 18)
#define CNM_FUSE_KIND_MAP         0u
#define CNM_FUSE_KIND_ROW         1u
#define CNM_FUSE_KIND_COL         2u
#define CNM_FUSE_KIND_RETIRE      3u

/* Online engine block */
#define CNM_ONL_CTRL        0x100u
#define CNM_ONL_MASK(i)     (0x104u + 4u * (i))
#define CNM_ONL_INTERVAL    0x114u
#define CNM_ONL_STARVE      0x118u
#define CNM_ONL_RETRY       0x11Cu
#define CNM_ONL_TIMEOUT     0x120u
#define CNM_ONL_STATUS      0x124u
#define CNM_ONL_SLICES      0x128u
#define CNM_ONL_COUNTS      0x12Cu
#define CNM_ONL_LOG_STATUS  0x130u
#define CNM_ONL_LOG         0x134u
#define CNM_ONL_MIGRATE     0x138u
#define CNM_ONL_INIT(i)     (0x140u + 4u * (i))

/* ONL_STATUS */
#define CNM_ONL_ST_STATE_MASK     0xFu
#define CNM_ONL_STATE_SPARE_TEST  12u
#define CNM_ONL_STATE_COPY        13u
#define CNM_ONL_STATE_SWITCH      14u
#define CNM_ONL_STATE_MAP_READ    15u

/* ONL_LOG entry */
#define CNM_ONL_LOG_VALID         (1u << 31)
#define CNM_ONL_LOG_KIND_LSB      24u
#define CNM_ONL_LOG_KIND_MASK     (0xFu << 24)
#define CNM_ONL_LOG_ARRAY_LSB     16u
#define CNM_ONL_LOG_ADDR_MASK     0x1FFu
#define CNM_ONL_LOG_NOT_INIT         1u
#define CNM_ONL_LOG_TRANSIENT        2u
#define CNM_ONL_LOG_UNLOCATED        3u
#define CNM_ONL_LOG_LOCK_TIMEOUT     4u
#define CNM_ONL_LOG_UNREPAIRABLE     5u
#define CNM_ONL_LOG_REPAIRED         6u
#define CNM_ONL_LOG_MIGRATED         7u
#define CNM_ONL_LOG_SPARE_BAD        8u
#define CNM_ONL_LOG_MIGRATE_REFUSED  9u
#define CNM_ONL_LOG_MIGRATE_STOPPED  10u

/* ONL_MIGRATE: a write names the way to move, a read shows the last command */
#define CNM_ONL_MIGRATE_WAY_LSB       0u
#define CNM_ONL_MIGRATE_BANK_LSB      4u
#define CNM_ONL_MIGRATE_BUSY          (1u << 0)
#define CNM_ONL_MIGRATE_STEP_LSB      1u
#define CNM_ONL_MIGRATE_STEP_MASK     (0x3u << 1)
#define CNM_ONL_MIGRATE_LAST_WAY_LSB  4u
#define CNM_ONL_MIGRATE_LAST_BANK_LSB 8u

/* Recorder block */
#define CNM_REC_CTRL        0x180u
#define CNM_REC_STATUS      0x184u
#define CNM_REC_FILTER      0x188u
#define CNM_REC_SET         0x18Cu
#define CNM_REC_TRIG_VAL    0x190u
#define CNM_REC_TRIG_MSK    0x194u
#define CNM_REC_PRE         0x198u
#define CNM_REC_POST        0x19Cu
#define CNM_REC_COUNT       0x1A0u
#define CNM_REC_LOSS        0x1A4u
#define CNM_REC_SEQ         0x1A8u
#define CNM_REC_MISR        0x1ACu
#define CNM_REC_RD_INDEX    0x1B0u
#define CNM_REC_RD_LO       0x1B4u
#define CNM_REC_RD_HI       0x1B8u

#define CNM_REC_CTRL_ENABLE   (1u << 0)
#define CNM_REC_CTRL_TRIG_EN  (1u << 1)
#define CNM_REC_CTRL_TRIGGER  (1u << 4)
#define CNM_REC_CTRL_FREEZE   (1u << 5)
#define CNM_REC_CTRL_RESTART  (1u << 6)

#define CNM_REC_ST_FROZEN     (1u << 0)
#define CNM_REC_ST_TRIGGERED  (1u << 1)
#define CNM_REC_ST_WRAPPED    (1u << 2)
#define CNM_REC_ST_LOSS       (1u << 3)
#define CNM_REC_ST_WR_PTR_LSB 16u

/* Recorder record, bit positions in the 64-bit record (RD_HI holds 63:32) */
#define CNM_RECORD_SEQ_LSB    0u
#define CNM_RECORD_DELTA_LSB  16u
#define CNM_RECORD_COUNT_LSB  32u
#define CNM_RECORD_EVT_LSB    44u
#define CNM_RECORD_LOSS       63u

/* Logic BIST block, in both builds */
#define CNM_LBIST_CTRL      0x200u
#define CNM_LBIST_SHIFT     0x204u
#define CNM_LBIST_PATTERNS  0x208u
#define CNM_LBIST_SEED      0x20Cu
#define CNM_LBIST_MASK      0x210u
#define CNM_LBIST_EXPECT    0x214u
#define CNM_LBIST_SIG1      0x218u
#define CNM_LBIST_SIG2      0x21Cu
#define CNM_LBIST_STATUS    0x220u

#define CNM_LBIST_CTRL_CAPTURES_MASK 0x3u
#define CNM_LBIST_CTRL_TP_EN         (1u << 2)
#define CNM_LBIST_CTRL_REPEAT        (1u << 3)
#define CNM_LBIST_CTRL_DIV_LSB       4u
#define CNM_LBIST_CTRL_DIV_MASK      (0x3u << 4)
#define CNM_LBIST_CTRL_DEAD_LSB      8u
#define CNM_LBIST_CTRL_DEAD_MASK     (0xFu << 8)
#define CNM_LBIST_CTRL_RST_LEN_LSB   16u
#define CNM_LBIST_CTRL_RST_LEN_MASK  (0xFFu << 16)
#define CNM_LBIST_SHIFT_MASK         0x7FFu
#define CNM_LBIST_SHIFT_MAX          1024u
#define CNM_LBIST_PATTERNS_MASK      0xFFFFu

#define CNM_LBIST_ST_BUSY      (1u << 0)
#define CNM_LBIST_ST_DONE      (1u << 1)
#define CNM_LBIST_ST_PASS      (1u << 2)
#define CNM_LBIST_ST_FAIL      (1u << 3)
#define CNM_LBIST_ST_HARD      (1u << 4)
#define CNM_LBIST_ST_UNSTABLE  (1u << 5)
#define CNM_LBIST_ST_REPEATED  (1u << 6)
#define CNM_LBIST_ST_POWERON   (1u << 7)

/* Event fields, bit positions within the record's event field */
#define CNM_EVT_OWN_LSB       0u
#define CNM_EVT_WAY_LSB       2u
#define CNM_EVT_SET_LSB       6u
#define CNM_EVT_KIND_LSB      13u
#define CNM_EVT_BANK_LSB      16u

#endif
