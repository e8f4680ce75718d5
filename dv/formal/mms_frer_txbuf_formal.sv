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
    input logic        lk_hit,
    input logic [ 3:0] lk_stream,
    input logic [ 1:0] lk_epoch,
    input logic [ 1:0] lk_mask,
    input logic [31:0] gen_epochs,
    input logic        inst_valid,
    input logic [ 3:0] inst_stream,
    // line transmitters
    input logic        m_a_tready,
    input logic        m_b_tready,
    // tracked frame
    input logic        track_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Chosen once per trace: the followed beat of the tracked frame, and the
  // stall limit of discard mode (0, off, outside the ownership job)
  logic [2:0] track_beat_k;
  logic [19:0] stall_cycles_k;
  always_ff @(posedge clk) begin
    track_beat_k   <= track_beat_k;
    stall_cycles_k <= stall_cycles_k;
  end

  always_comb begin
`ifdef CHECK_OWNER
    assume (stall_cycles_k <= 20'd3);
`else
    assume (stall_cycles_k == 20'd0);
`endif
  end

  wire s_tready;
  wire lk_valid;
  wire [60:0] lk_key;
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
      .lk_valid         (lk_valid),
      .lk_key           (lk_key),
      .lk_hit           (lk_hit),
      .lk_stream        (lk_stream),
      .lk_epoch         (lk_epoch),
      .lk_mask          (lk_mask),
      .gen_epochs       (gen_epochs),
      .inst_valid       (inst_valid),
      .inst_stream      (inst_stream),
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
  wire commit = u_gen.cm_commit;
  wire [33:0] commit_desc = u_gen.cm_desc;
  wire [1:0] commit_slot = u_gen.gen_tail_q[1:0];
  wire release_go = u_gen.release_go;

  // Committed frames not yet released, and per egress the committed frames
  // of its mask whose last beat has not left
  logic [2:0] held_q;
  logic [3:0] a_pending_q;
  logic [3:0] b_pending_q;
  wire a_beat = m_a_tvalid && m_a_tready;
  wire b_beat = m_b_tvalid && m_b_tready;
  wire a_end = a_beat && m_a_tlast;
  wire b_end = b_beat && m_b_tlast;
  wire commit_a = commit && commit_desc[FR_GD_MASK_LSB+FR_MASK_A];
  wire commit_b = commit && commit_desc[FR_GD_MASK_LSB+FR_MASK_B];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 3'd0;
      a_pending_q <= 4'd0;
      b_pending_q <= 4'd0;
    end else begin
      held_q <= held_q + {2'd0, commit} - {2'd0, release_go};
      a_pending_q <= a_pending_q + {3'd0, commit_a} - {3'd0, a_end};
      b_pending_q <= b_pending_q + {3'd0, commit_b} - {3'd0, b_end};
    end
  end

  // Beat position of each egress within its current frame
  logic [3:0] a_out_beat_q;
  logic [3:0] b_out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_out_beat_q <= 4'd0;
      b_out_beat_q <= 4'd0;
    end else begin
      if (a_beat) a_out_beat_q <= m_a_tlast ? 4'd0 : a_out_beat_q + 4'd1;
      if (b_beat) b_out_beat_q <= m_b_tlast ? 4'd0 : b_out_beat_q + 4'd1;
    end
  end

  // Tracked frame, from its first beat on s_gen
  localparam [2:0] TR_IDLE = 3'd0;
  localparam [2:0] TR_RECV = 3'd1;
  localparam [2:0] TR_CLOSED = 3'd2;
  localparam [2:0] TR_COMMIT = 3'd3;
  localparam [2:0] TR_HELD = 3'd4;
  localparam [2:0] TR_DONE = 3'd5;

  logic in_frame_q;
  wire  take = s_tvalid && s_tready;
  wire  first = !in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame_q <= 1'b0;
    else if (take) in_frame_q <= !s_tlast;
  end

  logic [2:0] tr_state_q;
  logic [3:0] tr_beats_q;
  logic tr_first_write_q;
  logic tr_beat_write_q;
  logic [2:0] tr_start_q;
  logic [10:0] tr_len_q;
  logic tr_has_beat_q;
  logic [1:0] tr_row_q;
  logic tr_high_q;
  logic [7:0] tr_octet_q;
  logic [31:0] tr_value_q;
  logic [15:0] tr_word3_q;
  logic [1:0] tr_slot_q;
  logic [1:0] tr_mask_q;
  logic tr_tag_q;
  logic [2:0] tr_release_ahead_q;
  logic tr_released_q;
  logic tr_a_q;
  logic tr_b_q;
  logic [3:0] tr_a_ahead_q;
  logic [3:0] tr_b_ahead_q;

  wire tr_first = take && first && (tr_state_q == TR_IDLE) && track_choice;
  wire tr_beat = (tr_state_q == TR_RECV) || tr_first;
  wire [3:0] tr_index = tr_first ? 4'd0 : tr_beats_q;
  wire tr_close = take && tr_beat && s_tlast;

  logic [2:0] last_octets;
  always_comb begin
    casez (s_tkeep)
      4'b1???: last_octets = 3'd4;
      4'b01??: last_octets = 3'd3;
      4'b001?: last_octets = 3'd2;
      default: last_octets = 3'd1;
    endcase
  end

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
      tr_beats_q <= 4'd0;
      tr_first_write_q <= 1'b0;
      tr_beat_write_q <= 1'b0;
      tr_start_q <= 3'd0;
      tr_len_q <= 11'd0;
      tr_has_beat_q <= 1'b0;
      tr_row_q <= 2'd0;
      tr_high_q <= 1'b0;
      tr_octet_q <= 8'd0;
      tr_value_q <= 32'd0;
      tr_word3_q <= 16'd0;
      tr_slot_q <= 2'd0;
      tr_mask_q <= 2'd0;
      tr_tag_q <= 1'b0;
      tr_release_ahead_q <= 3'd0;
      tr_released_q <= 1'b0;
      tr_a_q <= 1'b0;
      tr_b_q <= 1'b0;
      tr_a_ahead_q <= 4'd0;
      tr_b_ahead_q <= 4'd0;
    end else begin
      // Beats are written one edge after they are taken
      tr_first_write_q <= take && tr_first;
      tr_beat_write_q  <= take && tr_beat && (tr_index == {1'b0, track_beat_k});
      if (tr_first_write_q) tr_start_q <= {wr_row, wr_high};
      if (tr_beat_write_q && wr_en) begin
        tr_has_beat_q <= 1'b1;
        tr_row_q <= wr_row;
        tr_high_q <= wr_high;
      end

      if (take && tr_beat) begin
        if (tr_index != 4'd8) tr_beats_q <= tr_index + 4'd1;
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
            tr_len_q   <= {8'd0, last_octets};
          end else if (tr_first) begin
            tr_state_q <= TR_RECV;
          end
        end
        TR_RECV: begin
          if (tr_close) begin
            tr_state_q <= TR_CLOSED;
            tr_len_q   <= {5'd0, tr_beats_q, 2'b00} + {8'd0, last_octets};
          end
        end
        TR_CLOSED: tr_state_q <= TR_COMMIT;
        TR_COMMIT: begin
          if (commit) begin
            tr_state_q <= TR_HELD;
            tr_slot_q <= commit_slot;
            tr_mask_q <= commit_desc[FR_GD_MASK_LSB+:FR_MASK_W];
            tr_tag_q <= commit_desc[FR_GD_TAG];
            tr_release_ahead_q <= held_q - {2'd0, release_go};
            tr_a_q <= commit_a;
            tr_b_q <= commit_b;
            tr_a_ahead_q <= a_pending_q - {3'd0, a_end};
            tr_b_ahead_q <= b_pending_q - {3'd0, b_end};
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

      // Each egress follows the tracked frame to its last beat, also after
      // the release, since the egress may read ahead
      if (tr_a_q && a_end) begin
        if (tr_a_ahead_q != 4'd0) tr_a_ahead_q <= tr_a_ahead_q - 4'd1;
        else tr_a_q <= 1'b0;
      end
      if (tr_b_q && b_end) begin
        if (tr_b_ahead_q != 4'd0) tr_b_ahead_q <= tr_b_ahead_q - 4'd1;
        else tr_b_q <= 1'b0;
      end
    end
  end

  // Beats that egress A takes from the buffer: each read it issues takes the
  // beat at the head frame's next position and, from the same row, the one
  // after it or the next frame's first, each with its frame's first and last
  // flags. The tracked beat's data is checked where the read lands.
  wire a_fetch = u_rep_a.fetch_go;
  wire a_fetch_two = u_rep_a.fetch_pair || u_rep_a.fetch_next;
  wire [30:0] a_meta0 = u_rep_a.fetch_meta0;
  wire [30:0] a_meta1 = u_rep_a.fetch_meta1;
  wire [2:0] a_slot0 = u_rep_a.q0_bp;
  wire [2:0] a_slot1 = u_rep_a.fetch_next ? u_rep_a.q1_bp : u_rep_a.q0_bp + 3'd1;
  logic [3:0] a_fetch_pending_q;
  logic [3:0] a_fetch_ahead_q;
  logic a_fetch_track_q;
  logic [3:0] a_fetch_index_q;
  logic [1:0] a_flight_q;
  logic [3:0] a_fetch_pending_next;
  logic [3:0] a_fetch_ahead_next;
  logic a_fetch_track_next;
  logic [3:0] a_fetch_index_next;
  logic [1:0] a_flight_next;
  logic p_a_fetch;

  always_comb begin
    a_fetch_pending_next = a_fetch_pending_q + {3'd0, commit_a};
    a_fetch_ahead_next = a_fetch_ahead_q;
    a_fetch_track_next = a_fetch_track_q;
    a_fetch_index_next = a_fetch_index_q;
    a_flight_next = 2'b00;
    p_a_fetch = 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      automatic logic taken = a_fetch && (beat == 0 || a_fetch_two);
      automatic logic [30:0] meta = (beat == 0) ? a_meta0 : a_meta1;
      automatic logic [2:0] slot = (beat == 0) ? a_slot0 : a_slot1;
      if (taken) begin
        if (a_fetch_pending_q == 4'd0) p_a_fetch = 1'b0;
        if (meta[29]) a_fetch_pending_next = a_fetch_pending_next - 4'd1;
        if (a_fetch_track_next && a_fetch_ahead_next != 4'd0) begin
          if (meta[29]) a_fetch_ahead_next = a_fetch_ahead_next - 4'd1;
        end else if (a_fetch_track_next) begin
          if (meta[30] != (a_fetch_index_next == 4'd0)) p_a_fetch = 1'b0;
          if (meta[29] != (a_fetch_index_next + 4'd1 == beats_of(tr_len_q))) p_a_fetch = 1'b0;
          if (meta[28:18] != tr_len_q || meta[1] != tr_tag_q) p_a_fetch = 1'b0;
          if (slot != tr_start_q + a_fetch_index_next[2:0]) p_a_fetch = 1'b0;
          if (tr_has_beat_q && a_fetch_index_next == {1'b0, track_beat_k})
            a_flight_next[beat] = 1'b1;
          a_fetch_index_next = a_fetch_index_next + 4'd1;
          if (meta[29]) a_fetch_track_next = 1'b0;
        end
      end
    end
  end

  // Where the read lands, the tracked beat enters the egress with its data
  wire p_a_land = ((a_flight_q[0] && (u_rep_a.in0_data != tr_value_q)) ||
                     (a_flight_q[1] && (rd_data[63:32] != tr_value_q))) ? 1'b0 : 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_fetch_pending_q <= 4'd0;
      a_fetch_ahead_q <= 4'd0;
      a_fetch_track_q <= 1'b0;
      a_fetch_index_q <= 4'd0;
      a_flight_q <= 2'b00;
    end else begin
      a_fetch_pending_q <= a_fetch_pending_next;
      a_flight_q <= a_flight_next;
      if ((tr_state_q == TR_COMMIT) && commit_a) begin
        // A frame is never read in its commit cycle, so this cycle's reads
        // belong to older frames
        a_fetch_track_q <= 1'b1;
        a_fetch_ahead_q <= a_fetch_pending_next - 4'd1;
        a_fetch_index_q <= 4'd0;
      end else begin
        a_fetch_track_q <= a_fetch_track_next;
        a_fetch_ahead_q <= a_fetch_ahead_next;
        a_fetch_index_q <= a_fetch_index_next;
      end
    end
  end

  // Beats that egress B takes from the buffer: each read it issues takes the
  // beat at the head frame's next position and, from the same row, the one
  // after it or the next frame's first, each with its frame's first and last
  // flags. The tracked beat's data is checked where the read lands.
  wire b_fetch = u_rep_b.fetch_go;
  wire b_fetch_two = u_rep_b.fetch_pair || u_rep_b.fetch_next;
  wire [30:0] b_meta0 = u_rep_b.fetch_meta0;
  wire [30:0] b_meta1 = u_rep_b.fetch_meta1;
  wire [2:0] b_slot0 = u_rep_b.q0_bp;
  wire [2:0] b_slot1 = u_rep_b.fetch_next ? u_rep_b.q1_bp : u_rep_b.q0_bp + 3'd1;
  logic [3:0] b_fetch_pending_q;
  logic [3:0] b_fetch_ahead_q;
  logic b_fetch_track_q;
  logic [3:0] b_fetch_index_q;
  logic [1:0] b_flight_q;
  logic [3:0] b_fetch_pending_next;
  logic [3:0] b_fetch_ahead_next;
  logic b_fetch_track_next;
  logic [3:0] b_fetch_index_next;
  logic [1:0] b_flight_next;
  logic p_b_fetch;

  always_comb begin
    b_fetch_pending_next = b_fetch_pending_q + {3'd0, commit_b};
    b_fetch_ahead_next = b_fetch_ahead_q;
    b_fetch_track_next = b_fetch_track_q;
    b_fetch_index_next = b_fetch_index_q;
    b_flight_next = 2'b00;
    p_b_fetch = 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      automatic logic taken = b_fetch && (beat == 0 || b_fetch_two);
      automatic logic [30:0] meta = (beat == 0) ? b_meta0 : b_meta1;
      automatic logic [2:0] slot = (beat == 0) ? b_slot0 : b_slot1;
      if (taken) begin
        if (b_fetch_pending_q == 4'd0) p_b_fetch = 1'b0;
        if (meta[29]) b_fetch_pending_next = b_fetch_pending_next - 4'd1;
        if (b_fetch_track_next && b_fetch_ahead_next != 4'd0) begin
          if (meta[29]) b_fetch_ahead_next = b_fetch_ahead_next - 4'd1;
        end else if (b_fetch_track_next) begin
          if (meta[30] != (b_fetch_index_next == 4'd0)) p_b_fetch = 1'b0;
          if (meta[29] != (b_fetch_index_next + 4'd1 == beats_of(tr_len_q))) p_b_fetch = 1'b0;
          if (meta[28:18] != tr_len_q || meta[1] != tr_tag_q) p_b_fetch = 1'b0;
          if (slot != tr_start_q + b_fetch_index_next[2:0]) p_b_fetch = 1'b0;
          if (tr_has_beat_q && b_fetch_index_next == {1'b0, track_beat_k})
            b_flight_next[beat] = 1'b1;
          b_fetch_index_next = b_fetch_index_next + 4'd1;
          if (meta[29]) b_fetch_track_next = 1'b0;
        end
      end
    end
  end

  // Where the read lands, the tracked beat enters the egress with its data
  wire p_b_land = ((b_flight_q[0] && (u_rep_b.in0_data != tr_value_q)) ||
                     (b_flight_q[1] && (rd_data[63:32] != tr_value_q))) ? 1'b0 : 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_fetch_pending_q <= 4'd0;
      b_fetch_ahead_q <= 4'd0;
      b_fetch_track_q <= 1'b0;
      b_fetch_index_q <= 4'd0;
      b_flight_q <= 2'b00;
    end else begin
      b_fetch_pending_q <= b_fetch_pending_next;
      b_flight_q <= b_flight_next;
      if ((tr_state_q == TR_COMMIT) && commit_b) begin
        // A frame is never read in its commit cycle, so this cycle's reads
        // belong to older frames
        b_fetch_track_q <= 1'b1;
        b_fetch_ahead_q <= b_fetch_pending_next - 4'd1;
        b_fetch_index_q <= 4'd0;
      end else begin
        b_fetch_track_q <= b_fetch_track_next;
        b_fetch_ahead_q <= b_fetch_ahead_next;
        b_fetch_index_q <= b_fetch_index_next;
      end
    end
  end

  // Ownership: no write lands on the tracked beat, and no commit on its
  // descriptor, until the frame is released or turns out not committed
  wire tr_holding = (tr_state_q == TR_RECV) || (tr_state_q == TR_CLOSED) ||
      ((tr_state_q == TR_COMMIT) && commit) || (tr_state_q == TR_HELD);
  wire p_write = !(tr_has_beat_q && tr_holding && wr_en && (wr_row == tr_row_q) &&
                   (wr_high == tr_high_q));
  wire p_descriptor = !((tr_state_q == TR_HELD) && commit && (commit_slot == tr_slot_q));
  wire p_commit = !((tr_state_q == TR_COMMIT) && commit) ||
      ((commit_desc[FR_GD_START_LSB+:FR_GEN_BEAT_W] == tr_start_q) &&
       (commit_desc[FR_GD_LEN_LSB+:FR_LEN_W] == tr_len_q));

  // Order and once, per egress: once the frames ahead have left, the next
  // frame is the tracked one, with its length, its followed octet in place
  // and its last beat where the length puts it
  wire a_front = tr_a_q && (tr_a_ahead_q == 4'd0);
  wire b_front = tr_b_q && (tr_b_ahead_q == 4'd0);
  wire [3:0] out_beat_index = tr_out_octet[5:2];
  wire [4:0] out_lane_lsb = {tr_out_octet[1:0], 3'b000};
  wire p_a_frame = !(a_front && a_beat) ||
      (((a_out_beat_q != 4'd0) || (m_a_tuser[13:0] == {3'd0, tr_out_len})) &&
       (m_a_tlast == ({7'd0, a_out_beat_q} + 11'd1 == tr_out_beats)) &&
       (!tr_has_beat_q || (a_out_beat_q != out_beat_index) ||
        (m_a_tdata[out_lane_lsb+:8] == tr_octet_q)));
  wire p_b_frame = !(b_front && b_beat) ||
      (((b_out_beat_q != 4'd0) || (m_b_tuser[13:0] == {3'd0, tr_out_len})) &&
       (m_b_tlast == ({7'd0, b_out_beat_q} + 11'd1 == tr_out_beats)) &&
       (!tr_has_beat_q || (b_out_beat_q != out_beat_index) ||
        (m_b_tdata[out_lane_lsb+:8] == tr_octet_q)));
  // Nothing leaves an egress that was not committed for it
  wire p_a_spurious = !(a_beat && (a_out_beat_q == 4'd0)) || (a_pending_q != 4'd0);
  wire p_b_spurious = !(b_beat && (b_out_beat_q == 4'd0)) || (b_pending_q != 4'd0);


  // Strengthening lemmas, compiled in with LEMMAS. They read mms_frer_gen's
  // pointers, commit stages and descriptors, and the egresses' prefetch
  // registers, by hierarchical name.
  function automatic [3:0] beats_of(input logic [10:0] len);
    logic [10:0] rounded;
    begin
      rounded  = len + 11'd3;
      beats_of = rounded[5:2];
    end
  endfunction

  function automatic [1:0] slot_at(input logic [2:0] pointer, input int k);
    logic [1:0] step;
    begin
      step    = k[1:0];
      slot_at = pointer[1:0] + step;
    end
  endfunction

  wire [3:0] wr_ptr = u_gen.gen_wr_ptr_q;
  wire [3:0] frame_ptr = u_gen.gen_start_q;
  wire [3:0] rel_ptr = u_gen.gen_rel_ptr_q;
  wire [2:0] resv_ptr = u_gen.gen_resv_q;
  wire [2:0] tail_ptr = u_gen.gen_tail_q;
  wire [2:0] head_ptr = u_gen.gen_head_q;
  wire [2:0] stored = tail_ptr - head_ptr;
  wire cm1_kept = u_gen.gen_cm1_valid_q && u_gen.gen_cm1_kept_q;
  wire cm2_kept = u_gen.gen_cm2_valid_q && u_gen.gen_cm2_kept_q;
  wire mid = u_gen.gen_mid_q;
  wire frame_clean = !u_gen.gen_off_q && !u_gen.gen_drop_q;

  wire lemma_space = ((wr_ptr - rel_ptr) <= 4'd8) && ((resv_ptr - head_ptr) <= 3'd4) &&
      (stored <= (resv_ptr - head_ptr)) &&
      ((resv_ptr - tail_ptr) == {2'd0, cm1_kept} + {2'd0, cm2_kept}) && (in_frame_q == mid) &&
      (held_q == stored);

  // Descriptors, then the frames in the commit stages, lie back to back from
  // the release pointer up to the frame being received
  logic lemma_chain;
  logic [3:0] chain_end;
  logic [5:0] chain_beats;
  always_comb begin
    lemma_chain = 1'b1;
    chain_end   = rel_ptr;
    chain_beats = 6'd0;
    for (int k = 0; k < 4; k++) begin
      if (k < stored) begin
        if (u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_GD_START_LSB+:3] != chain_end[2:0])
          lemma_chain = 1'b0;
        if (u_gen.u_desc.mem_q[slot_at(
                head_ptr, k
            )][FR_GD_LEN_LSB+:11] == 11'd0 || u_gen.u_desc.mem_q[slot_at(
                head_ptr, k
            )][FR_GD_LEN_LSB+:11] > 11'd28)
          lemma_chain = 1'b0;
        chain_end = chain_end +
            beats_of(u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_GD_LEN_LSB+:11]);
        chain_beats = chain_beats +
            {2'd0, beats_of(u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_GD_LEN_LSB+:11])};
      end
    end
    if (cm2_kept) begin
      if (u_gen.gen_cm2_start_q != chain_end[2:0]) lemma_chain = 1'b0;
      if (u_gen.gen_cm2_len_q == 11'd0 || u_gen.gen_cm2_len_q > 11'd28) lemma_chain = 1'b0;
      chain_end   = chain_end + beats_of(u_gen.gen_cm2_len_q);
      chain_beats = chain_beats + {2'd0, beats_of(u_gen.gen_cm2_len_q)};
    end
    if (cm1_kept) begin
      if (u_gen.gen_cm1_start_q != chain_end[2:0]) lemma_chain = 1'b0;
      if (u_gen.gen_cm1_len_q == 11'd0 || u_gen.gen_cm1_len_q > 11'd28) lemma_chain = 1'b0;
      chain_end   = chain_end + beats_of(u_gen.gen_cm1_len_q);
      chain_beats = chain_beats + {2'd0, beats_of(u_gen.gen_cm1_len_q)};
    end
    if (chain_beats > 6'd8) lemma_chain = 1'b0;
    if (mid ? (frame_ptr != chain_end) : (wr_ptr != chain_end)) lemma_chain = 1'b0;
  end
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
  wire [2:0] cm1_last = u_gen.gen_cm1_start_q + beats_of(u_gen.gen_cm1_len_q) - 3'd1;
  wire lemma_write = !u_gen.gen_wr_valid_q || (cm1_kept ? (u_gen.gen_wr_beat_q == cm1_last) :
      ({1'b0, write_offset} >= committed)) && (!(mid && frame_clean) ||
      (u_gen.gen_wr_beat_q == wr_ptr[2:0] - 3'd1));

  // Each egress's prefetch stays between the head and the tail
  wire [2:0] a_pf = u_rep_a.rep_pf_ptr_q;
  wire [2:0] b_pf = u_rep_b.rep_pf_ptr_q;
  wire [2:0] a_q0 = u_rep_a.rep_q0_q[u_rep_a.ENT_IDX_LSB+:3];
  wire [2:0] a_q1 = u_rep_a.rep_q1_q[u_rep_a.ENT_IDX_LSB+:3];
  wire [2:0] b_q0 = u_rep_b.rep_q0_q[u_rep_b.ENT_IDX_LSB+:3];
  wire [2:0] b_q1 = u_rep_b.rep_q1_q[u_rep_b.ENT_IDX_LSB+:3];
  wire a_hold = u_rep_a.rep_flush_q && !u_rep_a.rep_flush_open_q;
  wire b_hold = u_rep_b.rep_flush_q && !u_rep_b.rep_flush_open_q;
  wire lemma_readers = ((a_pf - head_ptr) <= stored) && ((b_pf - head_ptr) <= stored) &&
      (!u_rep_a.rep_q0_valid_q || ((a_q0 - head_ptr) < (a_pf - head_ptr))) &&
      (!u_rep_a.rep_q1_valid_q || (u_rep_a.rep_q0_valid_q && ((a_q1 - head_ptr) < (a_pf - head_ptr)) &&
                                   ((a_q0 - head_ptr) < (a_q1 - head_ptr)))) &&
      (!u_rep_b.rep_q0_valid_q || ((b_q0 - head_ptr) < (b_pf - head_ptr))) &&
      (!u_rep_b.rep_q1_valid_q || (u_rep_b.rep_q0_valid_q && ((b_q1 - head_ptr) < (b_pf - head_ptr)) &&
                                   ((b_q0 - head_ptr) < (b_q1 - head_ptr)))) &&
      (!a_hold || (((u_rep_a.rep_skip_end_q - head_ptr) <= stored) &&
                   ((a_pf - head_ptr) <= (u_rep_a.rep_skip_end_q - head_ptr)))) &&
      (!b_hold || (((u_rep_b.rep_skip_end_q - head_ptr) <= stored) &&
                   ((b_pf - head_ptr) <= (u_rep_b.rep_skip_end_q - head_ptr))));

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
  wire lemma_closed = (tr_state_q != TR_CLOSED) || (u_gen.gen_cm1_valid_q && (!cm1_kept ||
      ((tr_first_write_q || u_gen.gen_cm1_start_q == tr_start_q) &&
       (u_gen.gen_cm1_len_q == tr_len_q) &&
       (!tr_first_write_q || u_gen.gen_wr_beat_q == u_gen.gen_cm1_start_q) &&
       (!(tr_has_beat_q || tr_beat_write_q) || ({1'b0, track_beat_k} < beats_of(
      tr_len_q
  ))))));
  wire lemma_commit = (tr_state_q != TR_COMMIT) || (u_gen.gen_cm2_valid_q && (!cm2_kept ||
      ((u_gen.gen_cm2_start_q == tr_start_q) && (u_gen.gen_cm2_len_q == tr_len_q) &&
       !tr_first_write_q && !tr_beat_write_q &&
       (!tr_has_beat_q || ({1'b0, track_beat_k} < beats_of(
      tr_len_q
  ))))));
  wire lemma_held = (tr_state_q != TR_HELD) || ((tr_release_ahead_q < stored) &&
      (tr_slot_q == tr_desc_index) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GD_TAG] == tr_tag_q) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GD_MASK_LSB+:2] == tr_mask_q) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GD_START_LSB+:3] == tr_start_q) &&
      (u_gen.u_desc.mem_q[tr_desc_index][FR_GD_LEN_LSB+:11] == tr_len_q) &&
      !tr_first_write_q && !tr_beat_write_q &&
      (!tr_has_beat_q || ({1'b0, track_beat_k} < beats_of(
      tr_len_q
  ))));


  // Egress A: no discard mode with the stall limit at 0, its queue entries
  // are descriptors of its mask with their fetch progress, no frame of its
  // mask is passed over, and the harness's counts follow its position
  wire [2:0] a_pf_offset = u_rep_a.rep_pf_ptr_q - head_ptr;
  wire [2:0] a_entry0_offset = u_rep_a.q0_idx - head_ptr;
  wire [2:0] a_entry1_offset = u_rep_a.q1_idx - head_ptr;
  wire a_entry0 = u_rep_a.rep_q0_valid_q;
  wire a_entry1 = u_rep_a.rep_q1_valid_q;
  wire [2:0] a_fetch_front = a_entry0 ? a_entry0_offset : a_pf_offset;
  wire [1:0] a_q0_slot = u_rep_a.q0_idx[1:0];
  wire [1:0] a_q1_slot = u_rep_a.q1_idx[1:0];
  wire [33:0] a_q0_desc = u_gen.u_desc.mem_q[a_q0_slot];
  wire [33:0] a_q1_desc = u_gen.u_desc.mem_q[a_q1_slot];
  wire [2:0] a_q0_fetched = u_rep_a.q0_bp - a_q0_desc[FR_GD_START_LSB+:3];
  wire [2:0] tr_a_offset = tr_release_ahead_q;
  logic lemma_a_reader;
  logic [3:0] a_mask_rest;
  logic [3:0] a_mask_before_tracked;
  always_comb begin
    lemma_a_reader = !u_rep_a.rep_disc_q && !u_rep_a.rep_flush_q &&
        !u_rep_a.rep_flush_open_q && !u_rep_a.rep_close_q;
    if (a_entry0) begin
      if (!(a_entry0_offset < a_pf_offset) || !a_q0_desc[FR_MASK_A]) lemma_a_reader = 1'b0;
      if (u_rep_a.rep_q0_q[28:0] != {a_q0_desc[FR_GD_LEN_LSB+:11], a_q0_desc[FR_GD_SEQ_LSB+:16],
                                   a_q0_desc[FR_GD_TAG], a_q0_desc[FR_GD_VLAN]})
        lemma_a_reader = 1'b0;
      if (u_rep_a.q0_left == 3'd0 || {1'b0, a_q0_fetched} + {1'b0, u_rep_a.q0_left} != beats_of(
              a_q0_desc[FR_GD_LEN_LSB+:11]
          ))
        lemma_a_reader = 1'b0;
      if (u_rep_a.rep_q0_started_q != (a_q0_fetched != 3'd0)) lemma_a_reader = 1'b0;
    end
    if (a_entry1) begin
      if (!a_entry0 || !(a_entry0_offset < a_entry1_offset) || !(a_entry1_offset < a_pf_offset) ||
          !a_q1_desc[FR_MASK_A])
        lemma_a_reader = 1'b0;
      if (u_rep_a.rep_q1_q[28:0] != {a_q1_desc[FR_GD_LEN_LSB+:11], a_q1_desc[FR_GD_SEQ_LSB+:16],
                                   a_q1_desc[FR_GD_TAG], a_q1_desc[FR_GD_VLAN]})
        lemma_a_reader = 1'b0;
      if (u_rep_a.q1_bp != a_q1_desc[FR_GD_START_LSB+:3] || {1'b0, u_rep_a.q1_left} != beats_of(
              a_q1_desc[FR_GD_LEN_LSB+:11]
          ))
        lemma_a_reader = 1'b0;
    end
    a_mask_rest = 4'd0;
    a_mask_before_tracked = 4'd0;
    for (int k = 0; k < 4; k++) begin
      if (k < stored && u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_MASK_A]) begin
        // Between the queue entries and the prefetch pointer only the
        // entries themselves are of this mask
        if (a_entry0 && k > a_entry0_offset && k < a_pf_offset && !(a_entry1 && k == a_entry1_offset))
          lemma_a_reader = 1'b0;
        if (k >= a_pf_offset) a_mask_rest = a_mask_rest + 4'd1;
        if (k >= a_pf_offset && k < tr_a_offset)
          a_mask_before_tracked = a_mask_before_tracked + 4'd1;
      end
    end
    if (a_fetch_pending_q != {3'd0, a_entry0} + {3'd0, a_entry1} + a_mask_rest)
      lemma_a_reader = 1'b0;
    if (a_fetch_track_q) begin
      if (tr_state_q != TR_HELD || !tr_mask_q[FR_MASK_A] || tr_a_offset < a_fetch_front)
        lemma_a_reader = 1'b0;
      if (a_fetch_ahead_q != {3'd0, a_entry0 && a_entry0_offset < tr_a_offset} +
          {3'd0, a_entry1 && a_entry1_offset < tr_a_offset} + a_mask_before_tracked)
        lemma_a_reader = 1'b0;
      if (a_fetch_index_q != ((a_entry0 && a_entry0_offset == tr_a_offset) ? {1'b0, a_q0_fetched} : 4'd0))
        lemma_a_reader = 1'b0;
    end else if (tr_state_q == TR_HELD && tr_mask_q[FR_MASK_A] && !(tr_a_offset < a_fetch_front)) begin
      lemma_a_reader = 1'b0;
    end
    if (a_flight_q[0] && (!u_rep_a.rep_rd_valid_q || u_rep_a.rep_rd_upper_q != tr_high_q ||
        (tr_high_q ? u_gen.u_buffer.rd_data_q[63:32] : u_gen.u_buffer.rd_data_q[31:0]) != tr_value_q))
      lemma_a_reader = 1'b0;
    if (a_flight_q[1] && (!u_rep_a.rep_rd_valid_q || !u_rep_a.rep_rd_pair_q || !tr_high_q ||
        u_gen.u_buffer.rd_data_q[63:32] != tr_value_q))
      lemma_a_reader = 1'b0;
  end

  // Egress B: no discard mode with the stall limit at 0, its queue entries
  // are descriptors of its mask with their fetch progress, no frame of its
  // mask is passed over, and the harness's counts follow its position
  wire [2:0] b_pf_offset = u_rep_b.rep_pf_ptr_q - head_ptr;
  wire [2:0] b_entry0_offset = u_rep_b.q0_idx - head_ptr;
  wire [2:0] b_entry1_offset = u_rep_b.q1_idx - head_ptr;
  wire b_entry0 = u_rep_b.rep_q0_valid_q;
  wire b_entry1 = u_rep_b.rep_q1_valid_q;
  wire [2:0] b_fetch_front = b_entry0 ? b_entry0_offset : b_pf_offset;
  wire [1:0] b_q0_slot = u_rep_b.q0_idx[1:0];
  wire [1:0] b_q1_slot = u_rep_b.q1_idx[1:0];
  wire [33:0] b_q0_desc = u_gen.u_desc.mem_q[b_q0_slot];
  wire [33:0] b_q1_desc = u_gen.u_desc.mem_q[b_q1_slot];
  wire [2:0] b_q0_fetched = u_rep_b.q0_bp - b_q0_desc[FR_GD_START_LSB+:3];
  wire [2:0] tr_b_offset = tr_release_ahead_q;
  logic lemma_b_reader;
  logic [3:0] b_mask_rest;
  logic [3:0] b_mask_before_tracked;
  always_comb begin
    lemma_b_reader = !u_rep_b.rep_disc_q && !u_rep_b.rep_flush_q &&
        !u_rep_b.rep_flush_open_q && !u_rep_b.rep_close_q;
    if (b_entry0) begin
      if (!(b_entry0_offset < b_pf_offset) || !b_q0_desc[FR_MASK_B]) lemma_b_reader = 1'b0;
      if (u_rep_b.rep_q0_q[28:0] != {b_q0_desc[FR_GD_LEN_LSB+:11], b_q0_desc[FR_GD_SEQ_LSB+:16],
                                   b_q0_desc[FR_GD_TAG], b_q0_desc[FR_GD_VLAN]})
        lemma_b_reader = 1'b0;
      if (u_rep_b.q0_left == 3'd0 || {1'b0, b_q0_fetched} + {1'b0, u_rep_b.q0_left} != beats_of(
              b_q0_desc[FR_GD_LEN_LSB+:11]
          ))
        lemma_b_reader = 1'b0;
      if (u_rep_b.rep_q0_started_q != (b_q0_fetched != 3'd0)) lemma_b_reader = 1'b0;
    end
    if (b_entry1) begin
      if (!b_entry0 || !(b_entry0_offset < b_entry1_offset) || !(b_entry1_offset < b_pf_offset) ||
          !b_q1_desc[FR_MASK_B])
        lemma_b_reader = 1'b0;
      if (u_rep_b.rep_q1_q[28:0] != {b_q1_desc[FR_GD_LEN_LSB+:11], b_q1_desc[FR_GD_SEQ_LSB+:16],
                                   b_q1_desc[FR_GD_TAG], b_q1_desc[FR_GD_VLAN]})
        lemma_b_reader = 1'b0;
      if (u_rep_b.q1_bp != b_q1_desc[FR_GD_START_LSB+:3] || {1'b0, u_rep_b.q1_left} != beats_of(
              b_q1_desc[FR_GD_LEN_LSB+:11]
          ))
        lemma_b_reader = 1'b0;
    end
    b_mask_rest = 4'd0;
    b_mask_before_tracked = 4'd0;
    for (int k = 0; k < 4; k++) begin
      if (k < stored && u_gen.u_desc.mem_q[slot_at(head_ptr, k)][FR_MASK_B]) begin
        // Between the queue entries and the prefetch pointer only the
        // entries themselves are of this mask
        if (b_entry0 && k > b_entry0_offset && k < b_pf_offset && !(b_entry1 && k == b_entry1_offset))
          lemma_b_reader = 1'b0;
        if (k >= b_pf_offset) b_mask_rest = b_mask_rest + 4'd1;
        if (k >= b_pf_offset && k < tr_b_offset)
          b_mask_before_tracked = b_mask_before_tracked + 4'd1;
      end
    end
    if (b_fetch_pending_q != {3'd0, b_entry0} + {3'd0, b_entry1} + b_mask_rest)
      lemma_b_reader = 1'b0;
    if (b_fetch_track_q) begin
      if (tr_state_q != TR_HELD || !tr_mask_q[FR_MASK_B] || tr_b_offset < b_fetch_front)
        lemma_b_reader = 1'b0;
      if (b_fetch_ahead_q != {3'd0, b_entry0 && b_entry0_offset < tr_b_offset} +
          {3'd0, b_entry1 && b_entry1_offset < tr_b_offset} + b_mask_before_tracked)
        lemma_b_reader = 1'b0;
      if (b_fetch_index_q != ((b_entry0 && b_entry0_offset == tr_b_offset) ? {1'b0, b_q0_fetched} : 4'd0))
        lemma_b_reader = 1'b0;
    end else if (tr_state_q == TR_HELD && tr_mask_q[FR_MASK_B] && !(tr_b_offset < b_fetch_front)) begin
      lemma_b_reader = 1'b0;
    end
    if (b_flight_q[0] && (!u_rep_b.rep_rd_valid_q || u_rep_b.rep_rd_upper_q != tr_high_q ||
        (tr_high_q ? u_gen.u_buffer.rd_data_q[63:32] : u_gen.u_buffer.rd_data_q[31:0]) != tr_value_q))
      lemma_b_reader = 1'b0;
    if (b_flight_q[1] && (!u_rep_b.rep_rd_valid_q || !u_rep_b.rep_rd_pair_q || !tr_high_q ||
        u_gen.u_buffer.rd_data_q[63:32] != tr_value_q))
      lemma_b_reader = 1'b0;
  end

  // The tracked beat stays in the buffer until the release
  wire [31:0] stored_value = tr_high_q ? u_gen.u_buffer.mem_q[tr_row_q][63:32] :
      u_gen.u_buffer.mem_q[tr_row_q][31:0];
  wire lemma_memory = !(tr_has_beat_q && tr_holding) || (stored_value == tr_value_q);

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
      c_egress_end : cover (a_front && a_end);
      c_reuse : cover (wr_en && tr_released_q && tr_has_beat_q && (wr_row == tr_row_q) &&
                       (wr_high == tr_high_q));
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
