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

  localparam [1:0] ASM_IDLE = 2'd0;
  localparam [1:0] ASM_OPEN = 2'd1;
  localparam [1:0] ASM_PENDING = 2'd2;
  localparam [1:0] ASM_DISCARD = 2'd3;

  localparam [STATUS_W-1:0] STATUS_GOOD = 8'h01 << ST_GOOD;
  localparam [STATUS_W-1:0] STATUS_RUNT = 8'h01 << ST_RUNT;
  localparam [STATUS_W-1:0] STATUS_ASM_ERR = 8'h01 << ST_ASM_ERR;
  localparam [STATUS_W-1:0] STATUS_UNCONFIRMED = 8'h01 << ST_UNCONFIRMED;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};

  // Input register
  reg                 in_step_s4;
  reg                 in_hdr_s4;
  reg [  CLASS_W-1:0] in_hdr_class_s4;
  reg                 in_word_s4;
  reg                 in_end_s4;
  reg                 in_first_s4;
  reg [   DATA_W-1:0] in_data_s4;
  reg [  BYTES_W-1:0] in_bytes_s4;
  reg [  CLASS_W-1:0] in_class_s4;
  reg [  FRAME_W-1:0] in_frame_s4;
  reg [   FRAG_W-1:0] in_frag_s4;
  reg [VERDICT_W-1:0] in_verdict_s4;
  reg                 in_err_s4;
  reg [     TS_W-1:0] in_ts_s4;
  reg                 pre_en_s4;
  reg                 line_err_s3;
  reg                 in_line_err_s4;
  reg                 in_sof_s4;

  // Configuration latched at every mPacket start
  reg [MAX_LEN_W-1:0] hdr_room_s4;
  reg [   WAIT_W-1:0] confirm_wait_s4;
  reg [   WAIT_W-1:0] resume_timeout_s4;
  reg                 confirm_first_s4;

  reg [  BYTES_W-1:0] keep_bytes;
  always @(*) begin
    case (crc_keep_s3)
      4'hF: keep_bytes = 3'd4;
      4'h7: keep_bytes = 3'd3;
      4'h3: keep_bytes = 3'd2;
      default: keep_bytes = 3'd1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_step_s4 <= 1'b0;
      in_hdr_s4 <= 1'b0;
      in_hdr_class_s4 <= CLASS_EXPRESS;
      in_word_s4 <= 1'b0;
      in_end_s4 <= 1'b0;
      in_first_s4 <= 1'b0;
      in_data_s4 <= {DATA_W{1'b0}};
      in_bytes_s4 <= 3'd0;
      in_class_s4 <= CLASS_EXPRESS;
      in_frame_s4 <= {FRAME_W{1'b0}};
      in_frag_s4 <= {FRAG_W{1'b0}};
      in_verdict_s4 <= VERDICT_BAD;
      in_err_s4 <= 1'b0;
      in_ts_s4 <= {TS_W{1'b0}};
      pre_en_s4 <= 1'b0;
      line_err_s3 <= 1'b0;
      in_line_err_s4 <= 1'b0;
      in_sof_s4 <= 1'b0;
    end else begin
      in_step_s4 <= rxin_step;
      in_hdr_s4 <= rxin_step && smd_hdr_s3;
      in_hdr_class_s4 <= smd_class_s3;
      in_word_s4 <= rxin_step && crc_word_s3;
      in_end_s4 <= rxin_step && crc_end_s3;
      in_first_s4 <= crc_first_s3;
      in_data_s4 <= crc_data_s3;
      in_bytes_s4 <= keep_bytes;
      in_class_s4 <= crc_class_s3;
      in_frame_s4 <= crc_frame_s3;
      in_frag_s4 <= crc_frag_s3;
      in_verdict_s4 <= crc_verdict_s3;
      in_err_s4 <= crc_err_s3;
      in_ts_s4 <= exp_ts_s3;
      pre_en_s4 <= regs_pre_en;
      // The line-error flag moves to s3 so that it meets the end events in
      // line order. A word outside any mPacket never shares a step with an end event.
      if (rxin_step) line_err_s3 <= rxin_line_err_s2;
      in_line_err_s4 <= rxin_step && line_err_s3;
      in_sof_s4 <= rxin_step && rxin_first_s2;
    end
  end

  // The waits are latched at every start word, so that an mPacket which ends in
  // W0 and never reaches its header still takes the new values.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_room_s4 <= MAX_LEN_RESET - 14'd4;
    end else if (rxin_step && smd_hdr_s3) begin
      hdr_room_s4 <= (regs_max_len < 14'd4) ? {MAX_LEN_W{1'b0}} : regs_max_len - 14'd4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_wait_s4   <= CONFIRM_WAIT_RESET;
      resume_timeout_s4 <= RESUME_TIMEOUT_RESET;
      confirm_first_s4  <= 1'b0;
    end else if (rxin_step && rxin_first_s2) begin
      confirm_wait_s4   <= regs_confirm_wait;
      resume_timeout_s4 <= regs_resume_timeout;
      confirm_first_s4  <= regs_confirm_wait < regs_resume_timeout;
    end
  end

  // Wait counter. The compares run a cycle behind the count to keep the
  // increment and the 24-bit compare in separate cycles, which the
  // specification's expiry margin allows.
  reg asm_busy_s4;
  reg asm_unclassified_s4;
  reg [WAIT_W-1:0] asm_wait_count_s4;
  reg confirm_hit_s4;
  reg resume_hit_s4;

  wire hdr_hold = in_hdr_s4 && (in_hdr_class_s4 != CLASS_EXPRESS);
  wire asm_wait_restart_s4 = in_end_s4 && (in_class_s4 != CLASS_EXPRESS);
  wire wait_advance = in_step_s4 && !asm_busy_s4 && (asm_wait_count_s4 != WAIT_MAX);
  wire [WAIT_W-1:0] wait_count_next = asm_wait_restart_s4 ? {WAIT_W{1'b0}} :
      (wait_advance ? asm_wait_count_s4 + 1'b1 : asm_wait_count_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_busy_s4 <= 1'b0;
      asm_unclassified_s4 <= 1'b0;
      asm_wait_count_s4 <= {WAIT_W{1'b0}};
      confirm_hit_s4 <= 1'b0;
      resume_hit_s4 <= 1'b0;
    end else begin
      asm_busy_s4 <= !asm_wait_restart_s4 && (asm_busy_s4 || hdr_hold);
      asm_unclassified_s4 <= in_sof_s4 || (asm_unclassified_s4 && !in_hdr_s4 && !in_end_s4);
      asm_wait_count_s4 <= wait_count_next;
      confirm_hit_s4 <= !asm_wait_restart_s4 && (asm_wait_count_s4 >= confirm_wait_s4);
      resume_hit_s4 <= !asm_wait_restart_s4 && (asm_wait_count_s4 >= resume_timeout_s4);
    end
  end

  // Assembly state
  reg [1:0] asm_state_s4;
  reg [FRAME_W-1:0] frame_x_s4;
  reg [FRAG_W-1:0] frag_f_s4;
  reg had_cont_s4;
  reg track_s4;

  wire pack_cut_s4;
  wire pack_cut_old_s4;
  wire pack_short_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire pack_empty_s4;
  wire [1:0] pack_hold_valid_s4;
  wire pack_overflow_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Start of a fragment
  wire fragment = (in_class_s4 == CLASS_START) || (in_class_s4 == CLASS_CONT);
  wire is_start = in_class_s4 == CLASS_START;
  wire start_evt = fragment && ((in_word_s4 && in_first_s4) || (in_end_s4 && !in_word_s4));
  wire match = (in_frame_s4 == frame_x_s4) && (in_frag_s4 == frag_f_s4);
  wire in_idle = asm_state_s4 == ASM_IDLE;
  wire in_open = asm_state_s4 == ASM_OPEN;
  wire in_pending = asm_state_s4 == ASM_PENDING;
  wire in_discard = asm_state_s4 == ASM_DISCARD;

  wire start_close = start_evt && (in_pending || (in_open && (is_start || !match)));
  wire start_release = start_evt && is_start && in_pending;
  wire start_accept = start_evt && (is_start || ((in_open || in_discard) && match));
  wire track_now = start_evt ? start_accept : track_s4;

  reg [1:0] state_after_start;
  always @(*) begin
    state_after_start = asm_state_s4;
    if (start_evt) begin
      if (is_start) state_after_start = ASM_OPEN;
      else if (!(in_open || in_discard) || !match) state_after_start = ASM_IDLE;
    end
  end

  // Words and verdict of the fragment
  wire tracked_open = fragment && track_now && (state_after_start == ASM_OPEN);
  wire tracked_discard = fragment && track_now && (state_after_start == ASM_DISCARD);
  wire end_bad = in_err_s4 || (in_verdict_s4 == VERDICT_BAD);
  wire end_final = !end_bad && (in_verdict_s4 == VERDICT_FINAL);
  wire zero_start = start_evt && is_start && !in_word_s4;
  wire pack_append_s4 = in_word_s4 && tracked_open;
  wire pack_final_s4 = in_end_s4 && tracked_open && end_final && !zero_start;
  wire pack_end_close_s4 = in_end_s4 && tracked_open && (end_bad || (end_final && zero_start));
  reg [STATUS_W-1:0] pack_end_status_s4;
  always @(*) begin
    pack_end_status_s4 = {STATUS_W{1'b0}};
    pack_end_status_s4[ST_FCS_ERR] = in_verdict_s4 == VERDICT_BAD;
    pack_end_status_s4[ST_PHY_ERR] = in_err_s4;
    pack_end_status_s4[ST_RUNT] = end_final && zero_start;
  end

  // Rejects and line errors close a pending frame
  wire reject_close = in_pending &&
      ((in_end_s4 && (in_class_s4 == CLASS_REJECT)) || in_line_err_s4);

  // Waits and the enable act only between non-express mPackets. From a start
  // word until its header is classified the mPacket may be a continuation, so
  // nothing is timed out then either.
  wire timed_ok = !asm_busy_s4 && !hdr_hold && !asm_unclassified_s4 && !in_sof_s4 &&
      !asm_wait_restart_s4 && !start_evt && !in_line_err_s4;
  wire timed_timeout = timed_ok && pre_en_s4 && in_open && resume_hit_s4;
  wire timed_unconfirmed = timed_ok && in_pending &&
      (!pre_en_s4 || (confirm_first_s4 && confirm_hit_s4));
  wire timed_release = timed_ok && pre_en_s4 && in_pending && !confirm_first_s4 && resume_hit_s4;
  wire timed_idle = timed_ok && in_discard && (!pre_en_s4 || resume_hit_s4);
  wire timed_abort = timed_ok && in_open && (!pre_en_s4 || resume_hit_s4);

  wire release_now = start_release || timed_release;
  wire [STATUS_W-1:0] release_status = pack_short_s4 ? STATUS_RUNT : STATUS_GOOD;
  wire [STATUS_W-1:0] unconfirmed_status = STATUS_UNCONFIRMED | (pack_short_s4 ? STATUS_RUNT : 8'd0);

  wire pack_close_s4 = start_close || reject_close || timed_abort || timed_unconfirmed || timed_release;
  wire [STATUS_W-1:0] pack_close_status_s4 = release_now ? release_status :
      (timed_unconfirmed ? unconfirmed_status : STATUS_ASM_ERR);
  wire pack_open_s4 = start_evt && is_start;

  // Next state
  reg [1:0] state_next;
  always @(*) begin
    state_next = state_after_start;
    if (pack_cut_s4) begin
      state_next = (in_end_s4 && (end_bad || end_final)) ? ASM_IDLE : ASM_DISCARD;
    end else if (in_end_s4 && tracked_open) begin
      if (end_bad || (end_final && zero_start)) state_next = ASM_IDLE;
      else if (end_final) state_next = ASM_PENDING;
    end else if (in_end_s4 && tracked_discard) begin
      if (end_bad || end_final) state_next = ASM_IDLE;
    end
    if (reject_close || timed_abort || timed_unconfirmed || timed_release || timed_idle)
      state_next = ASM_IDLE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_state_s4 <= ASM_IDLE;
      frame_x_s4 <= {FRAME_W{1'b0}};
      frag_f_s4 <= {FRAG_W{1'b0}};
      had_cont_s4 <= 1'b0;
      track_s4 <= 1'b0;
    end else begin
      asm_state_s4 <= state_next;
      track_s4 <= track_now && !in_end_s4;
      if (pack_open_s4) begin
        frame_x_s4  <= in_frame_s4;
        frag_f_s4   <= {FRAG_W{1'b0}};
        had_cont_s4 <= 1'b0;
      end else if (start_accept) begin
        frag_f_s4   <= frag_f_s4 + 1'b1;
        had_cont_s4 <= 1'b1;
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
      .pack_open_ts_s4     (in_ts_s4),
      .pack_open_room_s4   (hdr_room_s4),
      .pack_append_s4      (pack_append_s4),
      .pack_data_s4        (in_data_s4),
      .pack_bytes_s4       (in_bytes_s4),
      .pack_final_s4       (pack_final_s4),
      .pack_end_close_s4   (pack_end_close_s4),
      .pack_end_status_s4  (pack_end_status_s4),
      .pack_cut_s4         (pack_cut_s4),
      .pack_cut_old_s4     (pack_cut_old_s4),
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
  // SMD-S can both be runts in one cycle, and two cuts can meet when the
  // maximum is below 8, so those two counters queue a second event.
  wire close_counts = pack_close_s4 && !pack_cut_old_s4;
  wire end_counts = pack_end_close_s4 && !pack_cut_s4;
  wire [STATUS_W-1:0] close_status = close_counts ? pack_close_status_s4 : 8'd0;
  wire [STATUS_W-1:0] end_status = end_counts ? pack_end_status_s4 : 8'd0;

  wire runt_close = close_status[ST_RUNT];
  wire runt_end = end_status[ST_RUNT];
  wire oversize_close = pack_close_s4 && pack_cut_old_s4;
  wire oversize_cut = pack_cut_s4;

  reg [1:0] runt_queue_s4;
  reg [1:0] oversize_queue_s4;
  wire [1:0] runt_total = runt_queue_s4 + {1'b0, runt_close} + {1'b0, runt_end};
  wire [1:0] oversize_total = oversize_queue_s4 + {1'b0, oversize_close} + {1'b0, oversize_cut};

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
      runt_queue_s4 <= 2'd0;
      oversize_queue_s4 <= 2'd0;
    end else begin
      asm_cnt_good <= close_status[ST_GOOD];
      asm_cnt_fcs_err <= end_status[ST_FCS_ERR];
      asm_cnt_runt <= runt_total != 2'd0;
      asm_cnt_oversize <= oversize_total != 2'd0;
      asm_cnt_phy_err <= end_status[ST_PHY_ERR];
      asm_cnt_unconfirmed <= close_status[ST_UNCONFIRMED];
      asm_cnt_timeout <= timed_timeout;
      asm_cnt_smd_err <= start_evt && !is_start && in_idle;
      asm_cnt_asm_err <= close_status[ST_ASM_ERR];
      asm_cnt_asm_ok <= close_status[ST_GOOD] && had_cont_s4;
      asm_cnt_frag_rx <= start_evt && !is_start;
      runt_queue_s4 <= (runt_total != 2'd0) ? runt_total - 2'd1 : 2'd0;
      oversize_queue_s4 <= (oversize_total != 2'd0) ? oversize_total - 2'd1 : 2'd0;
    end
  end

endmodule
