// Register map, byte addresses on the 12-bit APB bus

localparam integer APB_ADDR_W = 12;
localparam integer APB_DATA_W = 32;

localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_CTRL = 12'h004;
localparam [11:0] REG_CMD = 12'h008;
localparam [11:0] REG_MAX_LEN = 12'h00C;
localparam [11:0] REG_TS_OFFSET = 12'h010;
localparam [11:0] REG_CONFIRM_WAIT = 12'h014;
localparam [11:0] REG_RESUME_TIMEOUT = 12'h018;
localparam [11:0] REG_STATUS = 12'h01C;
localparam [11:0] REG_CNT_BASE = 12'h100;

localparam [31:0] ID_VALUE = 32'h4D4D_5210;

// CTRL fields
localparam integer CTRL_RX_EN = 0;
localparam integer CTRL_PRE_EN = 1;
localparam integer CTRL_VR_EN = 2;
localparam [31:0] CTRL_RESET = 32'h0000_0007;

// CMD fields
localparam integer CMD_CNT_CLEAR = 0;

// STATUS fields: current values are read-only, sticky bits clear on writing 1
localparam integer STATUS_LF_NOW = 0;
localparam integer STATUS_RF_NOW = 1;
localparam integer STATUS_LF_STICKY = 2;
localparam integer STATUS_RF_STICKY = 3;
localparam integer STATUS_VERIFY_STICKY = 4;
localparam integer STATUS_RESPOND_STICKY = 5;

// Reset values
localparam [13:0] MAX_LEN_RESET = 14'd1522;
localparam [31:0] TS_OFFSET_RESET = 32'd0;
localparam [23:0] CONFIRM_WAIT_RESET = 24'hFF_FFFF;
localparam [23:0] RESUME_TIMEOUT_RESET = 24'h00_FFFF;

// Counters, at REG_CNT_BASE + 4 * index
localparam integer CNT_EXP_GOOD = 0;
localparam integer CNT_EXP_FCS_ERR = 1;
localparam integer CNT_EXP_RUNT = 2;
localparam integer CNT_EXP_OVERSIZE = 3;
localparam integer CNT_EXP_PHY_ERR = 4;
localparam integer CNT_EXP_TRUNC = 5;
localparam integer CNT_EXP_DROP = 6;
localparam integer CNT_PRE_GOOD = 7;
localparam integer CNT_PRE_FCS_ERR = 8;
localparam integer CNT_PRE_RUNT = 9;
localparam integer CNT_PRE_OVERSIZE = 10;
localparam integer CNT_PRE_PHY_ERR = 11;
localparam integer CNT_PRE_TRUNC = 12;
localparam integer CNT_PRE_DROP = 13;
localparam integer CNT_PRE_UNCONFIRMED = 14;
localparam integer CNT_PRE_TIMEOUT = 15;
localparam integer CNT_SMD_ERR = 16;
localparam integer CNT_ASM_ERR = 17;
localparam integer CNT_ASM_OK = 18;
localparam integer CNT_FRAG_RX = 19;
localparam integer CNT_VERIFY_GOOD = 20;
localparam integer CNT_VERIFY_BAD = 21;
localparam integer CNT_RESPOND_GOOD = 22;
localparam integer CNT_RESPOND_BAD = 23;
localparam integer CNT_ALIGN_ERR = 24;
localparam integer CNT_CODE_ERR = 25;
localparam integer CNT_BAD_PREAMBLE = 26;
localparam integer CNT_SHORT = 27;
localparam integer CNT_LINK_FAULT = 28;
localparam integer CNT_NUM = 29;

// Each counter takes up to three events a cycle
localparam integer CNT_INC_W = 2;
