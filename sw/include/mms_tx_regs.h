/* Halloysite-MMS transmit block registers, byte offsets from the block base */
#ifndef MMS_TX_REGS_H
#define MMS_TX_REGS_H

#define MMS_TX_ID                 0x000u
#define MMS_TX_CTRL               0x004u
#define MMS_TX_CMD                0x008u
#define MMS_TX_VERIFY_TIME        0x00Cu
#define MMS_TX_VERIFY_LIMIT       0x010u
#define MMS_TX_START_WORDS        0x014u
#define MMS_TX_STATUS             0x018u
#define MMS_TX_HOLD_ADVANCE       0x01Cu
#define MMS_TX_RELEASE_ADVANCE    0x020u
#define MMS_TX_GATE_CTRL          0x040u
#define MMS_TX_ADMIN_BASE_NS      0x044u
#define MMS_TX_ADMIN_BASE_SEC     0x048u
#define MMS_TX_ADMIN_CYCLE_TIME   0x04Cu
#define MMS_TX_ADMIN_LIST_LEN     0x050u
#define MMS_TX_OPER_BASE_NS       0x054u
#define MMS_TX_OPER_BASE_SEC      0x058u
#define MMS_TX_OPER_CYCLE_TIME    0x05Cu
#define MMS_TX_OPER_LIST_LEN      0x060u
#define MMS_TX_CNT_BASE           0x100u
#define MMS_TX_CNT(i)             (MMS_TX_CNT_BASE + 4u * (unsigned)(i))
#define MMS_TX_LIST_BASE          0x200u
#define MMS_TX_LIST_STATES(i)     (MMS_TX_LIST_BASE + 8u * (unsigned)(i))
#define MMS_TX_LIST_INTERVAL(i)   (MMS_TX_LIST_BASE + 8u * (unsigned)(i) + 4u)

#define MMS_TX_ID_VALUE           0x4D4D5411u

/* CTRL */
#define MMS_TX_CTRL_TX_EN         (1u << 0)
#define MMS_TX_CTRL_PRE_EN        (1u << 1)
#define MMS_TX_CTRL_VERIFY_DIS    (1u << 2)
#define MMS_TX_CTRL_ADD_FRAG_SHIFT 4
#define MMS_TX_CTRL_ADD_FRAG_MASK (3u << MMS_TX_CTRL_ADD_FRAG_SHIFT)
#define MMS_TX_CTRL_ADD_FRAG(n)   (((unsigned)(n) & 3u) << MMS_TX_CTRL_ADD_FRAG_SHIFT)
#define MMS_TX_CTRL_RESET         0x00000003u

/* CMD */
#define MMS_TX_CMD_CNT_CLEAR      (1u << 0)
#define MMS_TX_CMD_COMMIT         (1u << 1)

/* START_WORDS, beats of the start rule per class, 1 to 31 */
#define MMS_TX_START_EXP_SHIFT    0
#define MMS_TX_START_PRE_SHIFT    8
#define MMS_TX_START_MASK         0x1Fu
#define MMS_TX_START_WORDS_RESET  0x00000802u

/* STATUS: read-only but CONFIG_ERR, which clears on writing 1 */
#define MMS_TX_STATUS_VSTAT_SHIFT 0
#define MMS_TX_STATUS_VSTAT_MASK  (7u << MMS_TX_STATUS_VSTAT_SHIFT)
#define MMS_TX_STATUS_P_ACTIVE    (1u << 3)
#define MMS_TX_STATUS_HOLD        (1u << 4)
#define MMS_TX_STATUS_LINK_UP     (1u << 5)
#define MMS_TX_STATUS_PENDING     (1u << 6)
#define MMS_TX_STATUS_CONFIG_ERR  (1u << 7)
#define MMS_TX_STATUS_OPER_BANK   (1u << 8)
#define MMS_TX_STATUS_ENTRY_SHIFT 9
#define MMS_TX_STATUS_ENTRY_MASK  (0x1Fu << MMS_TX_STATUS_ENTRY_SHIFT)
#define MMS_TX_STATUS_COPY_BUSY   (1u << 14)
#define MMS_TX_STATUS_RESTART     (1u << 15)

/* Verify status values in STATUS.VSTAT */
enum mms_tx_vstat {
    MMS_TX_VSTAT_DISABLED = 0,
    MMS_TX_VSTAT_INITIAL = 1,
    MMS_TX_VSTAT_VERIFYING = 2,
    MMS_TX_VSTAT_SUCCEEDED = 3,
    MMS_TX_VSTAT_FAILED = 4
};

/* GATE_CTRL */
#define MMS_TX_GATE_EN            (1u << 0)
#define MMS_TX_GATE_ADMIN_STATES_SHIFT 8
#define MMS_TX_GATE_ADMIN_STATES_MASK (0xFFu << MMS_TX_GATE_ADMIN_STATES_SHIFT)
#define MMS_TX_GATE_CTRL_RESET    0x0000FF00u

/* Admin list word 0 */
#define MMS_TX_LIST_STATES_MASK   0xFFu
#define MMS_TX_LIST_OP_SHIFT      8
#define MMS_TX_LIST_OP_MASK       (3u << MMS_TX_LIST_OP_SHIFT)
#define MMS_TX_LIST_OP_SET_GATES        0u
#define MMS_TX_LIST_OP_SET_AND_HOLD     1u
#define MMS_TX_LIST_OP_SET_AND_RELEASE  2u
#define MMS_TX_LIST_WORD0(op, states) \
    ((((unsigned)(op) & 3u) << MMS_TX_LIST_OP_SHIFT) | ((unsigned)(states) & 0xFFu))
#define MMS_TX_LIST_DEPTH         32u

/* Field widths, limits and reset values */
#define MMS_TX_VERIFY_TIME_MASK   0x03FFFFFFu
#define MMS_TX_VERIFY_TIME_RESET  3125000u
#define MMS_TX_VERIFY_LIMIT_MASK  0x000000FFu
#define MMS_TX_VERIFY_LIMIT_RESET 3u
#define MMS_TX_NS_PER_SEC         1000000000u
#define MMS_TX_INTERVAL_MIN       64u
#define MMS_TX_INTERVAL_MAX       999999999u
#define MMS_TX_ADMIN_CYCLE_TIME_RESET 1000000u
#define MMS_TX_ADMIN_LIST_LEN_RESET 1u
#define MMS_TX_COMMIT_MARGIN_NS   2000u
#define MMS_TX_SMALL_STEP_MAX_NS  1000u
#define MMS_TX_ADVANCE_MASK       0x000000FFu

/* Counter indices */
enum mms_tx_counter {
    MMS_TX_CNT_EXP_FRAMES = 0,
    MMS_TX_CNT_PRE_WHOLE = 1,
    MMS_TX_CNT_PRE_PREEMPTED = 2,
    MMS_TX_CNT_FRAG = 3,
    MMS_TX_CNT_HOLD = 4,
    MMS_TX_CNT_VERIFY = 5,
    MMS_TX_CNT_RESPOND = 6,
    MMS_TX_CNT_EXP_UNDERRUN = 7,
    MMS_TX_CNT_PRE_UNDERRUN = 8,
    MMS_TX_CNT_EXP_LEN_ERR = 9,
    MMS_TX_CNT_PRE_LEN_ERR = 10,
    MMS_TX_CNT_EXP_ABORT = 11,
    MMS_TX_CNT_PRE_ABORT = 12,
    MMS_TX_CNT_COMMIT_REFUSED = 13,
    MMS_TX_CNT_PRE_ABANDONED = 14,
    MMS_TX_CNT_TIME_JUMPS = 15,
    MMS_TX_CNT_NUM = 16
};

/* Client tuser fields: length on the first beat, abort on the last */
#define MMS_TX_TUSER_LEN_MASK     0x3FFFu
#define MMS_TX_TUSER_ABORT        (1u << 15)

#endif
