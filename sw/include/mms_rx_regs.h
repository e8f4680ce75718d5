/* Halloysite-MMS receive block registers, byte offsets from the block base */
#ifndef MMS_RX_REGS_H
#define MMS_RX_REGS_H

#define MMS_RX_ID                 0x000u
#define MMS_RX_CTRL               0x004u
#define MMS_RX_CMD                0x008u
#define MMS_RX_MAX_LEN            0x00Cu
#define MMS_RX_TS_OFFSET          0x010u
#define MMS_RX_CONFIRM_WAIT       0x014u
#define MMS_RX_RESUME_TIMEOUT     0x018u
#define MMS_RX_STATUS             0x01Cu
#define MMS_RX_CNT_BASE           0x100u
#define MMS_RX_CNT(i)             (MMS_RX_CNT_BASE + 4u * (unsigned)(i))

#define MMS_RX_ID_VALUE           0x4D4D5210u

/* CTRL */
#define MMS_RX_CTRL_RX_EN         (1u << 0)
#define MMS_RX_CTRL_PRE_EN        (1u << 1)
#define MMS_RX_CTRL_VR_EN         (1u << 2)
#define MMS_RX_CTRL_RESET         0x00000007u

/* CMD */
#define MMS_RX_CMD_CNT_CLEAR      (1u << 0)

/* STATUS: bits 0 and 1 read-only, the others clear on writing 1 */
#define MMS_RX_STATUS_LF_NOW      (1u << 0)
#define MMS_RX_STATUS_RF_NOW      (1u << 1)
#define MMS_RX_STATUS_LF_STICKY   (1u << 2)
#define MMS_RX_STATUS_RF_STICKY   (1u << 3)
#define MMS_RX_STATUS_VERIFY      (1u << 4)
#define MMS_RX_STATUS_RESPOND     (1u << 5)

/* Field widths and reset values */
#define MMS_RX_MAX_LEN_MASK       0x00003FFFu
#define MMS_RX_MAX_LEN_RESET      1522u
#define MMS_RX_WAIT_MASK          0x00FFFFFFu
#define MMS_RX_CONFIRM_WAIT_RESET 0x00FFFFFFu
#define MMS_RX_RESUME_TIMEOUT_RESET 0x0000FFFFu

/* Counter indices */
enum mms_rx_counter {
    MMS_RX_CNT_EXP_GOOD = 0,
    MMS_RX_CNT_EXP_FCS_ERR = 1,
    MMS_RX_CNT_EXP_RUNT = 2,
    MMS_RX_CNT_EXP_OVERSIZE = 3,
    MMS_RX_CNT_EXP_PHY_ERR = 4,
    MMS_RX_CNT_EXP_TRUNC = 5,
    MMS_RX_CNT_EXP_DROP = 6,
    MMS_RX_CNT_PRE_GOOD = 7,
    MMS_RX_CNT_PRE_FCS_ERR = 8,
    MMS_RX_CNT_PRE_RUNT = 9,
    MMS_RX_CNT_PRE_OVERSIZE = 10,
    MMS_RX_CNT_PRE_PHY_ERR = 11,
    MMS_RX_CNT_PRE_TRUNC = 12,
    MMS_RX_CNT_PRE_DROP = 13,
    MMS_RX_CNT_PRE_UNCONFIRMED = 14,
    MMS_RX_CNT_PRE_TIMEOUT = 15,
    MMS_RX_CNT_SMD_ERR = 16,
    MMS_RX_CNT_ASM_ERR = 17,
    MMS_RX_CNT_ASM_OK = 18,
    MMS_RX_CNT_FRAG_RX = 19,
    MMS_RX_CNT_VERIFY_GOOD = 20,
    MMS_RX_CNT_VERIFY_BAD = 21,
    MMS_RX_CNT_RESPOND_GOOD = 22,
    MMS_RX_CNT_RESPOND_BAD = 23,
    MMS_RX_CNT_ALIGN_ERR = 24,
    MMS_RX_CNT_CODE_ERR = 25,
    MMS_RX_CNT_BAD_PREAMBLE = 26,
    MMS_RX_CNT_SHORT = 27,
    MMS_RX_CNT_LINK_FAULT = 28,
    MMS_RX_CNT_NUM = 29
};

/* tuser status bits, on the last beat of a frame */
#define MMS_RX_ST_GOOD            (1u << 0)
#define MMS_RX_ST_FCS_ERR         (1u << 1)
#define MMS_RX_ST_RUNT            (1u << 2)
#define MMS_RX_ST_OVERSIZE        (1u << 3)
#define MMS_RX_ST_PHY_ERR         (1u << 4)
#define MMS_RX_ST_TRUNC           (1u << 5)
#define MMS_RX_ST_ASM_ERR         (1u << 6)
#define MMS_RX_ST_UNCONFIRMED     (1u << 7)

#endif
