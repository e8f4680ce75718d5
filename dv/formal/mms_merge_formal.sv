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

// Invariants of one input buffer and its client: the stored beats form legal
// frames that continue into the beat the client is sending
module mms_merge_formal_queue #(
    parameter int   LONGEST    = 40,
    parameter logic CLASS_MARK = 1'b1,
    parameter bit   TAGGING    = 1'b1
) (
    input  logic [ 5:0] wr_ptr,
    input  logic [ 5:0] rd_ptr,
    input  logic [ 5:0] ends_wr,
    input  logic [ 5:0] ends_rd,
    input  logic        tready,
    input  logic        head_valid,
    input  logic [52:0] head,
    input  logic        drop,
    input  logic        queue_mid,
    input  logic [13:0] queue_remain,
    input  logic [52:0] entries      [4],
    input  logic [ 5:0] ends         [4],
    input  logic [ 5:0] remains      [4],
    input  logic        client_mid,
    input  logic [ 5:0] client_remain,
    input  logic        held,
    input  logic [15:0] held_user,
    input  logic        held_last,
    input  logic [ 3:0] held_keep,
    input  logic        offer,
    input  logic [ 4:0] start_words,
    input  logic [31:0] held_data,
    input  logic        held_tag,
    input  logic        client_tag,
    input  logic        tag_used,
    // tagged frame: octets taken, length, recorded octet, next octet out
    input  logic [ 6:0] in_count,
    input  logic [ 5:0] tag_len,
    input  logic [ 5:0] track_index,
    input  logic        seen,
    input  logic        value,
    input  logic [ 6:0] out_next,
    input  logic        out_done,
    output logic        lemma_client,
    output logic        lemma_tag,
    output logic        lemma_data,
    output logic        lemma_level,
    output logic        lemma_entries,
    output logic        lemma_ends,
    output logic [ 5:0] level,
    output logic [52:0] head_entry,
    output logic [ 5:0] head_remain
);

  // Entry fields
  localparam int BYTES = 32;
  localparam int LEN_ERR = 35;
  localparam int LAST = 37;
  localparam int FIRST = 38;
  localparam int LEN = 39;
  localparam int TAG = 6;

  function automatic logic [3:0] keep_of(input logic [5:0] due);
    if (due >= 6'd4) keep_of = 4'hF;
    else if (due == 6'd3) keep_of = 4'h7;
    else if (due == 6'd2) keep_of = 4'h3;
    else keep_of = 4'h1;
  endfunction

  wire [5:0] held_due = client_mid ? client_remain : held_user[5:0];
  wire [5:0] ends_count = ends_wr - ends_rd;

  assign level = wr_ptr - rd_ptr;
  assign head_entry = entries[rd_ptr[1:0]];
  assign head_remain = remains[rd_ptr[1:0]];

  // Client and the beat it holds on the bus
  assign lemma_client = (!client_mid ||
                         (client_remain != 6'd0 && client_remain <= 6'(LONGEST - 4))) &&
      (!held || ((client_mid ? held_user[13:0] == 14'd0 :
                               (held_user[13:0] != 14'd0 && held_user[13:0] <= 14'(LONGEST))) &&
                 !held_user[14] && held_last == (held_due <= 6'd4) &&
                 held_keep == keep_of(
      held_due
  ) && (!held_user[15] || held_last)));

  // Pointers, head register, offer and write side
  assign lemma_level = (!offer || (head_valid && head[FIRST] &&
                                   (ends_count != 6'd0 || level >= {1'b0, start_words}))) &&
      level <= 6'd4 && ends_count <= level && (!tready || level != 6'd4) &&
      (!head_valid || (level != 6'd0 && head == head_entry)) && queue_mid == client_mid &&
      (!drop || (client_mid && level == 6'd0 && !head_valid)) &&
      (!client_mid || drop || queue_remain == {8'd0, client_remain});

  // Octets of a beat: class mark, tag bit and a free bit 0, zero past the keep
  function automatic logic lanes_ok(input logic [31:0] data, input logic [2:0] bytes,
                                    input logic tag_bit);
    lanes_ok = 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      if (3'(lane) < bytes) begin
        if (data[8*lane+7] != CLASS_MARK || data[8*lane+6] != tag_bit ||
            data[8*lane+1+:5] != 5'd0 || (!TAGGING && data[8*lane]))
          lanes_ok = 1'b0;
      end else if (data[8*lane+:8] != 8'd0) begin
        lanes_ok = 1'b0;
      end
    end
  endfunction

  // A stored beat of the tagged frame, from its position on
  function automatic logic tagged_ok(input logic [31:0] data, input logic [2:0] bytes,
                                     input logic [5:0] remain, input logic first);
    logic [6:0] position;
    position = 7'(tag_len) - 7'(remain);
    tagged_ok = TAGGING && remain <= tag_len && position + 7'(bytes) <= in_count && !out_done &&
        (!first || (remain == tag_len && out_next == 7'd0));
    for (int lane = 0; lane < 4; lane++) begin
      if (3'(lane) < bytes && position + 7'(lane) == {1'b0, track_index} &&
          !(seen && data[8*lane] == value))
        tagged_ok = 1'b0;
    end
  endfunction

  wire [2:0] held_bytes = (held_keep == 4'hF) ? 3'd4 : (held_keep == 4'h7) ? 3'd3 :
      (held_keep == 4'h3) ? 3'd2 : 3'd1;

  // Tagged frame on the client side
  assign lemma_tag = (TAGGING || (!client_tag && !tag_used && !held_tag)) &&
      tag_used == (in_count != 7'd0) && (!(client_mid && client_tag) || tag_used) &&
      in_count <= 7'(tag_len) &&
      (!tag_used || (tag_len != 6'd0 && tag_len <= 6'(LONGEST))) &&
      (client_mid && client_tag ? in_count + 7'(client_remain) == 7'(tag_len) :
                                  (!tag_used || in_count == 7'(tag_len))) &&
      seen == (in_count > {1'b0, track_index}) &&
      (!held || ((client_mid ? held_tag == client_tag : (!held_tag || !tag_used)) &&
                 lanes_ok(
      held_data, held_bytes, held_tag
  )));

  // Stored entries, from the head on
  always_comb begin
    logic [52:0] entry, next_entry;
    logic [5:0] remain, next_remain;
    logic [1:0] addr;
    logic [5:0] ends_seen;
    logic tag_before;
    lemma_entries = 1'b1;
    lemma_ends = 1'b1;
    lemma_data = 1'b1;
    tag_before = 1'b0;
    ends_seen = '0;
    for (int k = 0; k < 4; k++) begin
      addr = rd_ptr[1:0] + 2'(k);
      entry = entries[addr];
      next_entry = entries[addr+2'd1];
      remain = remains[addr];
      next_remain = remains[addr+2'd1];
      if (6'(k) < level) begin
        if (entry[LEN_ERR] || remain == 6'd0 || remain > 6'(LONGEST) ||
            entry[LAST] != (remain <= 6'd4) ||
            entry[BYTES+:3] != (entry[LAST] ? remain[2:0] : 3'd4) ||
            (entry[FIRST] && entry[LEN+:14] != {8'd0, remain}))
          lemma_entries = 1'b0;
        if (!lanes_ok(
                entry[31:0], entry[BYTES+:3], entry[TAG]
            ) || (entry[TAG] && !tagged_ok(
                entry[31:0], entry[BYTES+:3], remain, entry[FIRST]
            )) || (entry[TAG] && entry[FIRST] && tag_before))
          lemma_data = 1'b0;
        if (entry[TAG]) tag_before = 1'b1;
        if (6'(k + 1) < level && !next_entry[FIRST] && next_entry[TAG] != entry[TAG])
          lemma_data = 1'b0;
        if (6'(k + 1) == level && !entry[LAST] && client_tag != entry[TAG]) lemma_data = 1'b0;
        if (6'(k + 1) < level) begin
          if (next_entry[FIRST] != entry[LAST] || (!entry[LAST] && next_remain != remain - 6'd4))
            lemma_entries = 1'b0;
        end else if (entry[LAST] ? client_mid : !(client_mid && client_remain == remain - 6'd4)) begin
          lemma_entries = 1'b0;
        end
        if (entry[LAST]) begin
          if (ends_seen >= ends_count || ends[ends_rd[1:0]+ends_seen[1:0]] != rd_ptr + 6'(k))
            lemma_ends = 1'b0;
          ends_seen = ends_seen + 6'd1;
        end
      end
    end
    if (ends_seen != ends_count) lemma_ends = 1'b0;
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
  wire step = step_choice;
  wire tx_en = tx_en_choice;
  wire link_up = link_choice;
  wire p_active = p_active_choice;
  wire verify_req = verify_choice;
  wire respond_req = respond_choice;
`endif
  wire hold = hold_choice;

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
      .valid_choice(exp_valid_choice),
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

`ifdef LEMMAS
  // ------------------------------------------------------------------
  // Strengthening lemmas
  // ------------------------------------------------------------------

  // Each k-induction job asserts these next to its property. They read the
  // registers of the buffers and of mms_merge by hierarchical name.

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HDR1 = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_VR = 3'd3;
  localparam [2:0] ST_END = 3'd4;
  localparam [2:0] ST_TERM = 3'd5;
  localparam [2:0] FMT_EXP = 3'd0;
  localparam [2:0] FMT_WHOLE = 3'd1;
  localparam [2:0] FMT_START = 3'd2;
  localparam [2:0] FMT_CONT = 3'd3;
  localparam [2:0] FMT_VERIFY = 3'd4;
  localparam [2:0] FMT_RESPOND = 3'd5;

  // Buffer entry fields: first flag, and the tag bit of lane 0
  localparam integer ENTRY_FIRST = 38;
  localparam integer ENTRY_TAG = 6;

  // Octets still due before each stored beat, kept beside each RAM
  logic [5:0] pre_remain_q[TXQ_DEPTH];
  logic [5:0] exp_remain_q[TXQ_DEPTH];
  always_ff @(posedge clk) begin
    if (u_pre_q.wr_store)
      pre_remain_q[u_pre_q.txq_wr_ptr_q[TXQ_ADDR_W-1:0]] <= u_pre_q.wr_remain[5:0];
    if (u_exp_q.wr_store)
      exp_remain_q[u_exp_q.txq_wr_ptr_q[TXQ_ADDR_W-1:0]] <= u_exp_q.wr_remain[5:0];
  end

  wire lemma_pre_client, lemma_pre_tag, lemma_pre_data, lemma_pre_level, lemma_pre_entries;
  wire lemma_pre_ends, lemma_exp_client, lemma_exp_tag, lemma_exp_data, lemma_exp_level;
  wire lemma_exp_entries, lemma_exp_ends;

  // Counts once the command in t1 has been counted, which the harness does
  // at the next step
  wire t1_hdr0 = kind_t1 == CMD_HDR0;
  wire t1_hdr1 = kind_t1 == CMD_HDR1;
  wire t1_data = kind_t1 == CMD_DATA;
  wire t1_s_header = t1_hdr1 && data_t1[23:0] == {3{C99_PREAMBLE}} &&
      (data_t1[31:24] == C99_SMD_S0 || data_t1[31:24] == C99_SMD_S1 ||
       data_t1[31:24] == C99_SMD_S2 || data_t1[31:24] == C99_SMD_S3);
  wire t1_c_header = t1_hdr1 && data_t1[15:0] == {2{C99_PREAMBLE}} &&
      (data_t1[23:16] == C99_SMD_C0 || data_t1[23:16] == C99_SMD_C1 ||
       data_t1[23:16] == C99_SMD_C2 || data_t1[23:16] == C99_SMD_C3);
  wire t1_out_word = t1_data && out_tagged != 4'd0;
  wire t1_frame_end = t1_data && last_t1 && (end_t1 == END_FCS || end_t1 == END_ABORT) &&
      (packet_tagged_q || t1_out_word);
  wire [6:0] count_out = t1_out_word ? out_count_q + 7'(out_tagged_count) : out_count_q;
  wire count_done = out_done_q || t1_frame_end;
  wire count_packet_tagged = t1_hdr0 ? 1'b0 : t1_out_word ? 1'b1 : packet_tagged_q;
  wire [TXQ_ENTRY_W-1:0] q_head_entry;
  wire [5:0] q_head_remain;
  wire [TXQ_LEVEL_W-1:0] q_level;
  wire c_mid = u_pre_client.mid_q;
  wire [5:0] c_remain = u_pre_client.remain_q;
  wire q_drop = u_pre_q.txq_drop_q;

  mms_merge_formal_queue #(
      .LONGEST(40)
  ) u_pre_lemmas (
      .wr_ptr       (u_pre_q.txq_wr_ptr_q),
      .rd_ptr       (u_pre_q.txq_rd_ptr_q),
      .ends_wr      (u_pre_q.txq_ends_wr_q),
      .ends_rd      (u_pre_q.txq_ends_rd_q),
      .tready       (u_pre_q.txq_tready_q),
      .head_valid   (u_pre_q.txq_head_valid_q),
      .head         (u_pre_q.txq_head_q),
      .drop         (u_pre_q.txq_drop_q),
      .queue_mid    (u_pre_q.txq_mid_q),
      .queue_remain (u_pre_q.txq_remain_q),
      .entries      (u_pre_q.u_ram.mem_q),
      .ends         (u_pre_q.u_ends_ram.mem_q),
      .remains      (pre_remain_q),
      .client_mid   (u_pre_client.mid_q),
      .client_remain(u_pre_client.remain_q),
      .held         (u_pre_client.held_q),
      .held_user    (u_pre_client.held_user_q),
      .held_last    (u_pre_client.held_last_q),
      .held_keep    (u_pre_client.held_keep_q),
      .offer        (u_pre_q.txq_offer_q),
      .start_words  (pre_start_k),
      .held_data    (u_pre_client.held_data_q),
      .held_tag     (u_pre_client.held_tag_q),
      .client_tag   (u_pre_client.tag_q),
      .tag_used     (u_pre_client.tag_used_q),
      .in_count     (in_count_q),
      .tag_len      (tag_len_q),
      .track_index  (track_index_k),
      .seen         (t_seen_q),
      .value        (t_value_q),
      .out_next     (count_out),
      .out_done     (out_done_q),
      .lemma_client (lemma_pre_client),
      .lemma_tag    (lemma_pre_tag),
      .lemma_data   (lemma_pre_data),
      .lemma_level  (lemma_pre_level),
      .lemma_entries(lemma_pre_entries),
      .lemma_ends   (lemma_pre_ends),
      .level        (q_level),
      .head_entry   (q_head_entry),
      .head_remain  (q_head_remain)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  mms_merge_formal_queue #(
      .LONGEST   (8),
      .CLASS_MARK(1'b0),
      .TAGGING   (1'b0)
  ) u_exp_lemmas (
      .wr_ptr       (u_exp_q.txq_wr_ptr_q),
      .rd_ptr       (u_exp_q.txq_rd_ptr_q),
      .ends_wr      (u_exp_q.txq_ends_wr_q),
      .ends_rd      (u_exp_q.txq_ends_rd_q),
      .tready       (u_exp_q.txq_tready_q),
      .head_valid   (u_exp_q.txq_head_valid_q),
      .head         (u_exp_q.txq_head_q),
      .drop         (u_exp_q.txq_drop_q),
      .queue_mid    (u_exp_q.txq_mid_q),
      .queue_remain (u_exp_q.txq_remain_q),
      .entries      (u_exp_q.u_ram.mem_q),
      .ends         (u_exp_q.u_ends_ram.mem_q),
      .remains      (exp_remain_q),
      .client_mid   (u_exp_client.mid_q),
      .client_remain(u_exp_client.remain_q),
      .held         (u_exp_client.held_q),
      .held_user    (u_exp_client.held_user_q),
      .held_last    (u_exp_client.held_last_q),
      .held_keep    (u_exp_client.held_keep_q),
      .offer        (u_exp_q.txq_offer_q),
      .start_words  (exp_start_k),
      .held_data    (u_exp_client.held_data_q),
      .held_tag     (u_exp_client.held_tag_q),
      .client_tag   (u_exp_client.tag_q),
      .tag_used     (u_exp_client.tag_used_q),
      .in_count     (7'd0),
      .tag_len      (6'd0),
      .track_index  (6'd0),
      .seen         (1'b0),
      .value        (1'b0),
      .out_next     (7'd0),
      .out_done     (1'b0),
      .lemma_client (lemma_exp_client),
      .lemma_tag    (lemma_exp_tag),
      .lemma_data   (lemma_exp_data),
      .lemma_level  (lemma_exp_level),
      .lemma_entries(lemma_exp_entries),
      .lemma_ends   (lemma_exp_ends),
      .level        (),
      .head_entry   (),
      .head_remain  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Merge sequencer
  wire [2:0] m_state = u_merge.merge_state;
  wire [2:0] m_fmt = u_merge.merge_fmt;
  wire [3:0] m_words = u_merge.merge_word_count;
  wire [5:0] m_min_left = u_merge.merge_min_left;
  wire [13:0] m_rest = u_merge.merge_rest;
  wire m_in_pad = u_merge.merge_in_pad;
  wire m_preempted = u_merge.merge_preempted;
  wire m_use_pre = m_fmt == FMT_WHOLE || m_fmt == FMT_START || m_fmt == FMT_CONT;
  wire m_fragment = m_fmt == FMT_START || m_fmt == FMT_CONT;
  wire [7:0] m_smd = u_merge.merge_smd;
  wire [7:0] m_frag_code = u_merge.merge_frag_code;

  function automatic logic smd_s(input logic [7:0] code);
    smd_s = code == C99_SMD_S0 || code == C99_SMD_S1 || code == C99_SMD_S2 || code == C99_SMD_S3;
  endfunction
  function automatic logic smd_c(input logic [7:0] code);
    smd_c = code == C99_SMD_C0 || code == C99_SMD_C1 || code == C99_SMD_C2 || code == C99_SMD_C3;
  endfunction
  function automatic logic frag_ok(input logic [7:0] code);
    frag_ok = code == C99_FRAG_0 || code == C99_FRAG_1 || code == C99_FRAG_2 || code == C99_FRAG_3;
  endfunction

  wire header_ok = (m_fmt == FMT_EXP || m_fmt == FMT_WHOLE) ? m_smd == C99_SMD_E :
      (m_fmt == FMT_START) ? smd_s(
      m_smd
  ) : (m_fmt == FMT_CONT) ? smd_c(
      m_smd
  ) && frag_ok(
      m_frag_code
  ) : (m_fmt == FMT_VERIFY) ? m_smd == C99_SMD_V : m_smd == C99_SMD_R;
  wire [31:0] header_word = (m_fmt == FMT_CONT) ? {m_frag_code, m_smd, C99_PREAMBLE, C99_PREAMBLE} :
      {m_smd, C99_PREAMBLE, C99_PREAMBLE, C99_PREAMBLE};

  // Command in t1 against the state that follows it
  wire lemma_command = m_state <= ST_TERM && m_fmt <= FMT_RESPOND &&
      (m_state == ST_IDLE || m_state == ST_END || m_state == ST_TERM || header_ok) &&
      (m_state != ST_IDLE || kind_t1 == CMD_IDLE || kind_t1 == CMD_END || kind_t1 == CMD_TERM) &&
      (m_state != ST_HDR1 || kind_t1 == CMD_HDR0) &&
      (!(m_state == ST_DATA || m_state == ST_VR) ||
       (kind_t1 == CMD_HDR1 && data_t1 == header_word) ||
       (kind_t1 == CMD_DATA && !last_t1 && bytes_t1 == 3'd4)) &&
      (m_state != ST_END || (kind_t1 == CMD_DATA && last_t1 && end_t1 == u_merge.merge_end_kind &&
                             bytes_t1 != 3'd0 && bytes_t1 <= 3'd4 &&
                             u_merge.merge_end_term == (bytes_t1 == 3'd4))) &&
      (m_state != ST_TERM || kind_t1 == CMD_END) &&
      (m_state != ST_VR || ((m_fmt == FMT_VERIFY || m_fmt == FMT_RESPOND) && !u_merge.merge_in_pad)) &&
      (!(m_state == ST_HDR1 || m_state == ST_DATA) || m_fmt <= FMT_CONT ||
       !u_merge.merge_in_pad) &&
      (m_state != ST_DATA || m_fmt <= FMT_CONT) &&
      (!(m_state == ST_HDR1 || ((m_state == ST_DATA || m_state == ST_VR) && kind_t1 == CMD_HDR1)) ||
       (!u_merge.merge_in_pad && m_words == 4'd0 && u_merge.merge_first_word &&
        !u_merge.merge_min_ok)) &&
      (!(m_state == ST_DATA && kind_t1 == CMD_DATA) ||
       (m_words != 4'd0 && !u_merge.merge_first_word)) &&
      (!(m_fmt == FMT_CONT && m_state != ST_IDLE && m_state != ST_TERM) ||
       (!u_merge.merge_short && !u_merge.merge_in_pad));

  // Harness counts once the command in t1 has been counted
  wire count_fragment = t1_hdr1 ? (t1_s_header || t1_c_header) : fragment_q;
  wire [6:0] count_fragment_octets = t1_hdr1 ? 7'd0 :
      t1_data ? fragment_octets_q + 7'(bytes_t1) : fragment_octets_q;
  wire [6:0] count_frame_octets = t1_s_header ? 7'd0 :
      (t1_data && fragment_q) ? frame_octets_q + 7'(bytes_t1) : frame_octets_q;

  // Fragment progress in words
  wire [5:0] min_words = 6'(MIN_FRAG_OCTETS / 4) + 6'(ADD_FRAG_OCTETS / 4) * 6'(add_frag_k);
  wire [5:0] words = {2'd0, m_words};
  wire m_short = u_merge.merge_short;
  wire m_counted = m_use_pre || m_short;
  wire lemma_fragment = (!m_use_pre || m_words <= 4'd10) &&
      (!(m_state == ST_HDR1 || ((m_state == ST_DATA || m_state == ST_VR) && kind_t1 == CMD_HDR1)) ||
       m_min_left == min_words) &&
      (!(m_fmt == FMT_EXP && (m_state == ST_HDR1 || m_state == ST_DATA || m_state == ST_END)) ||
       m_short) &&
      (!m_in_pad || m_short) &&
      (!(m_state == ST_DATA && m_short) || m_words <= 4'(PAD_OCTETS / 4 - 1)) &&
      (!(m_state == ST_END && m_short && m_fmt <= FMT_CONT) || m_words <= 4'(PAD_OCTETS / 4)) &&
      (m_state != ST_DATA || (count_fragment == m_fragment &&
                              (!m_counted || count_fragment_octets == {1'b0, words, 2'd0}))) &&
      (m_state != ST_VR || !count_fragment) &&
      (!(m_state == ST_END && (m_fmt == FMT_VERIFY || m_fmt == FMT_RESPOND)) ||
       (!fragment_q && bytes_t1 == 3'd4)) &&
      (m_state != ST_END || m_fmt == FMT_VERIFY || m_fmt == FMT_RESPOND ||
       (fragment_q == m_fragment && m_words != 4'd0 &&
        (!m_counted || count_fragment_octets == {1'b0, words - 6'd1, 2'd0} + 7'(bytes_t1)))) &&
      (!(m_state == ST_DATA && !m_in_pad) ||
       (m_min_left == ((words >= min_words) ? 6'd0 : min_words - words) &&
        u_merge.merge_min_ok == (words != 6'd0 && words + 6'd1 >= min_words) &&
        u_merge.merge_first_word == (words == 6'd0))) &&
      (!(m_state == ST_END && m_fragment && u_merge.merge_end_kind == END_MCRC) ||
       (words >= min_words && m_rest >= 14'(TAIL_OCTETS) && bytes_t1 == 3'd4));

  // The preemptable frame whose next beat merge has not popped yet
  wire in_frame = (m_state == ST_HDR1 || m_state == ST_DATA) && m_use_pre && !m_in_pad;
  wire pre_open = in_frame || m_preempted;
  wire expect_first = in_frame && m_fmt != FMT_CONT && u_merge.merge_first_word;

  wire lemma_open = (!(m_state == ST_HDR1 || m_state == ST_DATA) || !m_use_pre ||
                     (m_preempted == (m_fmt == FMT_CONT))) &&
      (!(m_state == ST_END && m_use_pre && m_preempted) ||
       (m_fragment && u_merge.merge_end_kind == END_MCRC)) &&
      (!expect_first || (u_pre_q.txq_head_valid_q && q_head_entry[ENTRY_FIRST])) &&
      (pre_open ?
       (!q_drop && (q_level != '0 ?
                    (q_head_remain == m_rest[5:0] && m_rest[13:6] == 8'd0 &&
                     q_head_entry[ENTRY_FIRST] == expect_first) :
                    (c_mid && {8'd0, c_remain} == m_rest && !expect_first))) :
       (q_level != '0 ? q_head_entry[ENTRY_FIRST] : (!c_mid || q_drop)));

  // Octets of the frame sent and still due
  wire lemma_rest = (!(m_state == ST_END && m_fragment && u_merge.merge_end_kind == END_MCRC) ||
                     (frame_len_q <= 6'd40 && m_rest <= 14'd40 && !m_in_pad &&
                      m_rest + 14'(count_frame_octets) == {8'd0, frame_len_q})) &&
      (!(pre_open && !expect_first && (m_fragment || m_preempted)) ||
                     (u_merge.merge_tail_ok == (m_rest >= 14'(TAIL_OCTETS + 4)) &&
                      frame_len_q <= 6'd40 &&
                      m_rest + 14'(count_frame_octets) == {8'd0, frame_len_q})) &&
      (!(in_frame && m_fmt != FMT_CONT) ||
       m_short == (m_rest + {8'd0, words, 2'd0} < 14'(PAD_OCTETS))) &&
      (!(in_frame && m_fmt != FMT_CONT && !expect_first) ||
       (m_rest + {8'd0, words, 2'd0} == {8'd0, frame_len_q} && frame_len_q <= 6'd40)) &&
      (!((m_state == ST_DATA || m_state == ST_END) && m_fragment) ||
       (m_fmt == FMT_START ? count_fragment_octets == count_frame_octets :
                             count_fragment_octets <= count_frame_octets));

  // The tagged frame in mms_merge
  logic frame_tagged_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_tagged_q <= 1'b0;
    else if (pre_pop && pre_first) frame_tagged_q <= pre_data[ENTRY_TAG];
  end

  wire next_tagged = (q_level != 6'd0) ? q_head_entry[ENTRY_TAG] : u_pre_client.tag_q;
  wire frame_end = m_state == ST_END && end_t1 != END_MCRC;
  wire lemma_tagged = (!t1_out_word || (out_prefix && out_value_ok && !out_done_q)) &&
      count_out <= in_count_q &&
      (in_count_q != 7'd0 || (count_out == 7'd0 && !frame_tagged_q && !count_done &&
                              !count_packet_tagged)) &&
      (!(pre_open && !expect_first) ||
                       (next_tagged == frame_tagged_q &&
                        (!frame_tagged_q || (count_out + 7'(m_rest) == 7'(tag_len_q) &&
                                             !count_done)))) &&
      (!(m_state == ST_DATA && m_in_pad && m_use_pre && frame_tagged_q) ||
       (count_out == 7'(tag_len_q) && !count_done)) &&
      (!(frame_end && m_use_pre && frame_tagged_q) ||
       (count_out == 7'(tag_len_q) && count_done)) &&
      (m_state == ST_IDLE || m_state == ST_TERM || (m_use_pre && frame_tagged_q) ||
       !count_packet_tagged) &&
      (!(m_state == ST_DATA || m_state == ST_END) || m_words == 4'd0 ||
       count_packet_tagged == (m_use_pre && frame_tagged_q)) &&
      (!out_done_q || (out_count_q == 7'(tag_len_q) && in_count_q == 7'(tag_len_q))) &&
      (!(m_state == ST_HDR1 || (m_state == ST_DATA && kind_t1 == CMD_HDR1)) ||
       !count_packet_tagged);

`ifdef CHECK_DELAY
  // Express wait: the most cycles until an express W0 can be in t1 while the
  // offered frame waits at the head
  wire express_started = m_fmt == FMT_EXP &&
      (m_state == ST_HDR1 || (m_state == ST_DATA && u_merge.merge_first_word && !m_in_pad));
  wire express_mid = m_fmt == FMT_EXP && m_state == ST_DATA && !u_merge.merge_first_word &&
      !m_in_pad;
  wire [6:0] gap_after = ({1'b0, u_merge.merge_deficit} + {1'b0, u_merge.merge_end_lane} > 3'd3) ?
      7'd3 : 7'd2;
  wire [6:0] end_cycles = u_merge.merge_end_term ? 7'd5 : gap_after + 7'd2;
  wire [6:0] min_to_go = u_merge.merge_min_ok ? 7'd0 : 7'(min_words) - 7'd1 - 7'(words);
  wire [6:0] data_to_go = (m_short || m_fmt == FMT_EXP) ? 7'd3 - 7'(words) :
      (m_rest >= 14'(TAIL_OCTETS + 4) + {5'd0, min_to_go, 2'd0}) ? min_to_go + 7'd1 :
      7'((m_rest + 14'd3) >> 2);
  logic [6:0] express_cycles;
  always_comb begin
    case (m_state)
      ST_IDLE: express_cycles = 7'(u_merge.merge_gap_left) + 7'd1;
      ST_HDR1: express_cycles = express_started ? 7'd0 : data_to_go + 7'd6;
      ST_DATA: express_cycles = data_to_go + 7'd5;
      ST_END:  express_cycles = end_cycles;
      default: express_cycles = 7'd4;
    endcase
  end

  wire lemma_delay = (m_state == ST_IDLE || m_state == ST_TERM ||
                      (m_fmt != FMT_WHOLE && m_fmt != FMT_VERIFY && m_fmt != FMT_RESPOND &&
                       (!m_fragment || u_merge.merge_breakable))) &&
      (!express_mid || (u_exp_lemmas.level != '0 ? !u_exp_lemmas.head_entry[ENTRY_FIRST] :
                        (u_exp_client.mid_q && !u_exp_q.txq_drop_q))) &&
      express_cycles <= delay_bound &&
      (!express_started || (exp_valid && exp_first && !exp_len_err)) &&
      (x_state_q != X_IDLE || !express_started) &&
      (x_state_q != X_SENT || express_started) &&
      (x_state_q != X_WAIT || (exp_offered && !exp_len_err && x_wait_q != 7'd0 &&
                               x_wait_q + express_cycles <= delay_bound &&
                               (!express_started || (m_state == ST_HDR1 && kind_t1 == CMD_HDR0))));
`endif
`endif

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
`ifdef LEMMAS
      a_lemma_pre_client : assert (lemma_pre_client);
      a_lemma_pre_level : assert (lemma_pre_level);
      a_lemma_pre_entries : assert (lemma_pre_entries);
      a_lemma_pre_ends : assert (lemma_pre_ends);
      a_lemma_pre_tag : assert (lemma_pre_tag);
      a_lemma_pre_data : assert (lemma_pre_data);
      a_lemma_exp_client : assert (lemma_exp_client);
      a_lemma_exp_level : assert (lemma_exp_level);
      a_lemma_exp_entries : assert (lemma_exp_entries);
      a_lemma_exp_ends : assert (lemma_exp_ends);
      a_lemma_exp_tag : assert (lemma_exp_tag);
      a_lemma_exp_data : assert (lemma_exp_data);
      a_lemma_command : assert (lemma_command);
      a_lemma_fragment : assert (lemma_fragment);
      a_lemma_open : assert (lemma_open);
      a_lemma_rest : assert (lemma_rest);
      a_lemma_tagged : assert (lemma_tagged);
`ifdef CHECK_DELAY
      a_lemma_delay : assert (lemma_delay);
`endif
`endif
    end
  end

endmodule
