/* Register offsets and reset values from the software header, and a CRC step, for the testbench */
#include <string.h>
#include <zlib.h>
#include "svdpi.h"
#include "mms_rx_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

struct header_entry {
    const char *name;
    unsigned int value;
};

static const struct header_entry header_table[] = {
    {"ID", MMS_RX_ID},
    {"CTRL", MMS_RX_CTRL},
    {"CMD", MMS_RX_CMD},
    {"MAX_LEN", MMS_RX_MAX_LEN},
    {"TS_OFFSET", MMS_RX_TS_OFFSET},
    {"CONFIRM_WAIT", MMS_RX_CONFIRM_WAIT},
    {"RESUME_TIMEOUT", MMS_RX_RESUME_TIMEOUT},
    {"STATUS", MMS_RX_STATUS},
    {"CNT_BASE", MMS_RX_CNT_BASE},
    {"CNT_NUM", MMS_RX_CNT_NUM},
    {"ID_VALUE", MMS_RX_ID_VALUE},
    {"CTRL_RX_EN", MMS_RX_CTRL_RX_EN},
    {"CTRL_PRE_EN", MMS_RX_CTRL_PRE_EN},
    {"CTRL_VR_EN", MMS_RX_CTRL_VR_EN},
    {"CTRL_RESET", MMS_RX_CTRL_RESET},
    {"CMD_CNT_CLEAR", MMS_RX_CMD_CNT_CLEAR},
    {"STATUS_LF_NOW", MMS_RX_STATUS_LF_NOW},
    {"STATUS_RF_NOW", MMS_RX_STATUS_RF_NOW},
    {"STATUS_LF_STICKY", MMS_RX_STATUS_LF_STICKY},
    {"STATUS_RF_STICKY", MMS_RX_STATUS_RF_STICKY},
    {"STATUS_VERIFY", MMS_RX_STATUS_VERIFY},
    {"STATUS_RESPOND", MMS_RX_STATUS_RESPOND},
    {"MAX_LEN_MASK", MMS_RX_MAX_LEN_MASK},
    {"MAX_LEN_RESET", MMS_RX_MAX_LEN_RESET},
    {"WAIT_MASK", MMS_RX_WAIT_MASK},
    {"CONFIRM_WAIT_RESET", MMS_RX_CONFIRM_WAIT_RESET},
    {"RESUME_TIMEOUT_RESET", MMS_RX_RESUME_TIMEOUT_RESET},
    {"CNT_EXP_GOOD", MMS_RX_CNT_EXP_GOOD},
    {"CNT_EXP_FCS_ERR", MMS_RX_CNT_EXP_FCS_ERR},
    {"CNT_EXP_RUNT", MMS_RX_CNT_EXP_RUNT},
    {"CNT_EXP_OVERSIZE", MMS_RX_CNT_EXP_OVERSIZE},
    {"CNT_EXP_PHY_ERR", MMS_RX_CNT_EXP_PHY_ERR},
    {"CNT_EXP_TRUNC", MMS_RX_CNT_EXP_TRUNC},
    {"CNT_EXP_DROP", MMS_RX_CNT_EXP_DROP},
    {"CNT_PRE_GOOD", MMS_RX_CNT_PRE_GOOD},
    {"CNT_PRE_FCS_ERR", MMS_RX_CNT_PRE_FCS_ERR},
    {"CNT_PRE_RUNT", MMS_RX_CNT_PRE_RUNT},
    {"CNT_PRE_OVERSIZE", MMS_RX_CNT_PRE_OVERSIZE},
    {"CNT_PRE_PHY_ERR", MMS_RX_CNT_PRE_PHY_ERR},
    {"CNT_PRE_TRUNC", MMS_RX_CNT_PRE_TRUNC},
    {"CNT_PRE_DROP", MMS_RX_CNT_PRE_DROP},
    {"CNT_PRE_UNCONFIRMED", MMS_RX_CNT_PRE_UNCONFIRMED},
    {"CNT_PRE_TIMEOUT", MMS_RX_CNT_PRE_TIMEOUT},
    {"CNT_SMD_ERR", MMS_RX_CNT_SMD_ERR},
    {"CNT_ASM_ERR", MMS_RX_CNT_ASM_ERR},
    {"CNT_ASM_OK", MMS_RX_CNT_ASM_OK},
    {"CNT_FRAG_RX", MMS_RX_CNT_FRAG_RX},
    {"CNT_VERIFY_GOOD", MMS_RX_CNT_VERIFY_GOOD},
    {"CNT_VERIFY_BAD", MMS_RX_CNT_VERIFY_BAD},
    {"CNT_RESPOND_GOOD", MMS_RX_CNT_RESPOND_GOOD},
    {"CNT_RESPOND_BAD", MMS_RX_CNT_RESPOND_BAD},
    {"CNT_ALIGN_ERR", MMS_RX_CNT_ALIGN_ERR},
    {"CNT_CODE_ERR", MMS_RX_CNT_CODE_ERR},
    {"CNT_BAD_PREAMBLE", MMS_RX_CNT_BAD_PREAMBLE},
    {"CNT_SHORT", MMS_RX_CNT_SHORT},
    {"CNT_LINK_FAULT", MMS_RX_CNT_LINK_FAULT},
    {"ST_GOOD", MMS_RX_ST_GOOD},
    {"ST_UNCONFIRMED", MMS_RX_ST_UNCONFIRMED},
};

/* Unknown names return all ones, which no offset or mask here has */
unsigned int mms_hdr_value(const char *name)
{
    size_t i;
    for (i = 0; i < sizeof header_table / sizeof header_table[0]; i++)
        if (strcmp(header_table[i].name, name) == 0)
            return header_table[i].value;
    return 0xFFFFFFFFu;
}

/* One octet appended to a zlib CRC-32 run; open-array arguments do not pass in every simulator */
unsigned int mms_crc32_octet(unsigned int crc, unsigned char octet)
{
    return (unsigned int)crc32((uLong)crc, &octet, 1);
}

#ifdef __cplusplus
}
#endif
