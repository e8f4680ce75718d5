// Holdback stage s3 and the release decision. The s3 word is loaded from s2
// at the end of every decision cycle, so in a decision cycle s3 holds word k
// and s2 holds word k+1 with its end-of-mPacket tags, which is enough to tell
// whether s3 is data, the last data word or part of the trailer. The trailer
// is checked against the FCS and mCRC of a local or a carried preemptable
// CRC-32 run, with all four lane counts computed in parallel.
module mms_crc (
    input  wire        clk,
    input  wire        rst_n,
    // s2 bundle
    input  wire        rxin_step,
    input  wire [31:0] rxin_data_s2,
    input  wire        rxin_in_s2,
    input  wire        rxin_first_s2,
    input  wire        rxin_last_s2,
    input  wire [ 2:0] rxin_bytes_s2,
    input  wire        rxin_err_s2,
    // class of the mPacket in s3
    input  wire [ 2:0] smd_class_s3,
    input  wire [ 2:0] smd_reason_s3,
    input  wire [ 1:0] smd_frame_s3,
    input  wire [ 1:0] smd_frag_s3,
    // released words and end events
    output wire        crc_word_s3,
    output wire        crc_end_s3,
    output wire [31:0] crc_data_s3,
    output wire [ 3:0] crc_keep_s3,
    output wire        crc_first_s3,
    output wire        crc_last_s3,
    output wire [ 2:0] crc_class_s3,
    output wire [ 2:0] crc_reason_s3,
    output wire [ 1:0] crc_frame_s3,
    output wire [ 1:0] crc_frag_s3,
    output wire [ 1:0] crc_verdict_s3,
    output wire        crc_err_s3,
    output wire [15:0] crc_len_s3
);

  // The shared includes define more than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};

  // Next-state functions
  `include "mms_crc_next.vh"

  // Trailer matches, from trailer XOR running register
  function crc_is_fcs;
    input [CRC_W-1:0] diff;
    begin
      crc_is_fcs = &diff;
    end
  endfunction

  function crc_is_mcrc;
    input [CRC_W-1:0] diff;
    begin
      crc_is_mcrc = &(diff ^ C99_MCRC_MASK);
    end
  endfunction

  // s3 holdback word and its position in the mPacket
  reg  [DATA_W-1:0] crc_hold_data_s3;
  reg               crc_hold_in_s3;
  reg               crc_hold_last_s3;
  reg               crc_hold_err_s3;
  reg               crc_hold_w0_s3;
  reg               crc_hold_w1_s3;
  reg               crc_hold_w2_s3;
  reg               crc_hold_body_s3;

  // Per-mPacket state, set in the W1 decision
  reg               crc_pkt_release;
  reg               crc_pkt_checked;
  reg               crc_pkt_local;
  reg               crc_pkt_pre;
  reg  [ LEN_W-1:0] crc_pkt_len;

  // CRC-32 runs, zlib register form
  reg  [ CRC_W-1:0] crc_local_state;
  reg  [ CRC_W-1:0] crc_pre_state;

  // Position of the decision
  wire              dec_more_s3;
  wire              dec_tail_s3;
  wire              dec_header_end_s3;
  wire              dec_data_s3;
  wire              dec_data_end_s3;
  wire              dec_short_s3;
  wire              dec_full_s3;
  wire [       3:0] dec_lanes_s3;

  // Header class in the W1 decision
  wire              hdr_reject;
  wire              hdr_release;
  wire              hdr_local;
  wire              hdr_start;
  wire              hdr_cont;
  wire              hdr_accept;

  // CRC candidates and trailer compares
  wire [ CRC_W-1:0] run_state;
  wire [ CRC_W-1:0] cand_0;
  wire [ CRC_W-1:0] cand_1;
  wire [ CRC_W-1:0] cand_2;
  wire [ CRC_W-1:0] cand_3;
  wire [ CRC_W-1:0] cand_4;
  wire [ CRC_W-1:0] trailer_1;
  wire [ CRC_W-1:0] trailer_2;
  wire [ CRC_W-1:0] trailer_3;
  wire [       4:0] fcs_hit;
  wire [       4:0] mcrc_hit;
  wire [       4:0] cand_sel;
  wire              trailer_fcs;
  wire              trailer_mcrc;
  wire              verdict_checked;
  wire [ CRC_W-1:0] cand_last;
  wire [ CRC_W-1:0] run_next;
  wire [   LEN_W:0] len_sum;
  wire [   LEN_W:0] len_step;

  // Decision position
  //
  // s3 is not the last word, so s2 continues its mPacket. When s2 is also the
  // last word, s3 is either W1 (no data) or the last data word.
  assign dec_more_s3 = crc_hold_in_s3 & ~crc_hold_last_s3;
  assign dec_tail_s3 = dec_more_s3 & rxin_last_s2;
  assign dec_full_s3 = (rxin_bytes_s2 == 3'd4);
  assign dec_header_end_s3 = (crc_hold_w0_s3 | crc_hold_w1_s3) & crc_hold_last_s3;
  assign dec_data_s3 = crc_hold_body_s3 & dec_more_s3;
  assign dec_data_end_s3 = crc_hold_body_s3 & dec_tail_s3;
  assign dec_short_s3 = dec_header_end_s3 | (crc_hold_w1_s3 & dec_tail_s3 & ~dec_full_s3);

  assign dec_lanes_s3[0] = 1'b1;
  assign dec_lanes_s3[1] = ~dec_tail_s3 | dec_full_s3 | (rxin_bytes_s2 >= 3'd2);
  assign dec_lanes_s3[2] = ~dec_tail_s3 | dec_full_s3 | (rxin_bytes_s2 >= 3'd3);
  assign dec_lanes_s3[3] = ~dec_tail_s3 | dec_full_s3;

  // Header class
  assign hdr_reject = (smd_class_s3 == CLASS_REJECT);
  assign hdr_start = (smd_class_s3 == CLASS_START);
  assign hdr_cont = (smd_class_s3 == CLASS_CONT);
  assign hdr_release = (smd_class_s3 == CLASS_EXPRESS) | hdr_start | hdr_cont;
  assign hdr_local = (smd_class_s3 == CLASS_EXPRESS) | (smd_class_s3 == CLASS_VERIFY) |
      (smd_class_s3 == CLASS_RESPOND);
  assign hdr_accept = ~dec_short_s3 & ~hdr_reject;

  // Candidates for 0 to 4 data lanes
  //
  // The zero-lane candidate is only used in the W1 decision, before the run
  // has been restarted, so it takes the restart value here.
  assign run_state = crc_pkt_pre ? crc_pre_state : crc_local_state;
  assign cand_0 = hdr_cont ? crc_pre_state : C99_CRC_INIT;
  assign cand_1 = crc_next_1(run_state, crc_hold_data_s3[7:0]);
  assign cand_2 = crc_next_2(run_state, crc_hold_data_s3[15:0]);
  assign cand_3 = crc_next_3(run_state, crc_hold_data_s3[23:0]);
  assign cand_4 = crc_next_4(run_state, crc_hold_data_s3);

  assign trailer_1 = {rxin_data_s2[7:0], crc_hold_data_s3[31:8]};
  assign trailer_2 = {rxin_data_s2[15:0], crc_hold_data_s3[31:16]};
  assign trailer_3 = {rxin_data_s2[23:0], crc_hold_data_s3[31:24]};

  assign fcs_hit[0] = crc_is_fcs(rxin_data_s2 ^ cand_0);
  assign fcs_hit[1] = crc_is_fcs(trailer_1 ^ cand_1);
  assign fcs_hit[2] = crc_is_fcs(trailer_2 ^ cand_2);
  assign fcs_hit[3] = crc_is_fcs(trailer_3 ^ cand_3);
  assign fcs_hit[4] = crc_is_fcs(rxin_data_s2 ^ cand_4);

  assign mcrc_hit[0] = crc_is_mcrc(rxin_data_s2 ^ cand_0);
  assign mcrc_hit[1] = crc_is_mcrc(trailer_1 ^ cand_1);
  assign mcrc_hit[2] = crc_is_mcrc(trailer_2 ^ cand_2);
  assign mcrc_hit[3] = crc_is_mcrc(trailer_3 ^ cand_3);
  assign mcrc_hit[4] = crc_is_mcrc(rxin_data_s2 ^ cand_4);

  // Select by trailer position
  assign cand_sel[0] = crc_hold_w1_s3;
  assign cand_sel[1] = ~crc_hold_w1_s3 & (rxin_bytes_s2 == 3'd1);
  assign cand_sel[2] = ~crc_hold_w1_s3 & (rxin_bytes_s2 == 3'd2);
  assign cand_sel[3] = ~crc_hold_w1_s3 & (rxin_bytes_s2 == 3'd3);
  assign cand_sel[4] = ~crc_hold_w1_s3 & dec_full_s3;

  assign trailer_fcs = |(fcs_hit & cand_sel);
  assign trailer_mcrc = |(mcrc_hit & cand_sel);
  assign verdict_checked = crc_hold_w1_s3 ? hdr_accept : crc_pkt_checked & ~crc_hold_w0_s3;

  assign crc_verdict_s3 = ~verdict_checked ? VERDICT_BAD :
      trailer_fcs ? VERDICT_FINAL : trailer_mcrc ? VERDICT_NONFINAL : VERDICT_BAD;

  // Run after the s3 word
  assign cand_last = ({CRC_W{cand_sel[1]}} & cand_1) | ({CRC_W{cand_sel[2]}} & cand_2) |
      ({CRC_W{cand_sel[3]}} & cand_3) | ({CRC_W{cand_sel[4]}} & cand_4);
  assign run_next = dec_tail_s3 ? cand_last : cand_4;

  // Data length
  assign len_sum = {1'b0, crc_pkt_len} + {{(LEN_W - 2) {1'b0}}, dec_full_s3 ? 3'd4 : rxin_bytes_s2};
  assign len_step = {1'b0, crc_pkt_len} + {{(LEN_W - 2) {1'b0}}, 3'd4};

  // Released word and end event
  assign crc_word_s3 = rxin_step & dec_data_s3 & crc_pkt_release;
  assign crc_end_s3 = rxin_step & (dec_header_end_s3 | ((crc_hold_w1_s3 | crc_hold_body_s3) &
                                                        dec_tail_s3));
  assign crc_data_s3 = crc_hold_data_s3;
  assign crc_keep_s3 = dec_lanes_s3;
  assign crc_first_s3 = crc_hold_w2_s3 & dec_more_s3 & crc_pkt_release;
  assign crc_last_s3 = dec_data_end_s3 & crc_pkt_release;
  assign crc_class_s3 = dec_short_s3 ? CLASS_REJECT : smd_class_s3;
  assign crc_reason_s3 = dec_short_s3 ? REASON_SHORT : smd_reason_s3;
  assign crc_frame_s3 = smd_frame_s3;
  assign crc_frag_s3 = smd_frag_s3;
  assign crc_err_s3 = crc_hold_last_s3 ? crc_hold_err_s3 : rxin_err_s2;
  assign crc_len_s3 = ~dec_data_end_s3 ? {LEN_W{1'b0}} : len_sum[LEN_W] ? LEN_MAX :
      len_sum[LEN_W-1:0];

  // s3 load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_hold_data_s3 <= {DATA_W{1'b0}};
      crc_hold_in_s3   <= 1'b0;
      crc_hold_last_s3 <= 1'b0;
      crc_hold_err_s3  <= 1'b0;
      crc_hold_w0_s3   <= 1'b0;
      crc_hold_w1_s3   <= 1'b0;
      crc_hold_w2_s3   <= 1'b0;
      crc_hold_body_s3 <= 1'b0;
    end else if (rxin_step) begin
      crc_hold_data_s3 <= rxin_data_s2;
      crc_hold_in_s3 <= rxin_in_s2;
      crc_hold_last_s3 <= rxin_in_s2 & rxin_last_s2;
      crc_hold_err_s3 <= rxin_in_s2 & rxin_err_s2;
      crc_hold_w0_s3 <= rxin_in_s2 & rxin_first_s2;
      crc_hold_w1_s3 <= rxin_in_s2 & ~rxin_first_s2 & crc_hold_w0_s3 & dec_more_s3;
      crc_hold_w2_s3 <= rxin_in_s2 & ~rxin_first_s2 & crc_hold_w1_s3 & dec_more_s3;
      crc_hold_body_s3 <= rxin_in_s2 & ~rxin_first_s2 & (crc_hold_w1_s3 | crc_hold_body_s3) &
          dec_more_s3;
    end
  end

  // Per-mPacket class and length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_pkt_release <= 1'b0;
      crc_pkt_checked <= 1'b0;
      crc_pkt_local   <= 1'b0;
      crc_pkt_pre     <= 1'b0;
      crc_pkt_len     <= {LEN_W{1'b0}};
    end else if (rxin_step) begin
      if (crc_hold_w1_s3) begin
        crc_pkt_release <= hdr_accept & hdr_release;
        crc_pkt_checked <= hdr_accept;
        crc_pkt_local   <= hdr_accept & hdr_local;
        crc_pkt_pre     <= hdr_accept & (hdr_start | hdr_cont);
        crc_pkt_len     <= {LEN_W{1'b0}};
      end else if (dec_data_s3) begin
        crc_pkt_len <= len_step[LEN_W] ? LEN_MAX : len_step[LEN_W-1:0];
      end
    end
  end

  // CRC runs
  //
  // A restart happens in the W1 decision, so the first data word already sees
  // the initial value. Short and rejected mPackets leave both runs alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_local_state <= C99_CRC_INIT;
      crc_pre_state   <= C99_CRC_INIT;
    end else if (rxin_step) begin
      if (crc_hold_w1_s3) begin
        if (hdr_accept & hdr_local) begin
          crc_local_state <= C99_CRC_INIT;
        end
        if (hdr_accept & hdr_start) begin
          crc_pre_state <= C99_CRC_INIT;
        end
      end else if (dec_data_s3) begin
        if (crc_pkt_local) begin
          crc_local_state <= run_next;
        end
        if (crc_pkt_pre) begin
          crc_pre_state <= run_next;
        end
      end
    end
  end

endmodule
