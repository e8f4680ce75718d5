// Bound checker of mms_asm
module mms_asm_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] asm_state_s4,
    input logic        asm_step_s4,
    input logic        asm_busy_s4,
    input logic        asm_wait_restart_s4,
    input logic [23:0] asm_wait_count_s4,
    input logic        pack_open_s4,
    input logic        pack_close_s4,
    input logic        pack_empty_s4,
    input logic [ 1:0] pack_hold_valid_s4,
    input logic        pack_overflow_s4,
    input logic        asm_obuf_valid,
    input logic [ 3:0] asm_obuf_keep,
    input logic        asm_obuf_last,
    input logic [71:0] asm_obuf_user,
    input logic        asm_cnt_good,
    input logic        asm_cnt_asm_ok,
    input logic        asm_cnt_smd_err,
    input logic        asm_cnt_frag_rx
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic [7:0] status;
  assign status = asm_obuf_user[STATUS_W-1:0];

  // Frame seen at the write port
  logic out_open;
  logic [TS_W-1:0] out_ts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_ts   <= '0;
    end else if (asm_obuf_valid) begin
      out_open <= !asm_obuf_last;
      out_ts   <= asm_obuf_user[TUSER_W-1:TUSER_TS_LSB];
    end
  end

  // Hold and write port
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pack_overflow_s4);

  a_hold_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pack_hold_valid_s4 != 2'b10);

  a_open_closes_first :
  assert property (@(posedge clk) disable iff (!rst_n) pack_open_s4 |-> pack_close_s4 || pack_empty_s4);

  a_frame_keeps_ts :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && out_open |-> asm_obuf_user[TUSER_W-1:TUSER_TS_LSB] == out_ts);

  a_status_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && !asm_obuf_last |-> status == '0);

  a_last_has_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && asm_obuf_last |-> status != '0);

  a_good_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && status[ST_GOOD] |-> status[STATUS_W-1:1] == '0);

  a_truncated_never :
  assert property (@(posedge clk) disable iff (!rst_n) asm_obuf_valid |-> !status[ST_TRUNC]);

  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && !asm_obuf_last |-> asm_obuf_keep == 4'hF);

  a_packed_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && asm_obuf_last |->
      asm_obuf_keep == 4'h1 || asm_obuf_keep == 4'h3 || asm_obuf_keep == 4'h7 ||
      asm_obuf_keep == 4'hF);

  // Assembly state and waits
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(asm_state_s4));

  a_wait_holds_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_busy_s4 && !asm_wait_restart_s4 |=> $stable(
      asm_wait_count_s4
  ));

  a_wait_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_wait_restart_s4 |=> asm_wait_count_s4 == '0);

  a_wait_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !asm_step_s4 |=> $stable(asm_wait_count_s4));

  // Counter strobes
  a_asm_ok_is_good :
  assert property (@(posedge clk) disable iff (!rst_n) asm_cnt_asm_ok |-> asm_cnt_good);

  a_smd_err_is_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) asm_cnt_smd_err |-> asm_cnt_frag_rx);

endmodule

bind mms_asm mms_asm_checker u_asm_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .asm_state_s4       (asm_state_s4),
    .asm_step_s4        (asm_step_s4),
    .asm_busy_s4        (asm_busy_s4),
    .asm_wait_restart_s4(asm_wait_restart_s4),
    .asm_wait_count_s4  (asm_wait_count_s4),
    .pack_open_s4       (pack_open_s4),
    .pack_close_s4      (pack_close_s4),
    .pack_empty_s4      (pack_empty_s4),
    .pack_hold_valid_s4 (pack_hold_valid_s4),
    .pack_overflow_s4   (pack_overflow_s4),
    .asm_obuf_valid     (asm_obuf_valid),
    .asm_obuf_keep      (asm_obuf_keep),
    .asm_obuf_last      (asm_obuf_last),
    .asm_obuf_user      (asm_obuf_user),
    .asm_cnt_good       (asm_cnt_good),
    .asm_cnt_asm_ok     (asm_cnt_asm_ok),
    .asm_cnt_smd_err    (asm_cnt_smd_err),
    .asm_cnt_frag_rx    (asm_cnt_frag_rx)
);

// ----------------------------------------------------------------------------
// Frame invariants, each the simulation copy of one formal property
// ----------------------------------------------------------------------------

// One frame at a time is followed from its SMD-S, with the assembly rules
// applied to the input stream, and compared with what leaves the write port.
/* verilator lint_off DECLFILENAME */
// Second module of this file, appended so that the block above stays as it is
module mms_asm_frame_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rxin_step,
    input logic        rxin_first_s2,
    input logic        rxin_line_err_s2,
    input logic        regs_pre_en,
    input logic [13:0] regs_max_len,
    input logic [23:0] regs_confirm_wait,
    input logic [23:0] regs_resume_timeout,
    input logic        smd_hdr_s3,
    input logic [ 2:0] smd_class_s3,
    input logic        crc_word_s3,
    input logic        crc_end_s3,
    input logic [31:0] crc_data_s3,
    /* verilator lint_off UNUSEDSIGNAL */
    // Lane 0 is valid in every keep value
    input logic [ 3:0] crc_keep_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        crc_first_s3,
    input logic [ 2:0] crc_class_s3,
    input logic [ 1:0] crc_frame_s3,
    input logic [ 1:0] crc_frag_s3,
    input logic [ 1:0] crc_verdict_s3,
    input logic        crc_err_s3,
    input logic [63:0] exp_ts_s3,
    input logic [ 1:0] asm_state_s4,
    input logic        asm_obuf_valid,
    input logic [31:0] asm_obuf_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 3:0] asm_obuf_keep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        asm_obuf_last,
    input logic [71:0] asm_obuf_user
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MIN_DATA_LEN = C99_MIN_FRAME_LEN - 4;
  localparam int DRAIN_CYCLES = 4;
  localparam int EXPIRY_MARGIN = 16;
  localparam int FRAME_BYTES = 1 << MAX_LEN_W;

  // State encoding of mms_asm
  localparam logic [1:0] ASM_IDLE = 2'd0;
  localparam logic [1:0] ASM_OPEN = 2'd1;
  localparam logic [1:0] ASM_DISCARD = 2'd3;

  typedef enum logic [1:0] {
    T_NONE,
    T_OPEN,
    T_PENDING,
    T_DONE
  } track_state_t;

  // Configuration as latched at each mPacket start, the maximum at its header
  logic [MAX_LEN_W-1:0] max_len_l;
  logic [WAIT_W-1:0] confirm_wait_l;
  logic [WAIT_W-1:0] resume_timeout_l;
  logic line_err_s3;
  logic pre_en_q;

  // Wait counter of the specification
  logic [WAIT_W-1:0] wait_count;
  logic busy;

  wire is_fragment = (crc_class_s3 == CLASS_START) || (crc_class_s3 == CLASS_CONT);
  wire ev_start = rxin_step && ((crc_word_s3 && crc_first_s3) || (crc_end_s3 && !crc_word_s3)) &&
      is_fragment;
  wire ev_new = ev_start && (crc_class_s3 == CLASS_START);
  wire ev_reject = rxin_step && crc_end_s3 && (crc_class_s3 == CLASS_REJECT);
  wire ev_line = rxin_step && line_err_s3;
  wire non_express_end = rxin_step && crc_end_s3 && (crc_class_s3 != CLASS_EXPRESS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_len_l <= MAX_LEN_W'(1522);
      confirm_wait_l <= '1;
      resume_timeout_l <= 24'h00_FFFF;
      line_err_s3 <= 1'b0;
      pre_en_q <= 1'b1;
      wait_count <= '0;
      busy <= 1'b0;
    end else begin
      pre_en_q <= regs_pre_en;
      if (rxin_step) begin
        line_err_s3 <= rxin_line_err_s2;
        if (smd_hdr_s3) max_len_l <= regs_max_len;
        if (rxin_first_s2) begin
          confirm_wait_l   <= regs_confirm_wait;
          resume_timeout_l <= regs_resume_timeout;
        end
        if (non_express_end) wait_count <= '0;
        else if (!busy && (wait_count != '1)) wait_count <= wait_count + 1'b1;
        busy <= !crc_end_s3 && (busy || (smd_hdr_s3 && (smd_class_s3 != CLASS_EXPRESS)));
      end
    end
  end

  wire [WAIT_W-1:0] wait_bound = (confirm_wait_l < resume_timeout_l) ? confirm_wait_l :
      resume_timeout_l;
  wire release_window = (confirm_wait_l >= resume_timeout_l) && (wait_count >= resume_timeout_l);

  // Words since the count reached the latched resume timeout. The register can
  // change in mid-traffic here, and a value latched below the count is taken as
  // reached at the latch, because mms_asm can act on it only after that header.
  logic [4:0] resume_late;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) resume_late <= '0;
    else if (rxin_step) begin
      if (non_express_end || (wait_count < resume_timeout_l)) resume_late <= '0;
      else if (!busy && (resume_late != '1)) resume_late <= resume_late + 1'b1;
    end
  end

  // The same, a cycle later where mms_asm acts on it
  logic [4:0] resume_late_s4;
  logic busy_s4;
  logic line_err_s4;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_late_s4 <= '0;
      busy_s4 <= 1'b0;
      line_err_s4 <= 1'b0;
    end else begin
      resume_late_s4 <= resume_late;
      busy_s4 <= busy;
      line_err_s4 <= ev_line;
    end
  end

  wire resume_state = (asm_state_s4 == ASM_OPEN) || (asm_state_s4 == ASM_DISCARD);

  // Followed frame
  track_state_t t_state;
  logic t_busy;
  logic [TS_W-1:0] t_ts;
  logic [FRAME_W-1:0] t_frame;
  logic [FRAG_W-1:0] t_frag;
  logic t_member;
  logic t_no_good;
  logic t_final;
  logic t_unsure;
  logic t_window;
  logic [LEN_W-1:0] t_bytes;
  logic [7:0] t_data[FRAME_BYTES];
  logic [2:0] t_done_cycles;
  logic [2:0] t_fragments;
  logic [MAX_LEN_W-1:0] t_max_len;

  // Write port side of the followed frame
  logic o_open;
  logic o_closed;
  logic o_other_open;
  logic [LEN_W-1:0] o_bytes;

  wire follow = ev_new && !t_busy;
  wire released_maybe = t_window || release_window;
  wire match = (crc_frame_s3 == t_frame) && (crc_frag_s3 == t_frag);
  wire end_bad = crc_err_s3 || (crc_verdict_s3 == VERDICT_BAD);
  wire end_final = !end_bad && (crc_verdict_s3 == VERDICT_FINAL);
  wire zero_start = ev_new && !crc_word_s3;

  track_state_t s_state;
  logic s_member;
  logic s_no_good;
  always_comb begin
    s_state   = t_state;
    s_member  = t_member;
    s_no_good = t_no_good;
    if (follow) begin
      s_state   = T_OPEN;
      s_member  = 1'b1;
      s_no_good = 1'b0;
    end else if (ev_new && (t_state == T_OPEN)) begin
      s_state   = T_DONE;
      s_member  = 1'b0;
      s_no_good = 1'b1;
    end else if (ev_new && (t_state == T_PENDING)) begin
      s_state = T_DONE;
    end else if (ev_start && (t_state == T_OPEN)) begin
      s_member = match;
      if (!match) begin
        s_state   = T_DONE;
        s_no_good = 1'b1;
      end
    end else if (ev_start && (t_state == T_PENDING)) begin
      s_state = T_DONE;
      if (!released_maybe) s_no_good = 1'b1;
    end
    if ((ev_reject || ev_line) && (t_state == T_PENDING)) begin
      s_state = T_DONE;
      if (!released_maybe) s_no_good = 1'b1;
    end
  end

  wire append = rxin_step && crc_word_s3 && s_member && (s_state == T_OPEN);
  wire [2:0] in_bytes = crc_keep_s3[3] ? 3'd4 : crc_keep_s3[2] ? 3'd3 : crc_keep_s3[1] ? 3'd2 : 3'd1;
  wire [LEN_W-1:0] base = follow ? '0 : t_bytes;
  wire member_end = rxin_step && crc_end_s3 && s_member && (s_state == T_OPEN);

  // Output beats of the followed frame
  wire [TS_W-1:0] out_ts = asm_obuf_user[TUSER_W-1:TUSER_TS_LSB];
  wire out_mine = asm_obuf_valid && t_busy && (out_ts == t_ts);
  wire [2:0] out_bytes = asm_obuf_keep[3] ? 3'd4 : asm_obuf_keep[2] ? 3'd3 :
      asm_obuf_keep[1] ? 3'd2 : 3'd1;
  wire [LEN_W-1:0] out_total = o_bytes + LEN_W'(out_bytes);
  wire out_good_last = out_mine && asm_obuf_last && asm_obuf_user[ST_GOOD];

  logic out_order_ok;
  always_comb begin
    out_order_ok = 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      if (out_mine && (lane < out_bytes)) begin
        if ((o_bytes + LEN_W'(lane) >= t_bytes) ||
            (asm_obuf_data[8*lane+:8] != t_data[MAX_LEN_W'(o_bytes+LEN_W'(lane))]))
          out_order_ok = 1'b0;
      end
    end
  end

  // The slot frees once the frame has left or can leave nothing more
  wire slot_free = (out_mine && asm_obuf_last) ||
      ((t_state == T_DONE) && ((t_bytes == '0) || t_unsure || o_closed));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_state <= T_NONE;
      t_busy <= 1'b0;
      t_ts <= '0;
      t_frame <= '0;
      t_frag <= '0;
      t_member <= 1'b0;
      t_no_good <= 1'b0;
      t_final <= 1'b0;
      t_unsure <= 1'b0;
      t_window <= 1'b0;
      t_bytes <= '0;
      t_done_cycles <= '0;
      t_fragments <= '0;
      t_max_len <= '0;
      o_open <= 1'b0;
      o_closed <= 1'b0;
      o_other_open <= 1'b0;
      o_bytes <= '0;
    end else begin
      if (asm_obuf_valid && !out_mine) o_other_open <= !asm_obuf_last;
      if (out_mine) begin
        o_open   <= !asm_obuf_last;
        o_closed <= o_closed || asm_obuf_last;
        o_bytes  <= out_total;
      end
      if ((t_state == T_DONE) && (t_done_cycles != '1)) t_done_cycles <= t_done_cycles + 1'b1;
      if ((t_state == T_PENDING) && release_window) t_window <= 1'b1;
      if (((t_state == T_OPEN) || (t_state == T_PENDING)) && !(regs_pre_en && pre_en_q))
        t_unsure <= 1'b1;
      if (rxin_step) begin
        if ((s_state == T_OPEN) && (wait_count >= resume_timeout_l)) t_unsure <= 1'b1;
        if (t_busy || follow) begin
          t_state   <= s_state;
          t_member  <= s_member && !crc_end_s3;
          t_no_good <= s_no_good;
        end
        if (follow) begin
          t_busy <= 1'b1;
          t_ts <= exp_ts_s3;
          t_frame <= crc_frame_s3;
          t_frag <= '0;
          t_final <= 1'b0;
          t_unsure <= 1'b0;
          t_window <= 1'b0;
          t_done_cycles <= '0;
          t_fragments <= 3'd1;
          t_max_len <= max_len_l;
          o_open <= 1'b0;
          o_closed <= 1'b0;
          o_bytes <= '0;
        end else if (ev_start && s_member && t_busy) begin
          t_frag <= t_frag + 1'b1;
          if (t_fragments != '1) t_fragments <= t_fragments + 1'b1;
        end
        if (append) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (lane < in_bytes) t_data[MAX_LEN_W'(base+LEN_W'(lane))] <= crc_data_s3[8*lane+:8];
          end
        end
        if (t_busy || follow) t_bytes <= base + (append ? LEN_W'(in_bytes) : '0);
        if (member_end && (t_busy || follow)) begin
          if (end_bad || (end_final && zero_start)) begin
            t_state   <= T_DONE;
            t_no_good <= 1'b1;
          end else if (end_final) begin
            t_state <= T_PENDING;
            t_final <= 1'b1;
          end
        end
      end
      if (t_busy && slot_free && !follow) begin
        t_busy  <= 1'b0;
        t_state <= T_NONE;
      end
    end
  end

  // In order and exactly once
  a_frame_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_mine |-> out_order_ok);

  a_frame_once :
  assert property (@(posedge clk) disable iff (!rst_n) out_good_last |-> out_total == t_bytes);

  // Good only when every fragment matched
  a_frame_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_good_last |-> !t_no_good && t_final && (t_bytes >= LEN_W'(MIN_DATA_LEN)) &&
      (t_bytes + 4 <= LEN_W'(t_max_len)));

  // Close before the next frame, once
  a_frame_close_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && !out_mine && t_busy |-> !o_open);

  a_frame_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) out_mine |-> !o_closed && !o_other_open);

  // A closed frame with data reaches the port
  a_frame_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_busy && (t_state == T_DONE) && (t_bytes != '0) && !t_unsure &&
      (t_done_cycles >= 3'(DRAIN_CYCLES)) |-> o_closed);

  // A pending frame closes within the wait
  a_frame_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      t_busy && (t_state == T_PENDING) && (t_bytes != '0) && !t_unsure && !busy &&
      ({1'b0, wait_count} >= {1'b0, wait_bound} + (WAIT_W + 1)'(EXPIRY_MARGIN)) |-> o_closed);

  // Open and discarding end within the resume timeout
  a_frame_expiry :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_state && !busy_s4 |-> resume_late_s4 < 5'(EXPIRY_MARGIN));

  // A resume timeout or the end of discarding in a cycle with a line error
  c_frame_expiry_line_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      (asm_state_s4 == ASM_OPEN) && line_err_s4 && pre_en_q ##1 asm_state_s4 == ASM_IDLE);

  c_frame_expiry_line_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      (asm_state_s4 == ASM_DISCARD) && line_err_s4 && pre_en_q ##1 asm_state_s4 == ASM_IDLE);

  // A good frame of six fragments, so its frag count has wrapped past 3
  c_frame_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) out_good_last && (t_fragments >= 3'd6));

endmodule
/* verilator lint_on DECLFILENAME */

bind mms_asm mms_asm_frame_checker u_asm_frame_checker (
    .clk                (clk),
    .rst_n              (rst_n),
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
    .crc_class_s3       (crc_class_s3),
    .crc_frame_s3       (crc_frame_s3),
    .crc_frag_s3        (crc_frag_s3),
    .crc_verdict_s3     (crc_verdict_s3),
    .crc_err_s3         (crc_err_s3),
    .exp_ts_s3          (exp_ts_s3),
    .asm_state_s4       (asm_state_s4),
    .asm_obuf_valid     (asm_obuf_valid),
    .asm_obuf_data      (asm_obuf_data),
    .asm_obuf_keep      (asm_obuf_keep),
    .asm_obuf_last      (asm_obuf_last),
    .asm_obuf_user      (asm_obuf_user)
);

// ----------------------------------------------------------------------------
// Packer facts, the lemmas that the formal proofs rest on
// ----------------------------------------------------------------------------

/* verilator lint_off DECLFILENAME */
module mms_asm_pack_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [110:0] hold0_s4,
    input logic [110:0] hold1_s4,
    input logic         pack_tail_s4,
    input logic [  1:0] pack_residue_count_s4,
    input logic [ 13:0] pack_open_room_s4,
    input logic         pack_open_s4,
    input logic         pack_close_s4,
    input logic         pack_append_s4,
    input logic         pack_end_s4,
    input logic         pack_cut_s4,
    input logic [ 11:0] pack_left_s4,
    input logic [  1:0] pack_allow_s4,
    input logic [ 15:0] pack_octets_s4
);

  // Beat item
  localparam int ITEM_VALID = 0;
  localparam int ITEM_HELD = 1;
  localparam int ITEM_LAST = 2;
  localparam int ITEM_KEEP = 3;
  localparam int ITEM_STATUS = 7;

  function automatic logic item_ok(input logic [110:0] item);
    logic [3:0] keep;
    keep = item[ITEM_KEEP+:4];
    item_ok = !item[ITEM_VALID] ||
        ((!item[ITEM_HELD] || !item[ITEM_LAST]) &&
         (item[ITEM_LAST] || (item[ITEM_STATUS+:8] == 8'd0)) &&
         (item[ITEM_LAST] || item[ITEM_HELD] || (keep == 4'hF)) &&
         ((keep == 4'h1) || (keep == 4'h3) || (keep == 4'h7) || (keep == 4'hF)));
  endfunction

  wire newest_held = hold1_s4[ITEM_VALID] ? hold1_s4[ITEM_HELD] :
      (hold0_s4[ITEM_VALID] && hold0_s4[ITEM_HELD]);

  // Hold entries
  a_items_formed :
  assert property (@(posedge clk) disable iff (!rst_n) item_ok(hold0_s4) && item_ok(hold1_s4));

  a_held_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold1_s4[ITEM_VALID] |-> !hold0_s4[ITEM_HELD]);

  a_tail_held :
  assert property (@(posedge clk) disable iff (!rst_n) pack_tail_s4 == newest_held);

  // Room of the frame in hand
  logic [13:0] room_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_q <= '0;
    else if (pack_open_s4) room_q <= pack_open_room_s4;
  end

  logic open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (pack_open_s4) open_q <= 1'b1;
    else if (pack_close_s4 || pack_cut_s4) open_q <= 1'b0;
  end

  // Every full beat taken from the room, the rest still in the residue
  a_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q && (pack_residue_count_s4 != 2'd0) |->
      pack_allow_s4 == room_q[1:0] &&
      {2'b00, pack_left_s4, 2'b00} + pack_octets_s4 - 16'(pack_residue_count_s4) ==
      {2'b00, room_q[13:2], 2'b00});

  // The packer takes the residue count behind a word from the open alone
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_close_s4 && !pack_open_s4 |-> !pack_append_s4 && !pack_end_s4);

  // A residue kept up to a close lies inside the room
  a_residue_in_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_close_s4 && (pack_residue_count_s4 != 2'd0) |->
      (pack_left_s4 != '0) || (pack_residue_count_s4 <= pack_allow_s4));

endmodule
/* verilator lint_on DECLFILENAME */

bind mms_asm_pack mms_asm_pack_checker u_pack_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .hold0_s4             (hold0_s4),
    .hold1_s4             (hold1_s4),
    .pack_tail_s4         (pack_tail_s4),
    .pack_residue_count_s4(pack_residue_count_s4),
    .pack_open_room_s4    (pack_open_room_s4),
    .pack_open_s4         (pack_open_s4),
    .pack_close_s4        (pack_close_s4),
    .pack_append_s4       (pack_append_s4),
    .pack_end_s4          (pack_end_s4),
    .pack_cut_s4          (pack_cut_s4),
    .pack_left_s4         (pack_left_s4),
    .pack_allow_s4        (pack_allow_s4),
    .pack_octets_s4       (pack_octets_s4)
);
