// One egress of the send side. A prefetch walks the gen descriptor queue with
// its own pointer and keeps the next two frames of this port's mask, and the
// fetch reads one buffer row in each of the port's read slots, taking the
// first beat of the next frame from a row it shares with the end of the
// current one. A formatter inserts the R-TAG and shifts the rest of a tagged
// frame by six octets on the way to the output register.
module mms_frer_rep #(
    parameter integer PORT = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [19:0] cfg_stall_cycles,
    // descriptor queue
    input  wire [ 5:0] desc_tail,
    output wire [ 5:0] desc_ptr,
    output wire [ 4:0] desc_rd_idx,
    // the other port's mask bit is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [40:0] desc_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // buffer read port
    input  wire        rd_slot_mine,
    output wire        rd_en,
    output wire [ 8:0] rd_addr,
    input  wire [63:0] rd_data,
    // AXI4-Stream master to the line transmitter
    output wire        m_tvalid,
    input  wire        m_tready,
    output wire [31:0] m_tdata,
    output wire [ 3:0] m_tkeep,
    output wire        m_tlast,
    output wire [15:0] m_tuser,
    // status and counter strobes
    output wire        discard_mode,
    output wire        cnt_sent,
    output wire        cnt_skipped
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port widths are written out above and must follow the header
  generate
    if ((FR_STALL_W != 20) || (FR_DESC_PTR_W != 6) || (FR_DESC_IDX_W != 5) ||
        (FR_GEN_DESC_W != 41) || (FR_GEN_ROW_W != 9) || (FR_ROW_W != 64) || (FR_DATA_W != 32) ||
        (FR_KEEP_W != 4) || (FR_TX_TUSER_W != 16)) begin : g_width_check
      $error("mms_frer_rep: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

  // Frame information, the same layout in queue entries and beat entries
  localparam integer INFO_VLAN = 0;
  localparam integer INFO_TAG = 1;
  localparam integer INFO_SEQ_LSB = 2;
  localparam integer INFO_LEN_LSB = INFO_SEQ_LSB + FR_SEQ_W;
  localparam integer INFO_W = INFO_LEN_LSB + FR_LEN_W;

  // Queue entry {idx, next beat, beats left, info}
  localparam integer ENTRY_LEFT_LSB = INFO_W;
  localparam integer ENTRY_BEAT_LSB = ENTRY_LEFT_LSB + FR_GEN_BEAT_W;
  localparam integer ENTRY_IDX_LSB = ENTRY_BEAT_LSB + FR_GEN_BEAT_W;
  localparam integer ENTRY_W = ENTRY_IDX_LSB + FR_DESC_PTR_W;

  // Beat entry {data, first, last, info}
  localparam integer BEAT_LAST = INFO_W;
  localparam integer BEAT_FIRST = BEAT_LAST + 1;
  localparam integer BEAT_META_W = BEAT_FIRST + 1;
  localparam integer BEAT_DATA_LSB = BEAT_META_W;
  localparam integer BEAT_W = BEAT_DATA_LSB + FR_DATA_W;

  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_ROOM = FIFO_DEPTH - 2;
  localparam integer STEP_TAG_POS = FR_RTAG_POS / 4;
  localparam integer STEP_TAG_POS_VLAN = FR_RTAG_POS_VLAN / 4;
  localparam integer FIFO_IDX_W = 2;
  localparam integer FIFO_CNT_W = 3;
  localparam [FIFO_CNT_W-1:0] FIFO_ROOM_MAX = FIFO_ROOM[FIFO_CNT_W-1:0];
  localparam [FIFO_CNT_W-1:0] FIFO_CNT_ONE = 3'd1;
  localparam [FIFO_CNT_W-1:0] FIFO_CNT_TWO = 3'd2;

  localparam [FR_GEN_BEAT_W-1:0] BEATS_ONE = 10'd1;
  localparam [FR_GEN_BEAT_W-1:0] BEATS_TWO = 10'd2;
  localparam [FR_DESC_PTR_W-1:0] DESC_ONE = 6'd1;
  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] STEP_TAG = STEP_TAG_POS[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_TAG_VLAN = STEP_TAG_POS_VLAN[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_MAX = 3'd7;
  localparam [FR_LEN_W-1:0] RTAG_OCTETS = FR_RTAG_LEN[FR_LEN_W-1:0];
  localparam [FR_LEN_W-1:0] BEAT_OCTETS = 11'd4;
  localparam [FR_DATA_W-1:0] RTAG_WORD = {16'h0000, FR_ETYPE_RTAG[7:0], FR_ETYPE_RTAG[15:8]};
  localparam [FR_STALL_W:0] STALL_ONE = 21'd1;
  localparam [FR_STALL_W-1:0] STALL_MAX = {FR_STALL_W{1'b1}};

  // Prefetch and descriptor queue
  reg [FR_DESC_PTR_W-1:0] rep_prefetch_ptr_q;
  reg rep_front_valid_q;
  reg rep_front_started_q;
  reg [ENTRY_W-1:0] rep_front_q;
  reg rep_back_valid_q;
  reg [ENTRY_W-1:0] rep_back_q;

  // Read in flight
  reg rep_rd_valid_q;
  reg rep_rd_upper_q;
  reg rep_rd_pair_q;
  reg [BEAT_META_W-1:0] rep_rd_meta0_q;
  reg [BEAT_META_W-1:0] rep_rd_meta1_q;

  // Beat FIFO
  reg [BEAT_W-1:0] rep_fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_IDX_W-1:0] rep_fifo_rd_q;
  reg [FIFO_IDX_W-1:0] rep_fifo_wr_q;
  reg [FIFO_CNT_W-1:0] rep_fifo_count_q;

  // Formatter
  reg rep_format_busy_q;
  reg [STEP_W-1:0] rep_format_step_q;
  reg rep_format_tag_q;
  reg rep_format_vlan_q;
  reg rep_format_done_q;
  reg [FR_SEQ_W-1:0] rep_format_seq_q;
  reg [15:0] rep_format_carry_q;
  reg [FR_LEN_W-1:0] rep_format_remain_q;

  // Output register
  reg rep_out_valid_q;
  reg [FR_DATA_W-1:0] rep_out_data_q;
  reg [FR_KEEP_W-1:0] rep_out_keep_q;
  reg rep_out_last_q;
  reg [FR_TX_TUSER_W-1:0] rep_out_user_q;

  // Discard mode and counters
  reg rep_discard_q;
  reg rep_flush_q;
  reg rep_flush_open_q;
  reg [FR_DESC_PTR_W-1:0] rep_skip_end_q;
  reg rep_close_q;
  reg [FR_STALL_W-1:0] rep_stall_q;
  reg rep_cnt_sent_q;
  reg rep_cnt_skip_q;

  // Fields of the two queue entries
  wire [FR_GEN_BEAT_W-1:0] front_beat = rep_front_q[ENTRY_BEAT_LSB+:FR_GEN_BEAT_W];
  wire [FR_GEN_BEAT_W-1:0] front_left = rep_front_q[ENTRY_LEFT_LSB+:FR_GEN_BEAT_W];
  wire [FR_DESC_PTR_W-1:0] front_idx = rep_front_q[ENTRY_IDX_LSB+:FR_DESC_PTR_W];
  wire [FR_GEN_BEAT_W-1:0] back_beat = rep_back_q[ENTRY_BEAT_LSB+:FR_GEN_BEAT_W];
  wire [FR_GEN_BEAT_W-1:0] back_left = rep_back_q[ENTRY_LEFT_LSB+:FR_GEN_BEAT_W];
  wire [FR_DESC_PTR_W-1:0] back_idx = rep_back_q[ENTRY_IDX_LSB+:FR_DESC_PTR_W];
  wire front_odd = front_beat[0];
  wire front_left_one = front_left == BEATS_ONE;
  wire front_left_two = front_left == BEATS_TWO;
  wire back_left_one = back_left == BEATS_ONE;

  // Frames next to each other in the queue are next to each other in the
  // buffer, so a frame ending in a low half shares its row with the next
  wire back_adjacent = rep_back_valid_q && (back_idx == front_idx + DESC_ONE);

  // Fetch, one row in each of our read slots
  wire fifo_empty = rep_fifo_count_q == {FIFO_CNT_W{1'b0}};
  wire fifo_room = rep_fifo_count_q <= FIFO_ROOM_MAX;
  wire skipping = rep_discard_q || rep_flush_q;
  wire fetch_go = !skipping && rd_slot_mine && rep_front_valid_q && fifo_room;
  wire fetch_pair = !front_odd && !front_left_one;
  wire fetch_next = !front_odd && front_left_one && back_adjacent;
  wire [FR_GEN_BEAT_W-1:0] fetch_beats = fetch_pair ? BEATS_TWO : BEATS_ONE;
  wire front_done = fetch_go && (front_left_one || (fetch_pair && front_left_two));
  wire back_done = fetch_go && fetch_next && back_left_one;

  // Discard mode drains the fetched beats and skips queue entries, one of
  // each per cycle. The exit depends on the port alone, so some of that work
  // may remain. The flush after the exit finishes it and skips up to the tail
  // seen in the cycle after the exit, which holds the frames committed up to
  // the exit edge.
  wire discard_exit;
  wire drain_first;
  wire skip_go = skipping && rep_front_valid_q && !drain_first;
  wire flush_hold = rep_flush_q && !rep_flush_open_q;
  wire [FR_DESC_PTR_W-1:0] prefetch_limit = flush_hold ? rep_skip_end_q : desc_tail;
  wire flush_done;
  wire pop_front = front_done || skip_go;
  wire pop_back = back_done;

  // Prefetch, one descriptor per cycle while the queue has room
  wire front_kept = pop_back ? 1'b0 : (pop_front ? rep_back_valid_q : rep_front_valid_q);
  wire back_kept = pop_front ? 1'b0 : rep_back_valid_q;
  wire prefetch_go = (rep_prefetch_ptr_q != prefetch_limit) && !back_kept;
  wire prefetch_mine = desc_rd_data[FR_GEN_DESC_MASK_LSB+PORT];
  wire prefetch_push = prefetch_go && prefetch_mine;
  wire [FR_LEN_W-1:0] prefetch_len = desc_rd_data[FR_GEN_DESC_LEN_LSB+:FR_LEN_W];
  wire [FR_GEN_BEAT_W-1:0] prefetch_beats = {1'b0, prefetch_len[FR_LEN_W-1:2]} +
      {{(FR_GEN_BEAT_W - 1) {1'b0}}, prefetch_len[1:0] != 2'b00};
  wire [ENTRY_W-1:0] prefetch_entry;

  assign prefetch_entry[ENTRY_IDX_LSB+:FR_DESC_PTR_W] = rep_prefetch_ptr_q;
  assign prefetch_entry[ENTRY_BEAT_LSB+:FR_GEN_BEAT_W] =
      desc_rd_data[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W];
  assign prefetch_entry[ENTRY_LEFT_LSB+:FR_GEN_BEAT_W] = prefetch_beats;
  assign prefetch_entry[INFO_LEN_LSB+:FR_LEN_W] = prefetch_len;
  assign prefetch_entry[INFO_SEQ_LSB+:FR_SEQ_W] = desc_rd_data[FR_GEN_DESC_SEQ_LSB+:FR_SEQ_W];
  assign prefetch_entry[INFO_TAG] = desc_rd_data[FR_GEN_DESC_TAG];
  assign prefetch_entry[INFO_VLAN] = desc_rd_data[FR_GEN_DESC_VLAN];

  // Queue entries after this edge's fetch
  wire [ENTRY_W-1:0] front_fetched;
  assign front_fetched[ENTRY_IDX_LSB+:FR_DESC_PTR_W] = front_idx;
  assign front_fetched[ENTRY_BEAT_LSB+:FR_GEN_BEAT_W] = front_beat + fetch_beats;
  assign front_fetched[ENTRY_LEFT_LSB+:FR_GEN_BEAT_W] = front_left - fetch_beats;
  assign front_fetched[INFO_W-1:0] = rep_front_q[INFO_W-1:0];

  wire [ENTRY_W-1:0] back_fetched;
  assign back_fetched[ENTRY_IDX_LSB+:FR_DESC_PTR_W] = back_idx;
  assign back_fetched[ENTRY_BEAT_LSB+:FR_GEN_BEAT_W] = back_beat + BEATS_ONE;
  assign back_fetched[ENTRY_LEFT_LSB+:FR_GEN_BEAT_W] = back_left - BEATS_ONE;
  assign back_fetched[INFO_W-1:0] = rep_back_q[INFO_W-1:0];

  wire back_touched = fetch_go && fetch_next;

  reg front_next_valid;
  reg front_next_started;
  reg [ENTRY_W-1:0] front_next;
  reg back_next_valid;
  reg [ENTRY_W-1:0] back_next;

  always @(*) begin
    front_next_valid   = front_kept;
    back_next_valid    = back_kept;
    back_next          = rep_back_q;
    front_next         = rep_front_q;
    front_next_started = rep_front_started_q;
    if (pop_front) begin
      front_next         = back_touched ? back_fetched : rep_back_q;
      front_next_started = back_touched;
    end else if (fetch_go) begin
      front_next         = front_fetched;
      front_next_started = 1'b1;
    end

    if (prefetch_push) begin
      if (!front_kept) begin
        front_next_valid   = 1'b1;
        front_next         = prefetch_entry;
        front_next_started = 1'b0;
      end else begin
        back_next_valid = 1'b1;
        back_next       = prefetch_entry;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_prefetch_ptr_q  <= {FR_DESC_PTR_W{1'b0}};
      rep_front_valid_q   <= 1'b0;
      rep_front_started_q <= 1'b0;
      rep_front_q         <= {ENTRY_W{1'b0}};
      rep_back_valid_q    <= 1'b0;
      rep_back_q          <= {ENTRY_W{1'b0}};
    end else begin
      if (prefetch_go) begin
        rep_prefetch_ptr_q <= rep_prefetch_ptr_q + DESC_ONE;
      end
      rep_front_valid_q   <= front_next_valid;
      rep_front_started_q <= front_next_started;
      rep_front_q         <= front_next;
      rep_back_valid_q    <= back_next_valid;
      rep_back_q          <= back_next;
    end
  end

  // Read in flight: the low beat of the row, or only the high one
  wire [BEAT_META_W-1:0] fetch_meta0 = {
    !rep_front_started_q, front_left_one, rep_front_q[INFO_W-1:0]
  };
  wire [BEAT_META_W-1:0] fetch_meta1 = fetch_next ? {1'b1, back_left_one, rep_back_q[INFO_W-1:0]} :
      {1'b0, front_left_two, rep_front_q[INFO_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_rd_valid_q <= 1'b0;
      rep_rd_upper_q <= 1'b0;
      rep_rd_pair_q  <= 1'b0;
      rep_rd_meta0_q <= {BEAT_META_W{1'b0}};
      rep_rd_meta1_q <= {BEAT_META_W{1'b0}};
    end else begin
      rep_rd_valid_q <= fetch_go;
      if (fetch_go) begin
        rep_rd_upper_q <= front_odd;
        rep_rd_pair_q  <= fetch_pair || fetch_next;
        rep_rd_meta0_q <= fetch_meta0;
        rep_rd_meta1_q <= fetch_meta1;
      end
    end
  end

  // Beats arriving from the buffer
  wire [FIFO_CNT_W-1:0] in_count = !rep_rd_valid_q ? {FIFO_CNT_W{1'b0}} :
      (rep_rd_pair_q ? FIFO_CNT_TWO : FIFO_CNT_ONE);
  wire [FR_DATA_W-1:0] in0_data = rep_rd_upper_q ? rd_data[2*FR_DATA_W-1:FR_DATA_W] :
      rd_data[FR_DATA_W-1:0];
  wire [BEAT_W-1:0] in0 = {in0_data, rep_rd_meta0_q};
  wire [BEAT_W-1:0] in1 = {rd_data[2*FR_DATA_W-1:FR_DATA_W], rep_rd_meta1_q};

  // FIFO head. An arriving beat is written as usual and, with the FIFO
  // empty, read straight from the buffer in the same cycle.
  wire [BEAT_W-1:0] head = fifo_empty ? in0 : rep_fifo_q[rep_fifo_rd_q];
  wire head_valid = !fifo_empty || rep_rd_valid_q;
  wire [FIFO_CNT_W-1:0] available = rep_fifo_count_q + in_count;
  wire [FR_DATA_W-1:0] head_data = head[BEAT_DATA_LSB+:FR_DATA_W];
  wire head_first = head[BEAT_FIRST];
  wire head_last = head[BEAT_LAST];
  wire head_tag = head[INFO_TAG];
  wire [FR_LEN_W-1:0] head_len = head[INFO_LEN_LSB+:FR_LEN_W];

  // Formatter. A tagged frame sends beats 0 to 2 (3 with a VLAN tag) as
  // they are, then the R-TAG's first word, then the sequence number with
  // two octets of the next input beat, and from there each output beat is
  // two carried octets and two new ones.
  wire [STEP_W-1:0] step_tag = rep_format_vlan_q ? STEP_TAG_VLAN : STEP_TAG;
  wire step_before = rep_format_step_q < step_tag;
  wire step_is_tag = rep_format_step_q == step_tag;
  wire step_is_seq = rep_format_step_q == step_tag + 1'b1;
  wire format_need = !rep_format_tag_q || step_before || (!step_is_tag && !rep_format_done_q);
  wire [FR_LEN_W-1:0] start_len = head_tag ? head_len + RTAG_OCTETS : head_len;

  // A frame whose first row gave only its first beat waits until the read
  // of its next row is issued, so no gap opens after its first beat
  wire start_ok = head_valid && head_first &&
      (head_last || (available >= FIFO_CNT_TWO) || fetch_go);
  wire beat_ok = rep_format_busy_q ? (!format_need || head_valid) : start_ok;
  wire out_free = !rep_out_valid_q || m_tready;
  wire format_fire = !skipping && out_free && beat_ok;
  wire format_pop = format_fire && (!rep_format_busy_q || format_need);
  wire drain_pop = skipping && head_valid;
  wire fifo_pop = format_pop || drain_pop;

  wire [15:0] format_low = rep_format_done_q ? 16'h0000 : head_data[15:0];
  reg [FR_DATA_W-1:0] format_data;

  always @(*) begin
    if (!rep_format_busy_q || !rep_format_tag_q || step_before) begin
      format_data = head_data;
    end else if (step_is_tag) begin
      format_data = RTAG_WORD;
    end else if (step_is_seq) begin
      format_data = {format_low, rep_format_seq_q[7:0], rep_format_seq_q[15:8]};
    end else begin
      format_data = {format_low, rep_format_carry_q};
    end
  end

  wire [FR_LEN_W-1:0] format_remain = rep_format_busy_q ? rep_format_remain_q : start_len;
  wire format_last = format_remain <= BEAT_OCTETS;
  reg [FR_KEEP_W-1:0] format_keep;

  always @(*) begin
    case (format_remain[1:0])
      2'd1: format_keep = 4'b0001;
      2'd2: format_keep = 4'b0011;
      2'd3: format_keep = 4'b0111;
      default: format_keep = 4'b1111;
    endcase
    if (!format_last) format_keep = 4'b1111;
  end

  // Lanes past the end of a last beat leave as zero
  wire [FR_DATA_W-1:0] format_lanes = {
    {8{format_keep[3]}}, {8{format_keep[2]}}, {8{format_keep[1]}}, 8'hFF
  };

  wire [FR_TX_TUSER_W-1:0] format_user = rep_format_busy_q ? {FR_TX_TUSER_W{1'b0}} :
      {{(FR_TX_TUSER_W - FR_LEN_W) {1'b0}}, start_len};

  // Discard mode
  wire [FR_STALL_W:0] stall_count = {1'b0, rep_stall_q} + STALL_ONE;
  wire discard_enter = !rep_discard_q && (cfg_stall_cycles != {FR_STALL_W{1'b0}}) &&
      rep_out_valid_q && !m_tready && (stall_count >= {1'b0, cfg_stall_cycles});
  assign discard_exit = rep_discard_q && !rep_out_valid_q && m_tready;

  // A skip waits while a drained first beat counts, because both strobe the
  // one SKIPPED count
  assign drain_first  = head_valid && head_first;
  assign flush_done   = (rep_prefetch_ptr_q == prefetch_limit) && !rep_front_valid_q && !head_valid;

  // FIFO
  wire [FIFO_IDX_W-1:0] fifo_wr_next = rep_fifo_wr_q + 1'b1;

  always @(posedge clk) begin
    if (rep_rd_valid_q) begin
      rep_fifo_q[rep_fifo_wr_q] <= in0;
      if (rep_rd_pair_q) begin
        rep_fifo_q[fifo_wr_next] <= in1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_fifo_rd_q    <= {FIFO_IDX_W{1'b0}};
      rep_fifo_wr_q    <= {FIFO_IDX_W{1'b0}};
      rep_fifo_count_q <= {FIFO_CNT_W{1'b0}};
    end else begin
      rep_fifo_wr_q    <= rep_fifo_wr_q + in_count[FIFO_IDX_W-1:0];
      rep_fifo_rd_q    <= rep_fifo_rd_q + {{(FIFO_IDX_W - 1) {1'b0}}, fifo_pop};
      rep_fifo_count_q <= available - {{(FIFO_CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

  // Formatter state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_format_busy_q   <= 1'b0;
      rep_format_step_q   <= {STEP_W{1'b0}};
      rep_format_tag_q    <= 1'b0;
      rep_format_vlan_q   <= 1'b0;
      rep_format_done_q   <= 1'b0;
      rep_format_seq_q    <= {FR_SEQ_W{1'b0}};
      rep_format_carry_q  <= 16'h0000;
      rep_format_remain_q <= {FR_LEN_W{1'b0}};
    end else if (discard_enter) begin
      rep_format_busy_q <= 1'b0;
    end else if (format_fire) begin
      rep_format_busy_q   <= !format_last;
      rep_format_remain_q <= format_remain - BEAT_OCTETS;
      if (format_pop) begin
        rep_format_carry_q <= head_data[31:16];
      end
      if (!rep_format_busy_q) begin
        rep_format_step_q <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        rep_format_tag_q  <= head_tag;
        rep_format_vlan_q <= head[INFO_VLAN];
        rep_format_seq_q  <= head[INFO_SEQ_LSB+:FR_SEQ_W];
        rep_format_done_q <= head_last;
      end else begin
        if (rep_format_step_q != STEP_MAX) begin
          rep_format_step_q <= rep_format_step_q + 1'b1;
        end
        rep_format_done_q <= rep_format_done_q || (format_pop && head_last);
      end
    end
  end

  // Output register. In discard mode the held beat stays until it is
  // taken, followed by a closing beat with the abort bit if it was not last.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_out_valid_q <= 1'b0;
      rep_out_data_q  <= {FR_DATA_W{1'b0}};
      rep_out_keep_q  <= {FR_KEEP_W{1'b0}};
      rep_out_last_q  <= 1'b0;
      rep_out_user_q  <= {FR_TX_TUSER_W{1'b0}};
      rep_close_q     <= 1'b0;
    end else if (format_fire) begin
      rep_out_valid_q <= 1'b1;
      rep_out_data_q  <= format_data & format_lanes;
      rep_out_keep_q  <= format_keep;
      rep_out_last_q  <= format_last;
      rep_out_user_q  <= format_user;
    end else if (discard_enter) begin
      rep_close_q <= !rep_out_last_q;
    end else if (rep_out_valid_q && m_tready) begin
      if (rep_close_q) begin
        rep_out_data_q <= {FR_DATA_W{1'b0}};
        rep_out_keep_q <= 4'b0001;
        rep_out_last_q <= 1'b1;
        rep_out_user_q <= {1'b1, {(FR_TX_TUSER_W - 1) {1'b0}}};
        rep_close_q    <= 1'b0;
      end else begin
        rep_out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_discard_q    <= 1'b0;
      rep_flush_q      <= 1'b0;
      rep_flush_open_q <= 1'b0;
      rep_skip_end_q   <= {FR_DESC_PTR_W{1'b0}};
      rep_stall_q      <= {FR_STALL_W{1'b0}};
      rep_cnt_sent_q   <= 1'b0;
      rep_cnt_skip_q   <= 1'b0;
    end else begin
      if (discard_enter) begin
        rep_discard_q <= 1'b1;
      end else if (discard_exit) begin
        rep_discard_q <= 1'b0;
      end

      rep_flush_q      <= discard_exit || (rep_flush_q && !flush_done);
      rep_flush_open_q <= discard_exit;
      if (!flush_hold) begin
        rep_skip_end_q <= desc_tail;
      end

      if (!rep_out_valid_q || m_tready) begin
        rep_stall_q <= {FR_STALL_W{1'b0}};
      end else if (rep_stall_q != STALL_MAX) begin
        rep_stall_q <= rep_stall_q + 1'b1;
      end

      rep_cnt_sent_q <= rep_out_valid_q && m_tready && rep_out_last_q &&
          !rep_out_user_q[FR_TUSER_ABORT];
      // The frame cut by discard mode counts as skipped, like those after it
      rep_cnt_skip_q <= (discard_enter && !rep_out_last_q) || (drain_pop && head_first) ||
          (skip_go && !rep_front_started_q);
    end
  end

  assign desc_ptr     = rep_front_valid_q ? front_idx : rep_prefetch_ptr_q;
  assign desc_rd_idx  = rep_prefetch_ptr_q[FR_DESC_IDX_W-1:0];
  assign rd_en        = fetch_go;
  assign rd_addr      = front_beat[FR_GEN_BEAT_W-1:1];
  assign m_tvalid     = rep_out_valid_q;
  assign m_tdata      = rep_out_data_q;
  assign m_tkeep      = rep_out_keep_q;
  assign m_tlast      = rep_out_last_q;
  assign m_tuser      = rep_out_user_q;
  assign discard_mode = rep_discard_q;
  assign cnt_sent     = rep_cnt_sent_q;
  assign cnt_skipped  = rep_cnt_skip_q;

endmodule
