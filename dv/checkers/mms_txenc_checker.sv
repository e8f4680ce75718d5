// Bound assertions on the line words of mms_txenc against the t2 commands before them
// The reset is asynchronous in the design and disables the assertions here
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mms_txenc_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        step,
    input wire [ 2:0] txcrc_kind_t2,
    input wire [31:0] txcrc_data_t2,
    input wire [ 2:0] txcrc_bytes_t2,
    input wire        txcrc_last_t2,
    input wire [ 1:0] txcrc_end_t2,
    input wire [31:0] txcrc_trailer_t2,
    input wire [31:0] xgmii_txd,
    input wire [ 3:0] xgmii_txc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_xgmii_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [35:0] IDLE_LINE = {4'hF, {4{XGMII_IDLE}}};
  localparam [35:0] START_LINE = {4'h1, {3{C99_PREAMBLE}}, XGMII_START};

  // Expected {txc, txd} for a t2 command, lane by lane
  function automatic [35:0] chk_line(input [2:0] kind, input [31:0] data, input [2:0] bytes,
                                     input last, input [1:0] end_kind, input [31:0] trailer,
                                     input [2:0] tail);
    reg [63:0] merged;
    reg [31:0] txd;
    reg [3:0] txc;
    integer lane;
    integer tail_lanes;
    begin
      tail_lanes = {29'd0, tail};
      txd = {4{XGMII_IDLE}};
      txc = 4'hF;
      case (kind)
        CMD_HDR0: {txc, txd} = START_LINE;
        CMD_HDR1: {txc, txd} = {4'h0, data};
        CMD_DATA: begin
          txc = 4'h0;
          merged = ({32'd0, trailer} << (8 * bytes)) |
              ({32'd0, data} & ~({64{1'b1}} << (8 * bytes)));
          txd = last ? merged[31:0] : data;
        end
        CMD_END: begin
          if (end_kind == END_ERROR) begin
            txd = {XGMII_IDLE, XGMII_IDLE, XGMII_TERM, XGMII_ERROR};
          end else begin
            for (lane = 0; lane < 4; lane = lane + 1) begin
              if (lane < tail_lanes) begin
                txd[8*lane+:8] = trailer[8*(lane+4-tail_lanes)+:8];
                txc[lane] = 1'b0;
                if (end_kind == END_ABORT && lane == tail_lanes - 1) begin
                  txd[8*lane+:8] = XGMII_ERROR;
                  txc[lane] = 1'b1;
                end
              end else if (lane == tail_lanes) begin
                txd[8*lane+:8] = XGMII_TERM;
              end
            end
          end
        end
        CMD_TERM: txd = {XGMII_IDLE, XGMII_IDLE, XGMII_IDLE, XGMII_TERM};
        default:  ;
      endcase
      chk_line = {txc, txd};
    end
  endfunction

  // A terminate in lane p has idles above it and data below it, except for
  // an error character in lane p - 1
  function automatic chk_end_ok(input [31:0] txd, input [3:0] txc);
    integer term_lane;
    integer lane;
    begin
      chk_end_ok = 1'b1;
      term_lane  = -1;
      for (lane = 3; lane >= 0; lane = lane - 1) begin
        if (txc[lane] && txd[8*lane+:8] == XGMII_TERM) begin
          term_lane = lane;
        end
      end
      if (term_lane >= 0) begin
        for (lane = 0; lane < 4; lane = lane + 1) begin
          if (lane > term_lane) begin
            chk_end_ok = chk_end_ok & txc[lane] & (txd[8*lane+:8] == XGMII_IDLE);
          end else if (lane == term_lane - 1) begin
            chk_end_ok = chk_end_ok & (!txc[lane] || txd[8*lane+:8] == XGMII_ERROR);
          end else if (lane < term_lane) begin
            chk_end_ok = chk_end_ok & !txc[lane];
          end
        end
      end
    end
  endfunction

  // Our own t3, t4 and end-word byte count
  reg  [35:0] chk_line_t3;
  reg  [35:0] chk_line_t4;
  reg  [ 2:0] chk_tail;

  // Line state as the PHY takes words
  reg         chk_in_packet;
  reg         chk_error_tail;
  reg  [ 1:0] chk_idle_words;

  wire [35:0] line_word;
  wire [ 3:0] lane_term;
  wire [ 3:0] lane_idle;
  wire [ 3:0] lane_start;
  wire [ 3:0] lane_error;
  wire        has_term;
  wire        is_start;
  wire        is_idle;
  wire        end_ok;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < 4; lane_index = lane_index + 1) begin : g_lane
      wire [7:0] octet = xgmii_txd[8*lane_index+:8];
      assign lane_term[lane_index]  = xgmii_txc[lane_index] && octet == XGMII_TERM;
      assign lane_idle[lane_index]  = xgmii_txc[lane_index] && octet == XGMII_IDLE;
      assign lane_start[lane_index] = xgmii_txc[lane_index] && octet == XGMII_START;
      assign lane_error[lane_index] = xgmii_txc[lane_index] && octet == XGMII_ERROR;
    end
  endgenerate

  assign line_word = {xgmii_txc, xgmii_txd};
  assign has_term = |lane_term;
  assign is_start = (line_word == START_LINE);
  assign is_idle = (line_word == IDLE_LINE);
  assign end_ok = chk_end_ok(xgmii_txd, xgmii_txc);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_line_t3 <= IDLE_LINE;
      chk_line_t4 <= IDLE_LINE;
      chk_tail    <= 3'd4;
    end else if (step) begin
      chk_line_t3 <= chk_line(
          txcrc_kind_t2,
          txcrc_data_t2,
          txcrc_bytes_t2,
          txcrc_last_t2,
          txcrc_end_t2,
          txcrc_trailer_t2,
          chk_tail
      );
      chk_line_t4 <= chk_line_t3;
      if (txcrc_kind_t2 == CMD_DATA && txcrc_last_t2) begin
        chk_tail <= txcrc_bytes_t2;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_packet  <= 1'b0;
      chk_error_tail <= 1'b0;
      chk_idle_words <= 2'd3;
    end else if (step) begin
      chk_error_tail <= chk_in_packet && !has_term && lane_error[3];
      if (is_start) begin
        chk_in_packet  <= 1'b1;
        chk_idle_words <= 2'd0;
      end else if (has_term) begin
        chk_in_packet  <= 1'b0;
        chk_idle_words <= 2'd0;
      end else if (is_idle && chk_idle_words != 2'd3) begin
        chk_idle_words <= chk_idle_words + 2'd1;
      end
    end
  end

  // t2 input
  a_last_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && txcrc_kind_t2 == CMD_DATA && txcrc_last_t2 |->
      txcrc_bytes_t2 >= 3'd1 && txcrc_bytes_t2 <= 3'd4)
  else $error("mms_txenc: last data word with %0d bytes", $sampled(txcrc_bytes_t2));

  // Words against the command table
  a_line_word :
  assert property (@(posedge clk) disable iff (!rst_n) line_word == chk_line_t4)
  else
    $error(
        "mms_txenc: line word txc 0x%0h txd 0x%08h, expected txc 0x%0h txd 0x%08h",
        $sampled(
            xgmii_txc
        ),
        $sampled(
            xgmii_txd
        ),
        $sampled(
            chk_line_t4[35:32]
        ),
        $sampled(
            chk_line_t4[31:0]
        )
    );

  a_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(line_word))
  else $error("mms_txenc: unknown bits on the line");

  a_step_only :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(line_word))
  else $error("mms_txenc: line word changed in a cycle without step");

  // Control characters
  a_control_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xgmii_txc & ~(lane_term | lane_idle | lane_start | lane_error)) == 4'h0)
  else
    $error(
        "mms_txenc: illegal control character, txc 0x%0h txd 0x%08h",
        $sampled(
            xgmii_txc
        ),
        $sampled(
            xgmii_txd
        )
    );

  a_start_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_start[3:1] == 3'b000)
  else $error("mms_txenc: start character outside lane 0");

  a_start_word :
  assert property (@(posedge clk) disable iff (!rst_n) lane_start[0] |-> is_start)
  else $error("mms_txenc: start word 0x%08h is not start and preamble", $sampled(xgmii_txd));

  a_term_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_term))
  else $error("mms_txenc: more than one terminate in a word");

  a_term_form :
  assert property (@(posedge clk) disable iff (!rst_n) end_ok)
  else
    $error(
        "mms_txenc: badly formed end word, txc 0x%0h txd 0x%08h",
        $sampled(
            xgmii_txc
        ),
        $sampled(
            xgmii_txd
        )
    );

  // Line sequence
  a_outside_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !chk_in_packet |-> is_idle || is_start)
  else $error("mms_txenc: word 0x%08h outside an mPacket", $sampled(xgmii_txd));

  a_inside_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && chk_in_packet |-> !lane_start[0] && (has_term || xgmii_txc == 4'h0 ||
      (xgmii_txc == 4'h8 && lane_error[3])))
  else $error("mms_txenc: control word txc 0x%0h inside an mPacket", $sampled(xgmii_txc));

  a_error_then_term :
  assert property (@(posedge clk) disable iff (!rst_n) step && chk_error_tail |-> lane_term[0])
  else $error("mms_txenc: error character in lane 3 not followed by a terminate in lane 0");

  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n) step && is_start |-> chk_idle_words >= 2'd2)
  else $error("mms_txenc: start after %0d idle words", $sampled(chk_idle_words));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind mms_txenc mms_txenc_checker u_mms_txenc_checker (.*);
