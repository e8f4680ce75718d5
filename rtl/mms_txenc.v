// Line encoder, stages t3 and t4. Each t2 command becomes one XGMII word in
// t3, and t4 holds the word on the pins until the PHY takes it. The trailer
// follows the last data octet, so a last data word of k bytes carries the
// first 4 - k trailer octets and the end command carries the rest with the
// terminate behind them. We keep k from the last data word for that end word.
module mms_txenc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        step,
    // t2 command with trailer
    input  wire [ 2:0] txcrc_kind_t2,
    input  wire [31:0] txcrc_data_t2,
    input  wire [ 2:0] txcrc_bytes_t2,
    input  wire        txcrc_last_t2,
    input  wire [ 1:0] txcrc_end_t2,
    input  wire [31:0] txcrc_trailer_t2,
    // line
    output wire [31:0] xgmii_txd,
    output wire [ 3:0] xgmii_txc
);

  // The shared includes define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_xgmii_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [XGMII_DATA_W-1:0] IDLE_WORD = {XGMII_LANES{XGMII_IDLE}};
  localparam [XGMII_DATA_W-1:0] START_WORD = {
    C99_PREAMBLE, C99_PREAMBLE, C99_PREAMBLE, XGMII_START
  };
  localparam [XGMII_DATA_W-1:0] TERM_WORD = {XGMII_IDLE, XGMII_IDLE, XGMII_IDLE, XGMII_TERM};
  localparam [XGMII_DATA_W-1:0] ERROR_WORD = {XGMII_IDLE, XGMII_IDLE, XGMII_TERM, XGMII_ERROR};

  // Word registers
  reg  [XGMII_DATA_W-1:0] txenc_txd_t3;
  reg  [ XGMII_LANES-1:0] txenc_txc_t3;
  reg  [XGMII_DATA_W-1:0] txenc_txd_t4;
  reg  [ XGMII_LANES-1:0] txenc_txc_t4;

  // Byte count of the last data word, for the end word after it
  reg  [  TX_BYTES_W-1:0] txenc_tail_bytes;

  wire                    txenc_last_word;
  wire                    txenc_abort;
  wire [             7:0] txenc_final_octet;
  reg  [XGMII_DATA_W-1:0] txenc_last_txd;
  reg  [XGMII_DATA_W-1:0] txenc_end_txd;
  reg  [ XGMII_LANES-1:0] txenc_end_txc;
  reg  [XGMII_DATA_W-1:0] txenc_txd;
  reg  [ XGMII_LANES-1:0] txenc_txc;

  assign txenc_last_word = (txcrc_kind_t2 == CMD_DATA) & txcrc_last_t2;
  assign txenc_abort = (txcrc_end_t2 == END_ABORT);

  // Last data word: data, then the first trailer octets
  always @(*) begin
    case (txcrc_bytes_t2)
      3'd1: txenc_last_txd = {txcrc_trailer_t2[23:0], txcrc_data_t2[7:0]};
      3'd2: txenc_last_txd = {txcrc_trailer_t2[15:0], txcrc_data_t2[15:0]};
      3'd3: txenc_last_txd = {txcrc_trailer_t2[7:0], txcrc_data_t2[23:0]};
      default: txenc_last_txd = txcrc_data_t2;
    endcase
  end

  // End word: the rest of the trailer, then terminate and idles
  //
  // An abort puts the error character over the last trailer octet, which is
  // always in this word, in lane k - 1.
  assign txenc_final_octet = txenc_abort ? XGMII_ERROR : txcrc_trailer_t2[31:24];

  always @(*) begin
    case (txenc_tail_bytes)
      3'd1: begin
        txenc_end_txd = {XGMII_IDLE, XGMII_IDLE, XGMII_TERM, txenc_final_octet};
        txenc_end_txc = {3'b111, txenc_abort};
      end
      3'd2: begin
        txenc_end_txd = {XGMII_IDLE, XGMII_TERM, txenc_final_octet, txcrc_trailer_t2[23:16]};
        txenc_end_txc = {2'b11, txenc_abort, 1'b0};
      end
      3'd3: begin
        txenc_end_txd = {XGMII_TERM, txenc_final_octet, txcrc_trailer_t2[23:8]};
        txenc_end_txc = {1'b1, txenc_abort, 2'b00};
      end
      default: begin
        txenc_end_txd = {txenc_final_octet, txcrc_trailer_t2[23:0]};
        txenc_end_txc = {txenc_abort, 3'b000};
      end
    endcase
  end

  // Word for the t2 command
  always @(*) begin
    case (txcrc_kind_t2)
      CMD_HDR0: begin
        txenc_txd = START_WORD;
        txenc_txc = 4'b0001;
      end
      CMD_HDR1: begin
        txenc_txd = txcrc_data_t2;
        txenc_txc = 4'b0000;
      end
      CMD_DATA: begin
        txenc_txd = txcrc_last_t2 ? txenc_last_txd : txcrc_data_t2;
        txenc_txc = 4'b0000;
      end
      CMD_END: begin
        if (txcrc_end_t2 == END_ERROR) begin
          txenc_txd = ERROR_WORD;
          txenc_txc = 4'b1111;
        end else begin
          txenc_txd = txenc_end_txd;
          txenc_txc = txenc_end_txc;
        end
      end
      CMD_TERM: begin
        txenc_txd = TERM_WORD;
        txenc_txc = 4'b1111;
      end
      default: begin
        txenc_txd = IDLE_WORD;
        txenc_txc = 4'b1111;
      end
    endcase
  end

  // t3 and t4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txenc_txd_t3 <= IDLE_WORD;
      txenc_txc_t3 <= 4'b1111;
      txenc_txd_t4 <= IDLE_WORD;
      txenc_txc_t4 <= 4'b1111;
    end else if (step) begin
      txenc_txd_t3 <= txenc_txd;
      txenc_txc_t3 <= txenc_txc;
      txenc_txd_t4 <= txenc_txd_t3;
      txenc_txc_t4 <= txenc_txc_t3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txenc_tail_bytes <= 3'd4;
    end else if (step & txenc_last_word) begin
      txenc_tail_bytes <= txcrc_bytes_t2;
    end
  end

  assign xgmii_txd = txenc_txd_t4;
  assign xgmii_txc = txenc_txc_t4;

endmodule
