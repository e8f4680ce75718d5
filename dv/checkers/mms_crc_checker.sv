// Bound assertions on the s2 bundle into mms_crc and the words and events it releases
// Bound with .* to every port of mms_crc, so some ports go unused
/* verilator lint_off UNUSEDSIGNAL */
module mms_crc_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        rxin_step,
    input wire [31:0] rxin_data_s2,
    input wire        rxin_in_s2,
    input wire        rxin_first_s2,
    input wire        rxin_last_s2,
    input wire [ 2:0] rxin_bytes_s2,
    input wire        rxin_err_s2,
    input wire [ 2:0] smd_class_s3,
    input wire [ 2:0] smd_reason_s3,
    input wire [ 1:0] smd_frame_s3,
    input wire [ 1:0] smd_frag_s3,
    input wire        crc_word_s3,
    input wire        crc_end_s3,
    input wire [31:0] crc_data_s3,
    input wire [ 3:0] crc_keep_s3,
    input wire        crc_first_s3,
    input wire        crc_last_s3,
    input wire [ 2:0] crc_class_s3,
    input wire [ 2:0] crc_reason_s3,
    input wire [ 1:0] crc_frame_s3,
    input wire [ 1:0] crc_frag_s3,
    input wire [ 1:0] crc_verdict_s3,
    input wire        crc_err_s3,
    input wire [15:0] crc_len_s3
);

  `include "mms_rx_defs.vh"

  // Our own view of s3
  reg         chk_in_s3;
  reg         chk_w0_s3;
  reg         chk_last_s3;
  reg         chk_end_due;
  reg         chk_word_seen;
  reg  [16:0] chk_bytes;

  wire [ 2:0] keep_count;
  wire        w0_decision;
  wire        data_class;
  wire [16:0] len_sum;

  assign keep_count = {2'b00, crc_keep_s3[0]} + {2'b00, crc_keep_s3[1]} +
      {2'b00, crc_keep_s3[2]} + {2'b00, crc_keep_s3[3]};
  assign len_sum = chk_bytes + {14'd0, keep_count};
  assign w0_decision = rxin_step & chk_in_s3 & chk_w0_s3;
  assign data_class = (crc_class_s3 == CLASS_EXPRESS) | (crc_class_s3 == CLASS_START) |
      (crc_class_s3 == CLASS_CONT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_s3     <= 1'b0;
      chk_w0_s3     <= 1'b0;
      chk_last_s3   <= 1'b0;
      chk_end_due   <= 1'b0;
      chk_word_seen <= 1'b0;
      chk_bytes     <= 17'd0;
    end else if (rxin_step) begin
      chk_in_s3   <= rxin_in_s2;
      chk_w0_s3   <= rxin_in_s2 & rxin_first_s2;
      chk_last_s3 <= rxin_in_s2 & rxin_last_s2;
      if (crc_end_s3) begin
        chk_end_due <= 1'b0;
      end else if (w0_decision) begin
        chk_end_due <= 1'b1;
      end
      if (w0_decision) begin
        chk_word_seen <= 1'b0;
        chk_bytes     <= 17'd0;
      end else if (crc_word_s3) begin
        chk_word_seen <= 1'b1;
        chk_bytes     <= chk_bytes[16] ? chk_bytes : len_sum;
      end
    end
  end

  // Input bundle
  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && rxin_in_s2 |-> rxin_bytes_s2 >= 3'd1 && rxin_bytes_s2 <= 3'd4)
  else $error("mms_crc: s2 byte count %0d out of range", $sampled(rxin_bytes_s2));

  a_bytes_short_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && rxin_in_s2 && !rxin_last_s2 |-> rxin_bytes_s2 == 3'd4)
  else $error("mms_crc: partial s2 word that is not last");

  a_mpacket_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && chk_in_s3 && !chk_last_s3 |-> rxin_in_s2 && !rxin_first_s2)
  else $error("mms_crc: mPacket broken off without a last word");

  // Events only in decision cycles
  a_event_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) crc_word_s3 || crc_end_s3 |-> rxin_step)
  else $error("mms_crc: word or end outside a decision cycle");

  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({crc_word_s3, crc_end_s3}))
  else $error("mms_crc: unknown word or end strobe");

  // One end per mPacket
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) crc_end_s3 |-> chk_end_due || w0_decision)
  else $error("mms_crc: end event with no mPacket waiting for one");

  a_end_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) w0_decision |-> !chk_end_due)
  else $error("mms_crc: next mPacket reached s3 before the end event of the last one");

  a_end_by_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && chk_in_s3 && chk_last_s3 |-> crc_end_s3 || !chk_end_due)
  else $error("mms_crc: last word left s3 without an end event");

  // Released words
  a_word_class :
  assert property (@(posedge clk) disable iff (!rst_n) crc_word_s3 |-> data_class)
  else $error("mms_crc: word released for class %0d", $sampled(crc_class_s3));

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_word_s3 |-> crc_keep_s3 == 4'h1 || crc_keep_s3 == 4'h3 || crc_keep_s3 == 4'h7 ||
      crc_keep_s3 == 4'hF)
  else $error("mms_crc: keep 0x%0h not contiguous from lane 0", $sampled(crc_keep_s3));

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_word_s3 && !crc_last_s3 |-> crc_keep_s3 == 4'hF)
  else $error("mms_crc: partial keep 0x%0h on a word that is not last", $sampled(crc_keep_s3));

  a_last_with_end :
  assert property (@(posedge clk) disable iff (!rst_n) crc_word_s3 && crc_last_s3 |-> crc_end_s3)
  else $error("mms_crc: last word without the end event");

  a_end_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) crc_word_s3 && crc_end_s3 |-> crc_last_s3)
  else $error("mms_crc: end event on a word not marked last");

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n) crc_word_s3 |-> crc_first_s3 == !chk_word_seen)
  else
    $error(
        "mms_crc: first flag %0d, earlier words %0d",
        $sampled(
            crc_first_s3
        ),
        $sampled(
            chk_word_seen
        )
    );

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) crc_word_s3 |-> !$isunknown(
      {crc_data_s3, crc_keep_s3, crc_first_s3, crc_last_s3, crc_class_s3}
  ))
  else $error("mms_crc: unknown bits on a released word");

  a_class_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_word_s3 || crc_end_s3) && crc_class_s3 != CLASS_REJECT |->
      crc_class_s3 == smd_class_s3 && crc_frame_s3 == smd_frame_s3 && crc_frag_s3 == smd_frag_s3)
  else
    $error(
        "mms_crc: class %0d differs from the header class %0d",
        $sampled(
            crc_class_s3
        ),
        $sampled(
            smd_class_s3
        )
    );

  // End event contents
  a_end_known :
  assert property (@(posedge clk) disable iff (!rst_n) crc_end_s3 |-> !$isunknown(
      {crc_class_s3, crc_reason_s3, crc_verdict_s3, crc_err_s3, crc_len_s3}
  ))
  else $error("mms_crc: unknown bits on an end event");

  a_verdict_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_end_s3 |-> crc_verdict_s3 == VERDICT_BAD || crc_verdict_s3 == VERDICT_FINAL ||
      crc_verdict_s3 == VERDICT_NONFINAL)
  else $error("mms_crc: verdict code %0d", $sampled(crc_verdict_s3));

  a_reject_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_end_s3 && crc_class_s3 == CLASS_REJECT |-> crc_verdict_s3 == VERDICT_BAD)
  else $error("mms_crc: rejected mPacket with verdict %0d", $sampled(crc_verdict_s3));

  a_short_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_end_s3 && crc_class_s3 == CLASS_REJECT && crc_reason_s3 == REASON_SHORT |->
      crc_len_s3 == 16'd0 && !crc_word_s3)
  else $error("mms_crc: short mPacket with length %0d", $sampled(crc_len_s3));

  a_len_matches_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_end_s3 && crc_word_s3 |-> crc_len_s3 == (len_sum[16] ? 16'hFFFF : len_sum[15:0]))
  else
    $error("mms_crc: length %0d but %0d octets released", $sampled(crc_len_s3), $sampled(len_sum));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mms_crc mms_crc_checker u_mms_crc_checker (.*);
