// IEEE 802.3 Clause 99 element encodings and CRC constants

// Preamble and SMD octets
localparam [7:0] C99_PREAMBLE = 8'h55;
localparam [7:0] C99_SMD_E = 8'hD5;
localparam [7:0] C99_SMD_V = 8'h07;
localparam [7:0] C99_SMD_R = 8'h19;
localparam [7:0] C99_SMD_S0 = 8'hE6;
localparam [7:0] C99_SMD_S1 = 8'h4C;
localparam [7:0] C99_SMD_S2 = 8'h7F;
localparam [7:0] C99_SMD_S3 = 8'hB3;
localparam [7:0] C99_SMD_C0 = 8'h61;
localparam [7:0] C99_SMD_C1 = 8'h52;
localparam [7:0] C99_SMD_C2 = 8'h9E;
localparam [7:0] C99_SMD_C3 = 8'h2A;

// Frag-count octets
localparam [7:0] C99_FRAG_0 = 8'hE6;
localparam [7:0] C99_FRAG_1 = 8'h4C;
localparam [7:0] C99_FRAG_2 = 8'h7F;
localparam [7:0] C99_FRAG_3 = 8'hB3;

// CRC-32 in reflected form, as zlib's crc32 returns it.
// The FCS is the complemented register, sent low octet first. The mCRC is
// the FCS XOR 0x0000FFFF in Clause 3 bit order, which is the upper half here.
localparam [31:0] C99_CRC_POLY_REFL = 32'hEDB8_8320;
localparam [31:0] C99_CRC_INIT = 32'hFFFF_FFFF;
localparam [31:0] C99_MCRC_MASK = 32'hFFFF_0000;

// Verify and respond mPackets carry exactly this many data octets
localparam integer C99_VERIFY_LEN = 60;

// Shortest legal frame, FCS included
localparam integer C99_MIN_FRAME_LEN = 64;
