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
  localparam integer DRAIN_CYCLES = 4;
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

`ifndef STEP_FREE
  wire step = 1'b1;
`else
  wire step = step_choice;
`endif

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
  // Wait counter of the specification
  // ------------------------------------------------------------------

  logic [WAIT_COUNT_W-1:0] wait_q;
  logic busy_q;
  wire non_express_end = gen_end && (gen_class != CLASS_EXPRESS);

  always_ff @(posedge clk) begin
    if (init_q) begin
      wait_q <= '0;
      busy_q <= 1'b0;
    end else if (step) begin
      if (non_express_end) wait_q <= '0;
      else if (!busy_q && (wait_q != '1)) wait_q <= wait_q + 1'b1;
      busy_q <= !gen_end && (busy_q || (gen_hdr && (header_class != CLASS_EXPRESS)));
    end
  end

  // A good release by the wait may have happened. The flag is kept because a
  // verify or respond end restarts the count while the frame is pending.
  wire release_window = (confirm_wait_k >= resume_timeout_k) &&
      ({2'd0, resume_timeout_k} <= wait_q);
  wire open_timeout_maybe = {2'd0, resume_timeout_k} <= wait_q;
  logic t_window_q;
  wire released_maybe = t_window_q || release_window;
  logic pre_en_q;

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

  wire ev_start = step && ((gen_word && gen_first) || (gen_end && !gen_word)) &&
      ((gen_class == CLASS_START) || (gen_class == CLASS_CONT));
  wire ev_reject = step && gen_end && (gen_class == CLASS_REJECT);
  wire ev_line = step && line_err_s3_q;
  wire t_match = (gen_frame == t_frame_q) && (gen_frag == t_frag_q);

  // Start of a fragment
  logic [1:0] s_state;
  logic s_member;
  logic s_no_good;
  always_comb begin
    s_state   = t_state_q;
    s_member  = t_member_q;
    s_no_good = t_no_good_q;
    if (ev_start && (gen_class == CLASS_START)) begin
      if (cur_tag) begin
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
  wire append = step && gen_word && s_member && (s_state == T_OPEN);
  wire [COUNT_W-1:0] base = (ev_start && cur_tag) ? '0 : t_bytes_q;
  logic hit;
  logic [1:0] hit_value;
  always_comb begin
    hit = 1'b0;
    hit_value = 2'd0;
    for (int lane = 0; lane < 4; lane++) begin
      if (append && (lane < gen_bytes) && (base + lane == {1'b0, track_index_k})) begin
        hit = 1'b1;
        hit_value = {data_choice[2*lane+1], data_choice[2*lane]};
      end
    end
  end
  wire [COUNT_W:0] bytes_sum = {1'b0, base} + (append ? {{(COUNT_W - 2) {1'b0}}, gen_bytes} : '0);
  wire [COUNT_W-1:0] bytes_next = bytes_sum[COUNT_W] ? '1 : bytes_sum[COUNT_W-1:0];

  // End of a fragment of the tagged frame
  wire member_end = step && gen_end && s_member && (s_state == T_OPEN);
  wire end_bad = err_choice || (gen_verdict == VERDICT_BAD);
  wire end_final = !end_bad && (gen_verdict == VERDICT_FINAL);
  wire zero_start = ev_start && (gen_class == CLASS_START) && !gen_word;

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
      t_window_q <= 1'b0;
      pre_en_q <= 1'b1;
    end else begin
      pre_en_q <= pre_en_choice;
      if ((t_state_q == T_PENDING) && release_window) t_window_q <= 1'b1;
      if (step) begin
        t_state_q   <= s_state;
        t_member_q  <= s_member && !gen_end;
        t_no_good_q <= s_no_good;
        t_bytes_q   <= bytes_next;
        if (ev_start && cur_tag) begin
          t_frame_q <= gen_frame;
          t_frag_q  <= '0;
        end else if (ev_start && s_member) begin
          t_frag_q <= t_frag_q + 1'b1;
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
        if ((s_state == T_OPEN) && open_timeout_maybe) t_unsure_q <= 1'b1;
      end
      if (((t_state_q == T_OPEN) || (t_state_q == T_PENDING)) && !(pre_en_choice && pre_en_q))
        t_unsure_q <= 1'b1;
      if ((t_state_q == T_DONE) && (t_done_cycles_q != '1))
        t_done_cycles_q <= t_done_cycles_q + 1'b1;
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

  // A pending frame closes within the wait on a steady line
  wire p_pending = !((t_state_q == T_PENDING) && (t_bytes_q != '0) && !t_unsure_q && !busy_q &&
                     ({1'b0, wait_q} >= {2'd0, wait_bound} + EXPIRY_MARGIN[6:0])) || o_tag_closed_q;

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
    end
  end

endmodule
