// CRC stage t2 of the transmit line. We keep two CRC-32 runs, a local one
// for express, verify and respond mPackets and a preemptable one that carries
// across the fragments of a frame. Every data command advances the run it
// names by all four lane counts in parallel and keeps the one that matches
// its byte count. The last data word of an mPacket also loads the trailer,
// which is the FCS or the mCRC of the run after that word.
module mms_txcrc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        step,
    // t1 command
    input  wire [ 2:0] merge_kind_t1,
    input  wire [31:0] merge_data_t1,
    input  wire [ 2:0] merge_bytes_t1,
    input  wire        merge_last_t1,
    input  wire [ 1:0] merge_end_t1,
    input  wire        merge_crc_pre_t1,
    input  wire        merge_crc_init_t1,
    // t2 command with trailer
    output wire [ 2:0] txcrc_kind_t2,
    output wire [31:0] txcrc_data_t2,
    output wire [ 2:0] txcrc_bytes_t2,
    output wire        txcrc_last_t2,
    output wire [ 1:0] txcrc_end_t2,
    output wire [31:0] txcrc_trailer_t2
);

  // The shared includes define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Next-state functions
  `include "mms_crc_next.vh"

  // t2 command
  reg  [CMD_KIND_W-1:0] txcrc_kind_reg_t2;
  reg  [ TX_DATA_W-1:0] txcrc_data_reg_t2;
  reg  [TX_BYTES_W-1:0] txcrc_bytes_reg_t2;
  reg                   txcrc_last_reg_t2;
  reg  [END_KIND_W-1:0] txcrc_end_reg_t2;
  reg  [     CRC_W-1:0] txcrc_trailer_reg_t2;

  // CRC runs, zlib register form
  reg  [     CRC_W-1:0] txcrc_local_state;
  reg  [     CRC_W-1:0] txcrc_pre_state;

  wire                  txcrc_data_word;
  wire                  txcrc_last_word;
  wire [     CRC_W-1:0] txcrc_run_state;
  wire [     CRC_W-1:0] txcrc_base_state;
  wire [     CRC_W-1:0] txcrc_cand_1;
  wire [     CRC_W-1:0] txcrc_cand_2;
  wire [     CRC_W-1:0] txcrc_cand_3;
  wire [     CRC_W-1:0] txcrc_cand_4;
  reg  [     CRC_W-1:0] txcrc_next_state;
  wire [     CRC_W-1:0] txcrc_fcs;
  wire [     CRC_W-1:0] txcrc_trailer;

  assign txcrc_data_word = (merge_kind_t1 == CMD_DATA);
  assign txcrc_last_word = txcrc_data_word & merge_last_t1;

  // Run and restart
  assign txcrc_run_state = merge_crc_pre_t1 ? txcrc_pre_state : txcrc_local_state;
  assign txcrc_base_state = merge_crc_init_t1 ? C99_CRC_INIT : txcrc_run_state;

  // Candidates for 1 to 4 lanes
  assign txcrc_cand_1 = crc_next_1(txcrc_base_state, merge_data_t1[7:0]);
  assign txcrc_cand_2 = crc_next_2(txcrc_base_state, merge_data_t1[15:0]);
  assign txcrc_cand_3 = crc_next_3(txcrc_base_state, merge_data_t1[23:0]);
  assign txcrc_cand_4 = crc_next_4(txcrc_base_state, merge_data_t1);

  always @(*) begin
    case (merge_bytes_t1)
      3'd1: txcrc_next_state = txcrc_cand_1;
      3'd2: txcrc_next_state = txcrc_cand_2;
      3'd3: txcrc_next_state = txcrc_cand_3;
      default: txcrc_next_state = txcrc_cand_4;
    endcase
  end

  // Trailer, octet 0 in bits 7:0
  //
  // END_ABORT sends the FCS, and the encoder puts the error character over
  // its last octet.
  assign txcrc_fcs = ~txcrc_next_state;
  assign txcrc_trailer = (merge_end_t1 == END_MCRC) ? txcrc_fcs ^ C99_MCRC_MASK : txcrc_fcs;

  // CRC runs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txcrc_local_state <= C99_CRC_INIT;
      txcrc_pre_state   <= C99_CRC_INIT;
    end else if (step & txcrc_data_word) begin
      if (merge_crc_pre_t1) begin
        txcrc_pre_state <= txcrc_next_state;
      end else begin
        txcrc_local_state <= txcrc_next_state;
      end
    end
  end

  // t2 command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txcrc_kind_reg_t2  <= CMD_IDLE;
      txcrc_data_reg_t2  <= {TX_DATA_W{1'b0}};
      txcrc_bytes_reg_t2 <= {TX_BYTES_W{1'b0}};
      txcrc_last_reg_t2  <= 1'b0;
      txcrc_end_reg_t2   <= END_FCS;
    end else if (step) begin
      txcrc_kind_reg_t2  <= merge_kind_t1;
      txcrc_data_reg_t2  <= merge_data_t1;
      txcrc_bytes_reg_t2 <= merge_bytes_t1;
      txcrc_last_reg_t2  <= merge_last_t1;
      txcrc_end_reg_t2   <= merge_end_t1;
    end
  end

  // The trailer stays put through the end command that sends its rest
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txcrc_trailer_reg_t2 <= {CRC_W{1'b0}};
    end else if (step & txcrc_last_word) begin
      txcrc_trailer_reg_t2 <= txcrc_trailer;
    end
  end

  assign txcrc_kind_t2 = txcrc_kind_reg_t2;
  assign txcrc_data_t2 = txcrc_data_reg_t2;
  assign txcrc_bytes_t2 = txcrc_bytes_reg_t2;
  assign txcrc_last_t2 = txcrc_last_reg_t2;
  assign txcrc_end_t2 = txcrc_end_reg_t2;
  assign txcrc_trailer_t2 = txcrc_trailer_reg_t2;

endmodule
