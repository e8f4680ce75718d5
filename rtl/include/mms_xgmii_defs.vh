// XGMII control characters and ordered sets

localparam [7:0] XGMII_IDLE = 8'h07;
localparam [7:0] XGMII_START = 8'hFB;
localparam [7:0] XGMII_TERM = 8'hFD;
localparam [7:0] XGMII_ERROR = 8'hFE;
localparam [7:0] XGMII_SEQ = 8'h9C;
localparam [7:0] XGMII_SIG = 8'h5C;

// Fault sequence ordered sets: lane 0 is XGMII_SEQ, lanes 1 to 3 below
localparam [23:0] XGMII_SEQ_LOCAL_FAULT = 24'h01_00_00;
localparam [23:0] XGMII_SEQ_REMOTE_FAULT = 24'h02_00_00;

// Fault status clears after this many accepted words without a fault sequence
localparam integer XGMII_FAULT_CLEAR_WORDS = 128;

localparam integer XGMII_LANES = 4;
localparam integer XGMII_DATA_W = 32;
