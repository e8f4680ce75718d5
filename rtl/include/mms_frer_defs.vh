// Word, key, descriptor and event formats shared between the replication and elimination units

// Streams and frames
localparam integer FR_DATA_W = 32;
localparam integer FR_KEEP_W = 4;
localparam integer FR_RX_TUSER_W = 72;
localparam integer FR_TX_TUSER_W = 16;
localparam integer FR_HOST_TUSER_W = 80;
localparam integer FR_TS_W = 64;
localparam integer FR_TS_LSB = 8;
localparam integer FR_HOST_TS_LSB = 16;
localparam integer FR_STATUS_GOOD = 0;
localparam integer FR_TUSER_LEN_LSB = 0;
localparam integer FR_TUSER_LEN_W = 14;
localparam integer FR_TUSER_ABORT = 15;

// Frame lengths in octets, R-TAG included
localparam integer FR_LEN_W = 11;
localparam [FR_LEN_W-1:0] FR_MAX_LEN = 11'd2000;
localparam [FR_LEN_W-1:0] FR_GEN_TAGGED_MAX = 11'd1994;
// A frame shorter than this is never looked up and is unmatched
localparam [FR_LEN_W-1:0] FR_MIN_KEY_LEN = 11'd14;

// Frame layout
localparam [15:0] FR_TPID_VLAN = 16'h8100;
localparam [15:0] FR_ETYPE_RTAG = 16'hF1C1;
localparam integer FR_RTAG_LEN = 6;
localparam integer FR_RTAG_POS = 12;
localparam integer FR_RTAG_POS_VLAN = 16;

// Stream identification key {DA, VLAN present, VID}; DA octet 0 in bits 60:53
localparam integer FR_DA_W = 48;
localparam integer FR_VID_W = 12;
localparam integer FR_KEY_W = FR_DA_W + 1 + FR_VID_W;
localparam integer FR_KEY_VID_LSB = 0;
localparam integer FR_KEY_VLAN = FR_VID_W;
localparam integer FR_KEY_DA_LSB = FR_VID_W + 1;

// Tables
localparam integer FR_STREAMS = 16;
localparam integer FR_STREAM_W = 4;
localparam integer FR_EPOCH_W = 2;
localparam integer FR_MASK_W = 2;
localparam integer FR_MASK_A = 0;
localparam integer FR_MASK_B = 1;
// Installed entry {valid, mask, key}; the mask is 0 in the recovery table
localparam integer FR_ENTRY_W = 1 + FR_MASK_W + FR_KEY_W;
localparam integer FR_ENTRY_KEY_LSB = 0;
localparam integer FR_ENTRY_MASK_LSB = FR_KEY_W;
localparam integer FR_ENTRY_VALID = FR_KEY_W + FR_MASK_W;

// Sequence recovery
localparam integer FR_SEQ_W = 16;
localparam integer FR_HIST_W = 32;
localparam integer FR_HIST_LEN_W = 6;
localparam [FR_HIST_LEN_W-1:0] FR_HIST_LEN_MIN = 6'd2;
localparam [FR_HIST_LEN_W-1:0] FR_HIST_LEN_MAX = 6'd32;
localparam integer FR_TICKS_W = 16;
localparam integer FR_REMAIN_W = FR_TICKS_W + 1;
localparam integer FR_TICK_CYCLES_W = 20;
localparam integer FR_STALL_W = 20;
localparam integer FR_CNT_W = 32;

// Per-stream recovery counters, in record and register order
localparam integer FR_RC_PASSED = 0;
localparam integer FR_RC_DISCARDED = 1;
localparam integer FR_RC_OUT_OF_ORDER = 2;
localparam integer FR_RC_ROGUE = 3;
localparam integer FR_RC_LOST = 4;
localparam integer FR_RC_TAGLESS = 5;
localparam integer FR_RC_RESETS = 6;
localparam integer FR_RC_NUM = 7;
// Register index 7 reads the state {TakeAny, RecovSeqNum}
localparam integer FR_RC_STATE = 7;
localparam integer FR_RC_INDEX_W = 3;

// Software events to the recovery engine
localparam integer FR_SW_OP_W = 2;
localparam [FR_SW_OP_W-1:0] FR_SW_READ = 2'd0;
localparam [FR_SW_OP_W-1:0] FR_SW_RESET = 2'd1;
localparam [FR_SW_OP_W-1:0] FR_SW_CLEAR = 2'd2;

// Receive buffers: 1,024 rows of two beats, pointers in beats with a wrap bit
localparam integer FR_RX_ROWS = 1024;
localparam integer FR_RX_ROW_W = 10;
localparam integer FR_RX_BEAT_W = 11;
localparam integer FR_RX_PTR_W = 12;
// Gen buffer: 512 rows of two beats
localparam integer FR_GEN_ROWS = 512;
localparam integer FR_GEN_ROW_W = 9;
localparam integer FR_GEN_BEAT_W = 10;
localparam integer FR_GEN_PTR_W = 11;
localparam integer FR_ROW_W = 64;

// Descriptor queues of 32 frames, indices with a wrap bit
localparam integer FR_DESC_DEPTH = 32;
localparam integer FR_DESC_IDX_W = 5;
localparam integer FR_DESC_PTR_W = 6;
// Order queue of passed frames
localparam integer FR_ORDER_DEPTH = 64;
localparam integer FR_ORDER_IDX_W = 6;

// Recovery event {hit, stream, epoch, tagged, encoding_err, seq}
localparam integer FR_EVENT_SEQ_LSB = 0;
localparam integer FR_EVENT_ENCODING_ERR = FR_SEQ_W;
localparam integer FR_EVENT_TAGGED = FR_SEQ_W + 1;
localparam integer FR_EVENT_EPOCH_LSB = FR_SEQ_W + 2;
localparam integer FR_EVENT_STREAM_LSB = FR_EVENT_EPOCH_LSB + FR_EPOCH_W;
localparam integer FR_EVENT_HIT = FR_EVENT_STREAM_LSB + FR_STREAM_W;
localparam integer FR_EVENT_W = FR_EVENT_HIT + 1;

// Gen descriptor {start beat, length, seq, tag, vlan, mask}
localparam integer FR_GEN_DESC_MASK_LSB = 0;
localparam integer FR_GEN_DESC_VLAN = FR_MASK_W;
localparam integer FR_GEN_DESC_TAG = FR_GEN_DESC_VLAN + 1;
localparam integer FR_GEN_DESC_SEQ_LSB = FR_GEN_DESC_TAG + 1;
localparam integer FR_GEN_DESC_LEN_LSB = FR_GEN_DESC_SEQ_LSB + FR_SEQ_W;
localparam integer FR_GEN_DESC_START_LSB = FR_GEN_DESC_LEN_LSB + FR_LEN_W;
localparam integer FR_GEN_DESC_W = FR_GEN_DESC_START_LSB + FR_GEN_BEAT_W;
