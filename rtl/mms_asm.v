// Reassembly of preemptable frames. The crc bundle is registered first, and
// the assembly state (idle, open, pending, discarding) acts on each SMD-S or
// SMD-C at its first data word, on verdicts at the end event, and on the two
// waits between mPackets. The packer realigns the fragments and holds the
// newest beat of a frame until its fate is known.
module mms_asm (
    input  wire        clk,
    input  wire        rst_n,
    // line time and words outside any mPacket
    input  wire        rxin_step,
    input  wire        rxin_first_s2,
    input  wire        rxin_line_err_s2,
    // configuration
    input  wire        regs_pre_en,
    input  wire [13:0] regs_max_len,
    input  wire [23:0] regs_confirm_wait,
    input  wire [23:0] regs_resume_timeout,
    // mms_smd
    input  wire        smd_hdr_s3,
    input  wire [ 2:0] smd_class_s3,
    // mms_crc
    input  wire        crc_word_s3,
    input  wire        crc_end_s3,
    input  wire [31:0] crc_data_s3,
    input  wire [ 3:0] crc_keep_s3,
    input  wire        crc_first_s3,
    /* verilator lint_off UNUSEDSIGNAL */
    // The end event already marks the last word of a fragment
    input  wire        crc_last_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 2:0] crc_class_s3,
    input  wire [ 1:0] crc_frame_s3,
    input  wire [ 1:0] crc_frag_s3,
    input  wire [ 1:0] crc_verdict_s3,
    input  wire        crc_err_s3,
    // mms_exp
    input  wire [63:0] exp_ts_s3,
    // preemptable buffer write port
    output wire        asm_obuf_valid,
    output wire [31:0] asm_obuf_data,
    output wire [ 3:0] asm_obuf_keep,
    output wire        asm_obuf_last,
    output wire [71:0] asm_obuf_user,
    // counter events
    output reg         asm_cnt_good,
    output reg         asm_cnt_fcs_err,
    output reg         asm_cnt_runt,
    output reg         asm_cnt_oversize,
    output reg         asm_cnt_phy_err,
    output reg         asm_cnt_unconfirmed,
    output reg         asm_cnt_timeout,
    output reg         asm_cnt_smd_err,
    output reg         asm_cnt_asm_err,
    output reg         asm_cnt_asm_ok,
    output reg         asm_cnt_frag_rx
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ASM_STATE_W = 2;
  localparam [ASM_STATE_W-1:0] ASM_IDLE = 2'd0;
  localparam [ASM_STATE_W-1:0] ASM_OPEN = 2'd1;
  localparam [ASM_STATE_W-1:0] ASM_PENDING = 2'd2;
  localparam [ASM_STATE_W-1:0] ASM_DISCARD = 2'd3;

  localparam [STATUS_W-1:0] STATUS_NONE = {STATUS_W{1'b0}};
  localparam [STATUS_W-1:0] STATUS_ONE = {{(STATUS_W - 1) {1'b0}}, 1'b1};
  localparam [STATUS_W-1:0] STATUS_GOOD = STATUS_ONE << ST_GOOD;
  localparam [STATUS_W-1:0] STATUS_RUNT = STATUS_ONE << ST_RUNT;
  localparam [STATUS_W-1:0] STATUS_ASM_ERR = STATUS_ONE << ST_ASM_ERR;
  localparam [STATUS_W-1:0] STATUS_UNCONFIRMED = STATUS_ONE << ST_UNCONFIRMED;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};

  // The FCS is not counted against the room of a frame
  localparam integer FCS_LEN = 4;
  localparam [MAX_LEN_W-1:0] FCS_ROOM = FCS_LEN[MAX_LEN_W-1:0];

  // Counter events held over to the next cycle
  localparam integer EVENT_COUNT_W = 2;
  localparam [EVENT_COUNT_W-1:0] EVENT_NONE = {EVENT_COUNT_W{1'b0}};
  localparam [EVENT_COUNT_W-1:0] EVENT_ONE = {{(EVENT_COUNT_W - 1) {1'b0}}, 1'b1};

  // Input register
  reg                 asm_step_s4;
  reg                 asm_hdr_s4;
  reg [  CLASS_W-1:0] asm_hdr_class_s4;
  reg                 asm_word_s4;
  reg                 asm_end_s4;
  reg                 asm_first_s4;
  reg [   DATA_W-1:0] asm_data_s4;
  reg [  BYTES_W-1:0] asm_bytes_s4;
  reg [  CLASS_W-1:0] asm_class_s4;
  reg [  FRAME_W-1:0] asm_frame_s4;
  reg [   FRAG_W-1:0] asm_frag_s4;
  reg [VERDICT_W-1:0] asm_verdict_s4;
  reg                 asm_err_s4;
  reg [     TS_W-1:0] asm_ts_s4;
  reg                 asm_pre_en_s4;
  reg                 asm_line_err_s3;
  reg                 asm_line_err_s4;
  reg                 asm_sof_s4;

  // Configuration latched at every mPacket start
  reg [MAX_LEN_W-1:0] asm_room_s4;
  reg [   WAIT_W-1:0] asm_confirm_wait_s4;
  reg [   WAIT_W-1:0] asm_resume_timeout_s4;
  reg                 asm_confirm_first_s4;

  reg [  BYTES_W-1:0] asm_keep_bytes_s3;
  always @(*) begin
    case (crc_keep_s3)
      4'hF: asm_keep_bytes_s3 = 3'd4;
      4'h7: asm_keep_bytes_s3 = 3'd3;
      4'h3: asm_keep_bytes_s3 = 3'd2;
      default: asm_keep_bytes_s3 = 3'd1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_step_s4 <= 1'b0;
      asm_hdr_s4 <= 1'b0;
      asm_hdr_class_s4 <= CLASS_EXPRESS;
      asm_word_s4 <= 1'b0;
      asm_end_s4 <= 1'b0;
      asm_first_s4 <= 1'b0;
      asm_data_s4 <= {DATA_W{1'b0}};
      asm_bytes_s4 <= {BYTES_W{1'b0}};
      asm_class_s4 <= CLASS_EXPRESS;
      asm_frame_s4 <= {FRAME_W{1'b0}};
      asm_frag_s4 <= {FRAG_W{1'b0}};
      asm_verdict_s4 <= VERDICT_BAD;
      asm_err_s4 <= 1'b0;
      asm_ts_s4 <= {TS_W{1'b0}};
      asm_pre_en_s4 <= 1'b0;
      asm_line_err_s3 <= 1'b0;
      asm_line_err_s4 <= 1'b0;
      asm_sof_s4 <= 1'b0;
    end else begin
      asm_step_s4 <= rxin_step;
      asm_hdr_s4 <= rxin_step && smd_hdr_s3;
      asm_hdr_class_s4 <= smd_class_s3;
      asm_word_s4 <= rxin_step && crc_word_s3;
      asm_end_s4 <= rxin_step && crc_end_s3;
      asm_first_s4 <= crc_first_s3;
      asm_data_s4 <= crc_data_s3;
      asm_bytes_s4 <= asm_keep_bytes_s3;
      asm_class_s4 <= crc_class_s3;
      asm_frame_s4 <= crc_frame_s3;
      asm_frag_s4 <= crc_frag_s3;
      asm_verdict_s4 <= crc_verdict_s3;
      asm_err_s4 <= crc_err_s3;
      asm_ts_s4 <= exp_ts_s3;
      asm_pre_en_s4 <= regs_pre_en;
      // The line-error flag moves to s3 so that it meets the end events in
      // line order. A word outside any mPacket never shares a step with an end event.
      if (rxin_step) asm_line_err_s3 <= rxin_line_err_s2;
      asm_line_err_s4 <= rxin_step && asm_line_err_s3;
      asm_sof_s4 <= rxin_step && rxin_first_s2;
    end
  end

  // The waits are latched at every start word, so that an mPacket which ends in
  // W0 and never reaches its header still takes the new values.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_room_s4 <= MAX_LEN_RESET - FCS_ROOM;
    end else if (rxin_step && smd_hdr_s3) begin
      asm_room_s4 <= (regs_max_len < FCS_ROOM) ? {MAX_LEN_W{1'b0}} : regs_max_len - FCS_ROOM;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_confirm_wait_s4   <= CONFIRM_WAIT_RESET;
      asm_resume_timeout_s4 <= RESUME_TIMEOUT_RESET;
      asm_confirm_first_s4  <= 1'b0;
    end else if (rxin_step && rxin_first_s2) begin
      asm_confirm_wait_s4   <= regs_confirm_wait;
      asm_resume_timeout_s4 <= regs_resume_timeout;
      asm_confirm_first_s4  <= regs_confirm_wait < regs_resume_timeout;
    end
  end

  // Wait counter. The compares run a cycle behind the count to keep the
  // increment and the 24-bit compare in separate cycles, which the
  // specification's expiry margin allows.
  reg asm_busy_s4;
  reg asm_unclassified_s4;
  reg [WAIT_W-1:0] asm_wait_count_s4;
  reg asm_confirm_hit_s4;
  reg asm_resume_hit_s4;

  wire asm_header_hold_s4 = asm_hdr_s4 && (asm_hdr_class_s4 != CLASS_EXPRESS);
  wire asm_wait_restart_s4 = asm_end_s4 && (asm_class_s4 != CLASS_EXPRESS);
  wire asm_wait_advance_s4 = asm_step_s4 && !asm_busy_s4 && (asm_wait_count_s4 != WAIT_MAX);
  wire [WAIT_W-1:0] asm_wait_count_next_s4 = asm_wait_restart_s4 ? {WAIT_W{1'b0}} :
      (asm_wait_advance_s4 ? asm_wait_count_s4 + 1'b1 : asm_wait_count_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_busy_s4 <= 1'b0;
      asm_unclassified_s4 <= 1'b0;
      asm_wait_count_s4 <= {WAIT_W{1'b0}};
      asm_confirm_hit_s4 <= 1'b0;
      asm_resume_hit_s4 <= 1'b0;
    end else begin
      asm_busy_s4 <= !asm_wait_restart_s4 && (asm_busy_s4 || asm_header_hold_s4);
      asm_unclassified_s4 <= asm_sof_s4 || (asm_unclassified_s4 && !asm_hdr_s4 && !asm_end_s4);
      asm_wait_count_s4 <= asm_wait_count_next_s4;
      asm_confirm_hit_s4 <= !asm_wait_restart_s4 && (asm_wait_count_s4 >= asm_confirm_wait_s4);
      asm_resume_hit_s4 <= !asm_wait_restart_s4 && (asm_wait_count_s4 >= asm_resume_timeout_s4);
    end
  end

  // Assembly state
  reg [ASM_STATE_W-1:0] asm_state_s4;
  reg [FRAME_W-1:0] asm_open_frame_s4;
  reg [FRAG_W-1:0] asm_next_frag_s4;
  reg asm_had_continuation_s4;
  reg asm_track_s4;

  wire pack_cut_s4;
  wire pack_short_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire pack_empty_s4;
  wire [1:0] pack_hold_valid_s4;
  wire pack_overflow_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Start of a fragment
  wire asm_fragment_s4 = (asm_class_s4 == CLASS_START) || (asm_class_s4 == CLASS_CONT);
  wire asm_is_start_s4 = asm_class_s4 == CLASS_START;
  wire asm_start_event_s4 = asm_fragment_s4 && ((asm_word_s4 && asm_first_s4) || (asm_end_s4 && !asm_word_s4));
  wire asm_match_s4 = (asm_frame_s4 == asm_open_frame_s4) && (asm_frag_s4 == asm_next_frag_s4);
  wire asm_in_idle_s4 = asm_state_s4 == ASM_IDLE;
  wire asm_in_open_s4 = asm_state_s4 == ASM_OPEN;
  wire asm_in_pending_s4 = asm_state_s4 == ASM_PENDING;
  wire asm_in_discard_s4 = asm_state_s4 == ASM_DISCARD;

  wire asm_start_close_s4 = asm_start_event_s4 && (asm_in_pending_s4 || (asm_in_open_s4 && (asm_is_start_s4 || !asm_match_s4)));
  wire asm_start_release_s4 = asm_start_event_s4 && asm_is_start_s4 && asm_in_pending_s4;
  wire asm_start_accept_s4 = asm_start_event_s4 && (asm_is_start_s4 || ((asm_in_open_s4 || asm_in_discard_s4) && asm_match_s4));
  wire asm_track_now_s4 = asm_start_event_s4 ? asm_start_accept_s4 : asm_track_s4;

  reg [ASM_STATE_W-1:0] asm_state_after_start_s4;
  always @(*) begin
    asm_state_after_start_s4 = asm_state_s4;
    if (asm_start_event_s4) begin
      if (asm_is_start_s4) asm_state_after_start_s4 = ASM_OPEN;
      else if (!(asm_in_open_s4 || asm_in_discard_s4) || !asm_match_s4)
        asm_state_after_start_s4 = ASM_IDLE;
    end
  end

  // Words and verdict of the fragment
  wire asm_tracked_open_s4 = asm_fragment_s4 && asm_track_now_s4 && (asm_state_after_start_s4 == ASM_OPEN);
  wire asm_tracked_discard_s4 = asm_fragment_s4 && asm_track_now_s4 && (asm_state_after_start_s4 == ASM_DISCARD);
  wire asm_end_bad_s4 = asm_err_s4 || (asm_verdict_s4 == VERDICT_BAD);
  wire asm_end_final_s4 = !asm_end_bad_s4 && (asm_verdict_s4 == VERDICT_FINAL);
  wire asm_zero_start_s4 = asm_start_event_s4 && asm_is_start_s4 && !asm_word_s4;
  wire pack_append_s4 = asm_word_s4 && asm_tracked_open_s4;
  wire pack_end_s4 = asm_end_s4 && asm_tracked_open_s4;
  wire pack_final_s4 = asm_end_s4 && asm_tracked_open_s4 && asm_end_final_s4 && !asm_zero_start_s4;
  wire pack_end_close_s4 = asm_end_s4 && asm_tracked_open_s4 && (asm_end_bad_s4 || (asm_end_final_s4 && asm_zero_start_s4));
  reg [STATUS_W-1:0] pack_end_status_s4;
  always @(*) begin
    pack_end_status_s4 = {STATUS_W{1'b0}};
    pack_end_status_s4[ST_FCS_ERR] = asm_verdict_s4 == VERDICT_BAD;
    pack_end_status_s4[ST_PHY_ERR] = asm_err_s4;
    pack_end_status_s4[ST_RUNT] = asm_end_final_s4 && asm_zero_start_s4;
  end

  // Rejects and line errors close a pending frame
  wire asm_reject_close_s4 = asm_in_pending_s4 &&
      ((asm_end_s4 && (asm_class_s4 == CLASS_REJECT)) || asm_line_err_s4);

  // Waits and the enable act only between non-express mPackets. From a start
  // word until its header is classified the mPacket may be a continuation, so
  // nothing is timed out then either. A line error closes a pending frame
  // itself, so a pending expiry in the same cycle gives way to it. In the other
  // states a line error changes nothing and must not hold an expiry off.
  wire asm_timed_ok_s4 = !asm_busy_s4 && !asm_header_hold_s4 && !asm_unclassified_s4 && !asm_sof_s4 &&
      !asm_wait_restart_s4 && !asm_start_event_s4 && !(asm_in_pending_s4 && asm_line_err_s4);
  wire asm_timed_timeout_s4 = asm_timed_ok_s4 && asm_pre_en_s4 && asm_in_open_s4 && asm_resume_hit_s4;
  wire asm_timed_unconfirmed_s4 = asm_timed_ok_s4 && asm_in_pending_s4 &&
      (!asm_pre_en_s4 || (asm_confirm_first_s4 && asm_confirm_hit_s4));
  wire asm_timed_release_s4 = asm_timed_ok_s4 && asm_pre_en_s4 && asm_in_pending_s4 && !asm_confirm_first_s4 && asm_resume_hit_s4;
  wire asm_timed_idle_s4 = asm_timed_ok_s4 && asm_in_discard_s4 && (!asm_pre_en_s4 || asm_resume_hit_s4);
  wire asm_timed_abort_s4 = asm_timed_ok_s4 && asm_in_open_s4 && (!asm_pre_en_s4 || asm_resume_hit_s4);

  wire asm_release_s4 = asm_start_release_s4 || asm_timed_release_s4;
  wire [STATUS_W-1:0] asm_release_status_s4 = pack_short_s4 ? STATUS_RUNT : STATUS_GOOD;
  wire [STATUS_W-1:0] asm_unconfirmed_status_s4 = STATUS_UNCONFIRMED | (pack_short_s4 ? STATUS_RUNT : STATUS_NONE);

  wire pack_close_s4 = asm_start_close_s4 || asm_reject_close_s4 || asm_timed_abort_s4 || asm_timed_unconfirmed_s4 || asm_timed_release_s4;
  wire [STATUS_W-1:0] pack_close_status_s4 = asm_release_s4 ? asm_release_status_s4 :
      (asm_timed_unconfirmed_s4 ? asm_unconfirmed_status_s4 : STATUS_ASM_ERR);
  wire pack_open_s4 = asm_start_event_s4 && asm_is_start_s4;

  // Next state
  reg [ASM_STATE_W-1:0] asm_state_next_s4;
  always @(*) begin
    asm_state_next_s4 = asm_state_after_start_s4;
    if (pack_cut_s4) begin
      asm_state_next_s4 = (asm_end_s4 && (asm_end_bad_s4 || asm_end_final_s4)) ? ASM_IDLE : ASM_DISCARD;
    end else if (asm_end_s4 && asm_tracked_open_s4) begin
      if (asm_end_bad_s4 || (asm_end_final_s4 && asm_zero_start_s4)) asm_state_next_s4 = ASM_IDLE;
      else if (asm_end_final_s4) asm_state_next_s4 = ASM_PENDING;
    end else if (asm_end_s4 && asm_tracked_discard_s4) begin
      if (asm_end_bad_s4 || asm_end_final_s4) asm_state_next_s4 = ASM_IDLE;
    end
    if (asm_reject_close_s4 || asm_timed_abort_s4 || asm_timed_unconfirmed_s4 || asm_timed_release_s4 || asm_timed_idle_s4)
      asm_state_next_s4 = ASM_IDLE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_state_s4 <= ASM_IDLE;
      asm_open_frame_s4 <= {FRAME_W{1'b0}};
      asm_next_frag_s4 <= {FRAG_W{1'b0}};
      asm_had_continuation_s4 <= 1'b0;
      asm_track_s4 <= 1'b0;
    end else begin
      asm_state_s4 <= asm_state_next_s4;
      asm_track_s4 <= asm_track_now_s4 && !asm_end_s4;
      if (pack_open_s4) begin
        asm_open_frame_s4 <= asm_frame_s4;
        asm_next_frag_s4 <= {FRAG_W{1'b0}};
        asm_had_continuation_s4 <= 1'b0;
      end else if (asm_start_accept_s4) begin
        asm_next_frag_s4 <= asm_next_frag_s4 + 1'b1;
        asm_had_continuation_s4 <= 1'b1;
      end
    end
  end

  // Packer and beat hold
  mms_asm_pack u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pack_close_s4       (pack_close_s4),
      .pack_close_status_s4(pack_close_status_s4),
      .pack_open_s4        (pack_open_s4),
      .pack_open_ts_s4     (asm_ts_s4),
      .pack_open_room_s4   (asm_room_s4),
      .pack_append_s4      (pack_append_s4),
      .pack_data_s4        (asm_data_s4),
      .pack_bytes_s4       (asm_bytes_s4),
      .pack_end_s4         (pack_end_s4),
      .pack_final_s4       (pack_final_s4),
      .pack_end_close_s4   (pack_end_close_s4),
      .pack_end_status_s4  (pack_end_status_s4),
      .pack_cut_s4         (pack_cut_s4),
      .pack_short_s4       (pack_short_s4),
      .pack_empty_s4       (pack_empty_s4),
      .pack_hold_valid_s4  (pack_hold_valid_s4),
      .pack_overflow_s4    (pack_overflow_s4),
      .asm_obuf_valid      (asm_obuf_valid),
      .asm_obuf_data       (asm_obuf_data),
      .asm_obuf_keep       (asm_obuf_keep),
      .asm_obuf_last       (asm_obuf_last),
      .asm_obuf_user       (asm_obuf_user)
  );

  // Counter events. A close of the frame in hand and the end of a zero-data
  // SMD-S can both be runts in one cycle, so the runt counter queues a second
  // event.
  wire asm_end_counts_s4 = pack_end_close_s4 && !pack_cut_s4;
  wire [STATUS_W-1:0] asm_close_status_s4 = pack_close_s4 ? pack_close_status_s4 : STATUS_NONE;
  wire [STATUS_W-1:0] asm_end_status_s4 = asm_end_counts_s4 ? pack_end_status_s4 : STATUS_NONE;

  wire asm_runt_close_s4 = asm_close_status_s4[ST_RUNT];
  wire asm_runt_end_s4 = asm_end_status_s4[ST_RUNT];

  reg [EVENT_COUNT_W-1:0] asm_runt_queue_s4;
  wire [EVENT_COUNT_W-1:0] asm_runt_total_s4 = asm_runt_queue_s4 + {{(EVENT_COUNT_W - 1) {1'b0}}, asm_runt_close_s4} +
      {{(EVENT_COUNT_W - 1) {1'b0}}, asm_runt_end_s4};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_cnt_good <= 1'b0;
      asm_cnt_fcs_err <= 1'b0;
      asm_cnt_runt <= 1'b0;
      asm_cnt_oversize <= 1'b0;
      asm_cnt_phy_err <= 1'b0;
      asm_cnt_unconfirmed <= 1'b0;
      asm_cnt_timeout <= 1'b0;
      asm_cnt_smd_err <= 1'b0;
      asm_cnt_asm_err <= 1'b0;
      asm_cnt_asm_ok <= 1'b0;
      asm_cnt_frag_rx <= 1'b0;
      asm_runt_queue_s4 <= EVENT_NONE;
    end else begin
      asm_cnt_good <= asm_close_status_s4[ST_GOOD];
      asm_cnt_fcs_err <= asm_end_status_s4[ST_FCS_ERR];
      asm_cnt_runt <= asm_runt_total_s4 != EVENT_NONE;
      asm_cnt_oversize <= pack_cut_s4;
      asm_cnt_phy_err <= asm_end_status_s4[ST_PHY_ERR];
      asm_cnt_unconfirmed <= asm_close_status_s4[ST_UNCONFIRMED];
      asm_cnt_timeout <= asm_timed_timeout_s4;
      asm_cnt_smd_err <= asm_start_event_s4 && !asm_is_start_s4 && asm_in_idle_s4;
      asm_cnt_asm_err <= asm_close_status_s4[ST_ASM_ERR];
      asm_cnt_asm_ok <= asm_close_status_s4[ST_GOOD] && asm_had_continuation_s4;
      asm_cnt_frag_rx <= asm_start_event_s4 && !asm_is_start_s4;
      asm_runt_queue_s4 <= (asm_runt_total_s4 != EVENT_NONE) ? asm_runt_total_s4 - EVENT_ONE : EVENT_NONE;
    end
  end

endmodule
