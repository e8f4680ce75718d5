// Formal harness of the send buffer: mms_frer_gen with both egresses
// (mms_frer_rep A and B) and one tracked host frame
module mms_frer_txbuf_formal (
    input logic        clk,
    // host
    input logic        s_tvalid,
    input logic [31:0] s_tdata,
    input logic [ 3:0] s_tkeep,
    input logic        s_tlast,
    input logic [15:0] s_tuser,
    input logic        cfg_gen_en,
    input logic [ 1:0] cfg_default_ports,
    // generation table
    input logic        lookup_hit,
    input logic [ 3:0] lookup_stream,
    input logic [ 1:0] lookup_epoch,
    input logic [ 1:0] lookup_mask,
    input logic [31:0] gen_epochs,
    input logic        install_valid,
    input logic [ 3:0] install_stream,
    // line transmitters
    input logic        m_a_tready,
    input logic        m_b_tready,
    // tracked frame
    input logic        track_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  import mms_frer_buf_pkg::*;

`ifdef DISCARD
  localparam bit DISCARD_MODE = 1'b1;
`else
  localparam bit DISCARD_MODE = 1'b0;
`endif

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Chosen once per trace: the followed beat of the tracked frame, and the
  // stall limit of discard mode (0, off, outside the ownership and discard
  // jobs). STALL_CYCLES is never written here, so an entry at the edge of a
  // write is not proved.
  logic [2:0] track_beat_k;
  logic [19:0] stall_cycles_k;
  always_ff @(posedge clk) begin
    track_beat_k   <= track_beat_k;
    stall_cycles_k <= stall_cycles_k;
  end

  always_comb begin
`ifdef CHECK_OWNER
    assume (stall_cycles_k <= 20'd3);
`elsif DISCARD
    assume (stall_cycles_k <= 20'd3);
`else
    assume (stall_cycles_k == 20'd0);
`endif
  end

  wire s_tready;
  wire lookup_valid;
  wire [60:0] lookup_key;
  wire [255:0] gen_seq;
  wire cnt_frame;
  wire cnt_abort;
  wire cnt_len_err;
  wire cnt_unmatched;
  wire cnt_sent_valid;
  wire [3:0] cnt_sent_stream;
  wire [2:0] desc_tail;
  wire [2:0] a_desc_ptr;
  wire [2:0] b_desc_ptr;
  wire [1:0] a_desc_rd_idx;
  wire [1:0] b_desc_rd_idx;
  wire [33:0] a_desc_rd_data;
  wire [33:0] b_desc_rd_data;
  wire rd_slot;
  wire a_rd_en;
  wire [1:0] a_rd_addr;
  wire b_rd_en;
  wire [1:0] b_rd_addr;
  wire [63:0] rd_data;
  wire m_a_tvalid;
  wire [31:0] m_a_tdata;
  wire [3:0] m_a_tkeep;
  wire m_a_tlast;
  wire [15:0] m_a_tuser;
  wire m_b_tvalid;
  wire [31:0] m_b_tdata;
  wire [3:0] m_b_tkeep;
  wire m_b_tlast;
  wire [15:0] m_b_tuser;
  wire a_discard_mode;
  wire a_cnt_sent;
  wire a_cnt_skipped;
  wire b_discard_mode;
  wire b_cnt_sent;
  wire b_cnt_skipped;

  mms_frer_gen u_gen (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tvalid         (s_tvalid),
      .s_tready         (s_tready),
      .s_tdata          (s_tdata),
      .s_tkeep          (s_tkeep),
      .s_tlast          (s_tlast),
      .s_tuser          (s_tuser),
      .cfg_gen_en       (cfg_gen_en),
      .cfg_default_ports(cfg_default_ports),
      .lookup_valid     (lookup_valid),
      .lookup_key       (lookup_key),
      .lookup_hit       (lookup_hit),
      .lookup_stream    (lookup_stream),
      .lookup_epoch     (lookup_epoch),
      .lookup_mask      (lookup_mask),
      .gen_epochs       (gen_epochs),
      .install_valid    (install_valid),
      .install_stream   (install_stream),
      .gen_seq          (gen_seq),
      .cnt_frame        (cnt_frame),
      .cnt_abort        (cnt_abort),
      .cnt_len_err      (cnt_len_err),
      .cnt_unmatched    (cnt_unmatched),
      .cnt_sent_valid   (cnt_sent_valid),
      .cnt_sent_stream  (cnt_sent_stream),
      .desc_tail        (desc_tail),
      .a_desc_ptr       (a_desc_ptr),
      .b_desc_ptr       (b_desc_ptr),
      .a_desc_rd_idx    (a_desc_rd_idx),
      .a_desc_rd_data   (a_desc_rd_data),
      .b_desc_rd_idx    (b_desc_rd_idx),
      .b_desc_rd_data   (b_desc_rd_data),
      .rd_slot          (rd_slot),
      .a_rd_en          (a_rd_en),
      .a_rd_addr        (a_rd_addr),
      .b_rd_en          (b_rd_en),
      .b_rd_addr        (b_rd_addr),
      .rd_data          (rd_data)
  );

  mms_frer_rep #(
      .PORT(FR_MASK_A)
  ) u_rep_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_stall_cycles(stall_cycles_k),
      .desc_tail       (desc_tail),
      .desc_ptr        (a_desc_ptr),
      .desc_rd_idx     (a_desc_rd_idx),
      .desc_rd_data    (a_desc_rd_data),
      .rd_slot_mine    (!rd_slot),
      .rd_en           (a_rd_en),
      .rd_addr         (a_rd_addr),
      .rd_data         (rd_data),
      .m_tvalid        (m_a_tvalid),
      .m_tready        (m_a_tready),
      .m_tdata         (m_a_tdata),
      .m_tkeep         (m_a_tkeep),
      .m_tlast         (m_a_tlast),
      .m_tuser         (m_a_tuser),
      .discard_mode    (a_discard_mode),
      .cnt_sent        (a_cnt_sent),
      .cnt_skipped     (a_cnt_skipped)
  );

  mms_frer_rep #(
      .PORT(FR_MASK_B)
  ) u_rep_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_stall_cycles(stall_cycles_k),
      .desc_tail       (desc_tail),
      .desc_ptr        (b_desc_ptr),
      .desc_rd_idx     (b_desc_rd_idx),
      .desc_rd_data    (b_desc_rd_data),
      .rd_slot_mine    (rd_slot),
      .rd_en           (b_rd_en),
      .rd_addr         (b_rd_addr),
      .rd_data         (rd_data),
      .m_tvalid        (m_b_tvalid),
      .m_tready        (m_b_tready),
      .m_tdata         (m_b_tdata),
      .m_tkeep         (m_b_tkeep),
      .m_tlast         (m_b_tlast),
      .m_tuser         (m_b_tuser),
      .discard_mode    (b_discard_mode),
      .cnt_sent        (b_cnt_sent),
      .cnt_skipped     (b_cnt_skipped)
  );

  // Buffer write port, commits and releases, read by hierarchical name
  wire wr_en = u_gen.u_buffer.wr_en;
  wire [1:0] wr_row = u_gen.u_buffer.wr_addr;
  wire wr_high = u_gen.u_buffer.wr_mask[32];
  wire commit = u_gen.commit_write;
  wire [33:0] commit_desc = u_gen.commit_desc;
  wire [1:0] commit_slot = u_gen.gen_tail_q[1:0];
  wire release_go = u_gen.release_go;
  wire commit_a = commit && commit_desc[FR_GEN_DESC_MASK_LSB+FR_MASK_A];
  wire commit_b = commit && commit_desc[FR_GEN_DESC_MASK_LSB+FR_MASK_B];

  // Committed frames not yet released
  logic [2:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 3'd0;
    else held_q <= held_q + {2'd0, commit} - {2'd0, release_go};
  end

  // Tracked frame, from its first beat on s_gen
  localparam [2:0] TR_IDLE = 3'd0;
  localparam [2:0] TR_RECV = 3'd1;
  localparam [2:0] TR_CLOSED = 3'd2;
  localparam [2:0] TR_COMMIT = 3'd3;
  localparam [2:0] TR_HELD = 3'd4;
  localparam [2:0] TR_DONE = 3'd5;

  logic [2:0] tr_state_q;
  logic tr_first_write_q;
  logic tr_beat_write_q;
  logic [2:0] tr_start_q;
  logic [10:0] tr_len_q;
  logic [7:0] tr_octet_q;
  logic [31:0] tr_value_q;
  logic [15:0] tr_word3_q;
  logic [1:0] tr_slot_q;
  logic [1:0] tr_mask_q;
  logic tr_tag_q;
  logic [2:0] tr_release_ahead_q;
  logic tr_released_q;

  wire take;
  wire in_frame_q;
  wire tr_first;
  wire tr_beat;
  wire [3:0] tr_index;
  wire tr_close;
  wire [3:0] tr_beats_q;
  wire [10:0] tr_close_len;

  mms_frer_buf_frame u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tvalid    (s_tvalid),
      .s_tready    (s_tready),
      .s_tkeep     (s_tkeep),
      .s_tlast     (s_tlast),
      .track_choice(track_choice),
      .idle        (tr_state_q == TR_IDLE),
      .receiving   (tr_state_q == TR_RECV),
      .take        (take),
      .in_frame    (in_frame_q),
      .first       (tr_first),
      .beat        (tr_beat),
      .index       (tr_index),
      .close       (tr_close),
      .beats       (tr_beats_q),
      .close_len   (tr_close_len)
  );

  // The tracked beat is held from its write until the release, or until the
  // frame turns out not committed
  wire tr_holding = (tr_state_q == TR_RECV) || (tr_state_q == TR_CLOSED) ||
      ((tr_state_q == TR_COMMIT) && commit) || (tr_state_q == TR_HELD);
  wire tr_has_beat_q;
  wire [1:0] tr_row_q;
  wire tr_high_q;
  wire tr_write_hit;
  wire p_write;
  wire lemma_memory;

  mms_frer_buf_beat u_beat (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_en),
      .wr_row     (wr_row),
      .wr_high    (wr_high),
      .capture    (tr_beat_write_q),
      .tracked_row(u_gen.u_buffer.mem_q[tr_row_q]),
      .holding    (tr_holding),
      .keeping    (tr_holding),
      .value      (tr_value_q),
      .has_beat   (tr_has_beat_q),
      .row        (tr_row_q),
      .high       (tr_high_q),
      .hit        (tr_write_hit),
      .write_free (p_write),
      .stored     (lemma_memory)
  );

  // Where the followed octet (lane 0 of the tracked beat) leaves: six
  // octets later from the R-TAG's position on, in a tagged frame
  wire tr_vlan = (tr_len_q >= 11'd16) && (tr_word3_q == 16'h0081);
  wire [5:0] tr_in_octet = {1'b0, track_beat_k, 2'b00};
  wire [5:0] tr_tag_pos = tr_vlan ? 6'd16 : 6'd12;
  wire [5:0] tr_out_octet = tr_in_octet + ((tr_tag_q && (tr_in_octet >= tr_tag_pos)) ? 6'd6 : 6'd0);
  wire [10:0] tr_out_len = tr_len_q + (tr_tag_q ? 11'd6 : 11'd0);
  wire [10:0] tr_out_beats = (tr_out_len + 11'd3) >> 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_state_q <= TR_IDLE;
      tr_first_write_q <= 1'b0;
      tr_beat_write_q <= 1'b0;
      tr_start_q <= 3'd0;
      tr_len_q <= 11'd0;
      tr_octet_q <= 8'd0;
      tr_value_q <= 32'd0;
      tr_word3_q <= 16'd0;
      tr_slot_q <= 2'd0;
      tr_mask_q <= 2'd0;
      tr_tag_q <= 1'b0;
      tr_release_ahead_q <= 3'd0;
      tr_released_q <= 1'b0;
    end else begin
      // Beats are written one edge after they are taken
      tr_first_write_q <= take && tr_first;
      tr_beat_write_q  <= take && tr_beat && (tr_index == {1'b0, track_beat_k});
      if (tr_first_write_q) tr_start_q <= {wr_row, wr_high};

      if (take && tr_beat) begin
        if (tr_index == {1'b0, track_beat_k}) begin
          tr_octet_q <= s_tdata[7:0];
          tr_value_q <= s_tdata;
        end
        if (tr_index == 4'd3) tr_word3_q <= s_tdata[15:0];
      end

      case (tr_state_q)
        TR_IDLE: begin
          if (tr_close) begin
            tr_state_q <= TR_CLOSED;
            tr_len_q   <= tr_close_len;
          end else if (tr_first) begin
            tr_state_q <= TR_RECV;
          end
        end
        TR_RECV: begin
          if (tr_close) begin
            tr_state_q <= TR_CLOSED;
            tr_len_q   <= tr_close_len;
          end
        end
        TR_CLOSED: tr_state_q <= TR_COMMIT;
        TR_COMMIT: begin
          if (commit) begin
            tr_state_q <= TR_HELD;
            tr_slot_q <= commit_slot;
            tr_mask_q <= commit_desc[FR_GEN_DESC_MASK_LSB+:FR_MASK_W];
            tr_tag_q <= commit_desc[FR_GEN_DESC_TAG];
            tr_release_ahead_q <= held_q - {2'd0, release_go};
          end else begin
            tr_state_q <= TR_DONE;
          end
        end
        TR_HELD: begin
          if (release_go) begin
            if (tr_release_ahead_q != 3'd0) tr_release_ahead_q <= tr_release_ahead_q - 3'd1;
            else begin
              tr_state_q <= TR_DONE;
              tr_released_q <= 1'b1;
            end
          end
        end
        default:   ;
      endcase
    end
  end

  // Ownership: no write lands on the tracked beat (p_write above), and no
  // commit on its descriptor, until the frame is released or turns out not
  // committed
  wire p_descriptor = !((tr_state_q == TR_HELD) && commit && (commit_slot == tr_slot_q));
  wire p_commit = !((tr_state_q == TR_COMMIT) && commit) ||
      ((commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W] == tr_start_q) &&
       (commit_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W] == tr_len_q));

  // Pointers of mms_frer_gen and the descriptor store
  wire [3:0] wr_ptr = u_gen.gen_wr_ptr_q;
  wire [3:0] frame_ptr = u_gen.gen_start_q;
  wire [3:0] rel_ptr = u_gen.gen_release_ptr_q;
  wire [2:0] resv_ptr = u_gen.gen_reserve_q;
  wire [2:0] tail_ptr = u_gen.gen_tail_q;
  wire [2:0] head_ptr = u_gen.gen_head_q;
  wire [2:0] stored = tail_ptr - head_ptr;
  wire commit_kept_s1 = u_gen.gen_commit_valid_s1 && u_gen.gen_commit_kept_s1;
  wire commit_kept_s2 = u_gen.gen_commit_valid_s2 && u_gen.gen_commit_kept_s2;
  wire mid = u_gen.gen_mid_q;
  wire frame_clean = !u_gen.gen_off_q && !u_gen.gen_drop_q;

  // Descriptors in queue order from the head
  logic [3:0][33:0] queued;
  logic [3:0][2:0] queued_starts;
  logic [3:0][10:0] queued_lens;
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      queued[k] = u_gen.u_desc.mem_q[slot_at(head_ptr, k)];
      queued_starts[k] = u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_GEN_DESC_START_LSB+:3];
      queued_lens[k] = u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_GEN_DESC_LEN_LSB+:11];
    end
  end

  // Order, once and egress frames, per egress
  wire [3:0] out_beat_index = tr_out_octet[5:2];
  wire [4:0] out_lane_lsb = {tr_out_octet[1:0], 3'b000};
  wire tr_committed = (tr_state_q == TR_COMMIT) && commit;
  wire tr_held = tr_state_q == TR_HELD;
  wire a_end;
  wire b_end;
  wire a_tracked_next;
  wire b_tracked_next;
  wire a_tracked_cut;
  wire b_tracked_cut;
  wire p_a_fetch;
  wire p_b_fetch;
  wire p_a_land;
  wire p_b_land;
  wire p_a_frame;
  wire p_b_frame;
  wire p_a_spurious;
  wire p_b_spurious;
  wire lemma_a_range;
  wire lemma_b_range;
  wire lemma_a_reader;
  wire lemma_b_reader;

  mms_frer_buf_egress #(
      .PORT   (FR_MASK_A),
      .DISCARD(DISCARD_MODE)
  ) u_egress_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_mine   (commit_a),
      .head_ptr      (head_ptr),
      .stored        (stored),
      .queued        (queued),
      .front_desc    (u_gen.u_desc.mem_q[u_rep_a.front_idx[1:0]]),
      .back_desc     (u_gen.u_desc.mem_q[u_rep_a.back_idx[1:0]]),
      .rd_data       (rd_data),
      .prefetch_ptr  (u_rep_a.rep_prefetch_ptr_q),
      .front_valid   (u_rep_a.rep_front_valid_q),
      .back_valid    (u_rep_a.rep_back_valid_q),
      .front_index   (u_rep_a.front_idx),
      .back_index    (u_rep_a.back_idx),
      .front_beat    (u_rep_a.front_beat),
      .back_beat     (u_rep_a.back_beat),
      .front_left    (u_rep_a.front_left),
      .back_left     (u_rep_a.back_left),
      .front_info    (u_rep_a.rep_front_q[28:0]),
      .back_info     (u_rep_a.rep_back_q[28:0]),
      .front_started (u_rep_a.rep_front_started_q),
      .fetch_go      (u_rep_a.fetch_go),
      .fetch_pair    (u_rep_a.fetch_pair),
      .fetch_next    (u_rep_a.fetch_next),
      .fetch_meta0   (u_rep_a.fetch_meta0),
      .fetch_meta1   (u_rep_a.fetch_meta1),
      .rd_valid      (u_rep_a.rep_rd_valid_q),
      .rd_upper      (u_rep_a.rep_rd_upper_q),
      .rd_pair       (u_rep_a.rep_rd_pair_q),
      .in0_data      (u_rep_a.in0_data),
      .discarding    (u_rep_a.rep_discard_q),
      .flushing      (u_rep_a.rep_flush_q),
      .flush_open    (u_rep_a.rep_flush_open_q),
      .closing       (u_rep_a.rep_close_q),
      .skip_end      (u_rep_a.rep_skip_end_q),
      .skip          (u_rep_a.skip_go),
      .m_tvalid      (m_a_tvalid),
      .m_tready      (m_a_tready),
      .m_tdata       (m_a_tdata),
      .m_tlast       (m_a_tlast),
      .m_tuser_len   (m_a_tuser[13:0]),
      .tr_committed  (tr_committed),
      .tr_held       (tr_held),
      .tr_mine       (tr_mask_q[FR_MASK_A]),
      .tr_offset     (tr_release_ahead_q),
      .tr_start      (tr_start_q),
      .tr_len        (tr_len_q),
      .tr_tag        (tr_tag_q),
      .tr_has_beat   (tr_has_beat_q),
      .tr_high       (tr_high_q),
      .track_beat    (track_beat_k),
      .tr_value      (tr_value_q),
      .tr_octet      (tr_octet_q),
      .tr_out_len    (tr_out_len),
      .tr_out_beats  (tr_out_beats),
      .out_beat_index(out_beat_index),
      .out_lane_lsb  (out_lane_lsb),
      .egress_end    (a_end),
      .tracked_next  (a_tracked_next),
      .tracked_cut   (a_tracked_cut),
      .p_fetch       (p_a_fetch),
      .p_land        (p_a_land),
      .p_frame       (p_a_frame),
      .p_spurious    (p_a_spurious),
      .lemma_range   (lemma_a_range),
      .lemma_reader  (lemma_a_reader)
  );

  mms_frer_buf_egress #(
      .PORT   (FR_MASK_B),
      .DISCARD(DISCARD_MODE)
  ) u_egress_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_mine   (commit_b),
      .head_ptr      (head_ptr),
      .stored        (stored),
      .queued        (queued),
      .front_desc    (u_gen.u_desc.mem_q[u_rep_b.front_idx[1:0]]),
      .back_desc     (u_gen.u_desc.mem_q[u_rep_b.back_idx[1:0]]),
      .rd_data       (rd_data),
      .prefetch_ptr  (u_rep_b.rep_prefetch_ptr_q),
      .front_valid   (u_rep_b.rep_front_valid_q),
      .back_valid    (u_rep_b.rep_back_valid_q),
      .front_index   (u_rep_b.front_idx),
      .back_index    (u_rep_b.back_idx),
      .front_beat    (u_rep_b.front_beat),
      .back_beat     (u_rep_b.back_beat),
      .front_left    (u_rep_b.front_left),
      .back_left     (u_rep_b.back_left),
      .front_info    (u_rep_b.rep_front_q[28:0]),
      .back_info     (u_rep_b.rep_back_q[28:0]),
      .front_started (u_rep_b.rep_front_started_q),
      .fetch_go      (u_rep_b.fetch_go),
      .fetch_pair    (u_rep_b.fetch_pair),
      .fetch_next    (u_rep_b.fetch_next),
      .fetch_meta0   (u_rep_b.fetch_meta0),
      .fetch_meta1   (u_rep_b.fetch_meta1),
      .rd_valid      (u_rep_b.rep_rd_valid_q),
      .rd_upper      (u_rep_b.rep_rd_upper_q),
      .rd_pair       (u_rep_b.rep_rd_pair_q),
      .in0_data      (u_rep_b.in0_data),
      .discarding    (u_rep_b.rep_discard_q),
      .flushing      (u_rep_b.rep_flush_q),
      .flush_open    (u_rep_b.rep_flush_open_q),
      .closing       (u_rep_b.rep_close_q),
      .skip_end      (u_rep_b.rep_skip_end_q),
      .skip          (u_rep_b.skip_go),
      .m_tvalid      (m_b_tvalid),
      .m_tready      (m_b_tready),
      .m_tdata       (m_b_tdata),
      .m_tlast       (m_b_tlast),
      .m_tuser_len   (m_b_tuser[13:0]),
      .tr_committed  (tr_committed),
      .tr_held       (tr_held),
      .tr_mine       (tr_mask_q[FR_MASK_B]),
      .tr_offset     (tr_release_ahead_q),
      .tr_start      (tr_start_q),
      .tr_len        (tr_len_q),
      .tr_tag        (tr_tag_q),
      .tr_has_beat   (tr_has_beat_q),
      .tr_high       (tr_high_q),
      .track_beat    (track_beat_k),
      .tr_value      (tr_value_q),
      .tr_octet      (tr_octet_q),
      .tr_out_len    (tr_out_len),
      .tr_out_beats  (tr_out_beats),
      .out_beat_index(out_beat_index),
      .out_lane_lsb  (out_lane_lsb),
      .egress_end    (b_end),
      .tracked_next  (b_tracked_next),
      .tracked_cut   (b_tracked_cut),
      .p_fetch       (p_b_fetch),
      .p_land        (p_b_land),
      .p_frame       (p_b_frame),
      .p_spurious    (p_b_spurious),
      .lemma_range   (lemma_b_range),
      .lemma_reader  (lemma_b_reader)
  );

  // Strengthening lemmas, compiled in with LEMMAS. They read mms_frer_gen's
  // pointers, commit stages and descriptors, and the egresses' prefetch
  // registers, by hierarchical name.
  wire lemma_space = ((wr_ptr - rel_ptr) <= 4'd8) && ((resv_ptr - head_ptr) <= 3'd4) &&
      (stored <= (resv_ptr - head_ptr)) &&
      ((resv_ptr - tail_ptr) == {2'd0, commit_kept_s1} + {2'd0, commit_kept_s2}) && (in_frame_q == mid) &&
      (held_q == stored);

  // Descriptors, then the frames in the commit stages, lie back to back from
  // the release pointer up to the frame being received
  wire chain_ok;
  wire [3:0] chain_end;
  wire [5:0] chain_beats;

  mms_frer_buf_chain u_chain (
      .count      (stored),
      .origin     (rel_ptr),
      .starts     (queued_starts),
      .lengths    (queued_lens),
      .older_kept (commit_kept_s2),
      .older_start(u_gen.gen_commit_start_s2),
      .older_len  (u_gen.gen_commit_len_s2),
      .newer_kept (commit_kept_s1),
      .newer_start(u_gen.gen_commit_start_s1),
      .newer_len  (u_gen.gen_commit_len_s1),
      .ok         (chain_ok),
      .chain_end  (chain_end),
      .chain_beats(chain_beats)
  );

  wire lemma_chain = chain_ok && (chain_beats <= 6'd8) &&
      (mid ? (frame_ptr == chain_end) : (wr_ptr == chain_end));
  wire [3:0] committed = chain_end - rel_ptr;
  wire lemma_total = chain_beats == {2'd0, committed};

  // The frame being received has stored every beat it took, unless it is
  // off or being dropped
  wire [3:0] frame_stored = wr_ptr - frame_ptr;
  wire [13:0] frame_taken = u_gen.gen_len_q - u_gen.gen_remain_q;
  wire lemma_frame = !mid || (u_gen.gen_drop_q == (u_gen.gen_len_err_q && !u_gen.gen_off_q)) &&
      (frame_clean ? ((u_gen.gen_len_q <= 14'd28) &&
      (u_gen.gen_remain_q != 14'd0) && (u_gen.gen_remain_q <= u_gen.gen_len_q) &&
      (frame_taken == {8'd0, frame_stored, 2'b00})) : (frame_stored == 4'd0));

  // The write stage holds the beat taken at the last edge: the last beat of
  // a frame that closed kept, else a slot outside the committed frames
  wire [2:0] write_offset = u_gen.gen_wr_beat_q - rel_ptr[2:0];
  wire [2:0] commit_last_s1 = u_gen.gen_commit_start_s1 + beats_of(u_gen.gen_commit_len_s1) - 3'd1;
  wire lemma_write = !u_gen.gen_wr_valid_q || (commit_kept_s1 ? (u_gen.gen_wr_beat_q == commit_last_s1) :
      ({1'b0, write_offset} >= committed)) && (!(mid && frame_clean) ||
      (u_gen.gen_wr_beat_q == wr_ptr[2:0] - 3'd1));

  // Each egress's prefetch stays between the head and the tail
  wire lemma_readers = lemma_a_range && lemma_b_range;

  // The tracked frame against the design
  wire [2:0] tr_beat_slot = tr_start_q + track_beat_k;
  wire tr_slot_ok = !tr_has_beat_q || ({tr_row_q, tr_high_q} == tr_beat_slot);
  wire [2:0] tr_desc_slot = head_ptr + tr_release_ahead_q;
  wire [1:0] tr_desc_index = tr_desc_slot[1:0];
  wire lemma_idle = ((tr_state_q != TR_IDLE) || ((tr_beats_q == 4'd0) && !tr_has_beat_q &&
      !tr_first_write_q && !tr_beat_write_q)) && (tr_state_q <= TR_DONE) && tr_slot_ok &&
      (!tr_beat_write_q || (tr_state_q == TR_RECV) || (tr_state_q == TR_CLOSED));
  wire lemma_recv = (tr_state_q != TR_RECV) || (mid && (tr_beats_q != 4'd0) && (tr_beats_q <= 4'd8) &&
      (!frame_clean || ((tr_first_write_q || frame_ptr[2:0] == tr_start_q) &&
                        ({1'b0, tr_beats_q} == {1'b0, frame_stored}))) &&
      (!tr_first_write_q || (tr_beats_q == 4'd1 && (!frame_clean ||
                                                      u_gen.gen_wr_beat_q == frame_ptr[2:0]))) &&
      (!tr_beat_write_q || ({1'b0, track_beat_k} + 4'd1 == tr_beats_q)) &&
      (!tr_has_beat_q || ({1'b0, track_beat_k} < tr_beats_q)));
  wire lemma_closed = (tr_state_q != TR_CLOSED) || (u_gen.gen_commit_valid_s1 && (!commit_kept_s1 ||
      ((tr_first_write_q || u_gen.gen_commit_start_s1 == tr_start_q) &&
       (u_gen.gen_commit_len_s1 == tr_len_q) &&
       (!tr_first_write_q || u_gen.gen_wr_beat_q == u_gen.gen_commit_start_s1) &&
       (!(tr_has_beat_q || tr_beat_write_q) || ({1'b0, track_beat_k} < beats_of(
      tr_len_q
  ))))));
  wire lemma_commit = (tr_state_q != TR_COMMIT) || (u_gen.gen_commit_valid_s2 && (!commit_kept_s2 ||
      ((u_gen.gen_commit_start_s2 == tr_start_q) && (u_gen.gen_commit_len_s2 == tr_len_q) &&
       !tr_first_write_q && !tr_beat_write_q &&
       (!tr_has_beat_q || ({1'b0, track_beat_k} < beats_of(
      tr_len_q
  ))))));
  wire lemma_held = (tr_state_q != TR_HELD) || ((tr_release_ahead_q < stored) &&
      (tr_slot_q == tr_desc_index) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GEN_DESC_TAG] == tr_tag_q) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GEN_DESC_MASK_LSB+:2] == tr_mask_q) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GEN_DESC_START_LSB+:3] == tr_start_q) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GEN_DESC_LEN_LSB+:11] == tr_len_q) &&
      !tr_first_write_q && !tr_beat_write_q &&
      (!tr_has_beat_q || ({1'b0, track_beat_k} < beats_of(
      tr_len_q
  ))));

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_OWNER
      a_write : assert property (p_write);
      a_descriptor : assert property (p_descriptor);
      a_commit : assert property (p_commit);
`endif
`ifdef LEMMAS
      a_lemma_space : assert (lemma_space);
      a_lemma_chain : assert (lemma_chain);
      a_lemma_total : assert (lemma_total);
      a_lemma_frame : assert (lemma_frame);
      a_lemma_write : assert (lemma_write);
      a_lemma_readers : assert (lemma_readers);
      a_lemma_idle : assert (lemma_idle);
      a_lemma_recv : assert (lemma_recv);
      a_lemma_closed : assert (lemma_closed);
      a_lemma_commit : assert (lemma_commit);
      a_lemma_held : assert (lemma_held);
`endif
`ifdef CHECK_ORDER
`ifdef LEMMAS
      a_lemma_a_reader : assert (lemma_a_reader);
      a_lemma_b_reader : assert (lemma_b_reader);
      a_lemma_memory : assert (lemma_memory);
      a_lemma_write_free : assert (p_write);
      a_lemma_descriptor : assert (p_descriptor);
`endif
      a_a_fetch : assert property (p_a_fetch);
      a_b_fetch : assert property (p_b_fetch);
      a_a_land : assert property (p_a_land);
      a_b_land : assert property (p_b_land);
`endif
`ifdef COVER_BUFFER
      c_egress_end : cover (a_tracked_next && a_end);
      c_reuse : cover (tr_write_hit && tr_released_q && tr_has_beat_q);
`ifdef DISCARD
      c_cut : cover (a_tracked_cut);
`endif
`endif
`ifdef CHECK_EGRESS
      a_a_frame : assert property (p_a_frame);
      a_b_frame : assert property (p_b_frame);
      a_a_spurious : assert property (p_a_spurious);
      a_b_spurious : assert property (p_b_spurious);
`endif
    end
  end

endmodule
