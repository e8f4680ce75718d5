// Word, command and event formats shared between the transmit units

// Client streams
localparam integer TX_DATA_W = 32;
localparam integer TX_KEEP_W = 4;
localparam integer TX_BYTES_W = 3;
localparam integer TX_TUSER_W = 16;
localparam integer TX_LEN_W = 14;
localparam integer TX_TUSER_LEN_LSB = 0;
localparam integer TX_TUSER_ABORT = 15;

// Frames shorter than this many octets are padded with zeros
localparam integer TX_PAD_LEN = 60;

// Input buffer entry {len, first, last, abort, len_err, bytes, data}
localparam integer TXQ_DEPTH = 32;
localparam integer TXQ_ADDR_W = 5;
localparam integer TXQ_LEVEL_W = 6;
localparam integer TXQ_START_W = 5;
localparam integer TXQ_ENTRY_W = TX_LEN_W + 4 + TX_BYTES_W + TX_DATA_W;

// Traffic class index in per-class vectors
localparam integer TX_CLASS_EXP = 0;
localparam integer TX_CLASS_PRE = 1;

// Line command kinds, one command per line word
localparam integer CMD_KIND_W = 3;
localparam [CMD_KIND_W-1:0] CMD_IDLE = 3'd0;
localparam [CMD_KIND_W-1:0] CMD_HDR0 = 3'd1;
localparam [CMD_KIND_W-1:0] CMD_HDR1 = 3'd2;
localparam [CMD_KIND_W-1:0] CMD_DATA = 3'd3;
localparam [CMD_KIND_W-1:0] CMD_END = 3'd4;
localparam [CMD_KIND_W-1:0] CMD_TERM = 3'd5;

// End kinds, carried on the last data command and on the end command
localparam integer END_KIND_W = 2;
localparam [END_KIND_W-1:0] END_FCS = 2'd0;
localparam [END_KIND_W-1:0] END_MCRC = 2'd1;
localparam [END_KIND_W-1:0] END_ABORT = 2'd2;
localparam [END_KIND_W-1:0] END_ERROR = 2'd3;

// Verify status
localparam integer VSTAT_W = 3;
localparam [VSTAT_W-1:0] VSTAT_DISABLED = 3'd0;
localparam [VSTAT_W-1:0] VSTAT_INITIAL = 3'd1;
localparam [VSTAT_W-1:0] VSTAT_VERIFYING = 3'd2;
localparam [VSTAT_W-1:0] VSTAT_SUCCEEDED = 3'd3;
localparam [VSTAT_W-1:0] VSTAT_FAILED = 3'd4;

localparam integer VERIFY_TIME_W = 26;
localparam integer VERIFY_LIMIT_W = 8;

// Verify and respond mPackets: two header words, 15 zero data words, mCRC
localparam integer VR_DATA_WORDS = 15;

// Gate control list
localparam integer GATES_W = 8;
localparam integer GCL_DEPTH = 32;
localparam integer GCL_INDEX_W = 5;
localparam integer GCL_LEN_W = 6;
localparam integer GCL_OP_W = 2;
localparam integer GCL_INTERVAL_W = 32;
localparam integer GCL_ENTRY_W = GCL_OP_W + GATES_W + GCL_INTERVAL_W;
localparam [GCL_OP_W-1:0] GCL_OP_SET_GATES = 2'd0;
localparam [GCL_OP_W-1:0] GCL_OP_SET_AND_HOLD = 2'd1;
localparam [GCL_OP_W-1:0] GCL_OP_SET_AND_RELEASE = 2'd2;

// Times are {seconds[31:0], nanoseconds[31:0]} with nanoseconds below 10^9
localparam integer PTP_W = 64;
localparam integer NS_W = 30;
localparam [31:0] TX_NS_PER_SEC = 32'd1_000_000_000;

// Interval and cycle time limits in ns, enforced at the register write.
// The lower limit covers the engine's pipeline from one event to the next.
localparam [31:0] GCL_MIN_INTERVAL = 32'd64;
localparam [31:0] GCL_MAX_INTERVAL = 32'd999_999_999;

// A base time not later than now plus this margin is moved forward
localparam [31:0] GCL_COMMIT_MARGIN = 32'd2_000;

// A step of ptp_time by more than this many ns is a time jump
localparam [31:0] GCL_SMALL_STEP_MAX = 32'd1_000;

// gate_states and hold change this many cycles after ptp_time reaches an event
localparam integer GCL_EVENT_LATENCY = 3;
