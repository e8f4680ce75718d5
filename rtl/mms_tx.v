// Transmit MAC merge sublayer. Two input buffers hold express and preemptable
// frames, and mms_merge picks one line command per word (t1) from them, from
// the verify process and from the gate schedule's hold. mms_txcrc adds the CRC
// runs (t2) and mms_txenc merges the trailer and drives the line (t3, t4).
// Every stage after the buffers advances on xgmii_tx_dv alone.
module mms_tx (
    input  wire        clk,
    input  wire        rst_n,
    // express frames
    input  wire        s_exp_tvalid,
    output wire        s_exp_tready,
    input  wire [31:0] s_exp_tdata,
    input  wire [ 3:0] s_exp_tkeep,
    input  wire        s_exp_tlast,
    input  wire [15:0] s_exp_tuser,
    // preemptable frames
    input  wire        s_pre_tvalid,
    output wire        s_pre_tready,
    input  wire [31:0] s_pre_tdata,
    input  wire [ 3:0] s_pre_tkeep,
    input  wire        s_pre_tlast,
    input  wire [15:0] s_pre_tuser,
    // line
    output wire [31:0] xgmii_txd,
    output wire [ 3:0] xgmii_txc,
    input  wire        xgmii_tx_dv,
    // time, link and local receiver
    input  wire [63:0] ptp_time,
    input  wire        link_up,
    input  wire        vr_verify_rcvd,
    input  wire        vr_respond_rcvd,
    output wire [ 7:0] gate_states,
    // registers
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                      rst_n_sync;

  // Configuration
  wire                      regs_tx_en;
  wire                      regs_pre_en;
  wire                      regs_verify_dis;
  wire [               1:0] regs_add_frag;
  wire [ VERIFY_TIME_W-1:0] regs_verify_time;
  wire [VERIFY_LIMIT_W-1:0] regs_verify_limit;
  wire [   TXQ_START_W-1:0] regs_start_exp;
  wire [   TXQ_START_W-1:0] regs_start_pre;
  wire                      regs_gate_en;
  wire [       GATES_W-1:0] regs_admin_states;
  wire [         PTP_W-1:0] regs_admin_base;
  wire [          NS_W-1:0] regs_admin_cycle;
  wire [     GCL_LEN_W-1:0] regs_admin_len;
  wire                      regs_commit;
  wire                      regs_list_wr_en;
  wire [   GCL_INDEX_W-1:0] regs_list_wr_index;
  wire                      regs_list_wr_word;
  wire [              31:0] regs_list_wr_data;
  wire [   GCL_INDEX_W-1:0] regs_list_rd_index;

  // Express buffer head
  wire                      txq_exp_offer;
  wire                      txq_exp_valid;
  wire [     TX_DATA_W-1:0] txq_exp_data;
  wire [    TX_BYTES_W-1:0] txq_exp_bytes;
  wire                      txq_exp_first;
  wire                      txq_exp_last;
  wire                      txq_exp_abort;
  wire                      txq_exp_len_err;
  wire [      TX_LEN_W-1:0] txq_exp_len;

  // Preemptable buffer head
  wire                      txq_pre_offer;
  wire                      txq_pre_valid;
  wire [     TX_DATA_W-1:0] txq_pre_data;
  wire [    TX_BYTES_W-1:0] txq_pre_bytes;
  wire                      txq_pre_first;
  wire                      txq_pre_last;
  wire                      txq_pre_abort;
  wire                      txq_pre_len_err;
  wire [      TX_LEN_W-1:0] txq_pre_len;

  // mms_verify
  wire                      vfy_verify_req;
  wire                      vfy_respond_req;
  wire                      vfy_p_active;
  wire [       VSTAT_W-1:0] vfy_status;

  // mms_gcl
  wire [       GATES_W-1:0] gcl_gate_states;
  wire                      gcl_hold;
  wire                      gcl_pending;
  wire                      gcl_restart;
  wire                      gcl_cnt_time_jump;
  wire                      gcl_copy_busy;
  wire                      gcl_oper_bank;
  wire [   GCL_INDEX_W-1:0] gcl_entry;
  wire [         PTP_W-1:0] gcl_oper_base;
  wire [          NS_W-1:0] gcl_oper_cycle;
  wire [     GCL_LEN_W-1:0] gcl_oper_len;
  wire [   GCL_ENTRY_W-1:0] gcl_list_rd_data;

  // mms_merge, t1 command and events
  wire                      merge_exp_pop;
  wire                      merge_exp_flush;
  wire                      merge_pre_pop;
  wire                      merge_pre_flush;
  wire [    CMD_KIND_W-1:0] merge_kind_t1;
  wire [     TX_DATA_W-1:0] merge_data_t1;
  wire [    TX_BYTES_W-1:0] merge_bytes_t1;
  wire                      merge_last_t1;
  wire [    END_KIND_W-1:0] merge_end_t1;
  wire                      merge_crc_pre_t1;
  wire                      merge_crc_init_t1;
  wire                      merge_verify_start;
  wire                      merge_respond_start;
  wire                      merge_cnt_exp_frame;
  wire                      merge_cnt_pre_whole;
  wire                      merge_cnt_pre_preempted;
  wire                      merge_cnt_frag;
  wire                      merge_cnt_verify;
  wire                      merge_cnt_respond;
  wire [               1:0] merge_cnt_underrun;
  wire [               1:0] merge_cnt_len_err;
  wire [               1:0] merge_cnt_abort;
  wire                      merge_cnt_abandoned;
  wire [               7:0] merge_hold_advance;
  wire [               7:0] merge_release_advance;

  // mms_txcrc, t2 command with trailer
  wire [    CMD_KIND_W-1:0] txcrc_kind_t2;
  wire [     TX_DATA_W-1:0] txcrc_data_t2;
  wire [    TX_BYTES_W-1:0] txcrc_bytes_t2;
  wire                      txcrc_last_t2;
  wire [    END_KIND_W-1:0] txcrc_end_t2;
  wire [              31:0] txcrc_trailer_t2;

  // Reset
  mms_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Input buffers
  mms_txq u_txq_exp (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_tvalid       (s_exp_tvalid),
      .s_tready       (s_exp_tready),
      .s_tdata        (s_exp_tdata),
      .s_tkeep        (s_exp_tkeep),
      .s_tlast        (s_exp_tlast),
      .s_tuser        (s_exp_tuser),
      .cfg_start_words(regs_start_exp),
      .txq_offer      (txq_exp_offer),
      .txq_valid      (txq_exp_valid),
      .txq_data       (txq_exp_data),
      .txq_bytes      (txq_exp_bytes),
      .txq_first      (txq_exp_first),
      .txq_last       (txq_exp_last),
      .txq_abort      (txq_exp_abort),
      .txq_len_err    (txq_exp_len_err),
      .txq_len        (txq_exp_len),
      .merge_pop      (merge_exp_pop),
      .merge_flush    (merge_exp_flush)
  );

  mms_txq u_txq_pre (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_tvalid       (s_pre_tvalid),
      .s_tready       (s_pre_tready),
      .s_tdata        (s_pre_tdata),
      .s_tkeep        (s_pre_tkeep),
      .s_tlast        (s_pre_tlast),
      .s_tuser        (s_pre_tuser),
      .cfg_start_words(regs_start_pre),
      .txq_offer      (txq_pre_offer),
      .txq_valid      (txq_pre_valid),
      .txq_data       (txq_pre_data),
      .txq_bytes      (txq_pre_bytes),
      .txq_first      (txq_pre_first),
      .txq_last       (txq_pre_last),
      .txq_abort      (txq_pre_abort),
      .txq_len_err    (txq_pre_len_err),
      .txq_len        (txq_pre_len),
      .merge_pop      (merge_pre_pop),
      .merge_flush    (merge_pre_flush)
  );

  // Verify and respond
  mms_verify u_verify (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cfg_pre_en         (regs_pre_en),
      .cfg_verify_dis     (regs_verify_dis),
      .cfg_verify_time    (regs_verify_time),
      .cfg_verify_limit   (regs_verify_limit),
      .link_up            (link_up),
      .vr_verify_rcvd     (vr_verify_rcvd),
      .vr_respond_rcvd    (vr_respond_rcvd),
      .gcl_hold           (gcl_hold),
      .merge_verify_start (merge_verify_start),
      .merge_respond_start(merge_respond_start),
      .vfy_verify_req     (vfy_verify_req),
      .vfy_respond_req    (vfy_respond_req),
      .vfy_p_active       (vfy_p_active),
      .vfy_status         (vfy_status)
  );

  // Gate control list
  mms_gcl u_gcl (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .ptp_time          (ptp_time),
      .cfg_gate_en       (regs_gate_en),
      .cfg_admin_states  (regs_admin_states),
      .cfg_admin_base    (regs_admin_base),
      .cfg_admin_cycle   (regs_admin_cycle),
      .cfg_admin_len     (regs_admin_len),
      .cfg_commit        (regs_commit),
      .regs_list_wr_en   (regs_list_wr_en),
      .regs_list_wr_index(regs_list_wr_index),
      .regs_list_wr_word (regs_list_wr_word),
      .regs_list_wr_data (regs_list_wr_data),
      .regs_list_rd_index(regs_list_rd_index),
      .gcl_list_rd_data  (gcl_list_rd_data),
      .gcl_pending       (gcl_pending),
      .gcl_restart       (gcl_restart),
      .gcl_copy_busy     (gcl_copy_busy),
      .gcl_oper_bank     (gcl_oper_bank),
      .gcl_entry         (gcl_entry),
      .gcl_oper_base     (gcl_oper_base),
      .gcl_oper_cycle    (gcl_oper_cycle),
      .gcl_oper_len      (gcl_oper_len),
      .gcl_gate_states   (gcl_gate_states),
      .gcl_hold          (gcl_hold),
      .gcl_cnt_time_jump (gcl_cnt_time_jump)
  );

  assign gate_states = gcl_gate_states;

  // Transmit controller, t1
  mms_merge u_merge (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .step                   (xgmii_tx_dv),
      .cfg_tx_en              (regs_tx_en),
      .cfg_add_frag           (regs_add_frag),
      .link_up                (link_up),
      .vfy_p_active           (vfy_p_active),
      .vfy_verify_req         (vfy_verify_req),
      .vfy_respond_req        (vfy_respond_req),
      .gcl_hold               (gcl_hold),
      .exp_offer              (txq_exp_offer),
      .exp_valid              (txq_exp_valid),
      .exp_data               (txq_exp_data),
      .exp_bytes              (txq_exp_bytes),
      .exp_first              (txq_exp_first),
      .exp_last               (txq_exp_last),
      .exp_abort              (txq_exp_abort),
      .exp_len_err            (txq_exp_len_err),
      .exp_len                (txq_exp_len),
      .merge_exp_pop          (merge_exp_pop),
      .merge_exp_flush        (merge_exp_flush),
      .pre_offer              (txq_pre_offer),
      .pre_valid              (txq_pre_valid),
      .pre_data               (txq_pre_data),
      .pre_bytes              (txq_pre_bytes),
      .pre_first              (txq_pre_first),
      .pre_last               (txq_pre_last),
      .pre_abort              (txq_pre_abort),
      .pre_len_err            (txq_pre_len_err),
      .pre_len                (txq_pre_len),
      .merge_pre_pop          (merge_pre_pop),
      .merge_pre_flush        (merge_pre_flush),
      .merge_kind_t1          (merge_kind_t1),
      .merge_data_t1          (merge_data_t1),
      .merge_bytes_t1         (merge_bytes_t1),
      .merge_last_t1          (merge_last_t1),
      .merge_end_t1           (merge_end_t1),
      .merge_crc_pre_t1       (merge_crc_pre_t1),
      .merge_crc_init_t1      (merge_crc_init_t1),
      .merge_verify_start     (merge_verify_start),
      .merge_respond_start    (merge_respond_start),
      .merge_cnt_exp_frame    (merge_cnt_exp_frame),
      .merge_cnt_pre_whole    (merge_cnt_pre_whole),
      .merge_cnt_pre_preempted(merge_cnt_pre_preempted),
      .merge_cnt_frag         (merge_cnt_frag),
      .merge_cnt_verify       (merge_cnt_verify),
      .merge_cnt_respond      (merge_cnt_respond),
      .merge_cnt_underrun     (merge_cnt_underrun),
      .merge_cnt_len_err      (merge_cnt_len_err),
      .merge_cnt_abort        (merge_cnt_abort),
      .merge_cnt_abandoned    (merge_cnt_abandoned),
      .merge_hold_advance     (merge_hold_advance),
      .merge_release_advance  (merge_release_advance)
  );

  // CRC runs, t2
  mms_txcrc u_txcrc (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .step             (xgmii_tx_dv),
      .merge_kind_t1    (merge_kind_t1),
      .merge_data_t1    (merge_data_t1),
      .merge_bytes_t1   (merge_bytes_t1),
      .merge_last_t1    (merge_last_t1),
      .merge_end_t1     (merge_end_t1),
      .merge_crc_pre_t1 (merge_crc_pre_t1),
      .merge_crc_init_t1(merge_crc_init_t1),
      .txcrc_kind_t2    (txcrc_kind_t2),
      .txcrc_data_t2    (txcrc_data_t2),
      .txcrc_bytes_t2   (txcrc_bytes_t2),
      .txcrc_last_t2    (txcrc_last_t2),
      .txcrc_end_t2     (txcrc_end_t2),
      .txcrc_trailer_t2 (txcrc_trailer_t2)
  );

  // Line encoder, t3 and the output register t4
  mms_txenc u_txenc (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .step            (xgmii_tx_dv),
      .txcrc_kind_t2   (txcrc_kind_t2),
      .txcrc_data_t2   (txcrc_data_t2),
      .txcrc_bytes_t2  (txcrc_bytes_t2),
      .txcrc_last_t2   (txcrc_last_t2),
      .txcrc_end_t2    (txcrc_end_t2),
      .txcrc_trailer_t2(txcrc_trailer_t2),
      .xgmii_txd       (xgmii_txd),
      .xgmii_txc       (xgmii_txc)
  );

  // Registers and counters
  mms_txregs u_txregs (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .regs_tx_en             (regs_tx_en),
      .regs_pre_en            (regs_pre_en),
      .regs_verify_dis        (regs_verify_dis),
      .regs_add_frag          (regs_add_frag),
      .regs_verify_time       (regs_verify_time),
      .regs_verify_limit      (regs_verify_limit),
      .regs_start_exp         (regs_start_exp),
      .regs_start_pre         (regs_start_pre),
      .regs_gate_en           (regs_gate_en),
      .regs_admin_states      (regs_admin_states),
      .regs_admin_base        (regs_admin_base),
      .regs_admin_cycle       (regs_admin_cycle),
      .regs_admin_len         (regs_admin_len),
      .regs_commit            (regs_commit),
      .regs_list_wr_en        (regs_list_wr_en),
      .regs_list_wr_index     (regs_list_wr_index),
      .regs_list_wr_word      (regs_list_wr_word),
      .regs_list_wr_data      (regs_list_wr_data),
      .regs_list_rd_index     (regs_list_rd_index),
      .gcl_list_rd_data       (gcl_list_rd_data),
      .link_up                (link_up),
      .vfy_status             (vfy_status),
      .vfy_p_active           (vfy_p_active),
      .gcl_hold               (gcl_hold),
      .gcl_pending            (gcl_pending),
      .gcl_restart            (gcl_restart),
      .gcl_copy_busy          (gcl_copy_busy),
      .gcl_oper_bank          (gcl_oper_bank),
      .gcl_entry              (gcl_entry),
      .gcl_oper_base          (gcl_oper_base),
      .gcl_oper_cycle         (gcl_oper_cycle),
      .gcl_oper_len           (gcl_oper_len),
      .merge_hold_advance     (merge_hold_advance),
      .merge_release_advance  (merge_release_advance),
      .merge_cnt_exp_frame    (merge_cnt_exp_frame),
      .merge_cnt_pre_whole    (merge_cnt_pre_whole),
      .merge_cnt_pre_preempted(merge_cnt_pre_preempted),
      .merge_cnt_frag         (merge_cnt_frag),
      .merge_cnt_verify       (merge_cnt_verify),
      .merge_cnt_respond      (merge_cnt_respond),
      .merge_cnt_underrun     (merge_cnt_underrun),
      .merge_cnt_len_err      (merge_cnt_len_err),
      .merge_cnt_abort        (merge_cnt_abort),
      .merge_cnt_abandoned    (merge_cnt_abandoned),
      .gcl_cnt_time_jump      (gcl_cnt_time_jump)
  );

endmodule
