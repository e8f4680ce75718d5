// Formal harness of a receive buffer: mms_frer_in on one line port with the
// reader in mms_frer_elim, the other port's head left free, and one tracked
// frame
module mms_frer_rxbuf_formal (
    input logic        clk,
    // tracked line port
    input logic        s_tvalid,
    input logic [31:0] s_tdata,
    input logic [ 3:0] s_tkeep,
    input logic        s_tlast,
    input logic [71:0] s_tuser,
    input logic        cfg_rcv_en,
    input logic        cfg_strip,
    // lookup answers and the engine
    input logic        lookup_hit,
    input logic [ 3:0] lookup_stream,
    input logic [ 1:0] lookup_epoch,
    input logic        event_ready,
    input logic        dec_t_choice,
    input logic        dec_o_choice,
    input logic        decision_pass,
    input logic        decision_matched,
    // other port's head and read data
    input logic        o_hd_valid,
    input logic        o_hd_decided,
    input logic        o_hd_pass,
    input logic        o_hd_matched,
    input logic [ 2:0] o_hd_start,
    input logic [10:0] o_hd_len,
    input logic [63:0] o_hd_ts,
    input logic        o_hd_tagged,
    input logic        o_hd_vlan,
    input logic [63:0] o_rd_data,
    input logic        m_rcv_tready,
    // tracked frame
    input logic        track_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  import mms_frer_buf_pkg::*;

  // The tracked line port is A, or B with TRACK_B
`ifdef TRACK_B
  localparam bit TRACK_PORT = 1'b1;
`else
  localparam bit TRACK_PORT = 1'b0;
`endif

  localparam [2:0] DESC_LIMIT = FR_DESC_DEPTH[2:0];

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Beat of the tracked frame whose data is followed, chosen once per trace
  logic [2:0] track_beat_k;
  always_ff @(posedge clk) track_beat_k <= track_beat_k;

  // The sender keeps the keep rule
  always_comb begin
    if (s_tvalid && !s_tlast) assume (s_tkeep == 4'hF);
    if (s_tvalid && s_tlast)
      assume (s_tkeep == 4'h1 || s_tkeep == 4'h3 || s_tkeep == 4'h7 || s_tkeep == 4'hF);
  end

  wire s_tready;
  wire lookup_valid;
  wire [60:0] lookup_key;
  wire event_push;
  wire event_valid;
  wire [24:0] event_data;
  wire t_hd_valid;
  wire t_hd_decided;
  wire t_hd_pass;
  wire t_hd_matched;
  wire [2:0] t_hd_start;
  wire [10:0] t_hd_len;
  wire [63:0] t_hd_ts;
  wire t_hd_tagged;
  wire t_hd_vlan;
  wire t_hd_pop;
  wire t_rd_en;
  wire [1:0] t_rd_addr;
  wire [63:0] t_rd_data;
  wire o_hd_pop;
  wire o_rd_en;
  wire [1:0] o_rd_addr;
  wire m_rcv_tvalid;
  wire [31:0] m_rcv_tdata;
  wire [3:0] m_rcv_tkeep;
  wire m_rcv_tlast;
  wire [79:0] m_rcv_tuser;
  wire cnt_frame;
  wire cnt_bad;
  wire cnt_no_room;
  wire cnt_oversize;

  // Engine: decisions of the tracked port come in issue order, at least a
  // cycle after their issue, and the other port's are free. One decision per
  // cycle.
  logic [2:0] issued_q;
  logic [2:0] o_passes_q;
  wire event_issue = event_valid && event_ready;
  wire dec_t = dec_t_choice && (issued_q != 3'd0);
  wire dec_o = dec_o_choice && !dec_t;
  wire decision_valid = dec_t || dec_o;
  wire decision_port = TRACK_PORT ? dec_t : dec_o;
  wire o_done = o_hd_pop && !(o_hd_valid && o_hd_decided && !o_hd_pass);

  // The other port has 4 descriptors, so no more than 4 of its passed frames
  // wait
  always_comb begin
    if (dec_o && decision_pass) assume (o_passes_q != DESC_LIMIT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q   <= 3'd0;
      o_passes_q <= 3'd0;
    end else begin
      issued_q   <= issued_q + {2'd0, event_issue} - {2'd0, dec_t};
      o_passes_q <= o_passes_q + {2'd0, dec_o && decision_pass} - {2'd0, o_done};
    end
  end

  mms_frer_in u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tvalid        (s_tvalid),
      .s_tready        (s_tready),
      .s_tdata         (s_tdata),
      .s_tkeep         (s_tkeep),
      .s_tlast         (s_tlast),
      .s_tuser         (s_tuser),
      .cfg_rcv_en      (cfg_rcv_en),
      .lookup_valid    (lookup_valid),
      .lookup_key      (lookup_key),
      .lookup_hit      (lookup_hit),
      .lookup_stream   (lookup_stream),
      .lookup_epoch    (lookup_epoch),
      .event_push      (event_push),
      .event_valid     (event_valid),
      .event_data      (event_data),
      .event_ready     (event_ready),
      .decision_valid  (dec_t),
      .decision_pass   (decision_pass),
      .decision_matched(decision_matched),
      .head_valid      (t_hd_valid),
      .head_decided    (t_hd_decided),
      .head_pass       (t_hd_pass),
      .head_matched    (t_hd_matched),
      .head_start      (t_hd_start),
      .head_len        (t_hd_len),
      .head_ts         (t_hd_ts),
      .head_tagged     (t_hd_tagged),
      .head_vlan       (t_hd_vlan),
      .head_pop        (t_hd_pop),
      .rd_en           (t_rd_en),
      .rd_addr         (t_rd_addr),
      .rd_data         (t_rd_data),
      .cnt_frame       (cnt_frame),
      .cnt_bad         (cnt_bad),
      .cnt_no_room     (cnt_no_room),
      .cnt_oversize    (cnt_oversize)
  );

  // The elim ports are crossed over when B is tracked
  wire elim_a_head_pop;
  wire elim_b_head_pop;
  wire elim_a_rd_en;
  wire elim_b_rd_en;
  wire [1:0] elim_a_rd_addr;
  wire [1:0] elim_b_rd_addr;

  assign t_hd_pop  = TRACK_PORT ? elim_b_head_pop : elim_a_head_pop;
  assign o_hd_pop  = TRACK_PORT ? elim_a_head_pop : elim_b_head_pop;
  assign t_rd_en   = TRACK_PORT ? elim_b_rd_en : elim_a_rd_en;
  assign o_rd_en   = TRACK_PORT ? elim_a_rd_en : elim_b_rd_en;
  assign t_rd_addr = TRACK_PORT ? elim_b_rd_addr : elim_a_rd_addr;
  assign o_rd_addr = TRACK_PORT ? elim_a_rd_addr : elim_b_rd_addr;

  mms_frer_elim u_elim (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_strip     (cfg_strip),
      .decision_valid(decision_valid),
      .decision_port (decision_port),
      .decision_pass (decision_pass),
      .a_head_valid  (TRACK_PORT ? o_hd_valid : t_hd_valid),
      .a_head_decided(TRACK_PORT ? o_hd_decided : t_hd_decided),
      .a_head_pass   (TRACK_PORT ? o_hd_pass : t_hd_pass),
      .a_head_matched(TRACK_PORT ? o_hd_matched : t_hd_matched),
      .a_head_start  (TRACK_PORT ? o_hd_start : t_hd_start),
      .a_head_len    (TRACK_PORT ? o_hd_len : t_hd_len),
      .a_head_ts     (TRACK_PORT ? o_hd_ts : t_hd_ts),
      .a_head_tagged (TRACK_PORT ? o_hd_tagged : t_hd_tagged),
      .a_head_vlan   (TRACK_PORT ? o_hd_vlan : t_hd_vlan),
      .a_head_pop    (elim_a_head_pop),
      .a_rd_en       (elim_a_rd_en),
      .a_rd_addr     (elim_a_rd_addr),
      .a_rd_data     (TRACK_PORT ? o_rd_data : t_rd_data),
      .b_head_valid  (TRACK_PORT ? t_hd_valid : o_hd_valid),
      .b_head_decided(TRACK_PORT ? t_hd_decided : o_hd_decided),
      .b_head_pass   (TRACK_PORT ? t_hd_pass : o_hd_pass),
      .b_head_matched(TRACK_PORT ? t_hd_matched : o_hd_matched),
      .b_head_start  (TRACK_PORT ? t_hd_start : o_hd_start),
      .b_head_len    (TRACK_PORT ? t_hd_len : o_hd_len),
      .b_head_ts     (TRACK_PORT ? t_hd_ts : o_hd_ts),
      .b_head_tagged (TRACK_PORT ? t_hd_tagged : o_hd_tagged),
      .b_head_vlan   (TRACK_PORT ? t_hd_vlan : o_hd_vlan),
      .b_head_pop    (elim_b_head_pop),
      .b_rd_en       (elim_b_rd_en),
      .b_rd_addr     (elim_b_rd_addr),
      .b_rd_data     (TRACK_PORT ? t_rd_data : o_rd_data),
      .m_rcv_tvalid  (m_rcv_tvalid),
      .m_rcv_tready  (m_rcv_tready),
      .m_rcv_tdata   (m_rcv_tdata),
      .m_rcv_tkeep   (m_rcv_tkeep),
      .m_rcv_tlast   (m_rcv_tlast),
      .m_rcv_tuser   (m_rcv_tuser)
  );

  // Buffer write port
  wire wr_en = u_in.u_buf.wr_en;
  wire [1:0] wr_row = u_in.u_buf.wr_addr;
  wire wr_high = u_in.u_buf.wr_mask[32];

  // Kept frames not yet popped, and kept frames not yet decided
  logic [2:0] held_q;
  logic [2:0] undecided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 3'd0;
      undecided_q <= 3'd0;
    end else begin
      held_q      <= held_q + {2'd0, event_push} - {2'd0, t_hd_pop};
      undecided_q <= undecided_q + {2'd0, event_push} - {2'd0, dec_t};
    end
  end

  // Tracked frame, from its first beat to its pop
  localparam [2:0] TR_IDLE = 3'd0;
  localparam [2:0] TR_RECV = 3'd1;
  localparam [2:0] TR_CLOSED = 3'd2;
  localparam [2:0] TR_HELD = 3'd3;
  localparam [2:0] TR_DONE = 3'd4;

  logic [2:0] tr_state_q;
  logic [2:0] tr_start_q;
  logic [10:0] tr_len_q;
  logic [31:0] tr_value_q;
  logic [2:0] tr_ahead_q;
  logic [2:0] tr_dec_ahead_q;
  logic tr_decided_q;
  logic tr_pass_q;
  logic [2:0] tr_rows_read_q;
  logic tr_land_q;
  logic tr_popped_q;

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

  // The tracked beat is stored in the cycle it is taken. It is held until
  // the frame is dropped at its close or popped, and stays in the array
  // while the close stage or a descriptor keeps it.
  wire tr_capture = take && tr_beat && (tr_index == {1'b0, track_beat_k});
  wire tr_holding = (tr_state_q == TR_RECV) || ((tr_state_q == TR_CLOSED) && event_push) ||
      (tr_state_q == TR_HELD);
  wire tr_keeping = (tr_state_q == TR_RECV) || ((tr_state_q == TR_CLOSED) && u_in.in_kept_s1) ||
      (tr_state_q == TR_HELD);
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
      .capture    (tr_capture),
      .tracked_row(u_in.u_buf.mem_q[tr_row_q]),
      .holding    (tr_holding),
      .keeping    (tr_keeping),
      .value      (tr_value_q),
      .has_beat   (tr_has_beat_q),
      .row        (tr_row_q),
      .high       (tr_high_q),
      .hit        (tr_write_hit),
      .write_free (p_write),
      .stored     (lemma_memory)
  );

  // Rows the tracked frame spans
  wire [10:0] tr_len_beats = (tr_len_q + 11'd3) >> 2;
  wire [10:0] tr_span = tr_len_beats + {10'd0, tr_start_q[0]} + 11'd1;
  wire [2:0] tr_rows_total = tr_span[3:1];
  wire [1:0] tr_start_row = tr_start_q[2:1];
  wire [1:0] tr_next_row = tr_start_row + tr_rows_read_q[1:0];

  wire tr_at_head = (tr_state_q == TR_HELD) && (tr_ahead_q == 3'd0);
  wire tr_dec_now = (tr_state_q == TR_HELD) && dec_t && (tr_dec_ahead_q == 3'd0) && !tr_decided_q;
  wire tr_decided = tr_decided_q || tr_dec_now;
  wire tr_pass = tr_decided_q ? tr_pass_q : decision_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_state_q <= TR_IDLE;
      tr_start_q <= 3'd0;
      tr_len_q <= 11'd0;
      tr_value_q <= 32'd0;
      tr_ahead_q <= 3'd0;
      tr_dec_ahead_q <= 3'd0;
      tr_decided_q <= 1'b0;
      tr_pass_q <= 1'b0;
      tr_rows_read_q <= 3'd0;
      tr_land_q <= 1'b0;
      tr_popped_q <= 1'b0;
    end else begin
      tr_land_q <= tr_at_head && t_rd_en && tr_has_beat_q && (t_rd_addr == tr_row_q);

      if (tr_first) tr_start_q <= {wr_row, wr_high};
      if (tr_capture && wr_en) tr_value_q <= s_tdata;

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
        TR_CLOSED: begin
          // event_push in this cycle says the frame was kept
          if (event_push) begin
            tr_state_q <= TR_HELD;
            tr_ahead_q <= held_q - {2'd0, t_hd_pop};
            tr_dec_ahead_q <= undecided_q - {2'd0, dec_t};
          end else begin
            tr_state_q <= TR_DONE;
          end
        end
        TR_HELD: begin
          if (t_hd_pop) begin
            if (tr_ahead_q != 3'd0) tr_ahead_q <= tr_ahead_q - 3'd1;
            else begin
              tr_state_q  <= TR_DONE;
              tr_popped_q <= 1'b1;
            end
          end
          if (dec_t && !tr_decided_q) begin
            if (tr_dec_ahead_q != 3'd0) tr_dec_ahead_q <= tr_dec_ahead_q - 3'd1;
            else begin
              tr_decided_q <= 1'b1;
              tr_pass_q <= decision_pass;
            end
          end
          if (tr_at_head && t_rd_en) tr_rows_read_q <= tr_rows_read_q + 3'd1;
        end
        default: ;
      endcase
    end
  end

  // Ownership: no write lands on the tracked beat (p_write above), and the
  // head descriptor is the tracked frame's own once every frame ahead of it
  // is popped
  wire p_head = !tr_at_head || (t_hd_valid && (t_hd_start == tr_start_q) &&
                                (t_hd_len == tr_len_q) && (!tr_decided_q ||
                                 (t_hd_decided && (t_hd_pass == tr_pass_q))));

  // Order and once: the reader reads only a passed head, the tracked frame's
  // rows in order and each once, pops it with its last row or, discarded,
  // unread, and gets the stored data
  wire p_read_head = !t_rd_en || (t_hd_valid && t_hd_decided && t_hd_pass);
  wire p_read = !(tr_at_head && t_rd_en) || (tr_decided && tr_pass &&
                                             (t_rd_addr == tr_next_row) &&
                                             (tr_rows_read_q < tr_rows_total));
  wire p_pop = !(tr_at_head && t_hd_pop) || (tr_decided && (tr_pass ?
      (t_rd_en && (tr_rows_read_q + 3'd1 == tr_rows_total)) : (tr_rows_read_q == 3'd0)));
  wire [31:0] landed = tr_high_q ? t_rd_data[63:32] : t_rd_data[31:0];
  wire p_data = !tr_land_q || (landed == tr_value_q);

  // Strengthening lemmas, compiled in with LEMMAS. They read mms_frer_in's
  // pointers, descriptor store and head register, and the reader's registers,
  // by hierarchical name.
  localparam integer DESC_LEN_LSB = 66;
  localparam integer DESC_START_LSB = 77;

  function automatic [2:0] rows_of(input logic [2:0] start, input logic [10:0] len);
    logic [4:0] span;
    begin
      span    = {1'b0, beats_of(len)} + {4'd0, start[0]} + 5'd1;
      rows_of = span[3:1];
    end
  endfunction

  wire [3:0] wr_ptr = u_in.in_wr_ptr_q;
  wire [3:0] start_ptr = u_in.in_start_ptr_q;
  wire [3:0] rel_ptr = u_in.in_release_ptr_q;
  wire [2:0] alloc_ptr = u_in.in_alloc_ptr_q;
  wire [2:0] desc_ptr = u_in.in_desc_ptr_q;
  wire [2:0] ev_ptr = u_in.in_event_ptr_q;
  wire [2:0] dec_ptr = u_in.in_decision_ptr_q;
  wire [2:0] head_ptr = u_in.in_head_ptr_q;
  wire [3:0] used = wr_ptr - rel_ptr;
  wire [3:0] committed = start_ptr - rel_ptr;
  wire [2:0] written = desc_ptr - head_ptr;
  wire [2:0] issued = ev_ptr - head_ptr;
  wire [2:0] decided = dec_ptr - head_ptr;
  wire kept_s1 = u_in.in_kept_s1;

  // Pointers and queue distances
  wire lemma_space = (used <= 4'd8) && (committed <= used) &&
      ((alloc_ptr - head_ptr) <= 3'd4) && ((alloc_ptr - desc_ptr) == {2'd0, kept_s1}) &&
      (!kept_s1 || (u_in.in_slot_s1 == desc_ptr[1:0])) && (decided <= issued) &&
      (issued <= written) && (u_in.in_close_s1 || !kept_s1) &&
      (in_frame_q == u_in.in_mid_q) && (u_in.in_mid_q || (wr_ptr == start_ptr));

  // Event flags: only written slots that have not issued wait, and a late
  // lookup completes one of them
  wire [2:0] waiting_events = desc_ptr - ev_ptr;
  wire [1:0] late_offset = u_in.in_late_slot_s2 - ev_ptr[1:0];
  logic lemma_events;
  always_comb begin
    lemma_events = u_in.in_event_valid_q == u_in.in_event_ready_q[ev_ptr[1:0]];
    for (int k = 0; k < 4; k++) begin
      if (!(k < waiting_events) && u_in.in_event_ready_q[slot_at(ev_ptr, k)]) lemma_events = 1'b0;
    end
    if (u_in.in_late_s2 && (!({1'b0, late_offset} < waiting_events) ||
                            u_in.in_event_ready_q[u_in.in_late_slot_s2]))
      lemma_events = 1'b0;
  end

  // The frame being received has stored every beat before its oversize
  // point, unless it is off or out of room
  wire [3:0] frame_stored = wr_ptr - start_ptr;
  wire [3:0] frame_due = (u_in.in_beat_q >= 9'd7) ? 4'd7 : u_in.in_beat_q[3:0];
  wire lemma_frame = !u_in.in_mid_q || (u_in.in_beat_q != 9'd0) && (u_in.in_off_q ? (frame_stored == 4'd0) :
      (u_in.in_no_room_q ? (frame_stored <= frame_due) : (frame_stored == frame_due)));

  // Harness counters follow the queue
  wire lemma_counts = (held_q == written) && (undecided_q == desc_ptr - dec_ptr) &&
      (issued_q == ev_ptr - dec_ptr);

  // Written descriptors lie back to back from the release pointer, and the
  // frame in the close stage follows them up to the start pointer. Their
  // beats add up to the committed count.
  logic [3:0][2:0] chain_starts;
  logic [3:0][10:0] chain_lens;
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      chain_starts[k] = u_in.u_desc.mem_q[slot_at(head_ptr, k)][DESC_START_LSB+:3];
      chain_lens[k]   = u_in.u_desc.mem_q[slot_at(head_ptr, k)][DESC_LEN_LSB+:11];
    end
  end

  wire chain_ok;
  wire [3:0] chain_end;
  wire [5:0] chain_beats;

  mms_frer_buf_chain u_chain (
      .count      (written),
      .origin     (rel_ptr),
      .starts     (chain_starts),
      .lengths    (chain_lens),
      .older_kept (kept_s1),
      .older_start(u_in.in_start_s1),
      .older_len  (u_in.in_len_s1),
      .newer_kept (1'b0),
      .newer_start(3'd0),
      .newer_len  (11'd0),
      .ok         (chain_ok),
      .chain_end  (chain_end),
      .chain_beats(chain_beats)
  );

  wire  lemma_chain = chain_ok && (chain_end[2:0] == start_ptr[2:0]);
  wire  lemma_total = chain_beats == {2'd0, committed};

  // The head register is the descriptor at the head, with its decision
  logic lemma_flags;
  always_comb begin
    lemma_flags = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (u_in.in_decided_q[slot_at(head_ptr, k)] != (k < decided)) lemma_flags = 1'b0;
    end
  end
  wire [1:0] head_slot = head_ptr[1:0];
  wire lemma_head = (u_in.in_head_valid_q == (written != 3'd0)) && (!u_in.in_head_valid_q ||
      ((u_in.in_head_desc_q[DESC_START_LSB+:3] == u_in.u_desc.mem_q[head_slot][DESC_START_LSB+:3]) &&
       (u_in.in_head_desc_q[DESC_LEN_LSB+:11] == u_in.u_desc.mem_q[head_slot][DESC_LEN_LSB+:11]) &&
       (u_in.in_head_decided_q == u_in.in_decided_q[head_slot]) &&
       (!u_in.in_head_decided_q || u_in.in_head_pass_q == u_in.in_pass_q[head_slot])));

  // The reader, while it reads a frame of the tracked port, reads the head, which has
  // passed, row by row
  wire [2:0] head_rows = rows_of(t_hd_start, t_hd_len);
  wire reading_t = u_elim.el_busy_q && (u_elim.el_port_q == TRACK_PORT);
  wire lemma_reader = !reading_t || (u_in.in_head_valid_q && u_in.in_head_decided_q &&
      u_in.in_head_pass_q && (u_elim.el_rows_q != 2'd0) && ({1'b0, u_elim.el_rows_q} < head_rows) &&
      (u_elim.el_row_q == t_hd_start[2:1] + (head_rows[1:0] - u_elim.el_rows_q)));

  // The tracked frame against the design
  wire [2:0] tr_slot_offset = {tr_row_q, tr_high_q} - tr_start_q;
  wire tr_beat_inside = !tr_has_beat_q || ({1'b0, tr_slot_offset} < beats_of(tr_len_q));
  wire [2:0] tr_desc_slot = head_ptr + tr_ahead_q;
  wire [1:0] tr_desc_index = tr_desc_slot[1:0];
  wire [3:0] tr_stored = wr_ptr - start_ptr;
  wire [2:0] tr_stored_offset = {tr_row_q, tr_high_q} - start_ptr[2:0];
  wire tr_clean = !u_in.in_no_room_q && !u_in.in_off_q;
  wire lemma_idle = ((tr_state_q != TR_IDLE) || ((tr_beats_q == 4'd0) && !tr_has_beat_q)) &&
      (!(tr_state_q == TR_IDLE || tr_state_q == TR_RECV || tr_state_q == TR_CLOSED) ||
       (!tr_decided_q && (tr_rows_read_q == 3'd0) && !tr_land_q)) && (tr_state_q <= TR_DONE);
  wire lemma_recv = (tr_state_q != TR_RECV) || (u_in.in_mid_q && (tr_beats_q != 4'd0) &&
      (tr_beats_q <= 4'd8) && ((tr_beats_q == 4'd8) ? (u_in.in_beat_q >= 9'd8) : (u_in.in_beat_q == {5'd0, tr_beats_q})) &&
      (tr_stored <= 4'd7) && (!tr_clean || tr_beats_q == 4'd8 ||
       (tr_stored == tr_beats_q && start_ptr[2:0] == tr_start_q)) &&
      (!tr_has_beat_q || (({1'b0, tr_stored_offset} < tr_stored) && ({1'b0, track_beat_k} < tr_beats_q))));
  wire lemma_closed = (tr_state_q != TR_CLOSED) || (u_in.in_close_s1 && (!kept_s1 ||
      ((u_in.in_start_s1 == tr_start_q) && (u_in.in_len_s1 == tr_len_q) && tr_beat_inside)));
  wire lemma_held = (tr_state_q != TR_HELD) || ((tr_ahead_q < written) &&
      (u_in.u_desc.mem_q[tr_desc_index][DESC_START_LSB+:3] == tr_start_q) &&
      (u_in.u_desc.mem_q[tr_desc_index][DESC_LEN_LSB+:11] == tr_len_q) &&
      tr_beat_inside &&
      (tr_decided_q ? ((tr_ahead_q < decided) && (u_in.in_pass_q[tr_desc_index] == tr_pass_q)) :
       ((tr_ahead_q >= decided) && (tr_dec_ahead_q == tr_ahead_q - decided))));
  wire lemma_rows = (tr_state_q != TR_HELD) || (tr_ahead_q != 3'd0 ? (tr_rows_read_q == 3'd0) :
      (reading_t ? (tr_rows_read_q == rows_of(
      tr_start_q, tr_len_q
  ) - {1'b0, u_elim.el_rows_q}) : (tr_rows_read_q == 3'd0)));

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_OWNER
      a_write : assert property (p_write);
      a_head : assert property (p_head);
`endif
`ifdef CHECK_ORDER
      a_read_head : assert property (p_read_head);
      a_read : assert property (p_read);
      a_pop : assert property (p_pop);
      a_data : assert property (p_data);
`endif
`ifdef LEMMAS
      a_lemma_space : assert (lemma_space);
      a_lemma_counts : assert (lemma_counts);
      a_lemma_events : assert (lemma_events);
      a_lemma_frame : assert (lemma_frame);
      a_lemma_chain : assert (lemma_chain);
      a_lemma_total : assert (lemma_total);
      a_lemma_flags : assert (lemma_flags);
      a_lemma_head : assert (lemma_head);
      a_lemma_reader : assert (lemma_reader);
      a_lemma_idle : assert (lemma_idle);
      a_lemma_recv : assert (lemma_recv);
      a_lemma_closed : assert (lemma_closed);
      a_lemma_held : assert (lemma_held);
      a_lemma_rows : assert (lemma_rows);
      a_lemma_memory : assert (lemma_memory);
`endif
`ifdef COVER_BUFFER
      c_land : cover (tr_land_q);
      c_wrap :
      cover (tr_has_beat_q && tr_row_q == 2'd0 && tr_start_q[2:1] == 2'd3 && tr_state_q == TR_HELD);
      c_four_held : cover (held_q == 3'd4 && tr_at_head);
      c_reuse : cover (tr_write_hit && tr_popped_q && tr_has_beat_q);
`endif
    end
  end

endmodule
