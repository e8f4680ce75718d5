// Frame replication and elimination block register map, byte addresses on the 12-bit APB bus

localparam integer FR_APB_ADDR_W = 12;
localparam integer FR_APB_DATA_W = 32;

localparam [11:0] FR_REG_ID = 12'h000;
localparam [11:0] FR_REG_CTRL = 12'h004;
localparam [11:0] FR_REG_CMD = 12'h008;
localparam [11:0] FR_REG_TICK_CYCLES = 12'h00C;
localparam [11:0] FR_REG_STALL_CYCLES = 12'h010;
localparam [11:0] FR_REG_STATUS = 12'h014;
localparam [11:0] FR_REG_STREAM_CMD = 12'h018;

// Staging registers and install word of each table
localparam [11:0] FR_REG_RCV_DA_HI = 12'h020;
localparam [11:0] FR_REG_RCV_DA_LO = 12'h024;
localparam [11:0] FR_REG_RCV_VLAN = 12'h028;
localparam [11:0] FR_REG_RCV_INSTALL = 12'h02C;
localparam [11:0] FR_REG_GEN_DA_HI = 12'h030;
localparam [11:0] FR_REG_GEN_DA_LO = 12'h034;
localparam [11:0] FR_REG_GEN_VLAN = 12'h038;
localparam [11:0] FR_REG_GEN_INSTALL = 12'h03C;

// Port counters, at FR_REG_CNT_BASE + 4 * index
localparam [11:0] FR_REG_CNT_BASE = 12'h080;

// Installed entries, read only: entry i at base + 16 * i, words DA_HI, DA_LO, VLAN
localparam [11:0] FR_REG_RCV_TABLE = 12'h100;
localparam [11:0] FR_REG_GEN_TABLE = 12'h200;

// Per-stream settings and generation state: stream i at base + 16 * i,
// words RCVY_CFG, RESET_TICKS, GEN_SEQ, GEN_SENT
localparam [11:0] FR_REG_STREAM = 12'h300;

// Recovery counters through the engine: stream i at base + 32 * i + 4 * index
localparam [11:0] FR_REG_RCVY_CNT = 12'h400;

// ID: 'M' 'M' 'F', version 1.0
localparam [31:0] FR_ID_VALUE = 32'h4D4D_4610;

// CTRL fields
localparam integer FR_CTRL_RCV_EN = 0;
localparam integer FR_CTRL_GEN_EN = 1;
localparam integer FR_CTRL_STRIP = 2;
localparam integer FR_CTRL_DEFAULT_LSB = 4;
localparam [31:0] FR_CTRL_RESET = 32'h0000_0017;

// CMD fields
localparam integer FR_CMD_CNT_CLEAR = 0;

// STATUS fields, read only
localparam integer FR_STATUS_DISCARD_A = 0;
localparam integer FR_STATUS_DISCARD_B = 1;

// STREAM_CMD fields
localparam integer FR_SCMD_STREAM_LSB = 0;
localparam integer FR_SCMD_RESET = 8;
localparam integer FR_SCMD_CLEAR = 9;

// Staging fields: DA_HI bits 15:0 hold DA octets 0 and 1 (octet 0 in 15:8),
// DA_LO octets 2 to 5 (octet 5 in 7:0), VLAN bits 11:0 the VID, bit 12 VLAN
// present, bits 17:16 the egress mask (generation table only)
localparam integer FR_VLAN_VID_LSB = 0;
localparam integer FR_VLAN_PRESENT = 12;
localparam integer FR_VLAN_MASK_LSB = 16;
// INSTALL fields: bits 3:0 entry, bit 8 VALID; table read-back adds VALID at
// DA_HI bit 31 and the epoch at DA_HI bits 25:24
localparam integer FR_INSTALL_INDEX_LSB = 0;
localparam integer FR_INSTALL_VALID = 8;
localparam integer FR_TABLE_VALID = 31;
localparam integer FR_TABLE_EPOCH_LSB = 24;

// RCVY_CFG fields
localparam integer FR_RCFG_HIST_LSB = 0;
localparam integer FR_RCFG_TAKE_NO_SEQ = 8;

// Reset values
localparam [19:0] FR_TICK_CYCLES_RESET = 20'd312_500;
localparam [19:0] FR_STALL_CYCLES_RESET = 20'd31_250;
localparam [5:0] FR_HIST_LEN_RESET = 6'd32;
localparam [15:0] FR_RESET_TICKS_RESET = 16'd2_000;

// Port counters
localparam integer FR_CNT_A_FRAMES = 0;
localparam integer FR_CNT_A_BAD = 1;
localparam integer FR_CNT_A_NO_ROOM = 2;
localparam integer FR_CNT_A_OVERSIZE = 3;
localparam integer FR_CNT_A_ENC_ERR = 4;
localparam integer FR_CNT_A_UNMATCHED = 5;
localparam integer FR_CNT_B_FRAMES = 6;
localparam integer FR_CNT_B_BAD = 7;
localparam integer FR_CNT_B_NO_ROOM = 8;
localparam integer FR_CNT_B_OVERSIZE = 9;
localparam integer FR_CNT_B_ENC_ERR = 10;
localparam integer FR_CNT_B_UNMATCHED = 11;
localparam integer FR_CNT_GEN_FRAMES = 12;
localparam integer FR_CNT_GEN_ABORT = 13;
localparam integer FR_CNT_GEN_LEN_ERR = 14;
localparam integer FR_CNT_GEN_UNMATCHED = 15;
localparam integer FR_CNT_A_SENT = 16;
localparam integer FR_CNT_A_SKIPPED = 17;
localparam integer FR_CNT_B_SENT = 18;
localparam integer FR_CNT_B_SKIPPED = 19;
localparam integer FR_CNT_NUM = 20;
