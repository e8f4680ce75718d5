// Word, event and status formats shared between the receive units

// Widths
localparam integer DATA_W = 32;
localparam integer KEEP_W = 4;
localparam integer BYTES_W = 3;
localparam integer TS_W = 64;
localparam integer STATUS_W = 8;
localparam integer TUSER_W = TS_W + STATUS_W;
localparam integer LEN_W = 16;
localparam integer MAX_LEN_W = 14;
localparam integer WAIT_W = 24;
localparam integer FRAME_W = 2;
localparam integer FRAG_W = 2;

// mPacket class
localparam integer CLASS_W = 3;
localparam [CLASS_W-1:0] CLASS_EXPRESS = 3'd0;
localparam [CLASS_W-1:0] CLASS_START = 3'd1;
localparam [CLASS_W-1:0] CLASS_CONT = 3'd2;
localparam [CLASS_W-1:0] CLASS_VERIFY = 3'd3;
localparam [CLASS_W-1:0] CLASS_RESPOND = 3'd4;
localparam [CLASS_W-1:0] CLASS_REJECT = 3'd5;

// Reject reason, meaningful with CLASS_REJECT only
localparam integer REASON_W = 3;
localparam [REASON_W-1:0] REASON_NONE = 3'd0;
localparam [REASON_W-1:0] REASON_SHORT = 3'd1;
localparam [REASON_W-1:0] REASON_PREAMBLE = 3'd2;
localparam [REASON_W-1:0] REASON_SMD = 3'd3;
localparam [REASON_W-1:0] REASON_FRAG = 3'd4;
localparam [REASON_W-1:0] REASON_DISABLED = 3'd5;

// Trailer verdict
localparam integer VERDICT_W = 2;
localparam [VERDICT_W-1:0] VERDICT_BAD = 2'd0;
localparam [VERDICT_W-1:0] VERDICT_FINAL = 2'd1;
localparam [VERDICT_W-1:0] VERDICT_NONFINAL = 2'd2;

// tuser status bits, valid on the last beat
localparam integer ST_GOOD = 0;
localparam integer ST_FCS_ERR = 1;
localparam integer ST_RUNT = 2;
localparam integer ST_OVERSIZE = 3;
localparam integer ST_PHY_ERR = 4;
localparam integer ST_TRUNC = 5;
localparam integer ST_ASM_ERR = 6;
localparam integer ST_UNCONFIRMED = 7;

// tuser layout
localparam integer TUSER_STATUS_LSB = 0;
localparam integer TUSER_TS_LSB = STATUS_W;

// Output buffer
localparam integer OBUF_DEPTH = 32;
localparam integer OBUF_ADDR_W = 5;
localparam integer OBUF_ENTRY_W = DATA_W + KEEP_W + 1 + TUSER_W;

// Timestamp arithmetic
localparam [31:0] NS_PER_SEC = 32'd1_000_000_000;
