// Bound checker of mms_smd

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_smd_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rxin_step,
    input logic        rxin_in_s2,
    input logic        rxin_first_s2,
    input logic        rxin_last_s2,
    input logic        crc_end_s3,
    input logic [ 2:0] crc_class_s3,
    input logic [ 2:0] crc_reason_s3,
    input logic [ 1:0] crc_verdict_s3,
    input logic        crc_err_s3,
    input logic [15:0] crc_len_s3,
    input logic        smd_hdr_s3,
    input logic [ 2:0] smd_class_s3,
    input logic [ 2:0] smd_reason_s3,
    input logic [ 1:0] smd_frame_s3,
    input logic [ 1:0] smd_frag_s3,
    input logic        vr_verify_rcvd,
    input logic        vr_respond_rcvd,
    input logic        smd_cnt_short,
    input logic        smd_cnt_bad_preamble,
    input logic        smd_cnt_smd_err,
    input logic        smd_cnt_verify_good,
    input logic        smd_cnt_verify_bad,
    input logic        smd_cnt_respond_good,
    input logic        smd_cnt_respond_bad
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // W1 position from the s2 tags
  logic w1_in_s2;
  logic w1_in_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_in_s2 <= 1'b0;
      w1_in_s3 <= 1'b0;
    end else if (rxin_step) begin
      w1_in_s2 <= rxin_in_s2 && rxin_first_s2 && !rxin_last_s2;
      w1_in_s3 <= w1_in_s2;
    end
  end

  // Class as seen in the previous decision cycle
  logic       seen_step;
  logic [9:0] class_seen;
  logic [9:0] class_now;

  assign class_now = {smd_class_s3, smd_reason_s3, smd_frame_s3, smd_frag_s3};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_step  <= 1'b0;
      class_seen <= '0;
    end else if (rxin_step) begin
      seen_step  <= 1'b1;
      class_seen <= class_now;
    end
  end

  logic end_event;
  logic vr_good_end;

  assign end_event = rxin_step && crc_end_s3;
  assign vr_good_end = end_event && !crc_err_s3 && crc_len_s3 == C99_VERIFY_LEN[15:0] &&
      crc_verdict_s3 == VERDICT_NONFINAL;

  // Header flag
  a_hdr_with_step :
  assert property (@(posedge clk) disable iff (!rst_n) smd_hdr_s3 |-> rxin_step);

  a_hdr_at_w1 :
  assert property (@(posedge clk) disable iff (!rst_n) rxin_step |-> smd_hdr_s3 == w1_in_s3);

  // Class words
  a_class_legal :
  assert property (@(posedge clk) disable iff (!rst_n) smd_hdr_s3 |-> smd_class_s3 <= CLASS_REJECT);

  a_reason_with_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      smd_hdr_s3 |-> (smd_class_s3 == CLASS_REJECT) == (smd_reason_s3 != REASON_NONE));

  a_reason_not_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      smd_hdr_s3 |-> smd_reason_s3 != REASON_SHORT && smd_reason_s3 <= REASON_DISABLED);

  a_frame_only_start_cont :
  assert property (@(posedge clk) disable iff (!rst_n)
      smd_hdr_s3 && smd_class_s3 != CLASS_START && smd_class_s3 != CLASS_CONT |->
      smd_frame_s3 == 2'd0);

  a_frag_only_cont :
  assert property (@(posedge clk) disable iff (!rst_n)
      smd_hdr_s3 && smd_class_s3 != CLASS_CONT |-> smd_frag_s3 == 2'd0);

  a_class_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && !smd_hdr_s3 && seen_step |-> class_now == class_seen);

  // Verify and respond pulses
  a_verify_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) vr_verify_rcvd |=> !vr_verify_rcvd);

  a_respond_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) vr_respond_rcvd |=> !vr_respond_rcvd);

  a_verify_after_good_end :
  assert property (@(posedge clk) disable iff (!rst_n) started && vr_verify_rcvd |-> $past(
      vr_good_end && crc_class_s3 == CLASS_VERIFY
  ));

  a_respond_after_good_end :
  assert property (@(posedge clk) disable iff (!rst_n) started && vr_respond_rcvd |-> $past(
      vr_good_end && crc_class_s3 == CLASS_RESPOND
  ));

  a_verify_good_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) smd_cnt_verify_good == vr_verify_rcvd);

  a_respond_good_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) smd_cnt_respond_good == vr_respond_rcvd);

  a_verify_bad_not_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && smd_cnt_verify_bad |->
      !vr_verify_rcvd && $past(
      end_event && crc_class_s3 == CLASS_VERIFY
  ));

  a_respond_bad_not_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && smd_cnt_respond_bad |->
      !vr_respond_rcvd && $past(
      end_event && crc_class_s3 == CLASS_RESPOND
  ));

  // Reject counter strobes
  a_short_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> smd_cnt_short == $past(
      end_event && crc_class_s3 == CLASS_REJECT && crc_reason_s3 == REASON_SHORT
  ));

  a_preamble_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> smd_cnt_bad_preamble == $past(
      end_event && crc_class_s3 == CLASS_REJECT && crc_reason_s3 == REASON_PREAMBLE
  ));

  a_smd_err_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> smd_cnt_smd_err == $past(
      end_event && crc_class_s3 == CLASS_REJECT &&
      (crc_reason_s3 == REASON_SMD || crc_reason_s3 == REASON_FRAG ||
       crc_reason_s3 == REASON_DISABLED)
  ));

endmodule

bind mms_smd mms_smd_checker u_smd_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rxin_step           (rxin_step),
    .rxin_in_s2          (rxin_in_s2),
    .rxin_first_s2       (rxin_first_s2),
    .rxin_last_s2        (rxin_last_s2),
    .crc_end_s3          (crc_end_s3),
    .crc_class_s3        (crc_class_s3),
    .crc_reason_s3       (crc_reason_s3),
    .crc_verdict_s3      (crc_verdict_s3),
    .crc_err_s3          (crc_err_s3),
    .crc_len_s3          (crc_len_s3),
    .smd_hdr_s3          (smd_hdr_s3),
    .smd_class_s3        (smd_class_s3),
    .smd_reason_s3       (smd_reason_s3),
    .smd_frame_s3        (smd_frame_s3),
    .smd_frag_s3         (smd_frag_s3),
    .vr_verify_rcvd      (vr_verify_rcvd),
    .vr_respond_rcvd     (vr_respond_rcvd),
    .smd_cnt_short       (smd_cnt_short),
    .smd_cnt_bad_preamble(smd_cnt_bad_preamble),
    .smd_cnt_smd_err     (smd_cnt_smd_err),
    .smd_cnt_verify_good (smd_cnt_verify_good),
    .smd_cnt_verify_bad  (smd_cnt_verify_bad),
    .smd_cnt_respond_good(smd_cnt_respond_good),
    .smd_cnt_respond_bad (smd_cnt_respond_bad)
);
