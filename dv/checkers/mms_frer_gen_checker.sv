// Bound assertions for mms_frer_gen

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_gen_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_tvalid,
    input logic         s_tready,
    input logic [ 31:0] s_tdata,
    input logic [  3:0] s_tkeep,
    input logic         s_tlast,
    input logic [ 15:0] s_tuser,
    input logic         lookup_valid,
    input logic         install_valid,
    input logic [  3:0] install_stream,
    input logic [255:0] gen_seq,
    input logic         cnt_frame,
    input logic         cnt_abort,
    input logic         cnt_len_err,
    input logic         cnt_unmatched,
    input logic         cnt_sent_valid,
    input logic [  5:0] desc_tail,
    input logic [  5:0] a_desc_ptr,
    input logic [  5:0] b_desc_ptr,
    input logic         rd_slot,
    input logic         a_rd_en,
    input logic [  8:0] a_rd_addr,
    input logic         b_rd_en,
    input logic [  8:0] b_rd_addr,
    input logic [ 10:0] gen_wr_ptr_q,
    input logic [ 10:0] gen_release_ptr_q,
    input logic [  5:0] gen_reserve_q,
    input logic [  5:0] gen_head_q,
    input logic         frame_store,
    input logic         commit_write,
    input logic [ 40:0] commit_desc,
    input logic [  3:0] commit_stream
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BUF_BEATS = 2 * FR_GEN_ROWS;

  // Shadow of the committed descriptors: start beat and beat count
  int unsigned shadow_start[FR_DESC_DEPTH];
  int unsigned shadow_beats[FR_DESC_DEPTH];
  int unsigned commit_end;
  int unsigned shadow_seq[FR_STREAMS];

  function automatic int unsigned len_beats(logic [FR_LEN_W-1:0] len);
    return (int'(len) + 3) / 4;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_end <= 0;
      for (int i = 0; i < FR_STREAMS; i++) shadow_seq[i] <= 0;
    end else begin
      if (commit_write) begin
        shadow_start[desc_tail[FR_DESC_IDX_W-1:0]] <= int'(commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W]);
        shadow_beats[desc_tail[FR_DESC_IDX_W-1:0]] <= len_beats(
            commit_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W]
        );
        commit_end <= (int'(commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W]) + len_beats(
            commit_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W]
        )) % BUF_BEATS;
      end
      for (int i = 0; i < FR_STREAMS; i++) begin
        if (install_valid && int'(install_stream) == i) shadow_seq[i] <= 0;
        else if (commit_write && commit_desc[FR_GEN_DESC_TAG] && int'(commit_stream) == i)
          shadow_seq[i] <= (shadow_seq[i] + 1) % 65536;
      end
    end
  end

  // A reader's live range runs from the start of its next descriptor to the
  // end of the committed frames; a row it reads must hold a beat of it
  function automatic bit row_live(logic [5:0] ptr, logic [8:0] row);
    int unsigned lo;
    int unsigned span;
    int unsigned beat0;
    if (ptr == desc_tail) return 0;
    lo   = shadow_start[ptr[FR_DESC_IDX_W-1:0]];
    span = (commit_end + BUF_BEATS - lo) % BUF_BEATS;
    if (span == 0) span = BUF_BEATS;
    beat0 = 2 * int'(row);
    return ((beat0 + BUF_BEATS - lo) % BUF_BEATS < span) ||
        ((beat0 + 1 + BUF_BEATS - lo) % BUF_BEATS < span);
  endfunction

  wire [10:0] level = gen_wr_ptr_q - gen_release_ptr_q;
  wire [5:0] used = gen_reserve_q - gen_head_q;
  wire [5:0] stored = desc_tail - gen_head_q;
  wire [5:0] a_behind = a_desc_ptr - gen_head_q;
  wire [5:0] b_behind = b_desc_ptr - gen_head_q;
  wire a_read = a_rd_en && !rd_slot;
  wire b_read = b_rd_en && rd_slot;

  // Host stream rules, and tready registered from the state after each edge
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> $stable(
      {s_tdata, s_tkeep, s_tlast, s_tuser}
  ));

  a_tready_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_tready == ((int'(level) < BUF_BEATS) && (int'(used) < FR_DESC_DEPTH)));

  // Checked one edge on, because a synchronizer that starts low has no
  // falling edge, and the flops then take the reset at the first clock edge
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready);

  // Buffer and descriptor queue bounds
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= BUF_BEATS);

  a_no_store_full :
  assert property (@(posedge clk) disable iff (!rst_n) frame_store |-> int'(level) < BUF_BEATS);

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= FR_DESC_DEPTH);

  a_reserved_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) - int'(stored) inside {[0 : 2]});

  a_commit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> int'(stored) < FR_DESC_DEPTH);

  a_frames_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |-> int'(commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W]) == commit_end);

  // Readers stay between the head and the tail, and space returns only from
  // a head that both are past, one frame and its own beats at a time
  a_readers_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) a_behind <= stored && b_behind <= stored);

  a_release_both_past :
  assert property (@(posedge clk) disable iff (!rst_n) gen_head_q != $past(
      gen_head_q
  ) |-> $past(
      a_behind
  ) != 0 && $past(
      b_behind
  ) != 0);

  a_release_one :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> gen_head_q == $past(
      gen_head_q
  ) || gen_head_q == $past(
      gen_head_q
  ) + 6'd1);

  a_release_space :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && gen_head_q != $past(
      gen_head_q
  ) |-> int'(gen_release_ptr_q) == (int'($past(
      gen_release_ptr_q
  )) + shadow_beats[$past(
      gen_head_q[FR_DESC_IDX_W-1:0]
  )]) % (2 * BUF_BEATS));

  a_space_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) gen_release_ptr_q != $past(
      gen_release_ptr_q
  ) |-> gen_head_q != $past(
      gen_head_q
  ));

  // No read of a released or uncommitted row
  a_read_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) a_read |-> row_live(a_desc_ptr, a_rd_addr));

  a_read_live_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_read |-> row_live(b_desc_ptr, b_rd_addr));

  // Read slots alternate
  a_slot_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rd_slot != $past(rd_slot));

  // Sequence numbers and commit strobes
  a_seq_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write && commit_desc[FR_GEN_DESC_TAG] |-> int'(commit_desc[FR_GEN_DESC_SEQ_LSB+:FR_SEQ_W]) == shadow_seq[commit_stream]);

  // GenSeqNum shows the increment one edge after the commit
  a_seq_out :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      commit_write
  ) |-> int'(gen_seq[16*commit_stream+:16]) == shadow_seq[commit_stream]);

  a_untagged_seq_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write && !commit_desc[FR_GEN_DESC_TAG] |-> commit_desc[FR_GEN_DESC_SEQ_LSB+:FR_SEQ_W] == '0);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cnt_abort, cnt_len_err, cnt_unmatched, cnt_sent_valid}
  ));

  a_outcome_counts_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_abort || cnt_len_err || cnt_unmatched || cnt_sent_valid |-> cnt_frame);

  a_commit_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (cnt_unmatched || cnt_sent_valid) == $past(
      commit_write
  ));

  a_lookup_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |=> !lookup_valid);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == BUF_BEATS);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(used) == FR_DESC_DEPTH);
  c_release_with_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && gen_head_q != $past(
      gen_head_q
  ));
  c_both_read :
  cover property (@(posedge clk) disable iff (!rst_n) a_read ##1 b_read);

endmodule

bind mms_frer_gen mms_frer_gen_checker u_gen_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_tvalid         (s_tvalid),
    .s_tready         (s_tready),
    .s_tdata          (s_tdata),
    .s_tkeep          (s_tkeep),
    .s_tlast          (s_tlast),
    .s_tuser          (s_tuser),
    .lookup_valid     (lookup_valid),
    .install_valid    (install_valid),
    .install_stream   (install_stream),
    .gen_seq          (gen_seq),
    .cnt_frame        (cnt_frame),
    .cnt_abort        (cnt_abort),
    .cnt_len_err      (cnt_len_err),
    .cnt_unmatched    (cnt_unmatched),
    .cnt_sent_valid   (cnt_sent_valid),
    .desc_tail        (desc_tail),
    .a_desc_ptr       (a_desc_ptr),
    .b_desc_ptr       (b_desc_ptr),
    .rd_slot          (rd_slot),
    .a_rd_en          (a_rd_en),
    .a_rd_addr        (a_rd_addr),
    .b_rd_en          (b_rd_en),
    .b_rd_addr        (b_rd_addr),
    .gen_wr_ptr_q     (gen_wr_ptr_q),
    .gen_release_ptr_q(gen_release_ptr_q),
    .gen_reserve_q    (gen_reserve_q),
    .gen_head_q       (gen_head_q),
    .frame_store      (frame_store),
    .commit_write     (commit_write),
    .commit_desc      (commit_desc),
    .commit_stream    (commit_stream)
);
