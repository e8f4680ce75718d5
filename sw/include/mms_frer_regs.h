/* Halloysite-MMS frame replication and elimination block registers, byte offsets from the block base */
#ifndef MMS_FRER_REGS_H
#define MMS_FRER_REGS_H

#define MMS_FRER_ID               0x000u
#define MMS_FRER_CTRL             0x004u
#define MMS_FRER_CMD              0x008u
#define MMS_FRER_TICK_CYCLES      0x00Cu
#define MMS_FRER_STALL_CYCLES     0x010u
#define MMS_FRER_STATUS           0x014u
#define MMS_FRER_STREAM_CMD       0x018u

/* Staging registers and install word of each table */
#define MMS_FRER_RCV_DA_HI        0x020u
#define MMS_FRER_RCV_DA_LO        0x024u
#define MMS_FRER_RCV_VLAN         0x028u
#define MMS_FRER_RCV_INSTALL      0x02Cu
#define MMS_FRER_GEN_DA_HI        0x030u
#define MMS_FRER_GEN_DA_LO        0x034u
#define MMS_FRER_GEN_VLAN         0x038u
#define MMS_FRER_GEN_INSTALL      0x03Cu

/* Port counters */
#define MMS_FRER_CNT_BASE         0x080u
#define MMS_FRER_CNT(i)           (MMS_FRER_CNT_BASE + 4u * (unsigned)(i))

/* Installed entries, read only, words DA_HI, DA_LO and VLAN */
#define MMS_FRER_RCV_TABLE_BASE   0x100u
#define MMS_FRER_RCV_TABLE_DA_HI(i) (MMS_FRER_RCV_TABLE_BASE + 16u * (unsigned)(i))
#define MMS_FRER_RCV_TABLE_DA_LO(i) (MMS_FRER_RCV_TABLE_BASE + 16u * (unsigned)(i) + 4u)
#define MMS_FRER_RCV_TABLE_VLAN(i)  (MMS_FRER_RCV_TABLE_BASE + 16u * (unsigned)(i) + 8u)
#define MMS_FRER_GEN_TABLE_BASE   0x200u
#define MMS_FRER_GEN_TABLE_DA_HI(i) (MMS_FRER_GEN_TABLE_BASE + 16u * (unsigned)(i))
#define MMS_FRER_GEN_TABLE_DA_LO(i) (MMS_FRER_GEN_TABLE_BASE + 16u * (unsigned)(i) + 4u)
#define MMS_FRER_GEN_TABLE_VLAN(i)  (MMS_FRER_GEN_TABLE_BASE + 16u * (unsigned)(i) + 8u)

/* Per-stream settings and generation state */
#define MMS_FRER_STREAM_BASE      0x300u
#define MMS_FRER_RCVY_CFG(i)      (MMS_FRER_STREAM_BASE + 16u * (unsigned)(i))
#define MMS_FRER_RESET_TICKS(i)   (MMS_FRER_STREAM_BASE + 16u * (unsigned)(i) + 4u)
#define MMS_FRER_GEN_SEQ(i)       (MMS_FRER_STREAM_BASE + 16u * (unsigned)(i) + 8u)
#define MMS_FRER_GEN_SENT(i)      (MMS_FRER_STREAM_BASE + 16u * (unsigned)(i) + 12u)

/* Recovery counters, read through the recovery engine with wait states */
#define MMS_FRER_RCVY_CNT_BASE    0x400u
#define MMS_FRER_RCVY_CNT(i, c)   (MMS_FRER_RCVY_CNT_BASE + 32u * (unsigned)(i) + 4u * (unsigned)(c))

#define MMS_FRER_ID_VALUE         0x4D4D4610u
#define MMS_FRER_STREAMS          16u

/* CTRL */
#define MMS_FRER_CTRL_RCV_EN      (1u << 0)
#define MMS_FRER_CTRL_GEN_EN      (1u << 1)
#define MMS_FRER_CTRL_STRIP       (1u << 2)
#define MMS_FRER_CTRL_DEFAULT_SHIFT 4
#define MMS_FRER_CTRL_DEFAULT_MASK (3u << MMS_FRER_CTRL_DEFAULT_SHIFT)
#define MMS_FRER_CTRL_DEFAULT(m)  (((unsigned)(m) & 3u) << MMS_FRER_CTRL_DEFAULT_SHIFT)
#define MMS_FRER_CTRL_RESET       0x00000017u

/* Egress masks in CTRL.DEFAULT and GEN_VLAN.MASK */
#define MMS_FRER_PORT_A           (1u << 0)
#define MMS_FRER_PORT_B           (1u << 1)

/* CMD */
#define MMS_FRER_CMD_CNT_CLEAR    (1u << 0)

/* STATUS, read only */
#define MMS_FRER_STATUS_DISCARD_A (1u << 0)
#define MMS_FRER_STATUS_DISCARD_B (1u << 1)

/* STREAM_CMD: one of RESET and CLEAR, with the stream */
#define MMS_FRER_SCMD_STREAM_MASK 0xFu
#define MMS_FRER_SCMD_RESET       (1u << 8)
#define MMS_FRER_SCMD_CLEAR       (1u << 9)

/* DA_HI holds DA octets 0 and 1 (octet 0 in 15:8), DA_LO octets 2 to 5 */
#define MMS_FRER_DA_HI_MASK       0xFFFFu

/* VLAN word of staging and tables; the mask is in the generation table only */
#define MMS_FRER_VLAN_VID_MASK    0xFFFu
#define MMS_FRER_VLAN_PRESENT     (1u << 12)
#define MMS_FRER_VLAN_MASK_SHIFT  16
#define MMS_FRER_VLAN_MASK_MASK   (3u << MMS_FRER_VLAN_MASK_SHIFT)

/* INSTALL, and the read-back fields of a table's DA_HI word */
#define MMS_FRER_INSTALL_INDEX_MASK 0xFu
#define MMS_FRER_INSTALL_VALID    (1u << 8)
#define MMS_FRER_TABLE_VALID      (1u << 31)
#define MMS_FRER_TABLE_EPOCH_SHIFT 24
#define MMS_FRER_TABLE_EPOCH_MASK (3u << MMS_FRER_TABLE_EPOCH_SHIFT)

/* RCVY_CFG */
#define MMS_FRER_RCFG_HIST_MASK   0x3Fu
#define MMS_FRER_RCFG_TAKE_NO_SEQ (1u << 8)
#define MMS_FRER_HIST_LEN_MIN     2u
#define MMS_FRER_HIST_LEN_MAX     32u

/* Field widths and reset values */
#define MMS_FRER_TICK_CYCLES_MASK 0x000FFFFFu
#define MMS_FRER_TICK_CYCLES_RESET 312500u
#define MMS_FRER_STALL_CYCLES_MASK 0x000FFFFFu
#define MMS_FRER_STALL_CYCLES_RESET 31250u
#define MMS_FRER_HIST_LEN_RESET   32u
#define MMS_FRER_RESET_TICKS_MASK 0xFFFFu
#define MMS_FRER_RESET_TICKS_RESET 2000u

/* Recovery counter indices; index 7 reads the state */
enum mms_frer_rcvy_counter {
    MMS_FRER_RC_PASSED = 0,
    MMS_FRER_RC_DISCARDED = 1,
    MMS_FRER_RC_OUT_OF_ORDER = 2,
    MMS_FRER_RC_ROGUE = 3,
    MMS_FRER_RC_LOST = 4,
    MMS_FRER_RC_TAGLESS = 5,
    MMS_FRER_RC_RESETS = 6,
    MMS_FRER_RC_STATE = 7
};

/* Recovery state word */
#define MMS_FRER_STATE_SEQ_MASK   0xFFFFu
#define MMS_FRER_STATE_TAKE_ANY   (1u << 16)

/* Port counter indices */
enum mms_frer_counter {
    MMS_FRER_CNT_A_FRAMES = 0,
    MMS_FRER_CNT_A_BAD = 1,
    MMS_FRER_CNT_A_NO_ROOM = 2,
    MMS_FRER_CNT_A_OVERSIZE = 3,
    MMS_FRER_CNT_A_ENC_ERR = 4,
    MMS_FRER_CNT_A_UNMATCHED = 5,
    MMS_FRER_CNT_B_FRAMES = 6,
    MMS_FRER_CNT_B_BAD = 7,
    MMS_FRER_CNT_B_NO_ROOM = 8,
    MMS_FRER_CNT_B_OVERSIZE = 9,
    MMS_FRER_CNT_B_ENC_ERR = 10,
    MMS_FRER_CNT_B_UNMATCHED = 11,
    MMS_FRER_CNT_GEN_FRAMES = 12,
    MMS_FRER_CNT_GEN_ABORT = 13,
    MMS_FRER_CNT_GEN_LEN_ERR = 14,
    MMS_FRER_CNT_GEN_UNMATCHED = 15,
    MMS_FRER_CNT_A_SENT = 16,
    MMS_FRER_CNT_A_SKIPPED = 17,
    MMS_FRER_CNT_B_SENT = 18,
    MMS_FRER_CNT_B_SKIPPED = 19,
    MMS_FRER_CNT_NUM = 20
};

#endif
