// Header classification and verify/respond judgement. W0's preamble octets and
// the enables are taken as W0 passes s2, and the class is worked out from W1 in
// s2 and registered, so it is steady by the time W1 reaches s3 and holds until
// the next mPacket's W1 gets there. At each end event from mms_crc we judge
// verify and respond mPackets and raise the reject counter strobes.
module mms_smd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rxin_step,
    input  wire [31:0] rxin_data_s2,
    input  wire        rxin_in_s2,
    input  wire        rxin_first_s2,
    input  wire        rxin_last_s2,
    input  wire        regs_pre_en,
    input  wire        regs_vr_en,
    input  wire        crc_end_s3,
    input  wire [ 2:0] crc_class_s3,
    input  wire [ 2:0] crc_reason_s3,
    input  wire [ 1:0] crc_verdict_s3,
    input  wire        crc_err_s3,
    input  wire [15:0] crc_len_s3,
    output wire        smd_hdr_s3,
    output reg  [ 2:0] smd_class_s3,
    output reg  [ 2:0] smd_reason_s3,
    output reg  [ 1:0] smd_frame_s3,
    output reg  [ 1:0] smd_frag_s3,
    output reg         vr_verify_rcvd,
    output reg         vr_respond_rcvd,
    output reg         smd_cnt_short,
    output reg         smd_cnt_bad_preamble,
    output reg         smd_cnt_smd_err,
    output wire        smd_cnt_verify_good,
    output reg         smd_cnt_verify_bad,
    output wire        smd_cnt_respond_good,
    output reg         smd_cnt_respond_bad
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_FRAMES = 4;
  localparam [LEN_W-1:0] VERIFY_LEN = C99_VERIFY_LEN[LEN_W-1:0];

  // W1 octets in s2
  wire [7:0] w1_lane0 = rxin_data_s2[7:0];
  wire [7:0] w1_lane1 = rxin_data_s2[15:8];
  wire [7:0] w1_lane2 = rxin_data_s2[23:16];
  wire [7:0] w1_lane3 = rxin_data_s2[31:24];

  // W0 and W1 in s2
  wire w0_in_s2 = rxin_step && rxin_in_s2 && rxin_first_s2;
  reg w1_due;
  wire w1_in_s2 = rxin_step && rxin_in_s2 && w1_due;

  // Taken at W0
  reg w0_preamble_ok;
  reg w0_pre_en;
  reg w0_vr_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_due         <= 1'b0;
      w0_preamble_ok <= 1'b0;
      w0_pre_en      <= 1'b0;
      w0_vr_en       <= 1'b0;
    end else if (rxin_step) begin
      w1_due <= w0_in_s2 && !rxin_last_s2;
      if (w0_in_s2) begin
        w0_preamble_ok <= (rxin_data_s2[31:8] == {3{C99_PREAMBLE}});
        w0_pre_en      <= regs_pre_en;
        w0_vr_en       <= regs_vr_en;
      end
    end
  end

  // SMD and frag-count octets, one-hot by frame number or count
  wire [NUM_FRAMES-1:0] lane3_start;
  wire [NUM_FRAMES-1:0] lane2_cont;
  wire [NUM_FRAMES-1:0] lane3_frag;

  assign lane3_start = {
    w1_lane3 == C99_SMD_S3, w1_lane3 == C99_SMD_S2, w1_lane3 == C99_SMD_S1, w1_lane3 == C99_SMD_S0
  };
  assign lane2_cont = {
    w1_lane2 == C99_SMD_C3, w1_lane2 == C99_SMD_C2, w1_lane2 == C99_SMD_C1, w1_lane2 == C99_SMD_C0
  };
  assign lane3_frag = {
    w1_lane3 == C99_FRAG_3, w1_lane3 == C99_FRAG_2, w1_lane3 == C99_FRAG_1, w1_lane3 == C99_FRAG_0
  };

  wire lane2_preamble = (w1_lane2 == C99_PREAMBLE);
  wire preamble_ok = w0_preamble_ok && (w1_lane0 == C99_PREAMBLE) && (w1_lane1 == C99_PREAMBLE);
  wire is_start = lane2_preamble && (|lane3_start);
  wire is_cont = |lane2_cont;

  function [FRAME_W-1:0] one_hot_index;
    input [NUM_FRAMES-1:1] one_hot;
    begin
      one_hot_index = {one_hot[3] || one_hot[2], one_hot[3] || one_hot[1]};
    end
  endfunction

  // Classification of W1
  reg [ CLASS_W-1:0] class_next;
  reg [REASON_W-1:0] reason_next;
  reg [ FRAME_W-1:0] frame_next;
  reg [  FRAG_W-1:0] frag_next;

  always @* begin
    class_next  = CLASS_REJECT;
    reason_next = REASON_SMD;
    frame_next  = {FRAME_W{1'b0}};
    frag_next   = {FRAG_W{1'b0}};
    if (!preamble_ok) begin
      reason_next = REASON_PREAMBLE;
    end else if ((is_start || is_cont) && !w0_pre_en) begin
      reason_next = REASON_DISABLED;
    end else if (lane2_preamble) begin
      if (w1_lane3 == C99_SMD_E) begin
        class_next  = CLASS_EXPRESS;
        reason_next = REASON_NONE;
      end else if (is_start) begin
        class_next  = CLASS_START;
        reason_next = REASON_NONE;
        frame_next  = one_hot_index(lane3_start[NUM_FRAMES-1:1]);
      end else if (w1_lane3 == C99_SMD_V) begin
        class_next  = CLASS_VERIFY;
        reason_next = REASON_NONE;
      end else if (w1_lane3 == C99_SMD_R) begin
        class_next  = CLASS_RESPOND;
        reason_next = REASON_NONE;
      end
    end else if (is_cont) begin
      if (|lane3_frag) begin
        class_next  = CLASS_CONT;
        reason_next = REASON_NONE;
        frame_next  = one_hot_index(lane2_cont[NUM_FRAMES-1:1]);
        frag_next   = one_hot_index(lane3_frag[NUM_FRAMES-1:1]);
      end else begin
        reason_next = REASON_FRAG;
      end
    end
  end

  // Class registers and the header flag
  reg hdr_pending;
  reg class_vr_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smd_class_s3  <= CLASS_REJECT;
      smd_reason_s3 <= REASON_NONE;
      smd_frame_s3  <= {FRAME_W{1'b0}};
      smd_frag_s3   <= {FRAG_W{1'b0}};
      class_vr_en   <= 1'b0;
      hdr_pending   <= 1'b0;
    end else if (w1_in_s2) begin
      smd_class_s3  <= class_next;
      smd_reason_s3 <= reason_next;
      smd_frame_s3  <= frame_next;
      smd_frag_s3   <= frag_next;
      class_vr_en   <= w0_vr_en;
      hdr_pending   <= 1'b1;
    end else if (rxin_step) begin
      hdr_pending <= 1'b0;
    end
  end

  assign smd_hdr_s3 = hdr_pending && rxin_step;

  // End event judgement
  wire end_event = rxin_step && crc_end_s3;
  wire end_verify = end_event && (crc_class_s3 == CLASS_VERIFY);
  wire end_respond = end_event && (crc_class_s3 == CLASS_RESPOND);
  wire end_reject = end_event && (crc_class_s3 == CLASS_REJECT);
  wire vr_good = class_vr_en && !crc_err_s3 && (crc_len_s3 == VERIFY_LEN) &&
      (crc_verdict_s3 == VERDICT_NONFINAL);
  wire vr_bad = class_vr_en && !vr_good;
  wire reason_smd_err = (crc_reason_s3 == REASON_SMD) || (crc_reason_s3 == REASON_FRAG) ||
      (crc_reason_s3 == REASON_DISABLED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vr_verify_rcvd       <= 1'b0;
      vr_respond_rcvd      <= 1'b0;
      smd_cnt_verify_bad   <= 1'b0;
      smd_cnt_respond_bad  <= 1'b0;
      smd_cnt_short        <= 1'b0;
      smd_cnt_bad_preamble <= 1'b0;
      smd_cnt_smd_err      <= 1'b0;
    end else begin
      vr_verify_rcvd       <= end_verify && vr_good;
      vr_respond_rcvd      <= end_respond && vr_good;
      smd_cnt_verify_bad   <= end_verify && vr_bad;
      smd_cnt_respond_bad  <= end_respond && vr_bad;
      smd_cnt_short        <= end_reject && (crc_reason_s3 == REASON_SHORT);
      smd_cnt_bad_preamble <= end_reject && (crc_reason_s3 == REASON_PREAMBLE);
      smd_cnt_smd_err      <= end_reject && reason_smd_err;
    end
  end

  assign smd_cnt_verify_good  = vr_verify_rcvd;
  assign smd_cnt_respond_good = vr_respond_rcvd;

endmodule
