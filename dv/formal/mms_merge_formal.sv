// Client stream of the merge harness: legal frames from free choices
module mms_merge_formal_client #(
    parameter logic CLASS_MARK = 1'b1,
    parameter bit   TAGGING    = 1'b1,
    parameter int   LONGEST    = 40
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tready,
    input  logic        valid_choice,
    input  logic [ 5:0] len_choice,
    input  logic        abort_choice,
    input  logic        tag_choice,
    input  logic [ 3:0] value_choice,
    output logic        tvalid,
    output logic [31:0] tdata,
    output logic [ 3:0] tkeep,
    output logic        tlast,
    output logic [15:0] tuser,
    output logic        beat_tagged,
    output logic [ 2:0] beat_bytes
);

  logic mid_q;
  logic [5:0] remain_q;
  logic tag_q;
  logic tag_used_q;

  // A beat not taken stays on the bus unchanged
  logic held_q;
  logic [31:0] held_data_q;
  logic [3:0] held_keep_q;
  logic held_last_q;
  logic [15:0] held_user_q;
  logic held_tag_q;

  // Fresh beat
  wire [5:0] due = mid_q ? remain_q : len_choice;
  wire fresh_last = due <= 6'd4;
  wire [2:0] fresh_bytes = fresh_last ? due[2:0] : 3'd4;
  wire [3:0] fresh_keep = (fresh_bytes == 3'd4) ? 4'hF : (fresh_bytes == 3'd3) ? 4'h7 :
      (fresh_bytes == 3'd2) ? 4'h3 : 4'h1;
  wire fresh_tag = TAGGING && (mid_q ? tag_q : tag_choice && !tag_used_q);

  logic [31:0] fresh_data;
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      fresh_data[8*lane+:8] = fresh_keep[lane] ?
          {CLASS_MARK, fresh_tag, 5'd0, value_choice[lane]} : 8'd0;
    end
  end

  wire [15:0] fresh_user = {fresh_last && abort_choice, 1'b0, mid_q ? 14'd0 : {8'd0, len_choice}};

  assign tvalid = held_q || valid_choice;
  assign tdata = held_q ? held_data_q : fresh_data;
  assign tkeep = held_q ? held_keep_q : fresh_keep;
  assign tlast = held_q ? held_last_q : fresh_last;
  assign tuser = held_q ? held_user_q : fresh_user;
  assign beat_tagged = held_q ? held_tag_q : fresh_tag;
  assign beat_bytes = (tkeep == 4'hF) ? 3'd4 : (tkeep == 4'h7) ? 3'd3 : (tkeep == 4'h3) ? 3'd2 :
      3'd1;

  // Frame lengths of 1 to the longest octet count given
  always_comb begin
    if (rst_n && !held_q && !mid_q) assume (len_choice != 6'd0 && len_choice <= LONGEST);
  end

  wire taken = tvalid && tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q       <= 1'b0;
      remain_q    <= 6'd0;
      tag_q       <= 1'b0;
      tag_used_q  <= 1'b0;
      held_q      <= 1'b0;
      held_data_q <= 32'd0;
      held_keep_q <= 4'd0;
      held_last_q <= 1'b0;
      held_user_q <= 16'd0;
      held_tag_q  <= 1'b0;
    end else begin
      held_q      <= tvalid && !tready;
      held_data_q <= tdata;
      held_keep_q <= tkeep;
      held_last_q <= tlast;
      held_user_q <= tuser;
      held_tag_q  <= beat_tagged;
      if (taken) begin
        mid_q <= !tlast;
        remain_q <= (mid_q ? remain_q : tuser[5:0]) - 6'd4;
        tag_q <= beat_tagged;
        if (beat_tagged) tag_used_q <= 1'b1;
      end
    end
  end

endmodule

// Formal harness of mms_merge with its two input buffers
module mms_merge_formal (
    input logic       clk,
    input logic       step_choice,
    input logic       tx_en_choice,
    input logic       link_choice,
    input logic       p_active_choice,
    input logic       verify_choice,
    input logic       respond_choice,
    input logic       hold_choice,
    input logic       exp_valid_choice,
    input logic [5:0] exp_len_choice,
    input logic       exp_abort_choice,
    input logic       pre_valid_choice,
    input logic [5:0] pre_len_choice,
    input logic       pre_abort_choice,
    input logic       tag_choice,
    input logic [3:0] value_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Break rule and padding as scaled in the build copy of mms_merge
  localparam integer MIN_FRAG_OCTETS = 12;
  localparam integer ADD_FRAG_OCTETS = 16;
  localparam integer TAIL_OCTETS = 12;
  localparam integer PAD_OCTETS = 12;

  // Express wait, decision steps after the offer, and one more to t1
  localparam integer DELAY_BASE = 11;
  localparam integer DELAY_PER_ADD = 4;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Constants chosen once per trace
  logic [1:0] add_frag_k;
  logic [4:0] exp_start_k;
  logic [4:0] pre_start_k;
  logic [5:0] track_index_k;
  always_ff @(posedge clk) begin
    add_frag_k <= add_frag_k;
    exp_start_k <= exp_start_k;
    pre_start_k <= pre_start_k;
    track_index_k <= track_index_k;
  end

  always_comb begin
    assume (exp_start_k <= 5'(TXQ_DEPTH));
    assume (pre_start_k <= 5'(TXQ_DEPTH));
  end

`ifdef EXPRESS_DELAY
  // 10 Gb/s with preemption active and a quiet verify process
  wire step = 1'b1;
  wire tx_en = 1'b1;
  wire link_up = 1'b1;
  wire p_active = 1'b1;
  wire verify_req = 1'b0;
  wire respond_req = 1'b0;
`else
`ifdef LINE_10G
  wire step = 1'b1;
`else
  wire step = step_choice;
`endif
  wire tx_en = tx_en_choice;
  wire link_up = link_choice;
  wire p_active = p_active_choice;
  wire verify_req = verify_choice;
  wire respond_req = respond_choice;
`endif
  wire hold = hold_choice;

  // Without express frames, hold alone breaks fragments
`ifdef NO_EXPRESS
  wire exp_client_valid = 1'b0;
`else
  wire exp_client_valid = exp_valid_choice;
`endif

  // Clients
  logic exp_tvalid, exp_tready, exp_tlast, pre_tvalid, pre_tready, pre_tlast;
  logic [31:0] exp_tdata, pre_tdata;
  logic [3:0] exp_tkeep, pre_tkeep;
  logic [15:0] exp_tuser, pre_tuser;
  logic exp_beat_tagged, pre_beat_tagged;
  logic [2:0] exp_beat_bytes, pre_beat_bytes;

  mms_merge_formal_client #(
      .CLASS_MARK(1'b0),
      .TAGGING   (1'b0),
      .LONGEST   (8)
  ) u_exp_client (
      .clk         (clk),
      .rst_n       (rst_n),
      .tready      (exp_tready),
      .valid_choice(exp_client_valid),
      .len_choice  (exp_len_choice),
      .abort_choice(exp_abort_choice),
      .tag_choice  (1'b0),
      .value_choice(4'd0),
      .tvalid      (exp_tvalid),
      .tdata       (exp_tdata),
      .tkeep       (exp_tkeep),
      .tlast       (exp_tlast),
      .tuser       (exp_tuser),
      .beat_tagged (exp_beat_tagged),
      .beat_bytes  (exp_beat_bytes)
  );

  mms_merge_formal_client #(
      .CLASS_MARK(1'b1),
      .TAGGING   (1'b1),
      .LONGEST   (40)
  ) u_pre_client (
      .clk         (clk),
      .rst_n       (rst_n),
      .tready      (pre_tready),
      .valid_choice(pre_valid_choice),
      .len_choice  (pre_len_choice),
      .abort_choice(pre_abort_choice),
      .tag_choice  (tag_choice),
      .value_choice(value_choice),
      .tvalid      (pre_tvalid),
      .tdata       (pre_tdata),
      .tkeep       (pre_tkeep),
      .tlast       (pre_tlast),
      .tuser       (pre_tuser),
      .beat_tagged (pre_beat_tagged),
      .beat_bytes  (pre_beat_bytes)
  );

  // Buffers and merge
  logic exp_offer, exp_valid, exp_first, exp_last, exp_abort, exp_len_err;
  logic pre_offer, pre_valid, pre_first, pre_last, pre_abort, pre_len_err;
  logic [31:0] exp_data, pre_data;
  logic [2:0] exp_bytes, pre_bytes;
  logic [13:0] exp_len, pre_len;
  logic exp_pop, exp_flush, pre_pop, pre_flush;

  mms_txq u_exp_q (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_tvalid       (exp_tvalid),
      .s_tready       (exp_tready),
      .s_tdata        (exp_tdata),
      .s_tkeep        (exp_tkeep),
      .s_tlast        (exp_tlast),
      .s_tuser        (exp_tuser),
      .cfg_start_words(exp_start_k),
      .txq_offer      (exp_offer),
      .txq_valid      (exp_valid),
      .txq_data       (exp_data),
      .txq_bytes      (exp_bytes),
      .txq_first      (exp_first),
      .txq_last       (exp_last),
      .txq_abort      (exp_abort),
      .txq_len_err    (exp_len_err),
      .txq_len        (exp_len),
      .merge_pop      (exp_pop),
      .merge_flush    (exp_flush)
  );

  mms_txq u_pre_q (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_tvalid       (pre_tvalid),
      .s_tready       (pre_tready),
      .s_tdata        (pre_tdata),
      .s_tkeep        (pre_tkeep),
      .s_tlast        (pre_tlast),
      .s_tuser        (pre_tuser),
      .cfg_start_words(pre_start_k),
      .txq_offer      (pre_offer),
      .txq_valid      (pre_valid),
      .txq_data       (pre_data),
      .txq_bytes      (pre_bytes),
      .txq_first      (pre_first),
      .txq_last       (pre_last),
      .txq_abort      (pre_abort),
      .txq_len_err    (pre_len_err),
      .txq_len        (pre_len),
      .merge_pop      (pre_pop),
      .merge_flush    (pre_flush)
  );

  logic [2:0] kind_t1;
  logic [31:0] data_t1;
  logic [2:0] bytes_t1;
  logic last_t1;
  logic [1:0] end_t1;
  logic crc_pre_t1, crc_init_t1;

  /* verilator lint_off PINCONNECTEMPTY */
  mms_merge u_merge (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .step                   (step),
      .cfg_tx_en              (tx_en),
      .cfg_add_frag           (add_frag_k),
      .link_up                (link_up),
      .vfy_p_active           (p_active),
      .vfy_verify_req         (verify_req),
      .vfy_respond_req        (respond_req),
      .gcl_hold               (hold),
      .exp_offer              (exp_offer),
      .exp_valid              (exp_valid),
      .exp_data               (exp_data),
      .exp_bytes              (exp_bytes),
      .exp_first              (exp_first),
      .exp_last               (exp_last),
      .exp_abort              (exp_abort),
      .exp_len_err            (exp_len_err),
      .exp_len                (exp_len),
      .merge_exp_pop          (exp_pop),
      .merge_exp_flush        (exp_flush),
      .pre_offer              (pre_offer),
      .pre_valid              (pre_valid),
      .pre_data               (pre_data),
      .pre_bytes              (pre_bytes),
      .pre_first              (pre_first),
      .pre_last               (pre_last),
      .pre_abort              (pre_abort),
      .pre_len_err            (pre_len_err),
      .pre_len                (pre_len),
      .merge_pre_pop          (pre_pop),
      .merge_pre_flush        (pre_flush),
      .merge_kind_t1          (kind_t1),
      .merge_data_t1          (data_t1),
      .merge_bytes_t1         (bytes_t1),
      .merge_last_t1          (last_t1),
      .merge_end_t1           (end_t1),
      .merge_crc_pre_t1       (crc_pre_t1),
      .merge_crc_init_t1      (crc_init_t1),
      .merge_verify_start     (),
      .merge_respond_start    (),
      .merge_cnt_exp_frame    (),
      .merge_cnt_pre_whole    (),
      .merge_cnt_pre_preempted(),
      .merge_cnt_frag         (),
      .merge_cnt_verify       (),
      .merge_cnt_respond      (),
      .merge_cnt_underrun     (),
      .merge_cnt_len_err      (),
      .merge_cnt_abort        (),
      .merge_cnt_abandoned    (),
      .merge_hold_advance     (),
      .merge_release_advance  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Command stream
  wire is_hdr0 = step && kind_t1 == CMD_HDR0;
  wire is_hdr1 = step && kind_t1 == CMD_HDR1;
  wire is_data = step && kind_t1 == CMD_DATA;
  wire is_s_header = is_hdr1 && data_t1[23:0] == {3{C99_PREAMBLE}} &&
      (data_t1[31:24] == C99_SMD_S0 || data_t1[31:24] == C99_SMD_S1 ||
       data_t1[31:24] == C99_SMD_S2 || data_t1[31:24] == C99_SMD_S3);
  wire is_c_header = is_hdr1 && data_t1[15:0] == {2{C99_PREAMBLE}} &&
      (data_t1[23:16] == C99_SMD_C0 || data_t1[23:16] == C99_SMD_C1 ||
       data_t1[23:16] == C99_SMD_C2 || data_t1[23:16] == C99_SMD_C3);

  // ------------------------------------------------------------------
  // Tagged octet, input side
  // ------------------------------------------------------------------

  logic [6:0] in_count_q;
  logic [5:0] tag_len_q;
  logic t_seen_q;
  logic t_value_q;

  wire pre_taken = pre_tvalid && pre_tready;
  wire tag_beat = pre_taken && pre_beat_tagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q <= 7'd0;
      tag_len_q  <= 6'd0;
      t_seen_q   <= 1'b0;
      t_value_q  <= 1'b0;
    end else if (tag_beat) begin
      if (in_count_q == 7'd0) tag_len_q <= pre_tuser[5:0];
      in_count_q <= in_count_q + 7'(pre_beat_bytes);
      for (int lane = 0; lane < 4; lane++) begin
        if (lane < pre_beat_bytes && in_count_q + 7'(lane) == {1'b0, track_index_k}) begin
          t_seen_q  <= 1'b1;
          t_value_q <= pre_tdata[8*lane];
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Tagged octet, command side
  // ------------------------------------------------------------------

  logic [3:0] out_tagged;
  logic [2:0] out_tagged_count;
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      out_tagged[lane] = data_t1[8*lane+7] && data_t1[8*lane+6];
    end
    out_tagged_count = 3'(out_tagged[0]) + 3'(out_tagged[1]) + 3'(out_tagged[2]) +
        3'(out_tagged[3]);
  end

  wire out_word = is_data && out_tagged != 4'd0;
  logic [6:0] out_count_q;
  logic out_done_q;
  logic packet_tagged_q;

  // The tagged octets of a word are a run from lane 0
  wire out_prefix = out_tagged == 4'h1 || out_tagged == 4'h3 || out_tagged == 4'h7 ||
      out_tagged == 4'hF;

  logic out_value_ok;
  always_comb begin
    out_value_ok = 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      if (out_tagged[lane] && out_count_q + 7'(lane) == {1'b0, track_index_k}) begin
        out_value_ok = t_seen_q && data_t1[8*lane] == t_value_q;
      end
    end
  end

  // A normal end of the tagged frame: its last data word with FCS or abort
  wire out_frame_end = is_data && last_t1 && (end_t1 == END_FCS || end_t1 == END_ABORT) &&
      (packet_tagged_q || out_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q     <= 7'd0;
      out_done_q      <= 1'b0;
      packet_tagged_q <= 1'b0;
    end else begin
      if (is_hdr0) packet_tagged_q <= 1'b0;
      if (out_word) begin
        out_count_q     <= out_count_q + 7'(out_tagged_count);
        packet_tagged_q <= 1'b1;
      end
      if (out_frame_end) out_done_q <= 1'b1;
    end
  end

  wire p_order = !out_word || (out_prefix && out_value_ok && !out_done_q &&
                               out_count_q + 7'(out_tagged_count) <= in_count_q);
  wire p_once = !out_frame_end ||
      (out_count_q + 7'(out_tagged_count) == {1'b0, tag_len_q} && in_count_q == {1'b0, tag_len_q});

  // ------------------------------------------------------------------
  // Fragment sizes
  // ------------------------------------------------------------------

  logic fragment_q;
  logic [6:0] fragment_octets_q;
  logic [6:0] frame_octets_q;
  logic [5:0] frame_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fragment_q        <= 1'b0;
      fragment_octets_q <= 7'd0;
      frame_octets_q    <= 7'd0;
      frame_len_q       <= 6'd0;
    end else begin
      if (pre_pop && pre_first && !pre_len_err) frame_len_q <= pre_len[5:0];
      if (is_hdr1) begin
        fragment_q        <= is_s_header || is_c_header;
        fragment_octets_q <= 7'd0;
        if (is_s_header) frame_octets_q <= 7'd0;
      end
      if (is_data) begin
        fragment_octets_q <= fragment_octets_q + 7'(bytes_t1);
        if (fragment_q) frame_octets_q <= frame_octets_q + 7'(bytes_t1);
      end
    end
  end

  wire [6:0] padded_len = (frame_len_q < 6'(PAD_OCTETS)) ? 7'(PAD_OCTETS) : {1'b0, frame_len_q};
  wire [6:0] fragment_min = 7'(MIN_FRAG_OCTETS) + 7'(ADD_FRAG_OCTETS) * 7'(add_frag_k);
  wire is_break = is_data && fragment_q && last_t1 && end_t1 == END_MCRC;
  wire p_fragment_min = !is_break || fragment_octets_q + 7'(bytes_t1) >= fragment_min;
  wire p_tail_min = !is_break || frame_octets_q + 7'(bytes_t1) + 7'(TAIL_OCTETS) <= padded_len;

  // ------------------------------------------------------------------
  // Express delay
  // ------------------------------------------------------------------

  localparam [1:0] X_IDLE = 2'd0;
  localparam [1:0] X_WAIT = 2'd1;
  localparam [1:0] X_SENT = 2'd2;

  logic [1:0] x_state_q;
  logic [6:0] x_wait_q;

  // An express W0 decided in the previous step is in t1 now
  wire express_w0 = is_hdr0 && u_merge.merge_fmt == 3'd0;
  wire exp_offered = exp_offer && exp_valid && exp_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_state_q <= X_IDLE;
      x_wait_q  <= 7'd0;
    end else begin
      case (x_state_q)
        X_IDLE: begin
          if (exp_offered) begin
            x_state_q <= X_WAIT;
            x_wait_q  <= 7'd1;
          end
        end
        X_WAIT: begin
          if (express_w0) x_state_q <= X_SENT;
          else if (x_wait_q != 7'h7F) x_wait_q <= x_wait_q + 7'd1;
        end
        default: begin
          if ((exp_pop && exp_first) || exp_flush) x_state_q <= X_IDLE;
        end
      endcase
    end
  end

  wire [6:0] delay_bound = 7'(DELAY_BASE + 1) + 7'(DELAY_PER_ADD) * 7'(add_frag_k);
  wire p_express_delay = x_state_q != X_WAIT || x_wait_q <= delay_bound;

  // ------------------------------------------------------------------
  // Checks, one property per job
  // ------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_ORDER
      a_order : assert property (p_order);
`endif
`ifdef CHECK_ONCE
      a_once : assert property (p_once);
`endif
`ifdef CHECK_FRAGMENT
      a_fragment_min : assert property (p_fragment_min);
      a_tail_min : assert property (p_tail_min);
`endif
`ifdef CHECK_DELAY
      a_express_delay : assert property (p_express_delay);
`endif
    end
  end

endmodule
