// One egress of the send buffer harness: the beats it takes from the buffer,
// the frames it sends, and its lemmas. PORT is the egress's mask bit. With
// DISCARD the egress may be in discard mode, and a frame it skips leaves its
// queue with none of its beats taken or only the first few.
module mms_frer_buf_egress #(
    parameter int PORT    = 0,
    parameter bit DISCARD = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    // commits, and the descriptors in queue order from the head
    input  logic              commit_mine,
    input  logic [ 2:0]       head_ptr,
    input  logic [ 2:0]       stored,
    input  logic [ 3:0][33:0] queued,
    input  logic [33:0]       front_desc,
    input  logic [33:0]       back_desc,
    input  logic [63:0]       rd_data,
    // the egress's prefetch, its two queue entries and the read in flight
    input  logic [ 2:0]       prefetch_ptr,
    input  logic              front_valid,
    input  logic              back_valid,
    input  logic [ 2:0]       front_index,
    input  logic [ 2:0]       back_index,
    input  logic [ 2:0]       front_beat,
    input  logic [ 2:0]       back_beat,
    input  logic [ 2:0]       front_left,
    input  logic [ 2:0]       back_left,
    input  logic [28:0]       front_info,
    input  logic [28:0]       back_info,
    input  logic              front_started,
    input  logic              fetch_go,
    input  logic              fetch_pair,
    input  logic              fetch_next,
    input  logic [30:0]       fetch_meta0,
    input  logic [30:0]       fetch_meta1,
    input  logic              rd_valid,
    input  logic              rd_upper,
    input  logic              rd_pair,
    input  logic [31:0]       in0_data,
    // discard mode
    input  logic              discarding,
    input  logic              flushing,
    input  logic              flush_open,
    input  logic              closing,
    input  logic [ 2:0]       skip_end,
    input  logic              skip,
    // output stream
    input  logic              m_tvalid,
    input  logic              m_tready,
    input  logic [31:0]       m_tdata,
    input  logic              m_tlast,
    input  logic [13:0]       m_tuser_len,
    // tracked frame
    input  logic              tr_committed,
    input  logic              tr_held,
    input  logic              tr_mine,
    input  logic [ 2:0]       tr_offset,
    input  logic [ 2:0]       tr_start,
    input  logic [10:0]       tr_len,
    input  logic              tr_tag,
    input  logic              tr_has_beat,
    input  logic              tr_high,
    input  logic [ 2:0]       track_beat,
    input  logic [31:0]       tr_value,
    input  logic [ 7:0]       tr_octet,
    input  logic [10:0]       tr_out_len,
    input  logic [10:0]       tr_out_beats,
    input  logic [ 3:0]       out_beat_index,
    input  logic [ 4:0]       out_lane_lsb,
    output logic              egress_end,
    output logic              tracked_next,
    output logic              tracked_cut,
    output logic              p_fetch,
    output logic              p_land,
    output logic              p_frame,
    output logic              p_spurious,
    output logic              lemma_range,
    output logic              lemma_reader
);

  import mms_frer_buf_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Committed frames of the mask whose last beat has not left, and the beat
  // position within the current frame
  logic [3:0] pending_q;
  logic [3:0] out_beat_q;
  wire out_beat = m_tvalid && m_tready;
  assign egress_end = out_beat && m_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 4'd0;
      out_beat_q <= 4'd0;
    end else begin
      pending_q <= pending_q + {3'd0, commit_mine} - {3'd0, egress_end};
      if (out_beat) out_beat_q <= m_tlast ? 4'd0 : out_beat_q + 4'd1;
    end
  end

  // The tracked frame to its last beat, also after the release, since the
  // egress may read ahead
  logic follow_q;
  logic [3:0] ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q <= 1'b0;
      ahead_q  <= 4'd0;
    end else begin
      if (tr_committed) begin
        follow_q <= commit_mine;
        ahead_q  <= pending_q - {3'd0, egress_end};
      end
      if (follow_q && egress_end) begin
        if (ahead_q != 4'd0) ahead_q <= ahead_q - 4'd1;
        else follow_q <= 1'b0;
      end
    end
  end

  // Beats taken from the buffer: each read takes the beat at the head
  // frame's next position and, from the same row, the one after it or the
  // next frame's first, each with its frame's first and last flags. The
  // tracked beat's data is checked where the read lands.
  wire fetch_two = fetch_pair || fetch_next;
  wire [2:0] slot0 = front_beat;
  wire [2:0] slot1 = fetch_next ? back_beat : front_beat + 3'd1;
  logic [3:0] fetch_pending_q;
  logic [3:0] fetch_ahead_q;
  logic fetch_track_q;
  logic [3:0] fetch_index_q;
  logic [1:0] flight_q;
  logic [3:0] fetch_pending_next;
  logic [3:0] fetch_ahead_next;
  logic fetch_track_next;
  logic [3:0] fetch_index_next;
  logic [1:0] flight_next;

  wire skipped = DISCARD && skip;

  always_comb begin
    fetch_pending_next = fetch_pending_q + {3'd0, commit_mine};
    fetch_ahead_next = fetch_ahead_q;
    fetch_track_next = fetch_track_q;
    fetch_index_next = fetch_index_q;
    flight_next = 2'b00;
    p_fetch = 1'b1;

    // A skipped frame leaves like one whose last beat was taken
    if (skipped) begin
      if (fetch_pending_q == 4'd0) p_fetch = 1'b0;
      fetch_pending_next = fetch_pending_next - 4'd1;
      if (fetch_track_next && fetch_ahead_next != 4'd0) fetch_ahead_next = fetch_ahead_next - 4'd1;
      else fetch_track_next = 1'b0;
    end
    for (int beat = 0; beat < 2; beat++) begin
      automatic logic taken = fetch_go && (beat == 0 || fetch_two);
      automatic logic [30:0] meta = (beat == 0) ? fetch_meta0 : fetch_meta1;
      automatic logic [2:0] slot = (beat == 0) ? slot0 : slot1;
      if (taken) begin
        if (fetch_pending_q == 4'd0) p_fetch = 1'b0;
        if (meta[29]) fetch_pending_next = fetch_pending_next - 4'd1;
        if (fetch_track_next && fetch_ahead_next != 4'd0) begin
          if (meta[29]) fetch_ahead_next = fetch_ahead_next - 4'd1;
        end else if (fetch_track_next) begin
          if (meta[30] != (fetch_index_next == 4'd0)) p_fetch = 1'b0;
          if (meta[29] != (fetch_index_next + 4'd1 == beats_of(tr_len))) p_fetch = 1'b0;
          if (meta[28:18] != tr_len || meta[1] != tr_tag) p_fetch = 1'b0;
          if (slot != tr_start + fetch_index_next[2:0]) p_fetch = 1'b0;
          if (tr_has_beat && fetch_index_next == {1'b0, track_beat}) flight_next[beat] = 1'b1;
          fetch_index_next = fetch_index_next + 4'd1;
          if (meta[29]) fetch_track_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q <= 4'd0;
      fetch_ahead_q <= 4'd0;
      fetch_track_q <= 1'b0;
      fetch_index_q <= 4'd0;
      flight_q <= 2'b00;
    end else begin
      fetch_pending_q <= fetch_pending_next;
      flight_q <= flight_next;
      if (tr_committed && commit_mine) begin
        // A frame is never read in its commit cycle, so this cycle's reads
        // belong to older frames
        fetch_track_q <= 1'b1;
        fetch_ahead_q <= fetch_pending_next - 4'd1;
        fetch_index_q <= 4'd0;
      end else begin
        fetch_track_q <= fetch_track_next;
        fetch_ahead_q <= fetch_ahead_next;
        fetch_index_q <= fetch_index_next;
      end
    end
  end

  // The tracked frame skipped after some of its beats were taken
  assign tracked_cut = skipped && fetch_track_q && (fetch_ahead_q == 4'd0) &&
      (fetch_index_q != 4'd0);

  // Where the read lands, the tracked beat enters the egress with its data
  assign p_land = ((flight_q[0] && (in0_data != tr_value)) ||
                   (flight_q[1] && (rd_data[63:32] != tr_value))) ? 1'b0 : 1'b1;

  // Once the frames ahead have left, the next frame is the tracked one, with
  // its length, its followed octet in place and its last beat where the
  // length puts it. Nothing leaves that was not committed for this egress.
  assign tracked_next = follow_q && (ahead_q == 4'd0);
  assign p_frame = !(tracked_next && out_beat) ||
      (((out_beat_q != 4'd0) || (m_tuser_len == {3'd0, tr_out_len})) &&
       (m_tlast == ({7'd0, out_beat_q} + 11'd1 == tr_out_beats)) &&
       (!tr_has_beat || (out_beat_q != out_beat_index) ||
        (m_tdata[out_lane_lsb+:8] == tr_octet)));
  assign p_spurious = !(out_beat && (out_beat_q == 4'd0)) || (pending_q != 4'd0);

  // The prefetch pointer and the queue entries lie between the head and the
  // tail, in order
  wire holding = flushing && !flush_open;
  assign lemma_range = ((prefetch_ptr - head_ptr) <= stored) &&
      (!front_valid || ((front_index - head_ptr) < (prefetch_ptr - head_ptr))) &&
      (!back_valid || (front_valid && ((back_index - head_ptr) < (prefetch_ptr - head_ptr)) &&
                     ((front_index - head_ptr) < (back_index - head_ptr)))) &&
      (!holding || (((skip_end - head_ptr) <= stored) &&
                    ((prefetch_ptr - head_ptr) <= (skip_end - head_ptr))));

  // Outside DISCARD the stall limit is 0, so there is no discard mode. The
  // queue entries are descriptors of the mask with their fetch progress, no
  // frame of the mask is passed over, and the counts above follow the
  // egress's position.
  wire  [2:0] prefetch_offset = prefetch_ptr - head_ptr;
  wire  [2:0] front_offset = front_index - head_ptr;
  wire  [2:0] back_offset = back_index - head_ptr;
  wire  [2:0] fetch_front = front_valid ? front_offset : prefetch_offset;
  wire  [2:0] front_fetched = front_beat - front_desc[FR_GEN_DESC_START_LSB+:3];
  logic [3:0] mask_rest;
  logic [3:0] mask_before_tracked;

  always_comb begin
    lemma_reader = DISCARD || (!discarding && !flushing && !flush_open && !closing);
    if (front_valid) begin
      if (!(front_offset < prefetch_offset) || !front_desc[PORT]) lemma_reader = 1'b0;
      if (front_info != {front_desc[FR_GEN_DESC_LEN_LSB+:11], front_desc[FR_GEN_DESC_SEQ_LSB+:16],
                      front_desc[FR_GEN_DESC_TAG], front_desc[FR_GEN_DESC_VLAN]})
        lemma_reader = 1'b0;
      if (front_left == 3'd0 || {1'b0, front_fetched} + {1'b0, front_left} != beats_of(
              front_desc[FR_GEN_DESC_LEN_LSB+:11]
          ))
        lemma_reader = 1'b0;
      if (front_started != (front_fetched != 3'd0)) lemma_reader = 1'b0;
    end
    if (back_valid) begin
      if (!front_valid || !(front_offset < back_offset) || !(back_offset < prefetch_offset) ||
          !back_desc[PORT])
        lemma_reader = 1'b0;
      if (back_info != {back_desc[FR_GEN_DESC_LEN_LSB+:11], back_desc[FR_GEN_DESC_SEQ_LSB+:16],
                      back_desc[FR_GEN_DESC_TAG], back_desc[FR_GEN_DESC_VLAN]})
        lemma_reader = 1'b0;
      if (back_beat != back_desc[FR_GEN_DESC_START_LSB+:3] || {1'b0, back_left} != beats_of(
              back_desc[FR_GEN_DESC_LEN_LSB+:11]
          ))
        lemma_reader = 1'b0;
    end

    mask_rest = 4'd0;
    mask_before_tracked = 4'd0;
    for (int k = 0; k < 4; k++) begin
      if (k < stored && queued[k][PORT]) begin
        // Between the queue entries and the prefetch pointer only the
        // entries themselves are of this mask
        if (front_valid && k > front_offset && k < prefetch_offset && !(back_valid && k == back_offset))
          lemma_reader = 1'b0;
        if (k >= prefetch_offset) mask_rest = mask_rest + 4'd1;
        if (k >= prefetch_offset && k < tr_offset) mask_before_tracked = mask_before_tracked + 4'd1;
      end
    end
    if (fetch_pending_q != {3'd0, front_valid} + {3'd0, back_valid} + mask_rest)
      lemma_reader = 1'b0;

    if (fetch_track_q) begin
      if (!tr_held || !tr_mine || tr_offset < fetch_front) lemma_reader = 1'b0;
      if (fetch_ahead_q != {3'd0, front_valid && front_offset < tr_offset} +
          {3'd0, back_valid && back_offset < tr_offset} + mask_before_tracked)
        lemma_reader = 1'b0;
      if (fetch_index_q != ((front_valid && front_offset == tr_offset) ? {1'b0, front_fetched} : 4'd0))
        lemma_reader = 1'b0;
    end else if (tr_held && tr_mine && !(tr_offset < fetch_front)) begin
      lemma_reader = 1'b0;
    end

    if (flight_q[0] && (!rd_valid || rd_upper != tr_high ||
                        (tr_high ? rd_data[63:32] : rd_data[31:0]) != tr_value))
      lemma_reader = 1'b0;
    if (flight_q[1] && (!rd_valid || !rd_pair || !tr_high || rd_data[63:32] != tr_value))
      lemma_reader = 1'b0;
  end

endmodule
