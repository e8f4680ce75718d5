// Transmit block register map, byte addresses on the 12-bit APB bus

localparam integer TX_APB_ADDR_W = 12;
localparam integer TX_APB_DATA_W = 32;

localparam [11:0] TX_REG_ID = 12'h000;
localparam [11:0] TX_REG_CTRL = 12'h004;
localparam [11:0] TX_REG_CMD = 12'h008;
localparam [11:0] TX_REG_VERIFY_TIME = 12'h00C;
localparam [11:0] TX_REG_VERIFY_LIMIT = 12'h010;
localparam [11:0] TX_REG_START_WORDS = 12'h014;
localparam [11:0] TX_REG_STATUS = 12'h018;
localparam [11:0] TX_REG_HOLD_ADVANCE = 12'h01C;
localparam [11:0] TX_REG_RELEASE_ADVANCE = 12'h020;
localparam [11:0] TX_REG_GATE_CTRL = 12'h040;
localparam [11:0] TX_REG_ADMIN_BASE_NS = 12'h044;
localparam [11:0] TX_REG_ADMIN_BASE_SEC = 12'h048;
localparam [11:0] TX_REG_ADMIN_CYCLE_TIME = 12'h04C;
localparam [11:0] TX_REG_ADMIN_LIST_LEN = 12'h050;
localparam [11:0] TX_REG_OPER_BASE_NS = 12'h054;
localparam [11:0] TX_REG_OPER_BASE_SEC = 12'h058;
localparam [11:0] TX_REG_OPER_CYCLE_TIME = 12'h05C;
localparam [11:0] TX_REG_OPER_LIST_LEN = 12'h060;
localparam [11:0] TX_REG_CNT_BASE = 12'h100;
localparam [11:0] TX_REG_LIST_BASE = 12'h200;

localparam [31:0] TX_ID_VALUE = 32'h4D4D_5411;

// CTRL fields
localparam integer TX_CTRL_TX_EN = 0;
localparam integer TX_CTRL_PRE_EN = 1;
localparam integer TX_CTRL_VERIFY_DIS = 2;
localparam integer TX_CTRL_ADD_FRAG_LSB = 4;
localparam integer TX_CTRL_ADD_FRAG_W = 2;
localparam [31:0] TX_CTRL_RESET = 32'h0000_0003;

// CMD fields, each a one-cycle action on writing 1
localparam integer TX_CMD_CNT_CLEAR = 0;
localparam integer TX_CMD_COMMIT = 1;

// START_WORDS fields
localparam integer TX_START_EXP_LSB = 0;
localparam integer TX_START_PRE_LSB = 8;
localparam [4:0] TX_START_EXP_RESET = 5'd2;
localparam [4:0] TX_START_PRE_RESET = 5'd8;

// STATUS fields, all read-only but CONFIG_ERR, which clears on writing 1
localparam integer TX_STATUS_VSTAT_LSB = 0;
localparam integer TX_STATUS_P_ACTIVE = 3;
localparam integer TX_STATUS_HOLD = 4;
localparam integer TX_STATUS_LINK_UP = 5;
localparam integer TX_STATUS_PENDING = 6;
localparam integer TX_STATUS_CONFIG_ERR = 7;
localparam integer TX_STATUS_OPER_BANK = 8;
localparam integer TX_STATUS_ENTRY_LSB = 9;
localparam integer TX_STATUS_COPY_BUSY = 14;
localparam integer TX_STATUS_RESTART = 15;

// GATE_CTRL fields
localparam integer TX_GATE_EN = 0;
localparam integer TX_GATE_ADMIN_STATES_LSB = 8;
localparam [7:0] TX_GATE_ADMIN_STATES_RESET = 8'hFF;

// Reset values
localparam [25:0] TX_VERIFY_TIME_RESET = 26'd3_125_000;
localparam [7:0] TX_VERIFY_LIMIT_RESET = 8'd3;
localparam [29:0] TX_ADMIN_CYCLE_TIME_RESET = 30'd1_000_000;
localparam [5:0] TX_ADMIN_LIST_LEN_RESET = 6'd1;

// Counters, at TX_REG_CNT_BASE + 4 * index
localparam integer TX_CNT_EXP_FRAMES = 0;
localparam integer TX_CNT_PRE_WHOLE = 1;
localparam integer TX_CNT_PRE_PREEMPTED = 2;
localparam integer TX_CNT_FRAG = 3;
localparam integer TX_CNT_HOLD = 4;
localparam integer TX_CNT_VERIFY = 5;
localparam integer TX_CNT_RESPOND = 6;
localparam integer TX_CNT_EXP_UNDERRUN = 7;
localparam integer TX_CNT_PRE_UNDERRUN = 8;
localparam integer TX_CNT_EXP_LEN_ERR = 9;
localparam integer TX_CNT_PRE_LEN_ERR = 10;
localparam integer TX_CNT_EXP_ABORT = 11;
localparam integer TX_CNT_PRE_ABORT = 12;
localparam integer TX_CNT_COMMIT_REFUSED = 13;
localparam integer TX_CNT_PRE_ABANDONED = 14;
localparam integer TX_CNT_TIME_JUMPS = 15;
localparam integer TX_CNT_NUM = 16;

// Admin list window: entry i at TX_REG_LIST_BASE + 8 * i, word 0 holds
// {op, gate states}, word 1 the interval in ns
localparam integer TX_LIST_STATES_LSB = 0;
localparam integer TX_LIST_OP_LSB = 8;
