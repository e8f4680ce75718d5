// Bound checker of mms_merge
module mms_merge_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        step,
    input logic        cfg_tx_en,
    input logic [ 1:0] cfg_add_frag,
    input logic        vfy_p_active,
    input logic        vfy_verify_req,
    input logic        vfy_respond_req,
    input logic        gcl_hold,
    input logic        exp_offer,
    input logic        exp_valid,
    input logic [31:0] exp_data,
    input logic [ 2:0] exp_bytes,
    input logic        exp_first,
    input logic        exp_last,
    input logic        exp_len_err,
    input logic        pre_valid,
    input logic [31:0] pre_data,
    input logic [ 2:0] pre_bytes,
    input logic        pre_first,
    input logic        pre_last,
    input logic        pre_len_err,
    input logic [13:0] pre_len,
    input logic        merge_exp_pop,
    input logic        merge_exp_flush,
    input logic        merge_pre_pop,
    input logic        merge_pre_flush,
    input logic [ 2:0] merge_kind_t1,
    input logic [31:0] merge_data_t1,
    input logic [ 2:0] merge_bytes_t1,
    input logic        merge_last_t1,
    input logic [ 1:0] merge_end_t1,
    input logic        merge_crc_pre_t1,
    input logic        merge_crc_init_t1,
    input logic        merge_verify_start,
    input logic        merge_respond_start,
    input logic        merge_cnt_abandoned,
    input logic [ 2:0] merge_state,
    input logic [ 2:0] merge_fmt,
    input logic        merge_breakable,
    input logic [13:0] merge_rest,
    input logic        merge_in_pad
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MIN_FRAG_OCTETS = C99_MIN_FRAME_LEN - 4;
  localparam int ADD_FRAG_OCTETS = 64;

  typedef enum logic [2:0] {
    P_OUT,
    P_HDR,
    P_BODY,
    P_TRAILER,
    P_TERM
  } packet_state_t;

  function automatic logic [2:0] smd_s_index(input logic [7:0] code);
    case (code)
      C99_SMD_S0: return 3'd4;
      C99_SMD_S1: return 3'd5;
      C99_SMD_S2: return 3'd6;
      C99_SMD_S3: return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [2:0] smd_c_index(input logic [7:0] code);
    case (code)
      C99_SMD_C0: return 3'd4;
      C99_SMD_C1: return 3'd5;
      C99_SMD_C2: return 3'd6;
      C99_SMD_C3: return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [2:0] frag_index(input logic [7:0] code);
    case (code)
      C99_FRAG_0: return 3'd4;
      C99_FRAG_1: return 3'd5;
      C99_FRAG_2: return 3'd6;
      C99_FRAG_3: return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

  // Inputs as seen by the last two step decisions. In a step cycle the t1
  // command is the one decided at the step before, and a header word the one
  // decided two steps before.
  logic hold_step1, hold_step2, offer_step1, p_active_step1, p_active_step2;
  logic [1:0] add_step1, add_step2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_step1     <= 1'b0;
      hold_step2     <= 1'b0;
      offer_step1    <= 1'b0;
      p_active_step1 <= 1'b0;
      p_active_step2 <= 1'b0;
      add_step1      <= 2'd0;
      add_step2      <= 2'd0;
    end else if (step) begin
      hold_step1     <= gcl_hold;
      hold_step2     <= hold_step1;
      offer_step1    <= exp_offer;
      p_active_step1 <= vfy_p_active;
      p_active_step2 <= p_active_step1;
      add_step1      <= cfg_add_frag;
      add_step2      <= add_step1;
    end
  end

  // Command stream, one command per step
  logic is_idle, is_hdr0, is_hdr1, is_data, is_end, is_term;
  assign is_idle = step && merge_kind_t1 == CMD_IDLE;
  assign is_hdr0 = step && merge_kind_t1 == CMD_HDR0;
  assign is_hdr1 = step && merge_kind_t1 == CMD_HDR1;
  assign is_data = step && merge_kind_t1 == CMD_DATA;
  assign is_end  = step && merge_kind_t1 == CMD_END;
  assign is_term = step && merge_kind_t1 == CMD_TERM;

  logic [2:0] hdr_s, hdr_c, hdr_frag;
  assign hdr_s    = smd_s_index(merge_data_t1[31:24]);
  assign hdr_c    = smd_c_index(merge_data_t1[23:16]);
  assign hdr_frag = frag_index(merge_data_t1[31:24]);

  logic is_s_header, is_c_header;
  assign is_s_header = is_hdr1 && merge_data_t1[23:0] == {3{C99_PREAMBLE}} && hdr_s[2];
  assign is_c_header = is_hdr1 && merge_data_t1[15:0] == {2{C99_PREAMBLE}} && hdr_c[2] &&
      hdr_frag[2];

  // Packet grammar and the preemptable frame, from the command stream alone
  packet_state_t packet;
  logic fragment;
  logic fragment_breakable;
  logic [1:0] fragment_add;
  logic [15:0] fragment_octets;
  logic fragment_cont;
  logic [1:0] frame_count;
  logic frame_open;
  logic frame_preempted;
  logic header_cont;
  logic [1:0] frame_x;
  logic [1:0] frag_next;
  logic [13:0] frame_len;
  logic [15:0] frame_octets;
  logic last_full;

  logic [15:0] octets_with_word;
  logic [15:0] padded_len;
  logic [15:0] fragment_min;
  logic break_allowed;
  assign octets_with_word = frame_octets + 16'(merge_bytes_t1);
  assign padded_len = (frame_len < 14'(TX_PAD_LEN)) ? 16'(TX_PAD_LEN) : 16'(frame_len);
  assign fragment_min = 16'(MIN_FRAG_OCTETS) + 16'(ADD_FRAG_OCTETS) * 16'(fragment_add);
  assign break_allowed = fragment && fragment_breakable && (hold_step1 || offer_step1) &&
      fragment_octets + 16'(merge_bytes_t1) >= fragment_min &&
      octets_with_word + 16'(MIN_FRAG_OCTETS) <= padded_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet             <= P_OUT;
      fragment           <= 1'b0;
      fragment_breakable <= 1'b0;
      fragment_add       <= 2'd0;
      fragment_octets    <= '0;
      fragment_cont      <= 1'b0;
      frame_count        <= 2'd0;
      frame_open         <= 1'b0;
      frame_preempted    <= 1'b0;
      header_cont        <= 1'b0;
      frame_x            <= 2'd0;
      frag_next          <= 2'd0;
      frame_len          <= '0;
      frame_octets       <= '0;
      last_full          <= 1'b0;
    end else begin
      if (merge_pre_pop && pre_first && !pre_len_err) frame_len <= pre_len;

      if (merge_cnt_abandoned) begin
        frame_open      <= 1'b0;
        frame_preempted <= 1'b0;
      end

      if (is_hdr0) begin
        packet      <= P_HDR;
        header_cont <= frame_preempted;
      end

      // Only link loss ends an mPacket in place of W1, and only a fragment's.
      // Without a preempted frame at its W0 it was an SMD-S, whose count has
      // advanced. The abandon pulse clears the preempted flag one step early
      // at the lower rates, so the flag is taken at W0.
      if (packet == P_HDR && is_end && !header_cont) frame_count <= frame_count + 2'd1;

      if (is_hdr1) begin
        packet             <= P_BODY;
        fragment           <= is_s_header || is_c_header;
        fragment_cont      <= is_c_header;
        fragment_breakable <= p_active_step2;
        fragment_add       <= add_step2;
        fragment_octets    <= '0;
        if (is_s_header) begin
          frame_count     <= frame_count + 2'd1;
          frame_x         <= hdr_s[1:0];
          frag_next       <= 2'd0;
          frame_open      <= 1'b1;
          frame_preempted <= 1'b0;
          frame_octets    <= '0;
        end
        if (is_c_header) frag_next <= frag_next + 2'd1;
      end

      if (is_data) begin
        fragment_octets <= fragment_octets + 16'(merge_bytes_t1);
        if (fragment) frame_octets <= octets_with_word;
        if (merge_last_t1) begin
          packet    <= P_TRAILER;
          last_full <= merge_bytes_t1 == 3'd4;
          if (fragment) begin
            frame_preempted <= merge_end_t1 == END_MCRC;
            frame_open      <= merge_end_t1 == END_MCRC;
          end
        end
      end

      if (is_end) begin
        packet <= (merge_end_t1 != END_ERROR && last_full) ? P_TERM : P_OUT;
        if (fragment && merge_end_t1 == END_ERROR) begin
          frame_open      <= 1'b0;
          frame_preempted <= 1'b0;
        end
      end

      if (is_term) packet <= P_OUT;
    end
  end

  // Gap after each terminate, with the deficit idle count kept here again
  logic [1:0] last_lane;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_lane <= 2'd0;
    else if (is_data && merge_last_t1) last_lane <= merge_bytes_t1[1:0];
  end

  logic [1:0] deficit;
  logic [1:0] gap_need;
  logic [1:0] idle_count;
  logic [1:0] lane;
  logic terminate;
  logic gap_done;
  logic express_due;

  always_comb begin
    terminate = 1'b0;
    lane = 2'd0;
    if (is_term) begin
      terminate = 1'b1;
    end else if (is_end && merge_end_t1 == END_ERROR) begin
      terminate = 1'b1;
      lane = 2'd1;
    end else if (is_end && !last_full) begin
      terminate = 1'b1;
      lane = last_lane;
    end
  end


  assign gap_done = is_idle && packet == P_OUT && idle_count + 2'd1 >= gap_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit     <= 2'd0;
      gap_need    <= 2'd0;
      idle_count  <= 2'd0;
      express_due <= 1'b0;
    end else if (step) begin
      if (terminate) begin
        gap_need   <= (3'(deficit) + 3'(lane) > 3'd3) ? 2'd3 : 2'd2;
        deficit    <= deficit + lane;
        idle_count <= 2'd0;
      end else if (is_idle && idle_count != 2'd3) begin
        idle_count <= idle_count + 2'd1;
      end
      express_due <= gap_done && cfg_tx_en && exp_offer && exp_valid && exp_first && !exp_len_err;
    end
  end

  a_gap_kept :
  assert property (@(posedge clk) disable iff (!rst_n) is_hdr0 |-> idle_count >= gap_need);

  a_express_starts :
  assert property (@(posedge clk) disable iff (!rst_n) step && express_due |-> is_hdr0);

  // Commands only change on steps, and never carry unknowns
  a_command_on_step :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(
      {
        merge_kind_t1,
        merge_data_t1,
        merge_bytes_t1,
        merge_last_t1,
        merge_end_t1,
        merge_crc_pre_t1,
        merge_crc_init_t1
      }
  ));

  a_command_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {merge_kind_t1, merge_bytes_t1, merge_last_t1, merge_end_t1}
  ));

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) merge_kind_t1 <= CMD_TERM);

  // Buffer and verify strobes
  a_exp_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) merge_exp_pop |-> step && exp_valid);

  a_pre_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) merge_pre_pop |-> step && pre_valid);

  a_flush_on_step :
  assert property (@(posedge clk) disable iff (!rst_n) merge_exp_flush || merge_pre_flush |-> step);

  a_verify_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_verify_start |-> step && vfy_verify_req && !gcl_hold && !merge_respond_start);

  a_respond_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_respond_start |-> step && vfy_respond_req && !gcl_hold);

  // mPacket grammar
  a_idle_outside :
  assert property (@(posedge clk) disable iff (!rst_n) is_idle |-> packet == P_OUT);

  a_hdr0_outside :
  assert property (@(posedge clk) disable iff (!rst_n) is_hdr0 |-> packet == P_OUT);

  a_hdr1_after_hdr0 :
  assert property (@(posedge clk) disable iff (!rst_n) is_hdr1 |-> packet == P_HDR);

  a_data_in_body :
  assert property (@(posedge clk) disable iff (!rst_n) is_data |-> packet == P_BODY);

  a_end_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_end |-> packet == P_TRAILER || (merge_end_t1 == END_ERROR && packet != P_OUT &&
      packet != P_TERM));

  a_term_after_full :
  assert property (@(posedge clk) disable iff (!rst_n) is_term |-> packet == P_TERM);

  a_header_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && packet == P_HDR |-> is_hdr1 || (is_end && merge_end_t1 == END_ERROR));

  a_term_follows :
  assert property (@(posedge clk) disable iff (!rst_n) step && packet == P_TERM |-> is_term);

  a_trailer_follows :
  assert property (@(posedge clk) disable iff (!rst_n) step && packet == P_TRAILER |-> is_end);

  a_word_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data |-> merge_bytes_t1 != 3'd0 && merge_bytes_t1 <= 3'd4 &&
      (merge_last_t1 || merge_bytes_t1 == 3'd4));

  // SMD and frag-count sequences
  a_smd_s_count :
  assert property (@(posedge clk) disable iff (!rst_n) is_s_header |-> hdr_s[1:0] == frame_count);

  a_smd_s_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) is_s_header |-> !frame_preempted);

  a_smd_c_preempted :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_c_header |-> frame_open && frame_preempted);

  a_smd_c_frame :
  assert property (@(posedge clk) disable iff (!rst_n) is_c_header |-> hdr_c[1:0] == frame_x);

  a_smd_c_frag :
  assert property (@(posedge clk) disable iff (!rst_n) is_c_header |-> hdr_frag[1:0] == frag_next);

  // Hold bars new preemptable frames and continuations
  a_no_fragment_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) is_s_header || is_c_header |-> !hold_step2);

  a_no_whole_frame_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_pre_pop && pre_first && !pre_len_err && !frame_open |-> !hold_step2);

  // Break rule
  a_break_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data && fragment && merge_last_t1 && merge_end_t1 == END_MCRC |-> break_allowed);

  a_no_break_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data && break_allowed |-> merge_last_t1 && merge_end_t1 == END_MCRC);

  a_fragment_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data && fragment && merge_last_t1 && merge_end_t1 == END_MCRC |->
      fragment_octets + 16'(merge_bytes_t1) >= fragment_min &&
      merge_bytes_t1 == 3'd4);

  a_final_fragment_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data && fragment_cont && merge_last_t1 && merge_end_t1 != END_MCRC |->
      fragment_octets + 16'(merge_bytes_t1) >= 16'(MIN_FRAG_OCTETS));

  // A frame started with SMD-S ends normally only once all of its padded
  // length has gone out, across all its fragments
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data && fragment && merge_last_t1 && (merge_end_t1 == END_FCS || merge_end_t1 == END_ABORT)
      |-> octets_with_word == padded_len);

  // While a frame started with SMD-S is being sent, the octets still due in
  // merge and those sent add up to its length. The word in t1 is counted here
  // already, since merge has decided it.
  localparam logic [2:0] STATE_DATA = 3'd2;

  a_rest_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_state == STATE_DATA && merge_kind_t1 == CMD_DATA && fragment && !merge_in_pad |->
      16'(merge_rest) + octets_with_word == 16'(frame_len));

  // Words popped from a buffer head, in the order popped
  function automatic logic [31:0] head_word(input logic [31:0] data, input logic [2:0] bytes,
                                            input logic last);
    if (!last) return data;
    case (bytes)
      3'd1: return {24'd0, data[7:0]};
      3'd2: return {16'd0, data[15:0]};
      3'd3: return {8'd0, data[23:0]};
      default: return data;
    endcase
  endfunction

  logic popped;
  logic [31:0] popped_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped      <= 1'b0;
      popped_word <= '0;
    end else if (step) begin
      popped <= (merge_pre_pop && pre_valid && !pre_len_err) ||
          (merge_exp_pop && exp_valid && !exp_len_err);
      popped_word <= merge_pre_pop ? head_word(
          pre_data, pre_bytes, pre_last
      ) : head_word(
          exp_data, exp_bytes, exp_last
      );
    end
  end

  a_popped_word_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && popped |-> is_data && merge_data_t1 == popped_word);

  a_data_from_pop :
  assert property (@(posedge clk) disable iff (!rst_n) is_data && !popped |-> merge_data_t1 == '0);

  // Express delay bound, in decision steps from the first offer to the pop of
  // the first beat, which comes two steps after W0. It applies when TX_EN stays
  // set and the mPacket on the line at the offer is not an express frame, not
  // an SMD-E preemptable frame and not a fragment started without p_active.
  localparam int DELAY_BASE_STEPS = 35;
  localparam int DELAY_ADD_STEPS = 16;
  localparam int FIRST_POP_STEPS = 2;
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] FMT_START = 3'd2;
  localparam logic [2:0] FMT_CONT = 3'd3;
  localparam logic [2:0] FMT_VERIFY = 3'd4;
  localparam logic [2:0] FMT_RESPOND = 3'd5;

  logic [1:0] packet_add;
  logic express_waiting;
  logic express_qualified;
  int express_steps;
  int express_bound;
  logic express_offered;
  logic on_line_ok;
  logic [1:0] on_line_add;

  assign express_offered = exp_offer && exp_valid && exp_first && !exp_len_err;
  assign on_line_ok = merge_state == STATE_IDLE || merge_fmt == FMT_VERIFY ||
      merge_fmt == FMT_RESPOND || ((merge_fmt == FMT_START || merge_fmt == FMT_CONT) &&
      merge_breakable);
  assign on_line_add = is_hdr0 ? add_step1 : packet_add;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_add        <= 2'd0;
      express_waiting   <= 1'b0;
      express_qualified <= 1'b0;
      express_steps     <= 0;
      express_bound     <= 0;
    end else if (step) begin
      if (is_hdr0) packet_add <= add_step1;
      if (express_waiting) begin
        if (merge_exp_pop || merge_exp_flush) express_waiting <= 1'b0;
        express_steps <= express_steps + 1;
        if (!cfg_tx_en) express_qualified <= 1'b0;
      end else if (express_offered) begin
        express_waiting <= 1'b1;
        express_qualified <= cfg_tx_en && on_line_ok;
        express_steps <= 1;
        express_bound <= DELAY_BASE_STEPS + DELAY_ADD_STEPS * int'(on_line_add) + FIRST_POP_STEPS;
      end
    end
  end

  a_express_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && express_waiting && express_qualified |-> express_steps <= express_bound);

  // Only fragments use the preemptable run, and only SMD-S starts it
  a_crc_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_data |-> merge_crc_pre_t1 == fragment && !(merge_crc_init_t1 && fragment_cont));

endmodule

bind mms_merge mms_merge_checker u_merge_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .step               (step),
    .cfg_tx_en          (cfg_tx_en),
    .cfg_add_frag       (cfg_add_frag),
    .vfy_p_active       (vfy_p_active),
    .vfy_verify_req     (vfy_verify_req),
    .vfy_respond_req    (vfy_respond_req),
    .gcl_hold           (gcl_hold),
    .exp_offer          (exp_offer),
    .exp_valid          (exp_valid),
    .exp_data           (exp_data),
    .exp_bytes          (exp_bytes),
    .exp_first          (exp_first),
    .exp_last           (exp_last),
    .exp_len_err        (exp_len_err),
    .pre_valid          (pre_valid),
    .pre_data           (pre_data),
    .pre_bytes          (pre_bytes),
    .pre_first          (pre_first),
    .pre_last           (pre_last),
    .pre_len_err        (pre_len_err),
    .pre_len            (pre_len),
    .merge_exp_pop      (merge_exp_pop),
    .merge_exp_flush    (merge_exp_flush),
    .merge_pre_pop      (merge_pre_pop),
    .merge_pre_flush    (merge_pre_flush),
    .merge_kind_t1      (merge_kind_t1),
    .merge_data_t1      (merge_data_t1),
    .merge_bytes_t1     (merge_bytes_t1),
    .merge_last_t1      (merge_last_t1),
    .merge_end_t1       (merge_end_t1),
    .merge_crc_pre_t1   (merge_crc_pre_t1),
    .merge_crc_init_t1  (merge_crc_init_t1),
    .merge_verify_start (merge_verify_start),
    .merge_respond_start(merge_respond_start),
    .merge_cnt_abandoned(merge_cnt_abandoned),
    .merge_state        (merge_state),
    .merge_fmt          (merge_fmt),
    .merge_breakable    (merge_breakable),
    .merge_rest         (merge_rest),
    .merge_in_pad       (merge_in_pad)
);
