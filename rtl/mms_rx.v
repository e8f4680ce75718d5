// Receive MAC merge sublayer. The line word passes mms_rxin (s1, s2) and the
// holdback stage in mms_crc (s3), where each data word is released with its
// verdict. Express words go through mms_exp into their output buffer in the
// same cycle; preemptable words are reassembled by mms_asm first.
module mms_rx (
    input  wire        clk,
    input  wire        rst_n,
    // line
    input  wire [31:0] xgmii_rxd,
    input  wire [ 3:0] xgmii_rxc,
    input  wire        xgmii_rx_dv,
    input  wire [63:0] ptp_time,
    // express stream
    output wire        m_exp_tvalid,
    input  wire        m_exp_tready,
    output wire [31:0] m_exp_tdata,
    output wire [ 3:0] m_exp_tkeep,
    output wire        m_exp_tlast,
    output wire [71:0] m_exp_tuser,
    // preemptable stream
    output wire        m_pre_tvalid,
    input  wire        m_pre_tready,
    output wire [31:0] m_pre_tdata,
    output wire [ 3:0] m_pre_tkeep,
    output wire        m_pre_tlast,
    output wire [71:0] m_pre_tuser,
    // registers
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    // local transmitter
    output wire        vr_verify_rcvd,
    output wire        vr_respond_rcvd
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                         rst_n_sync;

  // Configuration
  wire                         regs_rx_en;
  wire                         regs_pre_en;
  wire                         regs_vr_en;
  wire [        MAX_LEN_W-1:0] regs_max_len;
  wire [                 31:0] regs_ts_offset;
  wire [           WAIT_W-1:0] regs_confirm_wait;
  wire [           WAIT_W-1:0] regs_resume_timeout;

  // mms_rxin
  wire                         rxin_step;
  wire [           DATA_W-1:0] rxin_data_s2;
  wire                         rxin_in_s2;
  wire                         rxin_first_s2;
  wire                         rxin_last_s2;
  wire [          BYTES_W-1:0] rxin_bytes_s2;
  wire                         rxin_err_s2;
  wire                         rxin_line_err_s2;
  wire [             TS_W-1:0] rxin_sof_time;
  wire                         rxin_local_fault;
  wire                         rxin_remote_fault;
  wire                         rxin_cnt_align_err;
  wire                         rxin_cnt_code_err;
  wire                         rxin_cnt_link_fault;

  // mms_smd
  wire                         smd_hdr_s3;
  wire [          CLASS_W-1:0] smd_class_s3;
  wire [         REASON_W-1:0] smd_reason_s3;
  wire [          FRAME_W-1:0] smd_frame_s3;
  wire [           FRAG_W-1:0] smd_frag_s3;
  wire                         smd_cnt_short;
  wire                         smd_cnt_bad_preamble;
  wire                         smd_cnt_smd_err;
  wire                         smd_cnt_verify_good;
  wire                         smd_cnt_verify_bad;
  wire                         smd_cnt_respond_good;
  wire                         smd_cnt_respond_bad;

  // mms_crc
  wire                         crc_word_s3;
  wire                         crc_end_s3;
  wire [           DATA_W-1:0] crc_data_s3;
  wire [           KEEP_W-1:0] crc_keep_s3;
  wire                         crc_first_s3;
  wire                         crc_last_s3;
  wire [          CLASS_W-1:0] crc_class_s3;
  wire [         REASON_W-1:0] crc_reason_s3;
  wire [          FRAME_W-1:0] crc_frame_s3;
  wire [           FRAG_W-1:0] crc_frag_s3;
  wire [        VERDICT_W-1:0] crc_verdict_s3;
  wire                         crc_err_s3;
  wire [            LEN_W-1:0] crc_len_s3;

  // mms_exp
  wire                         exp_obuf_valid;
  wire [           DATA_W-1:0] exp_obuf_data;
  wire [           KEEP_W-1:0] exp_obuf_keep;
  wire                         exp_obuf_last;
  wire [          TUSER_W-1:0] exp_obuf_user;
  wire [             TS_W-1:0] exp_ts_s3;
  wire                         exp_cnt_good;
  wire                         exp_cnt_fcs_err;
  wire                         exp_cnt_runt;
  wire                         exp_cnt_oversize;
  wire                         exp_cnt_phy_err;

  // mms_asm
  wire                         asm_obuf_valid;
  wire [           DATA_W-1:0] asm_obuf_data;
  wire [           KEEP_W-1:0] asm_obuf_keep;
  wire                         asm_obuf_last;
  wire [          TUSER_W-1:0] asm_obuf_user;
  wire                         asm_cnt_good;
  wire                         asm_cnt_fcs_err;
  wire                         asm_cnt_runt;
  wire                         asm_cnt_oversize;
  wire                         asm_cnt_phy_err;
  wire                         asm_cnt_unconfirmed;
  wire                         asm_cnt_timeout;
  wire                         asm_cnt_smd_err;
  wire                         asm_cnt_asm_err;
  wire                         asm_cnt_asm_ok;
  wire                         asm_cnt_frag_rx;

  // mms_obuf
  wire                         obuf_exp_cnt_trunc;
  wire                         obuf_exp_cnt_drop;
  wire                         obuf_pre_cnt_trunc;
  wire                         obuf_pre_cnt_drop;

  // Counter events
  wire [CNT_NUM*CNT_INC_W-1:0] cnt_inc;

  mms_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  mms_rxin u_rxin (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .xgmii_rxd          (xgmii_rxd),
      .xgmii_rxc          (xgmii_rxc),
      .xgmii_rx_dv        (xgmii_rx_dv),
      .ptp_time           (ptp_time),
      .regs_rx_en         (regs_rx_en),
      .rxin_step          (rxin_step),
      .rxin_data_s2       (rxin_data_s2),
      .rxin_in_s2         (rxin_in_s2),
      .rxin_first_s2      (rxin_first_s2),
      .rxin_last_s2       (rxin_last_s2),
      .rxin_bytes_s2      (rxin_bytes_s2),
      .rxin_err_s2        (rxin_err_s2),
      .rxin_line_err_s2   (rxin_line_err_s2),
      .rxin_sof_time      (rxin_sof_time),
      .rxin_local_fault   (rxin_local_fault),
      .rxin_remote_fault  (rxin_remote_fault),
      .rxin_cnt_align_err (rxin_cnt_align_err),
      .rxin_cnt_code_err  (rxin_cnt_code_err),
      .rxin_cnt_link_fault(rxin_cnt_link_fault)
  );

  mms_smd u_smd (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .rxin_step           (rxin_step),
      .rxin_data_s2        (rxin_data_s2),
      .rxin_in_s2          (rxin_in_s2),
      .rxin_first_s2       (rxin_first_s2),
      .rxin_last_s2        (rxin_last_s2),
      .regs_pre_en         (regs_pre_en),
      .regs_vr_en          (regs_vr_en),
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

  mms_crc u_crc (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .rxin_step     (rxin_step),
      .rxin_data_s2  (rxin_data_s2),
      .rxin_in_s2    (rxin_in_s2),
      .rxin_first_s2 (rxin_first_s2),
      .rxin_last_s2  (rxin_last_s2),
      .rxin_bytes_s2 (rxin_bytes_s2),
      .rxin_err_s2   (rxin_err_s2),
      .smd_class_s3  (smd_class_s3),
      .smd_reason_s3 (smd_reason_s3),
      .smd_frame_s3  (smd_frame_s3),
      .smd_frag_s3   (smd_frag_s3),
      .crc_word_s3   (crc_word_s3),
      .crc_end_s3    (crc_end_s3),
      .crc_data_s3   (crc_data_s3),
      .crc_keep_s3   (crc_keep_s3),
      .crc_first_s3  (crc_first_s3),
      .crc_last_s3   (crc_last_s3),
      .crc_class_s3  (crc_class_s3),
      .crc_reason_s3 (crc_reason_s3),
      .crc_frame_s3  (crc_frame_s3),
      .crc_frag_s3   (crc_frag_s3),
      .crc_verdict_s3(crc_verdict_s3),
      .crc_err_s3    (crc_err_s3),
      .crc_len_s3    (crc_len_s3)
  );

  mms_exp u_exp (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .rxin_step       (rxin_step),
      .rxin_first_s2   (rxin_first_s2),
      .rxin_sof_time   (rxin_sof_time),
      .regs_max_len    (regs_max_len),
      .regs_ts_offset  (regs_ts_offset),
      .crc_word_s3     (crc_word_s3),
      .crc_end_s3      (crc_end_s3),
      .crc_data_s3     (crc_data_s3),
      .crc_keep_s3     (crc_keep_s3),
      .crc_first_s3    (crc_first_s3),
      .crc_last_s3     (crc_last_s3),
      .crc_class_s3    (crc_class_s3),
      .crc_verdict_s3  (crc_verdict_s3),
      .crc_err_s3      (crc_err_s3),
      .exp_obuf_valid  (exp_obuf_valid),
      .exp_obuf_data   (exp_obuf_data),
      .exp_obuf_keep   (exp_obuf_keep),
      .exp_obuf_last   (exp_obuf_last),
      .exp_obuf_user   (exp_obuf_user),
      .exp_ts_s3       (exp_ts_s3),
      .exp_cnt_good    (exp_cnt_good),
      .exp_cnt_fcs_err (exp_cnt_fcs_err),
      .exp_cnt_runt    (exp_cnt_runt),
      .exp_cnt_oversize(exp_cnt_oversize),
      .exp_cnt_phy_err (exp_cnt_phy_err)
  );

  mms_asm u_asm (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .rxin_step          (rxin_step),
      .rxin_first_s2      (rxin_first_s2),
      .rxin_line_err_s2   (rxin_line_err_s2),
      .regs_pre_en        (regs_pre_en),
      .regs_max_len       (regs_max_len),
      .regs_confirm_wait  (regs_confirm_wait),
      .regs_resume_timeout(regs_resume_timeout),
      .smd_hdr_s3         (smd_hdr_s3),
      .smd_class_s3       (smd_class_s3),
      .crc_word_s3        (crc_word_s3),
      .crc_end_s3         (crc_end_s3),
      .crc_data_s3        (crc_data_s3),
      .crc_keep_s3        (crc_keep_s3),
      .crc_first_s3       (crc_first_s3),
      .crc_last_s3        (crc_last_s3),
      .crc_class_s3       (crc_class_s3),
      .crc_frame_s3       (crc_frame_s3),
      .crc_frag_s3        (crc_frag_s3),
      .crc_verdict_s3     (crc_verdict_s3),
      .crc_err_s3         (crc_err_s3),
      .exp_ts_s3          (exp_ts_s3),
      .asm_obuf_valid     (asm_obuf_valid),
      .asm_obuf_data      (asm_obuf_data),
      .asm_obuf_keep      (asm_obuf_keep),
      .asm_obuf_last      (asm_obuf_last),
      .asm_obuf_user      (asm_obuf_user),
      .asm_cnt_good       (asm_cnt_good),
      .asm_cnt_fcs_err    (asm_cnt_fcs_err),
      .asm_cnt_runt       (asm_cnt_runt),
      .asm_cnt_oversize   (asm_cnt_oversize),
      .asm_cnt_phy_err    (asm_cnt_phy_err),
      .asm_cnt_unconfirmed(asm_cnt_unconfirmed),
      .asm_cnt_timeout    (asm_cnt_timeout),
      .asm_cnt_smd_err    (asm_cnt_smd_err),
      .asm_cnt_asm_err    (asm_cnt_asm_err),
      .asm_cnt_asm_ok     (asm_cnt_asm_ok),
      .asm_cnt_frag_rx    (asm_cnt_frag_rx)
  );

  mms_obuf u_obuf_exp (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .wr_valid      (exp_obuf_valid),
      .wr_data       (exp_obuf_data),
      .wr_keep       (exp_obuf_keep),
      .wr_last       (exp_obuf_last),
      .wr_user       (exp_obuf_user),
      .m_tvalid      (m_exp_tvalid),
      .m_tready      (m_exp_tready),
      .m_tdata       (m_exp_tdata),
      .m_tkeep       (m_exp_tkeep),
      .m_tlast       (m_exp_tlast),
      .m_tuser       (m_exp_tuser),
      .obuf_cnt_trunc(obuf_exp_cnt_trunc),
      .obuf_cnt_drop (obuf_exp_cnt_drop)
  );

  mms_obuf u_obuf_pre (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .wr_valid      (asm_obuf_valid),
      .wr_data       (asm_obuf_data),
      .wr_keep       (asm_obuf_keep),
      .wr_last       (asm_obuf_last),
      .wr_user       (asm_obuf_user),
      .m_tvalid      (m_pre_tvalid),
      .m_tready      (m_pre_tready),
      .m_tdata       (m_pre_tdata),
      .m_tkeep       (m_pre_tkeep),
      .m_tlast       (m_pre_tlast),
      .m_tuser       (m_pre_tuser),
      .obuf_cnt_trunc(obuf_pre_cnt_trunc),
      .obuf_cnt_drop (obuf_pre_cnt_drop)
  );

  // Counter event map
  assign cnt_inc[CNT_EXP_GOOD*CNT_INC_W+:CNT_INC_W] = {1'b0, exp_cnt_good};
  assign cnt_inc[CNT_EXP_FCS_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, exp_cnt_fcs_err};
  assign cnt_inc[CNT_EXP_RUNT*CNT_INC_W+:CNT_INC_W] = {1'b0, exp_cnt_runt};
  assign cnt_inc[CNT_EXP_OVERSIZE*CNT_INC_W+:CNT_INC_W] = {1'b0, exp_cnt_oversize};
  assign cnt_inc[CNT_EXP_PHY_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, exp_cnt_phy_err};
  assign cnt_inc[CNT_EXP_TRUNC*CNT_INC_W+:CNT_INC_W] = {1'b0, obuf_exp_cnt_trunc};
  assign cnt_inc[CNT_EXP_DROP*CNT_INC_W+:CNT_INC_W] = {1'b0, obuf_exp_cnt_drop};
  assign cnt_inc[CNT_PRE_GOOD*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_good};
  assign cnt_inc[CNT_PRE_FCS_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_fcs_err};
  assign cnt_inc[CNT_PRE_RUNT*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_runt};
  assign cnt_inc[CNT_PRE_OVERSIZE*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_oversize};
  assign cnt_inc[CNT_PRE_PHY_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_phy_err};
  assign cnt_inc[CNT_PRE_TRUNC*CNT_INC_W+:CNT_INC_W] = {1'b0, obuf_pre_cnt_trunc};
  assign cnt_inc[CNT_PRE_DROP*CNT_INC_W+:CNT_INC_W] = {1'b0, obuf_pre_cnt_drop};
  assign cnt_inc[CNT_PRE_UNCONFIRMED*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_unconfirmed};
  assign cnt_inc[CNT_PRE_TIMEOUT*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_timeout};
  assign cnt_inc[CNT_SMD_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_smd_err} + {1'b0, asm_cnt_smd_err};
  assign cnt_inc[CNT_ASM_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_asm_err};
  assign cnt_inc[CNT_ASM_OK*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_asm_ok};
  assign cnt_inc[CNT_FRAG_RX*CNT_INC_W+:CNT_INC_W] = {1'b0, asm_cnt_frag_rx};
  assign cnt_inc[CNT_VERIFY_GOOD*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_verify_good};
  assign cnt_inc[CNT_VERIFY_BAD*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_verify_bad};
  assign cnt_inc[CNT_RESPOND_GOOD*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_respond_good};
  assign cnt_inc[CNT_RESPOND_BAD*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_respond_bad};
  assign cnt_inc[CNT_ALIGN_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, rxin_cnt_align_err};
  assign cnt_inc[CNT_CODE_ERR*CNT_INC_W+:CNT_INC_W] = {1'b0, rxin_cnt_code_err};
  assign cnt_inc[CNT_BAD_PREAMBLE*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_bad_preamble};
  assign cnt_inc[CNT_SHORT*CNT_INC_W+:CNT_INC_W] = {1'b0, smd_cnt_short};
  assign cnt_inc[CNT_LINK_FAULT*CNT_INC_W+:CNT_INC_W] = {1'b0, rxin_cnt_link_fault};

  mms_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .cnt_inc            (cnt_inc),
      .rxin_local_fault   (rxin_local_fault),
      .rxin_remote_fault  (rxin_remote_fault),
      .vr_verify_rcvd     (vr_verify_rcvd),
      .vr_respond_rcvd    (vr_respond_rcvd),
      .regs_rx_en         (regs_rx_en),
      .regs_pre_en        (regs_pre_en),
      .regs_vr_en         (regs_vr_en),
      .regs_max_len       (regs_max_len),
      .regs_ts_offset     (regs_ts_offset),
      .regs_confirm_wait  (regs_confirm_wait),
      .regs_resume_timeout(regs_resume_timeout)
  );

endmodule
