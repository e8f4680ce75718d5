// Formal harness of mms_asm: a legal crc word stream from free choices, and
// the invariants on one nondeterministically tagged frame
module mms_asm_formal (
    input logic       clk,
    // line pacing and line errors
    input logic       step_choice,
    input logic       line_err_choice,
    input logic       pre_en_choice,
    // mPacket shape
    input logic       start_choice,
    input logic       end_choice,
    input logic       short_choice,
    input logic       tag_choice,
    input logic [2:0] class_choice,
    input logic [1:0] frame_choice,
    input logic [1:0] frag_choice,
    input logic [1:0] verdict_choice,
    input logic       err_choice,
    input logic [1:0] tail_choice,
    input logic [7:0] data_choice,
    // event lines in cycles without a step, which mms_asm must ignore
    input logic [8:0] noise
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // An expiry may lag the register value by this many accepted words
  localparam integer EXPIRY_MARGIN = 16;
  // A closed frame's last beat reaches the write port within this many cycles
  // after the model has closed it
  localparam integer DRAIN_CYCLES = 3;
  localparam integer MIN_DATA_LEN = C99_MIN_FRAME_LEN - 4;
  localparam integer COUNT_W = 6;
  localparam integer WAIT_COUNT_W = 6;

  localparam [1:0] PH_OUT = 2'd0;
  localparam [1:0] PH_HEADER = 2'd1;
  localparam [1:0] PH_BODY = 2'd2;
  localparam [1:0] PH_TAIL = 2'd3;

  localparam [1:0] T_NONE = 2'd0;
  localparam [1:0] T_OPEN = 2'd1;
  localparam [1:0] T_PENDING = 2'd2;
  localparam [1:0] T_DONE = 2'd3;

  // State encoding of mms_asm
  localparam [1:0] ASM_IDLE = 2'd0;
  localparam [1:0] ASM_OPEN = 2'd1;
  localparam [1:0] ASM_PENDING = 2'd2;
  localparam [1:0] ASM_DISCARD = 2'd3;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Constants chosen once per trace
  logic [4:0] max_len_k;
  logic [3:0] confirm_wait_k;
  logic [3:0] resume_timeout_k;
  logic [4:0] track_index_k;
  always_ff @(posedge clk) begin
    max_len_k <= max_len_k;
    confirm_wait_k <= confirm_wait_k;
    resume_timeout_k <= resume_timeout_k;
    track_index_k <= track_index_k;
  end
  wire [4:0] wait_bound = (confirm_wait_k < resume_timeout_k) ? {1'b0, confirm_wait_k} :
      {1'b0, resume_timeout_k};

  wire step = step_choice;

  // ------------------------------------------------------------------
  // Stream generator
  // ------------------------------------------------------------------

  logic [1:0] phase_q;
  logic w0_next_q;
  logic hold_off_q;
  logic line_err_s3_q;
  logic first_q;
  logic [CLASS_W-1:0] pkt_class_q;
  logic [FRAME_W-1:0] pkt_frame_q;
  logic [FRAG_W-1:0] pkt_frag_q;
  logic pkt_tag_q;
  logic tag_used_q;

  // Choices of this step
  wire at_w0 = w0_next_q;
  wire w0_end = at_w0 && end_choice;
  wire at_header = phase_q == PH_HEADER;
  wire [CLASS_W-1:0] header_class = (class_choice > CLASS_REJECT) ? CLASS_REJECT : class_choice;
  wire header_end = at_header && end_choice;
  wire header_short = header_end && short_choice;
  wire header_release = (header_class == CLASS_EXPRESS) || (header_class == CLASS_START) ||
      (header_class == CLASS_CONT);
  wire body_word = phase_q == PH_BODY;
  wire body_end = body_word && end_choice;
  wire tail_end = (phase_q == PH_TAIL) && end_choice;

  wire gen_hdr = at_header;
  wire gen_word = body_word;
  wire gen_end = w0_end || header_end || body_end || tail_end;
  wire gen_first = body_word && first_q;
  wire [CLASS_W-1:0] cur_class = at_header ? header_class : pkt_class_q;
  wire [CLASS_W-1:0] gen_class = (w0_end || header_short) ? CLASS_REJECT : cur_class;
  wire [FRAME_W-1:0] gen_frame = at_header ? frame_choice : pkt_frame_q;
  wire [FRAG_W-1:0] gen_frag = at_header ? frag_choice : pkt_frag_q;
  wire [VERDICT_W-1:0] gen_verdict = ((gen_class == CLASS_REJECT) || (verdict_choice == 2'd3)) ?
      VERDICT_BAD : verdict_choice;
  wire [2:0] gen_bytes = (body_end && (tail_choice != 2'd0)) ? {1'b0, tail_choice} : 3'd4;
  wire [KEEP_W-1:0] gen_keep = (gen_bytes == 3'd4) ? 4'hF : (gen_bytes == 3'd3) ? 4'h7 :
      (gen_bytes == 3'd2) ? 4'h3 : 4'h1;
  wire cur_tag = at_header ? (header_class == CLASS_START) && !header_short && tag_choice &&
      !tag_used_q : pkt_tag_q;

  // Only octet bits 0 and 7 carry data, the packer moves whole octets
  wire [DATA_W-1:0] gen_data = {
    data_choice[7],
    6'd0,
    data_choice[6],
    data_choice[5],
    6'd0,
    data_choice[4],
    data_choice[3],
    6'd0,
    data_choice[2],
    data_choice[1],
    6'd0,
    data_choice[0]
  };

  // W0 is announced in s2 one step before it reaches s3. A word in s2 outside
  // any mPacket reaches s3 at the next step, so only flag it when this step
  // leaves the generator between mPackets.
  wire between = (phase_q == PH_OUT) && !at_w0 && !hold_off_q;
  wire gen_first_s2 = between && start_choice;
  wire gen_line_err_s2 = between && !start_choice && line_err_choice;

  always_ff @(posedge clk) begin
    if (init_q) begin
      phase_q <= PH_OUT;
      w0_next_q <= 1'b0;
      hold_off_q <= 1'b0;
      line_err_s3_q <= 1'b0;
      first_q <= 1'b0;
      pkt_class_q <= CLASS_EXPRESS;
      pkt_frame_q <= 2'd0;
      pkt_frag_q <= 2'd0;
      pkt_tag_q <= 1'b0;
      tag_used_q <= 1'b0;
    end else if (step) begin
      line_err_s3_q <= gen_line_err_s2;
      w0_next_q <= gen_first_s2;
      // When the last word is full its terminate is the next word, which
      // neither starts an mPacket nor counts as a line error
      hold_off_q <= w0_end || header_end || (body_end && (gen_bytes == 3'd4)) ||
          (tail_end && (tail_choice == 2'd0));
      if (gen_end) phase_q <= PH_OUT;
      else if (at_w0) phase_q <= PH_HEADER;
      else if (at_header) phase_q <= header_release ? PH_BODY : PH_TAIL;
      if (at_header) begin
        pkt_class_q <= header_class;
        pkt_frame_q <= frame_choice;
        pkt_frag_q  <= frag_choice;
        pkt_tag_q   <= cur_tag;
        if (cur_tag) tag_used_q <= 1'b1;
      end
      first_q <= at_header;
    end
  end

  // ------------------------------------------------------------------
  // Device under proof
  // ------------------------------------------------------------------

  wire        asm_obuf_valid;
  wire [31:0] asm_obuf_data;
  wire [ 3:0] asm_obuf_keep;
  wire        asm_obuf_last;
  wire [71:0] asm_obuf_user;

  mms_asm dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rxin_step          (step),
      .rxin_first_s2      (step ? gen_first_s2 : noise[8]),
      .rxin_line_err_s2   (step ? gen_line_err_s2 : noise[0]),
      .regs_pre_en        (pre_en_choice),
      .regs_max_len       ({9'd0, max_len_k}),
      .regs_confirm_wait  ({20'd0, confirm_wait_k}),
      .regs_resume_timeout({20'd0, resume_timeout_k}),
      .smd_hdr_s3         (step ? gen_hdr : noise[1]),
      .smd_class_s3       (header_class),
      .crc_word_s3        (step ? gen_word : noise[2]),
      .crc_end_s3         (step ? gen_end : noise[3]),
      .crc_data_s3        (gen_data),
      .crc_keep_s3        (gen_keep),
      .crc_first_s3       (step ? gen_first : noise[4]),
      .crc_last_s3        (gen_word && gen_end),
      .crc_class_s3       (step ? gen_class : {noise[7:6], noise[5]}),
      .crc_frame_s3       (gen_frame),
      .crc_frag_s3        (gen_frag),
      .crc_verdict_s3     (gen_verdict),
      .crc_err_s3         (err_choice),
      .exp_ts_s3          ({63'd0, cur_tag}),
      .asm_obuf_valid     (asm_obuf_valid),
      .asm_obuf_data      (asm_obuf_data),
      .asm_obuf_keep      (asm_obuf_keep),
      .asm_obuf_last      (asm_obuf_last),
      .asm_obuf_user      (asm_obuf_user),
      .asm_cnt_good       (),
      .asm_cnt_fcs_err    (),
      .asm_cnt_runt       (),
      .asm_cnt_oversize   (),
      .asm_cnt_phy_err    (),
      .asm_cnt_unconfirmed(),
      .asm_cnt_timeout    (),
      .asm_cnt_smd_err    (),
      .asm_cnt_asm_err    (),
      .asm_cnt_asm_ok     (),
      .asm_cnt_frag_rx    ()
  );

  // ------------------------------------------------------------------
  // Stream as mms_asm registers it
  // ------------------------------------------------------------------

  // The model below follows the stream one stage later, where mms_asm acts
  // on it, so that its state lines up with mms_asm's state cycle by cycle.
  logic s4_step;
  logic s4_hdr;
  logic [CLASS_W-1:0] s4_header_class;
  logic s4_word;
  logic s4_end;
  logic s4_first;
  logic [CLASS_W-1:0] s4_class;
  logic [FRAME_W-1:0] s4_frame;
  logic [FRAG_W-1:0] s4_frag;
  logic [VERDICT_W-1:0] s4_verdict;
  logic s4_err;
  logic s4_tag;
  logic [2:0] s4_bytes;
  logic [7:0] s4_data;
  logic s4_line_err;
  logic s4_pre_en;

  always_ff @(posedge clk) begin
    if (init_q) begin
      s4_step <= 1'b0;
      s4_hdr <= 1'b0;
      s4_header_class <= CLASS_EXPRESS;
      s4_word <= 1'b0;
      s4_end <= 1'b0;
      s4_first <= 1'b0;
      s4_class <= CLASS_EXPRESS;
      s4_frame <= '0;
      s4_frag <= '0;
      s4_verdict <= VERDICT_BAD;
      s4_err <= 1'b0;
      s4_tag <= 1'b0;
      s4_bytes <= 3'd0;
      s4_data <= 8'd0;
      s4_line_err <= 1'b0;
      s4_pre_en <= 1'b0;
    end else begin
      s4_step <= step;
      s4_hdr <= step && gen_hdr;
      s4_header_class <= header_class;
      s4_word <= step && gen_word;
      s4_end <= step && gen_end;
      s4_first <= step ? gen_first : noise[4];
      s4_class <= step ? gen_class : {noise[7:6], noise[5]};
      s4_frame <= gen_frame;
      s4_frag <= gen_frag;
      s4_verdict <= gen_verdict;
      s4_err <= err_choice;
      s4_tag <= cur_tag;
      s4_bytes <= gen_bytes;
      s4_data <= data_choice;
      s4_line_err <= step && line_err_s3_q;
      s4_pre_en <= pre_en_choice;
    end
  end

  // ------------------------------------------------------------------
  // Wait counter of the specification
  // ------------------------------------------------------------------

  logic [WAIT_COUNT_W-1:0] wait_q;
  logic busy_q;
  wire non_express_end = s4_end && (s4_class != CLASS_EXPRESS);

  always_ff @(posedge clk) begin
    if (init_q) begin
      wait_q <= '0;
      busy_q <= 1'b0;
    end else begin
      if (non_express_end) wait_q <= '0;
      else if (s4_step && !busy_q && (wait_q != '1)) wait_q <= wait_q + 1'b1;
      busy_q <= !s4_end && (busy_q || (s4_hdr && (s4_header_class != CLASS_EXPRESS)));
    end
  end

  // A good release by the wait may have happened. The flag is kept because a
  // verify or respond end restarts the count while the frame is pending.
  wire release_window = (confirm_wait_k >= resume_timeout_k) &&
      ({2'd0, resume_timeout_k} <= wait_q);
  wire open_timeout_maybe = {2'd0, resume_timeout_k} <= wait_q;
  logic t_window_q;
  wire released_maybe = t_window_q || release_window;

  // ------------------------------------------------------------------
  // Tagged frame, from the input side
  // ------------------------------------------------------------------

  logic [1:0] t_state_q;
  logic [FRAME_W-1:0] t_frame_q;
  logic [FRAG_W-1:0] t_frag_q;
  logic t_member_q;
  logic t_no_good_q;
  logic t_final_q;
  logic t_unsure_q;
  logic [COUNT_W-1:0] t_bytes_q;
  logic t_seen_q;
  logic [1:0] t_value_q;
  logic [2:0] t_done_cycles_q;
  logic [2:0] t_fragments_q;
  logic t_paced_q;
  logic t_pending_paced_q;

  wire ev_start = ((s4_word && s4_first) || (s4_end && !s4_word)) &&
      ((s4_class == CLASS_START) || (s4_class == CLASS_CONT));
  wire ev_reject = s4_end && (s4_class == CLASS_REJECT);
  wire ev_line = s4_line_err;
  wire t_match = (s4_frame == t_frame_q) && (s4_frag == t_frag_q);

  // Start of a fragment
  logic [1:0] s_state;
  logic s_member;
  logic s_no_good;
  always_comb begin
    s_state   = t_state_q;
    s_member  = t_member_q;
    s_no_good = t_no_good_q;
    if (ev_start && (s4_class == CLASS_START)) begin
      if (s4_tag) begin
        s_state  = T_OPEN;
        s_member = 1'b1;
      end else if (t_state_q == T_OPEN) begin
        s_state   = T_DONE;
        s_member  = 1'b0;
        s_no_good = 1'b1;
      end else if (t_state_q == T_PENDING) begin
        s_state = T_DONE;
      end
    end else if (ev_start) begin
      if (t_state_q == T_OPEN) begin
        s_member = t_match;
        if (!t_match) begin
          s_state   = T_DONE;
          s_no_good = 1'b1;
        end
      end else if (t_state_q == T_PENDING) begin
        s_state = T_DONE;
        if (!released_maybe) s_no_good = 1'b1;
      end
    end
    if ((ev_reject || ev_line) && (t_state_q == T_PENDING)) begin
      s_state = T_DONE;
      if (!released_maybe) s_no_good = 1'b1;
    end
  end

  // Words of the tagged frame, and the tracked octet among them
  wire append = s4_word && s_member && (s_state == T_OPEN);
  wire [COUNT_W-1:0] base = (ev_start && s4_tag) ? '0 : t_bytes_q;
  logic hit;
  logic [1:0] hit_value;
  always_comb begin
    hit = 1'b0;
    hit_value = 2'd0;
    for (int lane = 0; lane < 4; lane++) begin
      if (append && (lane < s4_bytes) && (base + lane == {1'b0, track_index_k})) begin
        hit = 1'b1;
        hit_value = {s4_data[2*lane+1], s4_data[2*lane]};
      end
    end
  end
  wire [COUNT_W:0] bytes_sum = {1'b0, base} + (append ? {{(COUNT_W - 2) {1'b0}}, s4_bytes} : '0);
  wire [COUNT_W-1:0] bytes_next = bytes_sum[COUNT_W] ? '1 : bytes_sum[COUNT_W-1:0];

  // End of a fragment of the tagged frame
  wire member_end = s4_end && s_member && (s_state == T_OPEN);
  wire end_bad = s4_err || (s4_verdict == VERDICT_BAD);
  wire end_final = !end_bad && (s4_verdict == VERDICT_FINAL);
  wire zero_start = ev_start && (s4_class == CLASS_START) && !s4_word;

  always_ff @(posedge clk) begin
    if (init_q) begin
      t_state_q <= T_NONE;
      t_frame_q <= '0;
      t_frag_q <= '0;
      t_member_q <= 1'b0;
      t_no_good_q <= 1'b0;
      t_final_q <= 1'b0;
      t_unsure_q <= 1'b0;
      t_bytes_q <= '0;
      t_seen_q <= 1'b0;
      t_value_q <= 2'd0;
      t_done_cycles_q <= '0;
      t_fragments_q <= '0;
      t_paced_q <= 1'b0;
      t_pending_paced_q <= 1'b0;
      t_window_q <= 1'b0;
    end else begin
      if ((t_state_q == T_PENDING) && release_window) t_window_q <= 1'b1;
      if (s4_step) begin
        t_state_q   <= s_state;
        t_member_q  <= s_member && !s4_end;
        t_no_good_q <= s_no_good;
        t_bytes_q   <= bytes_next;
        if (ev_start && s4_tag) begin
          t_frame_q <= s4_frame;
          t_frag_q <= '0;
          t_fragments_q <= 3'd1;
        end else if (ev_start && s_member) begin
          t_frag_q <= t_frag_q + 1'b1;
          if (t_fragments_q != '1) t_fragments_q <= t_fragments_q + 1'b1;
        end
        if (hit) begin
          t_seen_q  <= 1'b1;
          t_value_q <= hit_value;
        end
        if (member_end) begin
          if (end_bad || (end_final && zero_start)) begin
            t_state_q   <= T_DONE;
            t_no_good_q <= 1'b1;
          end else if (end_final) begin
            t_state_q <= T_PENDING;
            t_final_q <= 1'b1;
          end
        end
      end
      // Waits and the enable may close the frame at any cycle
      if ((s_state == T_OPEN) && open_timeout_maybe) t_unsure_q <= 1'b1;
      if (((t_state_q == T_OPEN) || (t_state_q == T_PENDING)) && !s4_pre_en) t_unsure_q <= 1'b1;
      if ((t_state_q == T_DONE) && (t_done_cycles_q != '1))
        t_done_cycles_q <= t_done_cycles_q + 1'b1;
      if ((t_state_q == T_OPEN) && !s4_step) t_paced_q <= 1'b1;
      if ((t_state_q == T_PENDING) && !s4_step) t_pending_paced_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Write port
  // ------------------------------------------------------------------

  wire out_tag = asm_obuf_user[TUSER_TS_LSB];
  wire out_good = asm_obuf_user[ST_GOOD];
  wire [2:0] out_bytes = asm_obuf_keep[3] ? 3'd4 : asm_obuf_keep[2] ? 3'd3 :
      asm_obuf_keep[1] ? 3'd2 : 3'd1;

  logic o_tag_open_q;
  logic o_tag_closed_q;
  logic o_other_open_q;
  logic [COUNT_W-1:0] o_bytes_q;

  wire [COUNT_W:0] o_sum = {1'b0, o_bytes_q} + {{(COUNT_W - 2) {1'b0}}, out_bytes};

  always_ff @(posedge clk) begin
    if (init_q) begin
      o_tag_open_q <= 1'b0;
      o_tag_closed_q <= 1'b0;
      o_other_open_q <= 1'b0;
      o_bytes_q <= '0;
    end else if (asm_obuf_valid) begin
      if (out_tag) begin
        o_tag_open_q <= !asm_obuf_last;
        o_tag_closed_q <= o_tag_closed_q || asm_obuf_last;
        o_bytes_q <= o_sum[COUNT_W] ? '1 : o_sum[COUNT_W-1:0];
      end else begin
        o_other_open_q <= !asm_obuf_last;
      end
    end
  end

  // Octet at the tracked position in this beat
  logic out_hit;
  logic [1:0] out_value;
  always_comb begin
    out_hit   = 1'b0;
    out_value = 2'd0;
    for (int lane = 0; lane < 4; lane++) begin
      if (asm_obuf_valid && out_tag && (lane < out_bytes) &&
          (o_bytes_q + lane == {1'b0, track_index_k})) begin
        out_hit   = 1'b1;
        out_value = {asm_obuf_data[8*lane+7], asm_obuf_data[8*lane]};
      end
    end
  end

  wire tag_good_last = asm_obuf_valid && out_tag && asm_obuf_last && out_good;
  wire paced_release = tag_good_last && (t_state_q == T_PENDING) && t_pending_paced_q;
  wire [COUNT_W:0] good_len = {1'b0, t_bytes_q} + 7'd4;

  // ------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------

  // In order and exactly once
  wire p_order = !out_hit || (t_seen_q && (out_value == t_value_q));
  wire p_once = !tag_good_last || ((o_sum[COUNT_W-1:0] == t_bytes_q) && !o_sum[COUNT_W] &&
                                   (t_bytes_q != '1));

  // Good only when every fragment matched
  wire p_good = !tag_good_last || (!t_no_good_q && t_final_q &&
                                   (t_bytes_q >= MIN_DATA_LEN[COUNT_W-1:0]) &&
                                   (good_len <= {2'd0, max_len_k}));

  // Close before the next frame, once
  wire p_close_tag = !(asm_obuf_valid && out_tag) || (!o_tag_closed_q && !o_other_open_q);
  wire p_close_other = !(asm_obuf_valid && !out_tag) || !o_tag_open_q;

  // Hold of the packer
  wire p_hold = !dut.pack_overflow_s4 && (dut.pack_hold_valid_s4 != 2'b10);

  // A closed frame with data reaches the port
  wire p_drain = !((t_state_q == T_DONE) && (t_bytes_q != '0) && !t_unsure_q &&
                   (t_done_cycles_q >= DRAIN_CYCLES[2:0])) || o_tag_closed_q;

  // A pending frame closes within the wait
  wire p_pending = !((t_state_q == T_PENDING) && (t_bytes_q != '0) && !t_unsure_q && !busy_q &&
                     ({1'b0, wait_q} >= {2'd0, wait_bound} + EXPIRY_MARGIN[6:0])) || o_tag_closed_q;

  // Open and discarding end within the resume timeout. The state is mms_asm's
  // own, because the model follows only the tagged frame and every open or
  // discarding frame must expire.
  wire resume_state = (dut.asm_state_s4 == ASM_OPEN) || (dut.asm_state_s4 == ASM_DISCARD);
  wire p_expiry = !(resume_state && !busy_q &&
                    ({1'b0, wait_q} >= {3'd0, resume_timeout_k} + EXPIRY_MARGIN[6:0]));

  // A resume timeout or the end of discarding in a cycle with a line error
  wire expiry_line_open = s4_line_err && dut.asm_timed_timeout_s4;
  wire expiry_line_discard = s4_line_err && s4_pre_en && dut.asm_timed_idle_s4;

`ifdef LEMMAS
  // ------------------------------------------------------------------
  // Strengthening invariants
  // ------------------------------------------------------------------

  // The lemmas below are facts about mms_asm and the model. Each proof job
  // asserts them next to its property, so that k-induction proves them
  // together and the property becomes inductive.

  // Register latches of mms_asm have taken the constants
  logic latched_q;
  logic header_seen_q;
  logic latched_before_q;
  // Generator phase of the word in the model's stage
  logic [1:0] s4_phase;
  logic s4_w0;

  always_ff @(posedge clk) begin
    if (init_q) begin
      latched_q <= 1'b0;
      header_seen_q <= 1'b0;
      s4_phase <= PH_OUT;
      s4_w0 <= 1'b0;
      latched_before_q <= 1'b0;
    end else begin
      latched_before_q <= latched_q;
      if (step) s4_phase <= phase_q;
      s4_w0 <= step && at_w0;
      if (step && gen_first_s2) latched_q <= 1'b1;
      if (step && gen_hdr) header_seen_q <= 1'b1;
    end
  end

  // Beat item of the packer
  localparam integer ITEM_HELD = 1;
  localparam integer ITEM_LAST = 2;
  localparam integer ITEM_KEEP = 3;
  localparam integer ITEM_STATUS = 7;
  localparam integer ITEM_DATA = 15;
  localparam integer ITEM_TS = 47;

  function automatic [2:0] keep_bytes(input [3:0] keep);
    keep_bytes = keep[3] ? 3'd4 : keep[2] ? 3'd3 : keep[1] ? 3'd2 : keep[0] ? 3'd1 : 3'd0;
  endfunction

  wire [110:0] hold0 = dut.u_pack.hold0_s4;
  wire [110:0] hold1 = dut.u_pack.hold1_s4;
  wire hold0_tagged = hold0[0] && hold0[ITEM_TS];
  wire hold1_tagged = hold1[0] && hold1[ITEM_TS];
  wire hold0_good_last = hold0_tagged && hold0[ITEM_LAST] && hold0[ITEM_STATUS+ST_GOOD];
  wire hold1_good_last = hold1_tagged && hold1[ITEM_LAST] && hold1[ITEM_STATUS+ST_GOOD];
  wire out_tag_valid = asm_obuf_valid && out_tag;
  wire [1:0] asm_state = dut.asm_state_s4;
  wire hand_tagged = dut.u_pack.pack_ts_s4[0];
  wire hand_live = (asm_state == ASM_OPEN) || (asm_state == ASM_PENDING);
  wire [1:0] residue_count = dut.u_pack.pack_residue_count_s4;
  wire [15:0] octets = dut.u_pack.pack_octets_s4;
  wire [4:0] room = (max_len_k < 5'd4) ? 5'd0 : max_len_k - 5'd4;

  // Positions of the tagged octets in the hold and residue
  wire [2:0] hold0_count = hold0_tagged ? keep_bytes(hold0[ITEM_KEEP+:4]) : 3'd0;
  wire [2:0] hold1_count = hold1_tagged ? keep_bytes(hold1[ITEM_KEEP+:4]) : 3'd0;
  wire [2:0] residue_tagged_count = hand_tagged ? {1'b0, residue_count} : 3'd0;
  wire [7:0] position_hold0 = {2'd0, o_bytes_q} + (out_tag_valid ? {5'd0, out_bytes} : 8'd0);
  wire [7:0] position_hold1 = position_hold0 + {5'd0, hold0_count};
  wire [7:0] position_residue = position_hold1 + {5'd0, hold1_count};

  // Octets of one entry, from its first position, against the recorded octet
  function automatic logic value_ok(input [7:0] position, input [2:0] count, input [31:0] data,
                                    input [4:0] index, input seen, input [1:0] value);
    value_ok = 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      if ((lane < 32'(count)) && (position + 8'(lane) == {3'd0, index}))
        value_ok = seen && ({data[8*lane+7], data[8*lane]} == value);
    end
  endfunction

  function automatic logic item_ok(input [110:0] item);
    item_ok = !item[0] || ((!item[ITEM_HELD] || !item[ITEM_LAST]) &&
                           (item[ITEM_LAST] || (item[ITEM_STATUS+:8] == 8'd0)) &&
                           (item[ITEM_LAST] || item[ITEM_HELD] || (item[ITEM_KEEP+:4] == 4'hF)) &&
                           ((item[ITEM_KEEP+:4] == 4'h1) || (item[ITEM_KEEP+:4] == 4'h3) ||
                            (item[ITEM_KEEP+:4] == 4'h7) || (item[ITEM_KEEP+:4] == 4'hF)));
  endfunction

  // Generator
  wire lemma_generator_phase = (!w0_next_q || ((phase_q == PH_OUT) && !hold_off_q)) &&
      (!hold_off_q || (phase_q == PH_OUT)) &&
      ((phase_q != PH_BODY) || (pkt_class_q <= CLASS_CONT)) &&
      ((phase_q != PH_TAIL) || ((pkt_class_q >= CLASS_VERIFY) && (pkt_class_q <= CLASS_REJECT))) &&
      (!line_err_s3_q || ((phase_q == PH_OUT) && !w0_next_q));
  wire lemma_generator_tag = !pkt_tag_q || (tag_used_q && (pkt_class_q == CLASS_START));
  wire lemma_generator_start = latched_q ||
      (!w0_next_q && (phase_q == PH_OUT) && !tag_used_q && !header_seen_q);
  wire lemma_generator_header = header_seen_q ||
      (!tag_used_q && (asm_state == ASM_IDLE) && !hold0[0] && !hold1[0] && !dut.asm_track_s4 &&
       !s4_word && !s4_hdr && ((phase_q == PH_OUT) || (phase_q == PH_HEADER)));

  // Model stage against the generator
  // The stage holds an event only in cycles after a step. Its phase is the
  // generator's phase at that step, and between steps the generator's own
  // phase describes the stream instead.
  wire [1:0] phase_now = s4_step ? s4_phase : phase_q;
  wire lemma_stage_fields = !s4_step ||
      ((s4_tag == pkt_tag_q) && (s4_frame == pkt_frame_q) && (s4_frag == pkt_frag_q));
  wire lemma_stage_class = (!s4_step || (s4_class == pkt_class_q) ||
                            ((s4_class == CLASS_REJECT) && s4_end && !s4_word)) &&
      (!s4_hdr || (s4_header_class == pkt_class_q));
  wire lemma_stage_kind = (s4_hdr == (s4_step && (s4_phase == PH_HEADER))) &&
      (s4_word == (s4_step && (s4_phase == PH_BODY))) && (!s4_end || s4_step) &&
      (!s4_line_err || (!s4_word && !s4_end && !s4_hdr));
  wire lemma_stage_member = (!t_member_q && !dut.asm_track_s4) ||
      ((phase_now == PH_BODY) && ((pkt_class_q == CLASS_START) || (pkt_class_q == CLASS_CONT)));
  wire [1:0] phase_after = (s4_phase == PH_HEADER) ? PH_BODY : s4_phase;
  wire lemma_stage_phase = !s4_step ||
      ((first_q == s4_hdr) && (!s4_end || (phase_q == PH_OUT)) &&
       (s4_end || (phase_q == phase_after) || ((s4_phase == PH_HEADER) && (phase_q == PH_TAIL)) ||
        ((s4_phase == PH_OUT) && (phase_q == PH_HEADER))));
  wire lemma_stage_start = (dut.asm_unclassified_s4 ==
                            ((w0_next_q && !dut.asm_sof_s4) || (phase_q == PH_HEADER) || s4_hdr ||
                             s4_w0)) && (!s4_w0 || (s4_step && (s4_phase == PH_OUT)));
  wire lemma_stage_busy = busy_q ==
      (((phase_now == PH_BODY) || (phase_now == PH_TAIL)) && (pkt_class_q != CLASS_EXPRESS));
  wire lemma_stage_tag = (!s4_step || !s4_tag || tag_used_q) &&
      (!tag_used_q || latched_before_q) &&
      ((t_state_q == T_NONE) ||
       (tag_used_q && !(pkt_tag_q && first_q && (phase_q == PH_BODY)) &&
        !(s4_tag && ev_start && (s4_class == CLASS_START))));

  // Input register of mms_asm against the model stage
  wire [31:0] s4_word_data = {
    s4_data[7],
    6'd0,
    s4_data[6],
    s4_data[5],
    6'd0,
    s4_data[4],
    s4_data[3],
    6'd0,
    s4_data[2],
    s4_data[1],
    6'd0,
    s4_data[0]
  };
  wire lemma_input_events = (dut.asm_step_s4 == s4_step) && (dut.asm_hdr_s4 == s4_hdr) &&
      (dut.asm_word_s4 == s4_word) && (dut.asm_end_s4 == s4_end) &&
      (dut.asm_first_s4 == s4_first) && (dut.asm_line_err_s3 == line_err_s3_q) &&
      (dut.asm_line_err_s4 == s4_line_err) && (dut.asm_sof_s4 == (s4_step && w0_next_q)) &&
      (dut.asm_pre_en_s4 == s4_pre_en);
  wire lemma_input_fields = (dut.asm_hdr_class_s4 == s4_header_class) &&
      (dut.asm_class_s4 == s4_class) && (dut.asm_frame_s4 == s4_frame) &&
      (dut.asm_frag_s4 == s4_frag) && (dut.asm_verdict_s4 == s4_verdict) &&
      (dut.asm_err_s4 == s4_err) && (dut.asm_ts_s4 == {63'd0, s4_tag}) &&
      (dut.asm_bytes_s4 == s4_bytes) && (dut.asm_data_s4 == s4_word_data);

  // Model
  wire lemma_model_idle = (t_state_q != T_NONE) ||
      ((t_bytes_q == '0) && !t_seen_q && !t_final_q && !t_no_good_q && !t_unsure_q && !t_member_q);
  wire lemma_model = ((t_state_q != T_OPEN) || !t_final_q) &&
      ((t_state_q != T_PENDING) || (t_final_q && !t_member_q)) &&
      (!t_member_q || (t_state_q == T_OPEN)) &&
      ((t_state_q == T_DONE) || (t_done_cycles_q == 3'd0)) &&
      (t_seen_q == (t_bytes_q > {1'b0, track_index_k}));

  // Configuration latches
  wire lemma_config_waits = latched_q ?
      ((dut.asm_confirm_wait_s4 == {20'd0, confirm_wait_k}) &&
       (dut.asm_resume_timeout_s4 == {20'd0, resume_timeout_k}) &&
       (dut.asm_confirm_first_s4 == (confirm_wait_k < resume_timeout_k))) :
      ((dut.asm_confirm_wait_s4 == 24'hFF_FFFF) && (dut.asm_resume_timeout_s4 == 24'h00_FFFF) &&
       !dut.asm_confirm_first_s4);
  wire lemma_config_room = header_seen_q ? (dut.asm_room_s4 == {9'd0, room}) :
      (dut.asm_room_s4 == 14'd1518);

  // Wait counter
  wire [23:0] wait_count = dut.asm_wait_count_s4;
  wire lemma_wait = ((wait_count >= 24'd63) ? (wait_q == '1) :
                     (wait_q == wait_count[WAIT_COUNT_W-1:0])) && (busy_q == dut.asm_busy_s4);
  wire lemma_hits = !latched_before_q ||
      ((!(wait_count > dut.asm_confirm_wait_s4) || dut.asm_confirm_hit_s4) &&
       (!(wait_count > dut.asm_resume_timeout_s4) || dut.asm_resume_hit_s4));

  // Packer
  wire pack_tail = dut.u_pack.pack_tail_s4;
  wire newest_held = hold1[0] ? hold1[ITEM_HELD] : (hold0[0] && hold0[ITEM_HELD]);
  wire lemma_hold_items = (!hold1[0] || (hold0[0] && !hold0[ITEM_HELD])) && item_ok(
      hold0
  ) && item_ok(
      hold1
  );
  wire lemma_hold_tail = (pack_tail == newest_held) && (!pack_tail || hand_live) &&
      (!hold0[0] || !hold0[ITEM_HELD] || (hold0[ITEM_TS] == hand_tagged)) &&
      (!hold1[0] || !hold1[ITEM_HELD] || (hold1[ITEM_TS] == hand_tagged));
  wire lemma_close_alone = !(dut.pack_close_s4 && !dut.pack_open_s4 &&
                              (dut.pack_append_s4 || dut.pack_end_s4));
  wire lemma_residue = ((residue_count == 2'd0) || (asm_state == ASM_OPEN)) &&
      (!hand_live || (octets == 16'd0) || pack_tail || (residue_count != 2'd0)) &&
      (!hold1[0] || (residue_count == 2'd0) || !s4_word);

  // Tagged frame in mms_asm against the model
  wire tagged_live = hand_tagged && hand_live;
  wire lemma_untagged = (t_state_q != T_NONE) ||
      (!hand_tagged && !hold0_tagged && !hold1_tagged && !out_tag_valid && (o_bytes_q == '0) &&
       !o_tag_open_q && !o_tag_closed_q);
  wire lemma_live = ((t_state_q != T_OPEN) ||
                     (hand_tagged && ((asm_state == ASM_OPEN) || (asm_state == ASM_DISCARD) ||
                                      (t_unsure_q && (asm_state == ASM_IDLE))))) &&
      ((t_state_q != T_PENDING) ||
       (hand_tagged && ((asm_state == ASM_PENDING) || (asm_state == ASM_IDLE))));
  wire lemma_open_state = !(hand_tagged && ((asm_state == ASM_OPEN) || (asm_state == ASM_DISCARD))) ||
      ((t_state_q == T_OPEN) && (t_member_q == dut.asm_track_s4) &&
       (t_frame_q == dut.asm_open_frame_s4) && (t_frag_q == dut.asm_next_frag_s4) && !t_no_good_q &&
       ((asm_state != ASM_DISCARD) ||
        ((octets > {11'd0, room}) && (octets <= {10'd0, t_bytes_q}))));
  wire [15:0] octets_beaten = octets - {14'd0, residue_count};
  wire lemma_open_octets = !(hand_tagged && (asm_state == ASM_OPEN)) ||
      ((octets == {10'd0, t_bytes_q}) && ({8'd0, position_residue} == octets_beaten) &&
       (dut.u_pack.pack_allow_s4 == room[1:0]) &&
       ({2'd0, dut.u_pack.pack_left_s4, 2'd0} + octets_beaten == {11'd0, room[4:2], 2'd0}) &&
       (dut.asm_track_s4 || (octets <= {11'd0, room})));
  wire lemma_pending = !(hand_tagged && (asm_state == ASM_PENDING)) ||
      ((t_state_q == T_PENDING) && t_final_q && !t_no_good_q &&
       (t_frame_q == dut.asm_open_frame_s4) && (t_frag_q == dut.asm_next_frag_s4) &&
       (octets == {10'd0, t_bytes_q}) && ({8'd0, position_residue} == octets) &&
       (octets <= {11'd0, room}));
  wire tagged_last = o_tag_closed_q || (out_tag_valid && asm_obuf_last) ||
      (hold0_tagged && hold0[ITEM_LAST]) || (hold1_tagged && hold1[ITEM_LAST]);
  wire lemma_closed = (t_state_q == T_NONE) || tagged_live || tagged_last ||
      (((t_bytes_q == '0) || t_unsure_q) && !(hand_tagged && (octets != 16'd0)));

  // Drain after the close
  wire lemma_drained = (t_state_q != T_DONE) ||
      (!tagged_live && ((t_done_cycles_q == 3'd0) || !hold1_tagged) &&
       ((t_done_cycles_q < 3'd2) || (!hold0_tagged && !hold1_tagged)) &&
       ((t_done_cycles_q < 3'd3) || !out_tag_valid));

  // Cycles since mms_asm last held the tagged frame open
  logic [2:0] closed_cycles_q;
  always_ff @(posedge clk) begin
    if (init_q || (t_state_q == T_NONE) || tagged_live) closed_cycles_q <= 3'd0;
    else if (closed_cycles_q != 3'd7) closed_cycles_q <= closed_cycles_q + 3'd1;
  end

  wire lemma_released = (t_state_q == T_NONE) || tagged_live ||
      (((closed_cycles_q == 3'd0) || !hold1_tagged) &&
       ((closed_cycles_q < 3'd2) || (!hold0_tagged && !hold1_tagged)) &&
       ((closed_cycles_q < 3'd3) || !out_tag_valid));

  // Words counted while the timed actions are held off
  // mms_asm holds its timed actions off from the word before W0 until the
  // header is classified, and through a non-express mPacket, whose end
  // restarts the count. Words still count in the first of these windows,
  // however far apart they are paced, so a pending frame can be up to three
  // words past its bound when the hold-off ends.
  wire wait_blocked = busy_q || w0_next_q || (phase_q == PH_HEADER) || s4_hdr || s4_w0;
  logic [2:0] wait_gap_q;
  always_ff @(posedge clk) begin
    if (init_q || non_express_end || !wait_blocked) wait_gap_q <= 3'd0;
    else if (s4_step && !busy_q && (wait_gap_q != 3'd7)) wait_gap_q <= wait_gap_q + 3'd1;
  end

  wire s4_sof = s4_step && w0_next_q;
  wire lemma_wait_gap = (wait_gap_q <= 3'd3) && (!s4_sof || (wait_gap_q == 3'd0)) &&
      (!((w0_next_q && !s4_sof) || s4_w0) || (wait_gap_q <= 3'd1)) &&
      (!(((phase_q == PH_HEADER) && !s4_w0) || s4_hdr) || (wait_gap_q <= 3'd2));

  // The wait stays near its bound while the tagged frame is pending
  wire [6:0] wait_level = {1'b0, wait_q};
  wire [6:0] wait_limit = {2'd0, wait_bound} + 7'd1 + {4'd0, wait_gap_q};
  wire lemma_pending_wait = (!(hand_tagged && (asm_state == ASM_PENDING)) ||
                             (wait_level <= wait_limit)) &&
      (!((t_state_q == T_PENDING) && !tagged_live) || t_unsure_q || o_tag_closed_q ||
       (closed_cycles_q >= 3'd4) ||
       (wait_level <= {2'd0, wait_bound} + 7'd5 + {4'd0, closed_cycles_q}));

  // The wait stays near the resume timeout while open or discarding
  wire lemma_resume_wait = !(resume_state && !busy_q) ||
      (wait_level <= {3'd0, resume_timeout_k} + 7'd1 + {4'd0, wait_gap_q});

  // Good and complete tagged last beats
  wire good_fields = !t_no_good_q && t_final_q && (t_bytes_q >= MIN_DATA_LEN[COUNT_W-1:0]) &&
      (good_len <= {2'd0, max_len_k}) &&
      ((t_state_q == T_DONE) || ((t_state_q == T_PENDING) && t_window_q));
  wire lemma_good = (!hold0_good_last || good_fields) && (!hold1_good_last || good_fields);
  wire lemma_once = !(hold0_good_last || hold1_good_last) || (position_residue == {2'd0, t_bytes_q});

  // Octet values held inside mms_asm
  wire lemma_order = value_ok(
      position_hold0, hold0_count, hold0[ITEM_DATA+:32], track_index_k, t_seen_q, t_value_q
  ) && value_ok(
      position_hold1, hold1_count, hold1[ITEM_DATA+:32], track_index_k, t_seen_q, t_value_q
  ) && value_ok(
      position_residue,
      residue_tagged_count,
      {8'd0, dut.u_pack.pack_residue_data_s4},
      track_index_k,
      t_seen_q,
      t_value_q
  );
`endif

  // One property per proof job keeps each cone small
  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_ORDER
      a_order : assert property (p_order);
`endif
`ifdef CHECK_ONCE
      a_once : assert property (p_once);
`endif
`ifdef CHECK_GOOD
      a_good : assert property (p_good);
`endif
`ifdef CHECK_CLOSE
      a_close_tag : assert property (p_close_tag);
      a_close_other : assert property (p_close_other);
`endif
`ifdef CHECK_HOLD
      a_hold : assert property (p_hold);
`endif
`ifdef CHECK_DRAIN
      a_drain : assert property (p_drain);
`endif
`ifdef CHECK_PENDING
      a_pending : assert property (p_pending);
`endif
`ifdef CHECK_EXPIRY
      a_expiry : assert property (p_expiry);
`endif
`ifdef COVER_EXPIRY
      c_expiry_line_open : cover (expiry_line_open);
      c_expiry_line_discard : cover (expiry_line_discard);
`endif
`ifdef COVER_WRAP
      c_wrap : cover (tag_good_last && (t_fragments_q >= 3'd6));
      c_paced : cover (tag_good_last && t_paced_q && (t_fragments_q >= 3'd2));
      c_pending_paced : cover (paced_release && (wait_bound >= 5'd2));
`endif
`ifdef LEMMAS
      a_lemma_generator_phase : assert (lemma_generator_phase);
      a_lemma_generator_tag : assert (lemma_generator_tag);
      a_lemma_generator_start : assert (lemma_generator_start);
      a_lemma_generator_header : assert (lemma_generator_header);
      a_lemma_stage_fields : assert (lemma_stage_fields);
      a_lemma_stage_class : assert (lemma_stage_class);
      a_lemma_stage_kind : assert (lemma_stage_kind);
      a_lemma_stage_member : assert (lemma_stage_member);
      a_lemma_stage_phase : assert (lemma_stage_phase);
      a_lemma_stage_start : assert (lemma_stage_start);
      a_lemma_stage_busy : assert (lemma_stage_busy);
      a_lemma_stage_tag : assert (lemma_stage_tag);
      a_lemma_input_events : assert (lemma_input_events);
      a_lemma_input_fields : assert (lemma_input_fields);
      a_lemma_model_idle : assert (lemma_model_idle);
      a_lemma_model : assert (lemma_model);
      a_lemma_config_waits : assert (lemma_config_waits);
      a_lemma_config_room : assert (lemma_config_room);
      a_lemma_wait : assert (lemma_wait);
      a_lemma_hits : assert (lemma_hits);
      a_lemma_hold_items : assert (lemma_hold_items);
      a_lemma_hold_tail : assert (lemma_hold_tail);
      a_lemma_close_alone : assert (lemma_close_alone);
      a_lemma_residue : assert (lemma_residue);
      a_lemma_untagged : assert (lemma_untagged);
      a_lemma_live : assert (lemma_live);
      a_lemma_open_state : assert (lemma_open_state);
      a_lemma_open_octets : assert (lemma_open_octets);
      a_lemma_pending : assert (lemma_pending);
      a_lemma_closed : assert (lemma_closed);
      a_lemma_drained : assert (lemma_drained);
      a_lemma_released : assert (lemma_released);
      a_lemma_wait_gap : assert (lemma_wait_gap);
      a_lemma_pending_wait : assert (lemma_pending_wait);
      a_lemma_resume_wait : assert (lemma_resume_wait);
      a_lemma_good : assert (lemma_good);
      a_lemma_once : assert (lemma_once);
      a_lemma_order : assert (lemma_order);
      a_lemma_hold : assert (p_hold);
`endif
    end
  end

endmodule
