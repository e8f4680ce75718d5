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
        (FR_GD_W != 41) || (FR_GEN_ROW_W != 9) || (FR_ROW_W != 64) || (FR_DATA_W != 32) ||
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
  localparam integer ENT_LEFT_LSB = INFO_W;
  localparam integer ENT_BP_LSB = ENT_LEFT_LSB + FR_GEN_BEAT_W;
  localparam integer ENT_IDX_LSB = ENT_BP_LSB + FR_GEN_BEAT_W;
  localparam integer ENT_W = ENT_IDX_LSB + FR_DESC_PTR_W;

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
  reg [FR_DESC_PTR_W-1:0] rep_pf_ptr_q;
  reg rep_q0_valid_q;
  reg rep_q0_started_q;
  reg [ENT_W-1:0] rep_q0_q;
  reg rep_q1_valid_q;
  reg [ENT_W-1:0] rep_q1_q;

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
  reg rep_fmt_busy_q;
  reg [STEP_W-1:0] rep_fmt_step_q;
  reg rep_fmt_tag_q;
  reg rep_fmt_vlan_q;
  reg rep_fmt_done_q;
  reg [FR_SEQ_W-1:0] rep_fmt_seq_q;
  reg [15:0] rep_fmt_carry_q;
  reg [FR_LEN_W-1:0] rep_fmt_remain_q;

  // Output register
  reg rep_out_valid_q;
  reg [FR_DATA_W-1:0] rep_out_data_q;
  reg [FR_KEEP_W-1:0] rep_out_keep_q;
  reg rep_out_last_q;
  reg [FR_TX_TUSER_W-1:0] rep_out_user_q;

  // Discard mode and counters
  reg rep_disc_q;
  reg rep_flush_q;
  reg rep_flush_open_q;
  reg [FR_DESC_PTR_W-1:0] rep_skip_end_q;
  reg rep_close_q;
  reg [FR_STALL_W-1:0] rep_stall_q;
  reg rep_cnt_sent_q;
  reg rep_cnt_skip_q;

  // Fields of the two queue entries
  wire [FR_GEN_BEAT_W-1:0] q0_bp = rep_q0_q[ENT_BP_LSB+:FR_GEN_BEAT_W];
  wire [FR_GEN_BEAT_W-1:0] q0_left = rep_q0_q[ENT_LEFT_LSB+:FR_GEN_BEAT_W];
  wire [FR_DESC_PTR_W-1:0] q0_idx = rep_q0_q[ENT_IDX_LSB+:FR_DESC_PTR_W];
  wire [FR_GEN_BEAT_W-1:0] q1_bp = rep_q1_q[ENT_BP_LSB+:FR_GEN_BEAT_W];
  wire [FR_GEN_BEAT_W-1:0] q1_left = rep_q1_q[ENT_LEFT_LSB+:FR_GEN_BEAT_W];
  wire [FR_DESC_PTR_W-1:0] q1_idx = rep_q1_q[ENT_IDX_LSB+:FR_DESC_PTR_W];
  wire q0_odd = q0_bp[0];
  wire q0_left_one = q0_left == BEATS_ONE;
  wire q0_left_two = q0_left == BEATS_TWO;
  wire q1_left_one = q1_left == BEATS_ONE;

  // Frames next to each other in the queue are next to each other in the
  // buffer, so a frame ending in a low half shares its row with the next
  wire q1_adjacent = rep_q1_valid_q && (q1_idx == q0_idx + DESC_ONE);

  // Fetch, one row in each of our read slots
  wire fifo_empty = rep_fifo_count_q == {FIFO_CNT_W{1'b0}};
  wire fifo_room = rep_fifo_count_q <= FIFO_ROOM_MAX;
  wire skipping = rep_disc_q || rep_flush_q;
  wire fetch_go = !skipping && rd_slot_mine && rep_q0_valid_q && fifo_room;
  wire fetch_pair = !q0_odd && !q0_left_one;
  wire fetch_next = !q0_odd && q0_left_one && q1_adjacent;
  wire [FR_GEN_BEAT_W-1:0] fetch_beats = fetch_pair ? BEATS_TWO : BEATS_ONE;
  wire q0_done = fetch_go && (q0_left_one || (fetch_pair && q0_left_two));
  wire q1_done = fetch_go && fetch_next && q1_left_one;

  // Discard mode: skip the queue head once the FIFO is drained. After the
  // exit we keep skipping up to the tail seen in the cycle after it, so that
  // every frame committed up to the exit edge is skipped, however many were
  // queued behind the stalled beat.
  wire disc_exit;
  wire skip_go = skipping && fifo_empty && !rep_rd_valid_q && rep_q0_valid_q;
  wire flush_hold = rep_flush_q && !rep_flush_open_q;
  wire [FR_DESC_PTR_W-1:0] pf_limit = flush_hold ? rep_skip_end_q : desc_tail;
  wire flush_done = (rep_pf_ptr_q == pf_limit) && !rep_q0_valid_q;
  wire pop_first = q0_done || skip_go;
  wire pop_second = q1_done;

  // Prefetch, one descriptor per cycle while the queue has room
  wire q0_kept = pop_second ? 1'b0 : (pop_first ? rep_q1_valid_q : rep_q0_valid_q);
  wire q1_kept = pop_first ? 1'b0 : rep_q1_valid_q;
  wire pf_go = (rep_pf_ptr_q != pf_limit) && !q1_kept;
  wire pf_mine = desc_rd_data[FR_GD_MASK_LSB+PORT];
  wire pf_push = pf_go && pf_mine;
  wire [FR_LEN_W-1:0] pf_len = desc_rd_data[FR_GD_LEN_LSB+:FR_LEN_W];
  wire [FR_GEN_BEAT_W-1:0] pf_beats = {1'b0, pf_len[FR_LEN_W-1:2]} +
      {{(FR_GEN_BEAT_W - 1) {1'b0}}, pf_len[1:0] != 2'b00};
  wire [ENT_W-1:0] pf_entry;

  assign pf_entry[ENT_IDX_LSB+:FR_DESC_PTR_W] = rep_pf_ptr_q;
  assign pf_entry[ENT_BP_LSB+:FR_GEN_BEAT_W] = desc_rd_data[FR_GD_START_LSB+:FR_GEN_BEAT_W];
  assign pf_entry[ENT_LEFT_LSB+:FR_GEN_BEAT_W] = pf_beats;
  assign pf_entry[INFO_LEN_LSB+:FR_LEN_W] = pf_len;
  assign pf_entry[INFO_SEQ_LSB+:FR_SEQ_W] = desc_rd_data[FR_GD_SEQ_LSB+:FR_SEQ_W];
  assign pf_entry[INFO_TAG] = desc_rd_data[FR_GD_TAG];
  assign pf_entry[INFO_VLAN] = desc_rd_data[FR_GD_VLAN];

  // Queue entries after this edge's fetch
  wire [ENT_W-1:0] q0_fetched;
  assign q0_fetched[ENT_IDX_LSB+:FR_DESC_PTR_W] = q0_idx;
  assign q0_fetched[ENT_BP_LSB+:FR_GEN_BEAT_W] = q0_bp + fetch_beats;
  assign q0_fetched[ENT_LEFT_LSB+:FR_GEN_BEAT_W] = q0_left - fetch_beats;
  assign q0_fetched[INFO_W-1:0] = rep_q0_q[INFO_W-1:0];

  wire [ENT_W-1:0] q1_fetched;
  assign q1_fetched[ENT_IDX_LSB+:FR_DESC_PTR_W] = q1_idx;
  assign q1_fetched[ENT_BP_LSB+:FR_GEN_BEAT_W] = q1_bp + BEATS_ONE;
  assign q1_fetched[ENT_LEFT_LSB+:FR_GEN_BEAT_W] = q1_left - BEATS_ONE;
  assign q1_fetched[INFO_W-1:0] = rep_q1_q[INFO_W-1:0];

  wire q1_touched = fetch_go && fetch_next;

  reg q0_next_valid;
  reg q0_next_started;
  reg [ENT_W-1:0] q0_next;
  reg q1_next_valid;
  reg [ENT_W-1:0] q1_next;

  always @(*) begin
    q0_next_valid   = q0_kept;
    q1_next_valid   = q1_kept;
    q1_next         = rep_q1_q;
    q0_next         = rep_q0_q;
    q0_next_started = rep_q0_started_q;
    if (pop_first) begin
      q0_next         = q1_touched ? q1_fetched : rep_q1_q;
      q0_next_started = q1_touched;
    end else if (fetch_go) begin
      q0_next         = q0_fetched;
      q0_next_started = 1'b1;
    end

    if (pf_push) begin
      if (!q0_kept) begin
        q0_next_valid   = 1'b1;
        q0_next         = pf_entry;
        q0_next_started = 1'b0;
      end else begin
        q1_next_valid = 1'b1;
        q1_next       = pf_entry;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pf_ptr_q     <= {FR_DESC_PTR_W{1'b0}};
      rep_q0_valid_q   <= 1'b0;
      rep_q0_started_q <= 1'b0;
      rep_q0_q         <= {ENT_W{1'b0}};
      rep_q1_valid_q   <= 1'b0;
      rep_q1_q         <= {ENT_W{1'b0}};
    end else begin
      if (pf_go) begin
        rep_pf_ptr_q <= rep_pf_ptr_q + DESC_ONE;
      end
      rep_q0_valid_q   <= q0_next_valid;
      rep_q0_started_q <= q0_next_started;
      rep_q0_q         <= q0_next;
      rep_q1_valid_q   <= q1_next_valid;
      rep_q1_q         <= q1_next;
    end
  end

  // Read in flight: the low beat of the row, or only the high one
  wire [BEAT_META_W-1:0] fetch_meta0 = {!rep_q0_started_q, q0_left_one, rep_q0_q[INFO_W-1:0]};
  wire [BEAT_META_W-1:0] fetch_meta1 = fetch_next ? {1'b1, q1_left_one, rep_q1_q[INFO_W-1:0]} :
      {1'b0, q0_left_two, rep_q0_q[INFO_W-1:0]};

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
        rep_rd_upper_q <= q0_odd;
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
  wire [FIFO_CNT_W-1:0] avail = rep_fifo_count_q + in_count;
  wire [FR_DATA_W-1:0] head_data = head[BEAT_DATA_LSB+:FR_DATA_W];
  wire head_first = head[BEAT_FIRST];
  wire head_last = head[BEAT_LAST];
  wire head_tag = head[INFO_TAG];
  wire [FR_LEN_W-1:0] head_len = head[INFO_LEN_LSB+:FR_LEN_W];

  // Formatter. A tagged frame sends beats 0 to 2 (3 with a VLAN tag) as
  // they are, then the R-TAG's first word, then the sequence number with
  // two octets of the next input beat, and from there each output beat is
  // two carried octets and two new ones.
  wire [STEP_W-1:0] step_tag = rep_fmt_vlan_q ? STEP_TAG_VLAN : STEP_TAG;
  wire step_before = rep_fmt_step_q < step_tag;
  wire step_is_tag = rep_fmt_step_q == step_tag;
  wire step_is_seq = rep_fmt_step_q == step_tag + 1'b1;
  wire fmt_need = !rep_fmt_tag_q || step_before || (!step_is_tag && !rep_fmt_done_q);
  wire [FR_LEN_W-1:0] start_len = head_tag ? head_len + RTAG_OCTETS : head_len;

  // A frame whose first row gave only its first beat waits until the read
  // of its next row is issued, so no gap opens after its first beat
  wire start_ok = head_valid && head_first && (head_last || (avail >= FIFO_CNT_TWO) || fetch_go);
  wire beat_ok = rep_fmt_busy_q ? (!fmt_need || head_valid) : start_ok;
  wire out_free = !rep_out_valid_q || m_tready;
  wire fmt_fire = !rep_disc_q && out_free && beat_ok;
  wire fmt_pop = fmt_fire && (!rep_fmt_busy_q || fmt_need);
  wire drain_pop = rep_disc_q && head_valid;
  wire fifo_pop = fmt_pop || drain_pop;

  wire [15:0] fmt_low = rep_fmt_done_q ? 16'h0000 : head_data[15:0];
  reg [FR_DATA_W-1:0] fmt_data;

  always @(*) begin
    if (!rep_fmt_busy_q || !rep_fmt_tag_q || step_before) begin
      fmt_data = head_data;
    end else if (step_is_tag) begin
      fmt_data = RTAG_WORD;
    end else if (step_is_seq) begin
      fmt_data = {fmt_low, rep_fmt_seq_q[7:0], rep_fmt_seq_q[15:8]};
    end else begin
      fmt_data = {fmt_low, rep_fmt_carry_q};
    end
  end

  wire [FR_LEN_W-1:0] fmt_remain = rep_fmt_busy_q ? rep_fmt_remain_q : start_len;
  wire fmt_last = fmt_remain <= BEAT_OCTETS;
  reg [FR_KEEP_W-1:0] fmt_keep;

  always @(*) begin
    case (fmt_remain[1:0])
      2'd1: fmt_keep = 4'b0001;
      2'd2: fmt_keep = 4'b0011;
      2'd3: fmt_keep = 4'b0111;
      default: fmt_keep = 4'b1111;
    endcase
    if (!fmt_last) fmt_keep = 4'b1111;
  end

  // Lanes past the end of a last beat leave as zero
  wire [FR_DATA_W-1:0] fmt_lanes = {{8{fmt_keep[3]}}, {8{fmt_keep[2]}}, {8{fmt_keep[1]}}, 8'hFF};

  wire [FR_TX_TUSER_W-1:0] fmt_user = rep_fmt_busy_q ? {FR_TX_TUSER_W{1'b0}} :
      {{(FR_TX_TUSER_W - FR_LEN_W) {1'b0}}, start_len};

  // Discard mode
  wire [FR_STALL_W:0] stall_count = {1'b0, rep_stall_q} + STALL_ONE;
  wire disc_enter = !rep_disc_q && (cfg_stall_cycles != {FR_STALL_W{1'b0}}) &&
      rep_out_valid_q && !m_tready && (stall_count >= {1'b0, cfg_stall_cycles});
  assign disc_exit = rep_disc_q && !rep_out_valid_q && m_tready && fifo_empty &&
      !rep_rd_valid_q && !(rep_q0_valid_q && rep_q0_started_q);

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
      rep_fifo_count_q <= avail - {{(FIFO_CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

  // Formatter state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_fmt_busy_q   <= 1'b0;
      rep_fmt_step_q   <= {STEP_W{1'b0}};
      rep_fmt_tag_q    <= 1'b0;
      rep_fmt_vlan_q   <= 1'b0;
      rep_fmt_done_q   <= 1'b0;
      rep_fmt_seq_q    <= {FR_SEQ_W{1'b0}};
      rep_fmt_carry_q  <= 16'h0000;
      rep_fmt_remain_q <= {FR_LEN_W{1'b0}};
    end else if (disc_enter) begin
      rep_fmt_busy_q <= 1'b0;
    end else if (fmt_fire) begin
      rep_fmt_busy_q   <= !fmt_last;
      rep_fmt_remain_q <= fmt_remain - BEAT_OCTETS;
      if (fmt_pop) begin
        rep_fmt_carry_q <= head_data[31:16];
      end
      if (!rep_fmt_busy_q) begin
        rep_fmt_step_q <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        rep_fmt_tag_q  <= head_tag;
        rep_fmt_vlan_q <= head[INFO_VLAN];
        rep_fmt_seq_q  <= head[INFO_SEQ_LSB+:FR_SEQ_W];
        rep_fmt_done_q <= head_last;
      end else begin
        if (rep_fmt_step_q != STEP_MAX) begin
          rep_fmt_step_q <= rep_fmt_step_q + 1'b1;
        end
        rep_fmt_done_q <= rep_fmt_done_q || (fmt_pop && head_last);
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
    end else if (fmt_fire) begin
      rep_out_valid_q <= 1'b1;
      rep_out_data_q  <= fmt_data & fmt_lanes;
      rep_out_keep_q  <= fmt_keep;
      rep_out_last_q  <= fmt_last;
      rep_out_user_q  <= fmt_user;
    end else if (disc_enter) begin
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
      rep_disc_q       <= 1'b0;
      rep_flush_q      <= 1'b0;
      rep_flush_open_q <= 1'b0;
      rep_skip_end_q   <= {FR_DESC_PTR_W{1'b0}};
      rep_stall_q      <= {FR_STALL_W{1'b0}};
      rep_cnt_sent_q   <= 1'b0;
      rep_cnt_skip_q   <= 1'b0;
    end else begin
      if (disc_enter) begin
        rep_disc_q <= 1'b1;
      end else if (disc_exit) begin
        rep_disc_q <= 1'b0;
      end

      rep_flush_q      <= disc_exit || (rep_flush_q && !flush_done);
      rep_flush_open_q <= disc_exit;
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
      rep_cnt_skip_q <= (disc_enter && !rep_out_last_q) || (drain_pop && head_first) ||
          (skip_go && !rep_q0_started_q);
    end
  end

  assign desc_ptr     = rep_q0_valid_q ? q0_idx : rep_pf_ptr_q;
  assign desc_rd_idx  = rep_pf_ptr_q[FR_DESC_IDX_W-1:0];
  assign rd_en        = fetch_go;
  assign rd_addr      = q0_bp[FR_GEN_BEAT_W-1:1];
  assign m_tvalid     = rep_out_valid_q;
  assign m_tdata      = rep_out_data_q;
  assign m_tkeep      = rep_out_keep_q;
  assign m_tlast      = rep_out_last_q;
  assign m_tuser      = rep_out_user_q;
  assign discard_mode = rep_disc_q;
  assign cnt_sent     = rep_cnt_sent_q;
  assign cnt_skipped  = rep_cnt_skip_q;

endmodule
