// Bound assertions for mms_frer_in

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_in_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic [31:0] s_tdata,
    input logic [ 3:0] s_tkeep,
    input logic        s_tlast,
    input logic [71:0] s_tuser,
    input logic        lookup_valid,
    input logic        event_push,
    input logic        event_valid,
    input logic [24:0] event_data,
    input logic        event_ready,
    input logic        decision_valid,
    input logic        decision_pass,
    input logic        head_valid,
    input logic        head_decided,
    input logic        head_pass,
    input logic [10:0] head_start,
    input logic [10:0] head_len,
    input logic        head_pop,
    input logic        rd_en,
    input logic [ 9:0] rd_addr,
    input logic [63:0] rd_data,
    input logic        cnt_frame,
    input logic        cnt_bad,
    input logic        cnt_no_room,
    input logic        cnt_oversize,
    input logic        store,
    input logic        close,
    input logic        kept,
    input logic [11:0] in_wr_ptr_q,
    input logic [11:0] in_start_ptr_q,
    input logic [11:0] in_release_ptr_q,
    input logic [ 5:0] in_alloc_ptr_q,
    input logic [ 5:0] in_desc_ptr_q,
    input logic [ 5:0] in_event_ptr_q,
    input logic [ 5:0] in_decision_ptr_q,
    input logic [ 5:0] in_head_ptr_q
);

  // The shared header holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BUF_BEATS = 2 * FR_RX_ROWS;

  // Queue distances from the head, each at most the depth
  logic [5:0] held, written, issued, decided;
  assign held    = in_alloc_ptr_q - in_head_ptr_q;
  assign written = in_desc_ptr_q - in_head_ptr_q;
  assign issued  = in_event_ptr_q - in_head_ptr_q;
  assign decided = in_decision_ptr_q - in_head_ptr_q;

  // Buffer ranges in beats: committed frames, then the frame being written
  logic [11:0] used, committed;
  assign used      = in_wr_ptr_q - in_release_ptr_q;
  assign committed = in_start_ptr_q - in_release_ptr_q;

  // A read row must still hold a beat of a committed frame
  logic [10:0] lo_offset, hi_offset;
  logic lo_live, hi_live;
  assign lo_offset = {rd_addr, 1'b0} - in_release_ptr_q[10:0];
  assign hi_offset = {rd_addr, 1'b1} - in_release_ptr_q[10:0];
  assign lo_live   = {1'b0, lo_offset} < committed;
  assign hi_live   = {1'b0, hi_offset} < committed;

  // The head frame's beats must be the oldest committed ones
  logic [11:0] head_beats;
  assign head_beats = (12'(head_len) + 12'd3) >> 2;

  // AXI4-Stream slave side
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready);

  a_tready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_tready);

  a_source_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid && $stable(
      {s_tdata, s_tkeep, s_tlast, s_tuser}
  ));

  a_source_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid |-> (s_tlast ? (s_tkeep inside {4'h1, 4'h3, 4'h7, 4'hF}) : (s_tkeep == 4'hF)));

  // Buffer space
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= BUF_BEATS);

  a_committed_inside :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= used);

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> int'(used) < BUF_BEATS);

  a_read_live :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> lo_live || hi_live);

  a_head_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> head_start == in_release_ptr_q[10:0] && head_beats <= committed);

  // Descriptor queue
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) <= FR_DESC_DEPTH);

  a_no_alloc_full :
  assert property (@(posedge clk) disable iff (!rst_n) close && kept |-> int'(held) < FR_DESC_DEPTH);

  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided <= issued && issued <= written && written <= held);

  a_pop_decided :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid && head_decided);

  // The head shows its decision from the cycle the decision arrives
  a_head_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> head_decided == (decided != 6'd0 || decision_valid));

  a_valid_written :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (written != 6'd0));

  // Events in close order, decisions only for issued events
  a_push_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) event_push == $past(close && kept));

  a_event_exists :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> issued < written);

  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ));

  // The event carries a sequence number only for a tagged frame without an
  // encoding error, so events of one frame class compare equal
  a_event_seq_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !(event_data[17] && !event_data[16]) |-> event_data[15:0] == 16'h0000);

  a_decision_issued :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> decided < issued);

  // Counter strobes
  a_count_frames :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_frame == $past(close));

  a_count_one_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cnt_bad, cnt_no_room, cnt_oversize, event_push}
  ));

  a_count_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_bad || cnt_no_room || cnt_oversize || event_push |-> cnt_frame);

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |=> !lookup_valid);

  // Reference of the kept frames, in close order, and of the beats held in
  // the buffer: those of kept frames not yet popped and those stored so far
  // of the frame being received
  typedef struct {
    int unsigned start;
    int unsigned len;
    bit decided;
    bit pass;
  } kept_frame_t;

  kept_frame_t ref_kept[$];
  logic [31:0] ref_data[BUF_BEATS];
  bit ref_held[BUF_BEATS];
  int unsigned ref_frame_slots[$];
  int unsigned ref_frame_beats;
  kept_frame_t ref_closed;
  bit ref_closed_valid;
  int unsigned ref_rows_read;
  bit ref_land_valid;
  bit [1:0] ref_land_halves;
  logic [63:0] ref_land_data;

  function automatic int unsigned frame_rows(kept_frame_t frame);
    return ((frame.start % 2) + (frame.len + 3) / 4 + 1) / 2;
  endfunction

  // A beat of the row that belongs to the frame
  function automatic bit slot_in_frame(kept_frame_t frame, int unsigned slot);
    return (slot + BUF_BEATS - frame.start) % BUF_BEATS < (frame.len + 3) / 4;
  endfunction

  int unsigned store_slot;
  int unsigned close_octets;
  assign store_slot = int'(in_wr_ptr_q) % BUF_BEATS;
  always_comb begin
    close_octets = 4;
    if (!s_tkeep[3]) close_octets = s_tkeep[2] ? 3 : (s_tkeep[1] ? 2 : 1);
  end

  // Checks of this cycle against the reference
  bit front_ok, front_pass, front_decided;
  bit store_free_ok, head_ok, read_ok, pop_ok, land_ok;
  int unsigned undecided_index;
  always_comb begin
    front_ok = ref_kept.size() != 0;
    undecided_index = ref_kept.size();
    for (int i = ref_kept.size() - 1; i >= 0; i--) if (!ref_kept[i].decided) undecided_index = i;
    front_decided = front_ok && (ref_kept[0].decided || (decision_valid && undecided_index == 0));
    front_pass = front_ok && (ref_kept[0].decided ? ref_kept[0].pass : decision_pass);
    store_free_ok = !(store && ref_held[store_slot]);
    head_ok = (head_valid == front_ok) && (!head_valid || (int'(head_start) == ref_kept[0].start &&
                            int'(head_len) == ref_kept[0].len &&
                            (!ref_kept[0].decided || (head_decided && head_pass == ref_kept[0].pass))));
    read_ok = !rd_en || (front_decided && front_pass && ref_rows_read < frame_rows(ref_kept[0]) &&
                         int'(rd_addr) == (ref_kept[0].start / 2 + ref_rows_read) % FR_RX_ROWS);
    pop_ok = !head_pop || (front_decided && (front_pass ? (rd_en && ref_rows_read + 1 == frame_rows(
                                                           ref_kept[0])) : (ref_rows_read == 0)));
    land_ok = !ref_land_valid || ((!ref_land_halves[0] || rd_data[31:0] == ref_land_data[31:0]) &&
                                  (!ref_land_halves[1] || rd_data[63:32] == ref_land_data[63:32]));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_kept.delete();
      ref_frame_slots.delete();
      for (int i = 0; i < BUF_BEATS; i++) ref_held[i] = 1'b0;
      ref_frame_beats <= 0;
      ref_closed_valid <= 1'b0;
      ref_rows_read <= 0;
      ref_land_valid <= 1'b0;
    end else begin
      // Reads land a cycle later with the rows' stored beats
      ref_land_valid <= 1'b0;
      if (rd_en && front_ok) begin
        ref_land_valid <= 1'b1;
        for (int half = 0; half < 2; half++) begin
          ref_land_halves[half] <= slot_in_frame(ref_kept[0], 2 * int'(rd_addr) + half);
          ref_land_data[32*half+:32] <= ref_data[2*int'(rd_addr)+half];
        end
        ref_rows_read <= ref_rows_read + 1;
      end

      if (decision_valid && undecided_index < ref_kept.size()) begin
        ref_kept[undecided_index].decided = 1'b1;
        ref_kept[undecided_index].pass = decision_pass;
      end

      if (head_pop && front_ok) begin
        for (int beat = 0; beat < (ref_kept[0].len + 3) / 4; beat++)
        ref_held[(ref_kept[0].start+beat)%BUF_BEATS] = 1'b0;
        void'(ref_kept.pop_front());
        ref_rows_read <= 0;
      end

      // A kept frame's descriptor is written in the cycle after its close
      ref_closed_valid <= 1'b0;
      if (ref_closed_valid) ref_kept.push_back(ref_closed);

      if (store) begin
        ref_held[store_slot] = 1'b1;
        ref_data[store_slot] <= s_tdata;
        ref_frame_slots.push_back(store_slot);
      end

      if (s_tvalid && s_tready) begin
        ref_frame_beats <= s_tlast ? 0 : ref_frame_beats + 1;
      end

      if (close) begin
        if (kept) begin
          ref_closed_valid <= 1'b1;
          ref_closed.start <= ref_frame_slots.size() != 0 ? ref_frame_slots[0] : store_slot;
          ref_closed.len <= 4 * ref_frame_beats + close_octets;
          ref_closed.decided <= 1'b0;
          ref_closed.pass <= 1'b0;
        end else begin
          foreach (ref_frame_slots[i]) ref_held[ref_frame_slots[i]] = 1'b0;
        end
        ref_frame_slots.delete();
      end
    end
  end

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_free_ok);

  a_head_reference :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok);

  a_read_reference :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok);

  a_pop_reference :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ok);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) land_ok);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(used) == BUF_BEATS);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(held) == FR_DESC_DEPTH && close);
  c_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_no_room);
  c_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_oversize);
  c_pop_and_close :
  cover property (@(posedge clk) disable iff (!rst_n) head_pop && close && kept);
  c_decision_and_issue :
  cover property (@(posedge clk) disable iff (!rst_n) decision_valid && event_valid && event_ready && event_push);

endmodule

bind mms_frer_in mms_frer_in_checker u_in_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_tvalid         (s_tvalid),
    .s_tready         (s_tready),
    .s_tdata          (s_tdata),
    .s_tkeep          (s_tkeep),
    .s_tlast          (s_tlast),
    .s_tuser          (s_tuser),
    .lookup_valid     (lookup_valid),
    .event_push       (event_push),
    .event_valid      (event_valid),
    .event_data       (event_data),
    .event_ready      (event_ready),
    .decision_valid   (decision_valid),
    .decision_pass    (decision_pass),
    .head_valid       (head_valid),
    .head_decided     (head_decided),
    .head_pass        (head_pass),
    .head_start       (head_start),
    .head_len         (head_len),
    .head_pop         (head_pop),
    .rd_en            (rd_en),
    .rd_addr          (rd_addr),
    .rd_data          (rd_data),
    .cnt_frame        (cnt_frame),
    .cnt_bad          (cnt_bad),
    .cnt_no_room      (cnt_no_room),
    .cnt_oversize     (cnt_oversize),
    .store            (store),
    .close            (close),
    .kept             (kept),
    .in_wr_ptr_q      (in_wr_ptr_q),
    .in_start_ptr_q   (in_start_ptr_q),
    .in_release_ptr_q (in_release_ptr_q),
    .in_alloc_ptr_q   (in_alloc_ptr_q),
    .in_desc_ptr_q    (in_desc_ptr_q),
    .in_event_ptr_q   (in_event_ptr_q),
    .in_decision_ptr_q(in_decision_ptr_q),
    .in_head_ptr_q    (in_head_ptr_q)
);
