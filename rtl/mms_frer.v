// Frame replication and elimination for two line ports. On the receive side
// each port stores its frames and asks mms_frer_rcvy for a pass or discard
// decision, and mms_frer_elim sends the passed copies to the host in decision
// order. On the send side mms_frer_gen numbers the host's frames and the two
// mms_frer_rep egresses send a tagged copy on each line port.
module mms_frer (
    input  wire        clk,
    input  wire        rst_n,
    // line port A, receive
    input  wire        s_a_tvalid,
    output wire        s_a_tready,
    input  wire [31:0] s_a_tdata,
    input  wire [ 3:0] s_a_tkeep,
    input  wire        s_a_tlast,
    input  wire [71:0] s_a_tuser,
    // line port B, receive
    input  wire        s_b_tvalid,
    output wire        s_b_tready,
    input  wire [31:0] s_b_tdata,
    input  wire [ 3:0] s_b_tkeep,
    input  wire        s_b_tlast,
    input  wire [71:0] s_b_tuser,
    // passed frames to the host
    output wire        m_rcv_tvalid,
    input  wire        m_rcv_tready,
    output wire [31:0] m_rcv_tdata,
    output wire [ 3:0] m_rcv_tkeep,
    output wire        m_rcv_tlast,
    output wire [79:0] m_rcv_tuser,
    // frames from the host
    input  wire        s_gen_tvalid,
    output wire        s_gen_tready,
    input  wire [31:0] s_gen_tdata,
    input  wire [ 3:0] s_gen_tkeep,
    input  wire        s_gen_tlast,
    input  wire [15:0] s_gen_tuser,
    // line port A, send
    output wire        m_a_tvalid,
    input  wire        m_a_tready,
    output wire [31:0] m_a_tdata,
    output wire [ 3:0] m_a_tkeep,
    output wire        m_a_tlast,
    output wire [15:0] m_a_tuser,
    // line port B, send
    output wire        m_b_tvalid,
    input  wire        m_b_tready,
    output wire [31:0] m_b_tdata,
    output wire [ 3:0] m_b_tkeep,
    output wire        m_b_tlast,
    output wire [15:0] m_b_tuser,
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

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORT_A = 0;
  localparam integer PORT_B = 1;

  wire                                rst_n_sync;

  // Configuration and installs
  wire                                regs_cfg_rcv_en;
  wire                                regs_cfg_gen_en;
  wire                                regs_cfg_strip;
  wire [               FR_MASK_W-1:0] regs_cfg_default_ports;
  wire [        FR_TICK_CYCLES_W-1:0] regs_cfg_tick_cycles;
  wire                                regs_cfg_tick_restart;
  wire [              FR_STALL_W-1:0] regs_cfg_stall_cycles;
  wire [FR_STREAMS*FR_HIST_LEN_W-1:0] regs_cfg_hist_len;
  wire [   FR_STREAMS*FR_TICKS_W-1:0] regs_cfg_reset_ticks;
  wire [              FR_STREAMS-1:0] regs_cfg_take_no_seq;
  wire                                regs_rcv_install;
  wire                                regs_gen_install;
  wire [             FR_STREAM_W-1:0] regs_inst_index;
  wire                                regs_inst_valid;
  wire [                FR_KEY_W-1:0] regs_inst_key;
  wire [               FR_MASK_W-1:0] regs_inst_mask;
  wire                                regs_sw_valid;
  wire [              FR_SW_OP_W-1:0] regs_sw_op;
  wire [             FR_STREAM_W-1:0] regs_sw_stream;
  wire [           FR_RC_INDEX_W-1:0] regs_sw_index;

  // Stream tables
  wire                                id_lookup_a_hit;
  wire [             FR_STREAM_W-1:0] id_lookup_a_stream;
  wire [              FR_EPOCH_W-1:0] id_lookup_a_epoch;
  wire                                id_lookup_b_hit;
  wire [             FR_STREAM_W-1:0] id_lookup_b_stream;
  wire [              FR_EPOCH_W-1:0] id_lookup_b_epoch;
  wire                                id_lookup_g_hit;
  wire [             FR_STREAM_W-1:0] id_lookup_g_stream;
  wire [              FR_EPOCH_W-1:0] id_lookup_g_epoch;
  wire [               FR_MASK_W-1:0] id_lookup_g_mask;
  wire [   FR_STREAMS*FR_EPOCH_W-1:0] id_rcv_epochs;
  wire [   FR_STREAMS*FR_EPOCH_W-1:0] id_gen_epochs;
  wire [   FR_STREAMS*FR_ENTRY_W-1:0] id_rcv_table;
  wire [   FR_STREAMS*FR_ENTRY_W-1:0] id_gen_table;

  // Receive port A
  wire                                in_a_lookup_valid;
  wire [                FR_KEY_W-1:0] in_a_lookup_key;
  wire                                in_a_event_push;
  wire                                in_a_event_valid;
  wire [              FR_EVENT_W-1:0] in_a_event_data;
  wire                                in_a_head_valid;
  wire                                in_a_head_decided;
  wire                                in_a_head_pass;
  wire                                in_a_head_matched;
  wire [            FR_RX_BEAT_W-1:0] in_a_head_start;
  wire [                FR_LEN_W-1:0] in_a_head_len;
  wire [                 FR_TS_W-1:0] in_a_head_ts;
  wire                                in_a_head_tagged;
  wire                                in_a_head_vlan;
  wire [                FR_ROW_W-1:0] in_a_rd_data;
  wire                                in_a_cnt_frame;
  wire                                in_a_cnt_bad;
  wire                                in_a_cnt_no_room;
  wire                                in_a_cnt_oversize;

  // Receive port B
  wire                                in_b_lookup_valid;
  wire [                FR_KEY_W-1:0] in_b_lookup_key;
  wire                                in_b_event_push;
  wire                                in_b_event_valid;
  wire [              FR_EVENT_W-1:0] in_b_event_data;
  wire                                in_b_head_valid;
  wire                                in_b_head_decided;
  wire                                in_b_head_pass;
  wire                                in_b_head_matched;
  wire [            FR_RX_BEAT_W-1:0] in_b_head_start;
  wire [                FR_LEN_W-1:0] in_b_head_len;
  wire [                 FR_TS_W-1:0] in_b_head_ts;
  wire                                in_b_head_tagged;
  wire                                in_b_head_vlan;
  wire [                FR_ROW_W-1:0] in_b_rd_data;
  wire                                in_b_cnt_frame;
  wire                                in_b_cnt_bad;
  wire                                in_b_cnt_no_room;
  wire                                in_b_cnt_oversize;

  // Recovery engine
  wire                                rcvy_event_a_ready;
  wire                                rcvy_event_b_ready;
  wire                                rcvy_decision_valid;
  wire                                rcvy_decision_port;
  wire                                rcvy_decision_pass;
  wire                                rcvy_decision_matched;
  wire                                rcvy_decision_encoding_err;
  wire                                rcvy_sw_done;
  wire [                FR_CNT_W-1:0] rcvy_sw_rdata;

  // Elimination egress
  wire                                elim_a_head_pop;
  wire                                elim_a_rd_en;
  wire [             FR_RX_ROW_W-1:0] elim_a_rd_addr;
  wire                                elim_b_head_pop;
  wire                                elim_b_rd_en;
  wire [             FR_RX_ROW_W-1:0] elim_b_rd_addr;

  // Sequence generation
  wire                                gen_lookup_valid;
  wire [                FR_KEY_W-1:0] gen_lookup_key;
  wire [     FR_STREAMS*FR_SEQ_W-1:0] gen_seq;
  wire                                gen_cnt_frame;
  wire                                gen_cnt_abort;
  wire                                gen_cnt_len_err;
  wire                                gen_cnt_unmatched;
  wire                                gen_cnt_sent_valid;
  wire [             FR_STREAM_W-1:0] gen_cnt_sent_stream;
  wire [           FR_DESC_PTR_W-1:0] gen_desc_tail;
  wire [           FR_GEN_DESC_W-1:0] gen_a_desc_rd_data;
  wire [           FR_GEN_DESC_W-1:0] gen_b_desc_rd_data;
  wire                                gen_rd_slot;
  wire [                FR_ROW_W-1:0] gen_rd_data;

  // Replication egresses
  wire [           FR_DESC_PTR_W-1:0] rep_a_desc_ptr;
  wire [           FR_DESC_IDX_W-1:0] rep_a_desc_rd_idx;
  wire                                rep_a_rd_en;
  wire [            FR_GEN_ROW_W-1:0] rep_a_rd_addr;
  wire                                rep_a_discard_mode;
  wire                                rep_a_cnt_sent;
  wire                                rep_a_cnt_skipped;
  wire [           FR_DESC_PTR_W-1:0] rep_b_desc_ptr;
  wire [           FR_DESC_IDX_W-1:0] rep_b_desc_rd_idx;
  wire                                rep_b_rd_en;
  wire [            FR_GEN_ROW_W-1:0] rep_b_rd_addr;
  wire                                rep_b_discard_mode;
  wire                                rep_b_cnt_sent;
  wire                                rep_b_cnt_skipped;

  // Decisions and gen buffer read slots per port, 0 for A and 1 for B
  wire                                decision_a_valid = rcvy_decision_valid && !rcvy_decision_port;
  wire                                decision_b_valid = rcvy_decision_valid && rcvy_decision_port;
  wire                                rd_slot_a = !gen_rd_slot;
  wire                                rd_slot_b = gen_rd_slot;

  // Reset
  mms_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Stream identification
  mms_frer_id u_id (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .rcv_install    (regs_rcv_install),
      .gen_install    (regs_gen_install),
      .inst_index     (regs_inst_index),
      .inst_valid     (regs_inst_valid),
      .inst_key       (regs_inst_key),
      .inst_mask      (regs_inst_mask),
      .lookup_a_valid (in_a_lookup_valid),
      .lookup_a_key   (in_a_lookup_key),
      .lookup_a_hit   (id_lookup_a_hit),
      .lookup_a_stream(id_lookup_a_stream),
      .lookup_a_epoch (id_lookup_a_epoch),
      .lookup_b_valid (in_b_lookup_valid),
      .lookup_b_key   (in_b_lookup_key),
      .lookup_b_hit   (id_lookup_b_hit),
      .lookup_b_stream(id_lookup_b_stream),
      .lookup_b_epoch (id_lookup_b_epoch),
      .lookup_g_valid (gen_lookup_valid),
      .lookup_g_key   (gen_lookup_key),
      .lookup_g_hit   (id_lookup_g_hit),
      .lookup_g_stream(id_lookup_g_stream),
      .lookup_g_epoch (id_lookup_g_epoch),
      .lookup_g_mask  (id_lookup_g_mask),
      .rcv_epochs     (id_rcv_epochs),
      .gen_epochs     (id_gen_epochs),
      .rcv_table      (id_rcv_table),
      .gen_table      (id_gen_table)
  );

  // Receive ports
  mms_frer_in u_in_a (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .s_tvalid        (s_a_tvalid),
      .s_tready        (s_a_tready),
      .s_tdata         (s_a_tdata),
      .s_tkeep         (s_a_tkeep),
      .s_tlast         (s_a_tlast),
      .s_tuser         (s_a_tuser),
      .cfg_rcv_en      (regs_cfg_rcv_en),
      .lookup_valid    (in_a_lookup_valid),
      .lookup_key      (in_a_lookup_key),
      .lookup_hit      (id_lookup_a_hit),
      .lookup_stream   (id_lookup_a_stream),
      .lookup_epoch    (id_lookup_a_epoch),
      .event_push      (in_a_event_push),
      .event_valid     (in_a_event_valid),
      .event_data      (in_a_event_data),
      .event_ready     (rcvy_event_a_ready),
      .decision_valid  (decision_a_valid),
      .decision_pass   (rcvy_decision_pass),
      .decision_matched(rcvy_decision_matched),
      .head_valid      (in_a_head_valid),
      .head_decided    (in_a_head_decided),
      .head_pass       (in_a_head_pass),
      .head_matched    (in_a_head_matched),
      .head_start      (in_a_head_start),
      .head_len        (in_a_head_len),
      .head_ts         (in_a_head_ts),
      .head_tagged     (in_a_head_tagged),
      .head_vlan       (in_a_head_vlan),
      .head_pop        (elim_a_head_pop),
      .rd_en           (elim_a_rd_en),
      .rd_addr         (elim_a_rd_addr),
      .rd_data         (in_a_rd_data),
      .cnt_frame       (in_a_cnt_frame),
      .cnt_bad         (in_a_cnt_bad),
      .cnt_no_room     (in_a_cnt_no_room),
      .cnt_oversize    (in_a_cnt_oversize)
  );

  mms_frer_in u_in_b (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .s_tvalid        (s_b_tvalid),
      .s_tready        (s_b_tready),
      .s_tdata         (s_b_tdata),
      .s_tkeep         (s_b_tkeep),
      .s_tlast         (s_b_tlast),
      .s_tuser         (s_b_tuser),
      .cfg_rcv_en      (regs_cfg_rcv_en),
      .lookup_valid    (in_b_lookup_valid),
      .lookup_key      (in_b_lookup_key),
      .lookup_hit      (id_lookup_b_hit),
      .lookup_stream   (id_lookup_b_stream),
      .lookup_epoch    (id_lookup_b_epoch),
      .event_push      (in_b_event_push),
      .event_valid     (in_b_event_valid),
      .event_data      (in_b_event_data),
      .event_ready     (rcvy_event_b_ready),
      .decision_valid  (decision_b_valid),
      .decision_pass   (rcvy_decision_pass),
      .decision_matched(rcvy_decision_matched),
      .head_valid      (in_b_head_valid),
      .head_decided    (in_b_head_decided),
      .head_pass       (in_b_head_pass),
      .head_matched    (in_b_head_matched),
      .head_start      (in_b_head_start),
      .head_len        (in_b_head_len),
      .head_ts         (in_b_head_ts),
      .head_tagged     (in_b_head_tagged),
      .head_vlan       (in_b_head_vlan),
      .head_pop        (elim_b_head_pop),
      .rd_en           (elim_b_rd_en),
      .rd_addr         (elim_b_rd_addr),
      .rd_data         (in_b_rd_data),
      .cnt_frame       (in_b_cnt_frame),
      .cnt_bad         (in_b_cnt_bad),
      .cnt_no_room     (in_b_cnt_no_room),
      .cnt_oversize    (in_b_cnt_oversize)
  );

  // Sequence recovery
  mms_frer_rcvy u_rcvy (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .event_a_push         (in_a_event_push),
      .event_a_valid        (in_a_event_valid),
      .event_a_data         (in_a_event_data),
      .event_a_ready        (rcvy_event_a_ready),
      .event_b_push         (in_b_event_push),
      .event_b_valid        (in_b_event_valid),
      .event_b_data         (in_b_event_data),
      .event_b_ready        (rcvy_event_b_ready),
      .decision_valid       (rcvy_decision_valid),
      .decision_port        (rcvy_decision_port),
      .decision_pass        (rcvy_decision_pass),
      .decision_matched     (rcvy_decision_matched),
      .decision_encoding_err(rcvy_decision_encoding_err),
      .rcv_epochs           (id_rcv_epochs),
      .install_valid        (regs_rcv_install),
      .install_stream       (regs_inst_index),
      .cfg_hist_len         (regs_cfg_hist_len),
      .cfg_reset_ticks      (regs_cfg_reset_ticks),
      .cfg_take_no_seq      (regs_cfg_take_no_seq),
      .cfg_tick_cycles      (regs_cfg_tick_cycles),
      .cfg_tick_restart     (regs_cfg_tick_restart),
      .sw_valid             (regs_sw_valid),
      .sw_op                (regs_sw_op),
      .sw_stream            (regs_sw_stream),
      .sw_index             (regs_sw_index),
      .sw_done              (rcvy_sw_done),
      .sw_rdata             (rcvy_sw_rdata)
  );

  // Elimination egress to the host
  mms_frer_elim u_elim (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .cfg_strip     (regs_cfg_strip),
      .decision_valid(rcvy_decision_valid),
      .decision_port (rcvy_decision_port),
      .decision_pass (rcvy_decision_pass),
      .a_head_valid  (in_a_head_valid),
      .a_head_decided(in_a_head_decided),
      .a_head_pass   (in_a_head_pass),
      .a_head_matched(in_a_head_matched),
      .a_head_start  (in_a_head_start),
      .a_head_len    (in_a_head_len),
      .a_head_ts     (in_a_head_ts),
      .a_head_tagged (in_a_head_tagged),
      .a_head_vlan   (in_a_head_vlan),
      .a_head_pop    (elim_a_head_pop),
      .a_rd_en       (elim_a_rd_en),
      .a_rd_addr     (elim_a_rd_addr),
      .a_rd_data     (in_a_rd_data),
      .b_head_valid  (in_b_head_valid),
      .b_head_decided(in_b_head_decided),
      .b_head_pass   (in_b_head_pass),
      .b_head_matched(in_b_head_matched),
      .b_head_start  (in_b_head_start),
      .b_head_len    (in_b_head_len),
      .b_head_ts     (in_b_head_ts),
      .b_head_tagged (in_b_head_tagged),
      .b_head_vlan   (in_b_head_vlan),
      .b_head_pop    (elim_b_head_pop),
      .b_rd_en       (elim_b_rd_en),
      .b_rd_addr     (elim_b_rd_addr),
      .b_rd_data     (in_b_rd_data),
      .m_rcv_tvalid  (m_rcv_tvalid),
      .m_rcv_tready  (m_rcv_tready),
      .m_rcv_tdata   (m_rcv_tdata),
      .m_rcv_tkeep   (m_rcv_tkeep),
      .m_rcv_tlast   (m_rcv_tlast),
      .m_rcv_tuser   (m_rcv_tuser)
  );

  // Sequence generation and the gen buffer
  mms_frer_gen u_gen (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .s_tvalid         (s_gen_tvalid),
      .s_tready         (s_gen_tready),
      .s_tdata          (s_gen_tdata),
      .s_tkeep          (s_gen_tkeep),
      .s_tlast          (s_gen_tlast),
      .s_tuser          (s_gen_tuser),
      .cfg_gen_en       (regs_cfg_gen_en),
      .cfg_default_ports(regs_cfg_default_ports),
      .lookup_valid     (gen_lookup_valid),
      .lookup_key       (gen_lookup_key),
      .lookup_hit       (id_lookup_g_hit),
      .lookup_stream    (id_lookup_g_stream),
      .lookup_epoch     (id_lookup_g_epoch),
      .lookup_mask      (id_lookup_g_mask),
      .gen_epochs       (id_gen_epochs),
      .install_valid    (regs_gen_install),
      .install_stream   (regs_inst_index),
      .gen_seq          (gen_seq),
      .cnt_frame        (gen_cnt_frame),
      .cnt_abort        (gen_cnt_abort),
      .cnt_len_err      (gen_cnt_len_err),
      .cnt_unmatched    (gen_cnt_unmatched),
      .cnt_sent_valid   (gen_cnt_sent_valid),
      .cnt_sent_stream  (gen_cnt_sent_stream),
      .desc_tail        (gen_desc_tail),
      .a_desc_ptr       (rep_a_desc_ptr),
      .b_desc_ptr       (rep_b_desc_ptr),
      .a_desc_rd_idx    (rep_a_desc_rd_idx),
      .a_desc_rd_data   (gen_a_desc_rd_data),
      .b_desc_rd_idx    (rep_b_desc_rd_idx),
      .b_desc_rd_data   (gen_b_desc_rd_data),
      .rd_slot          (gen_rd_slot),
      .a_rd_en          (rep_a_rd_en),
      .a_rd_addr        (rep_a_rd_addr),
      .b_rd_en          (rep_b_rd_en),
      .b_rd_addr        (rep_b_rd_addr),
      .rd_data          (gen_rd_data)
  );

  // Replication egresses
  mms_frer_rep #(
      .PORT(PORT_A)
  ) u_rep_a (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .cfg_stall_cycles(regs_cfg_stall_cycles),
      .desc_tail       (gen_desc_tail),
      .desc_ptr        (rep_a_desc_ptr),
      .desc_rd_idx     (rep_a_desc_rd_idx),
      .desc_rd_data    (gen_a_desc_rd_data),
      .rd_slot_mine    (rd_slot_a),
      .rd_en           (rep_a_rd_en),
      .rd_addr         (rep_a_rd_addr),
      .rd_data         (gen_rd_data),
      .m_tvalid        (m_a_tvalid),
      .m_tready        (m_a_tready),
      .m_tdata         (m_a_tdata),
      .m_tkeep         (m_a_tkeep),
      .m_tlast         (m_a_tlast),
      .m_tuser         (m_a_tuser),
      .discard_mode    (rep_a_discard_mode),
      .cnt_sent        (rep_a_cnt_sent),
      .cnt_skipped     (rep_a_cnt_skipped)
  );

  mms_frer_rep #(
      .PORT(PORT_B)
  ) u_rep_b (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .cfg_stall_cycles(regs_cfg_stall_cycles),
      .desc_tail       (gen_desc_tail),
      .desc_ptr        (rep_b_desc_ptr),
      .desc_rd_idx     (rep_b_desc_rd_idx),
      .desc_rd_data    (gen_b_desc_rd_data),
      .rd_slot_mine    (rd_slot_b),
      .rd_en           (rep_b_rd_en),
      .rd_addr         (rep_b_rd_addr),
      .rd_data         (gen_rd_data),
      .m_tvalid        (m_b_tvalid),
      .m_tready        (m_b_tready),
      .m_tdata         (m_b_tdata),
      .m_tkeep         (m_b_tkeep),
      .m_tlast         (m_b_tlast),
      .m_tuser         (m_b_tuser),
      .discard_mode    (rep_b_discard_mode),
      .cnt_sent        (rep_b_cnt_sent),
      .cnt_skipped     (rep_b_cnt_skipped)
  );

  // Registers
  mms_frer_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .cfg_rcv_en           (regs_cfg_rcv_en),
      .cfg_gen_en           (regs_cfg_gen_en),
      .cfg_strip            (regs_cfg_strip),
      .cfg_default_ports    (regs_cfg_default_ports),
      .cfg_tick_cycles      (regs_cfg_tick_cycles),
      .cfg_tick_restart     (regs_cfg_tick_restart),
      .cfg_stall_cycles     (regs_cfg_stall_cycles),
      .cfg_hist_len         (regs_cfg_hist_len),
      .cfg_reset_ticks      (regs_cfg_reset_ticks),
      .cfg_take_no_seq      (regs_cfg_take_no_seq),
      .rcv_install          (regs_rcv_install),
      .gen_install          (regs_gen_install),
      .inst_index           (regs_inst_index),
      .inst_valid           (regs_inst_valid),
      .inst_key             (regs_inst_key),
      .inst_mask            (regs_inst_mask),
      .rcv_table            (id_rcv_table),
      .gen_table            (id_gen_table),
      .rcv_epochs           (id_rcv_epochs),
      .gen_epochs           (id_gen_epochs),
      .sw_valid             (regs_sw_valid),
      .sw_op                (regs_sw_op),
      .sw_stream            (regs_sw_stream),
      .sw_index             (regs_sw_index),
      .sw_done              (rcvy_sw_done),
      .sw_rdata             (rcvy_sw_rdata),
      .gen_seq              (gen_seq),
      .discard_mode         ({rep_b_discard_mode, rep_a_discard_mode}),
      .a_cnt_frame          (in_a_cnt_frame),
      .a_cnt_bad            (in_a_cnt_bad),
      .a_cnt_no_room        (in_a_cnt_no_room),
      .a_cnt_oversize       (in_a_cnt_oversize),
      .b_cnt_frame          (in_b_cnt_frame),
      .b_cnt_bad            (in_b_cnt_bad),
      .b_cnt_no_room        (in_b_cnt_no_room),
      .b_cnt_oversize       (in_b_cnt_oversize),
      .decision_valid       (rcvy_decision_valid),
      .decision_port        (rcvy_decision_port),
      .decision_pass        (rcvy_decision_pass),
      .decision_matched     (rcvy_decision_matched),
      .decision_encoding_err(rcvy_decision_encoding_err),
      .gen_cnt_frame        (gen_cnt_frame),
      .gen_cnt_abort        (gen_cnt_abort),
      .gen_cnt_len_err      (gen_cnt_len_err),
      .gen_cnt_unmatched    (gen_cnt_unmatched),
      .gen_cnt_sent_valid   (gen_cnt_sent_valid),
      .gen_cnt_sent_stream  (gen_cnt_sent_stream),
      .a_cnt_sent           (rep_a_cnt_sent),
      .a_cnt_skipped        (rep_a_cnt_skipped),
      .b_cnt_sent           (rep_b_cnt_sent),
      .b_cnt_skipped        (rep_b_cnt_skipped)
  );

endmodule
