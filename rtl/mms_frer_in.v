// Receive port of the elimination side. Every beat is written into the port's
// buffer at the edge that takes it, while the key and the R-TAG are picked out
// of the first beats. The edge of the last beat decides whether the frame is
// kept, and the cycle after it writes the descriptor and the recovery event.
// Decisions come back in event order and mark the descriptors, and elim reads
// frames from the head and releases them.
module mms_frer_in (
    input  wire        clk,
    input  wire        rst_n,
    // AXI4-Stream slave
    input  wire        s_tvalid,
    output wire        s_tready,
    input  wire [31:0] s_tdata,
    input  wire [ 3:0] s_tkeep,
    input  wire        s_tlast,
    // only the good bit of the status is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [71:0] s_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        cfg_rcv_en,
    // stream lookup
    output wire        lookup_valid,
    output wire [60:0] lookup_key,
    input  wire        lookup_hit,
    input  wire [ 3:0] lookup_stream,
    input  wire [ 1:0] lookup_epoch,
    // recovery events and decisions
    output wire        event_push,
    output wire        event_valid,
    output wire [24:0] event_data,
    input  wire        event_ready,
    input  wire        decision_valid,
    input  wire        decision_pass,
    input  wire        decision_matched,
    // head descriptor
    output wire        head_valid,
    output wire        head_decided,
    output wire        head_pass,
    output wire        head_matched,
    output wire [10:0] head_start,
    output wire [10:0] head_len,
    output wire [63:0] head_ts,
    output wire        head_tagged,
    output wire        head_vlan,
    input  wire        head_pop,
    // buffer read port
    input  wire        rd_en,
    input  wire [ 9:0] rd_addr,
    output wire [63:0] rd_data,
    // counter strobes
    output wire        cnt_frame,
    output wire        cnt_bad,
    output wire        cnt_no_room,
    output wire        cnt_oversize
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port widths are written out above and must follow the header
  generate
    if ((FR_RX_TUSER_W != 72) || (FR_KEY_W != 61) || (FR_STREAM_W != 4) || (FR_EPOCH_W != 2) ||
        (FR_EVENT_W != 25) || (FR_RX_BEAT_W != 11) || (FR_LEN_W != 11) || (FR_TS_W != 64) ||
        (FR_RX_ROW_W != 10) || (FR_ROW_W != 64) || (FR_DATA_W != 32)) begin : g_width_check
      $error("mms_frer_in: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

  // Frame position, saturating above the oversize limit
  localparam integer BEAT_IDX_W = 9;
  localparam [BEAT_IDX_W-1:0] BEAT_IDX_MAX = {BEAT_IDX_W{1'b1}};
  localparam [BEAT_IDX_W-1:0] OVER_BEAT = FR_MAX_LEN[FR_LEN_W-1:2];
  localparam [BEAT_IDX_W-1:0] BEAT_DA_HI = 9'd0;
  localparam [BEAT_IDX_W-1:0] BEAT_DA_LO = 9'd1;
  localparam [BEAT_IDX_W-1:0] BEAT_KEY = 9'd3;
  localparam [BEAT_IDX_W-1:0] BEAT_FOUR = 9'd4;
  localparam [BEAT_IDX_W-1:0] BEAT_FIVE = 9'd5;

  // Buffer and descriptor queue limits
  localparam integer BUF_BEATS = 2 * FR_RX_ROWS;
  localparam [FR_RX_PTR_W-1:0] BUF_FULL = BUF_BEATS[FR_RX_PTR_W-1:0];
  localparam [FR_RX_PTR_W-1:0] PTR_ONE = {{(FR_RX_PTR_W - 1) {1'b0}}, 1'b1};
  localparam [FR_DESC_PTR_W-1:0] DESC_FULL = FR_DESC_DEPTH[FR_DESC_PTR_W-1:0];
  localparam [FR_DESC_PTR_W-1:0] DESC_ONE = {{(FR_DESC_PTR_W - 1) {1'b0}}, 1'b1};

  // Octet offsets of the key and tag checks
  localparam [FR_LEN_W-1:0] LEN_VLAN = 11'd16;
  localparam integer TAG_END = FR_RTAG_POS + 2;
  localparam integer TAG_END_VLAN = FR_RTAG_POS_VLAN + 2;
  localparam integer SEQ_END = FR_RTAG_POS + FR_RTAG_LEN;
  localparam integer SEQ_END_VLAN = FR_RTAG_POS_VLAN + FR_RTAG_LEN;
  localparam [FR_LEN_W-1:0] LEN_TAG = TAG_END[FR_LEN_W-1:0];
  localparam [FR_LEN_W-1:0] LEN_TAG_VLAN = TAG_END_VLAN[FR_LEN_W-1:0];
  localparam [FR_LEN_W-1:0] LEN_SEQ = SEQ_END[FR_LEN_W-1:0];
  localparam [FR_LEN_W-1:0] LEN_SEQ_VLAN = SEQ_END_VLAN[FR_LEN_W-1:0];

  // Where the lookup result of a closing frame is found
  localparam [1:0] LOOKUP_NONE = 2'd0;
  localparam [1:0] LOOKUP_HELD = 2'd1;
  localparam [1:0] LOOKUP_NOW = 2'd2;
  localparam [1:0] LOOKUP_LATE = 2'd3;

  // Descriptor fields, read at the head
  localparam integer DESC_VLAN = 0;
  localparam integer DESC_TAGGED = 1;
  localparam integer DESC_TS_LSB = 2;
  localparam integer DESC_LEN_LSB = DESC_TS_LSB + FR_TS_W;
  localparam integer DESC_START_LSB = DESC_LEN_LSB + FR_LEN_W;
  localparam integer DESC_W = DESC_START_LSB + FR_RX_BEAT_W;

  // Event fields in two arrays, since the lookup part may arrive a cycle late
  localparam integer EVENT_FRAME_W = FR_EVENT_EPOCH_LSB;
  localparam integer EVENT_LOOKUP_W = FR_EVENT_W - FR_EVENT_EPOCH_LSB;

  reg in_tready_q;

  // Frame being received
  reg in_mid_q;
  reg [BEAT_IDX_W-1:0] in_beat_q;
  reg in_off_q;
  reg in_no_room_q;
  reg [FR_RX_PTR_W-1:0] in_wr_ptr_q;
  reg [FR_RX_PTR_W-1:0] in_start_ptr_q;
  reg [FR_RX_PTR_W-1:0] in_release_ptr_q;
  reg [FR_TS_W-1:0] in_ts_q;
  reg [FR_DA_W-1:0] in_da_q;
  reg [15:0] in_word3_q;
  reg [15:0] in_word4_q;
  reg [15:0] in_word5_q;

  // Lookup
  reg in_lookup_valid_q;
  reg [FR_KEY_W-1:0] in_lookup_key_q;
  reg in_lookup_request_q;
  reg in_lookup_wait_q;
  reg [EVENT_LOOKUP_W-1:0] in_lookup_result_q;

  // Close stage, the cycle after the last beat
  reg in_close_s1;
  reg in_kept_s1;
  reg in_bad_s1;
  reg in_no_room_s1;
  reg in_over_s1;
  reg [FR_LEN_W-1:0] in_len_s1;
  reg [FR_RX_BEAT_W-1:0] in_start_s1;
  reg [FR_DESC_IDX_W-1:0] in_slot_s1;
  reg [1:0] in_lookup_mode_s1;

  // Lookup result that arrives after the close stage
  reg in_late_s2;
  reg [FR_DESC_IDX_W-1:0] in_late_slot_s2;

  // Descriptor queue pointers, each with a wrap bit
  reg [FR_DESC_PTR_W-1:0] in_alloc_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_desc_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_event_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_decision_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_head_ptr_q;

  // Per-descriptor state
  reg [FR_DESC_DEPTH-1:0] in_event_ready_q;
  reg [FR_DESC_DEPTH-1:0] in_decided_q;
  reg [FR_DESC_DEPTH-1:0] in_pass_q;
  reg [FR_DESC_DEPTH-1:0] in_matched_q;

  // Head and event registers seen by elim and the engine
  reg in_head_valid_q;
  reg [DESC_W-1:0] in_head_desc_q;
  reg in_head_decided_q;
  reg in_head_pass_q;
  reg in_head_matched_q;
  reg in_event_valid_q;
  reg [FR_EVENT_W-1:0] in_event_data_q;

  // Beat on the port
  wire take = s_tvalid && in_tready_q;
  wire first = !in_mid_q;
  wire [BEAT_IDX_W-1:0] beat_idx = first ? {BEAT_IDX_W{1'b0}} : in_beat_q;
  wire frame_off = first ? !cfg_rcv_en : in_off_q;
  wire over_now = beat_idx >= OVER_BEAT;
  wire no_room_before = !first && in_no_room_q;
  wire [FR_RX_PTR_W-1:0] buf_used = in_wr_ptr_q - in_release_ptr_q;
  wire room_now = buf_used != BUF_FULL;
  wire store = take && !frame_off && !over_now && !no_room_before && room_now;
  wire status_good = s_tuser[FR_STATUS_GOOD];
  wire [FR_DESC_PTR_W-1:0] desc_used = in_alloc_ptr_q - in_head_ptr_q;
  wire desc_full = desc_used == DESC_FULL;
  wire no_room_frame = no_room_before || !room_now || desc_full;
  wire close = take && s_tlast;
  wire kept = !frame_off && !over_now && status_good && !no_room_frame;

  // Length of the frame in octets, at its last beat
  reg [2:0] last_octets;

  always @(*) begin
    casez (s_tkeep)
      4'b1???: last_octets = 3'd4;
      4'b01??: last_octets = 3'd3;
      4'b001?: last_octets = 3'd2;
      default: last_octets = 3'd1;
    endcase
  end

  wire [FR_LEN_W-1:0] close_len = {beat_idx, 2'b00} + {{(FR_LEN_W - 3) {1'b0}}, last_octets};

  // Key at beat 3. A last beat with one octet leaves 13 and no lookup.
  wire key_beat = take && (beat_idx == BEAT_KEY);
  wire key_long = !s_tlast || s_tkeep[1];
  wire key_vlan = (!s_tlast || s_tkeep[3]) && ({s_tdata[7:0], s_tdata[15:8]} == FR_TPID_VLAN);
  wire [FR_VID_W-1:0] key_vid = key_vlan ? {s_tdata[19:16], s_tdata[31:24]} : {FR_VID_W{1'b0}};
  wire lookup_request = key_beat && key_long;

  reg [1:0] close_lookup_mode;

  always @(*) begin
    if (lookup_request) begin
      close_lookup_mode = LOOKUP_LATE;
    end else if (!in_lookup_request_q || first) begin
      close_lookup_mode = LOOKUP_NONE;
    end else if (in_lookup_valid_q) begin
      close_lookup_mode = LOOKUP_NOW;
    end else begin
      close_lookup_mode = LOOKUP_HELD;
    end
  end

  // Buffer write
  wire [FR_ROW_W-1:0] wr_mask = in_wr_ptr_q[0] ? {{FR_DATA_W{1'b1}}, {FR_DATA_W{1'b0}}} :
      {{FR_DATA_W{1'b0}}, {FR_DATA_W{1'b1}}};

  mms_ram_1r1w_sync #(
      .WIDTH (FR_ROW_W),
      .DEPTH (FR_RX_ROWS),
      .ADDR_W(FR_RX_ROW_W)
  ) u_buf (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(in_wr_ptr_q[FR_RX_BEAT_W-1:1]),
      .wr_mask(wr_mask),
      .wr_data({s_tdata, s_tdata}),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Write pointer. A kept frame commits its beats, a dropped one rewinds.
  wire [ FR_RX_PTR_W-1:0] wr_ptr_inc = in_wr_ptr_q + PTR_ONE;
  wire [FR_RX_BEAT_W-1:0] head_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tready_q    <= 1'b0;
      in_wr_ptr_q    <= {FR_RX_PTR_W{1'b0}};
      in_start_ptr_q <= {FR_RX_PTR_W{1'b0}};
      in_release_ptr_q   <= {FR_RX_PTR_W{1'b0}};
      in_alloc_ptr_q <= {FR_DESC_PTR_W{1'b0}};
    end else begin
      in_tready_q <= 1'b1;

      if (close) begin
        if (kept) begin
          in_wr_ptr_q    <= wr_ptr_inc;
          in_start_ptr_q <= wr_ptr_inc;
          in_alloc_ptr_q <= in_alloc_ptr_q + DESC_ONE;
        end else begin
          in_wr_ptr_q <= in_start_ptr_q;
        end
      end else if (store) begin
        in_wr_ptr_q <= wr_ptr_inc;
      end

      if (head_pop) begin
        in_release_ptr_q <= in_release_ptr_q + {{(FR_RX_PTR_W - FR_RX_BEAT_W) {1'b0}}, head_beats};
      end
    end
  end

  // Frame state and parse captures
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mid_q     <= 1'b0;
      in_beat_q    <= {BEAT_IDX_W{1'b0}};
      in_off_q     <= 1'b0;
      in_no_room_q <= 1'b0;
      in_ts_q      <= {FR_TS_W{1'b0}};
      in_da_q      <= {FR_DA_W{1'b0}};
      in_word3_q   <= 16'd0;
      in_word4_q   <= 16'd0;
      in_word5_q   <= 16'd0;
    end else if (take) begin
      in_mid_q    <= !s_tlast;
      in_off_q    <= frame_off;
      in_no_room_q <= !s_tlast && (no_room_before || (!frame_off && !over_now && !room_now));

      if (s_tlast) begin
        in_beat_q <= {BEAT_IDX_W{1'b0}};
      end else if (beat_idx != BEAT_IDX_MAX) begin
        in_beat_q <= beat_idx + 1'b1;
      end

      if (first) begin
        in_ts_q <= s_tuser[FR_TS_LSB+:FR_TS_W];
      end

      case (beat_idx)
        BEAT_DA_HI: in_da_q[47:16] <= {s_tdata[7:0], s_tdata[15:8], s_tdata[23:16], s_tdata[31:24]};
        BEAT_DA_LO: in_da_q[15:0] <= {s_tdata[7:0], s_tdata[15:8]};
        BEAT_KEY: in_word3_q <= {s_tdata[7:0], s_tdata[15:8]};
        BEAT_FOUR: in_word4_q <= {s_tdata[7:0], s_tdata[15:8]};
        BEAT_FIVE: in_word5_q <= {s_tdata[7:0], s_tdata[15:8]};
        default: ;
      endcase
    end
  end

  // Lookup request and result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_lookup_valid_q <= 1'b0;
      in_lookup_key_q <= {FR_KEY_W{1'b0}};
      in_lookup_request_q <= 1'b0;
      in_lookup_wait_q <= 1'b0;
      in_lookup_result_q <= {EVENT_LOOKUP_W{1'b0}};
    end else begin
      in_lookup_valid_q <= lookup_request;
      in_lookup_wait_q  <= in_lookup_valid_q;

      if (lookup_request) begin
        in_lookup_key_q <= {in_da_q, key_vlan, key_vid};
      end

      if (close) begin
        in_lookup_request_q <= 1'b0;
      end else if (lookup_request) begin
        in_lookup_request_q <= 1'b1;
      end

      if (in_lookup_wait_q) begin
        in_lookup_result_q <= {lookup_hit, lookup_stream, lookup_epoch};
      end
    end
  end

  // Close stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_close_s1       <= 1'b0;
      in_kept_s1        <= 1'b0;
      in_bad_s1         <= 1'b0;
      in_no_room_s1     <= 1'b0;
      in_over_s1        <= 1'b0;
      in_len_s1         <= {FR_LEN_W{1'b0}};
      in_start_s1       <= {FR_RX_BEAT_W{1'b0}};
      in_slot_s1        <= {FR_DESC_IDX_W{1'b0}};
      in_lookup_mode_s1 <= LOOKUP_NONE;
    end else begin
      in_close_s1  <= close;
      in_kept_s1   <= close && kept;
      in_over_s1   <= close && !frame_off && over_now;
      in_bad_s1    <= close && !frame_off && !over_now && !status_good;
      in_no_room_s1 <= close && !frame_off && !over_now && status_good && no_room_frame;

      if (close) begin
        in_len_s1         <= close_len;
        in_start_s1       <= in_start_ptr_q[FR_RX_BEAT_W-1:0];
        in_slot_s1        <= in_alloc_ptr_q[FR_DESC_IDX_W-1:0];
        in_lookup_mode_s1 <= close_lookup_mode;
      end
    end
  end

  // Tag parse of the closed frame. The captured words of a short frame are
  // stale, so every compare is qualified by the length.
  wire close_vlan = (in_len_s1 >= LEN_VLAN) && (in_word3_q == FR_TPID_VLAN);
  wire close_tag_plain = (in_len_s1 >= LEN_TAG) && (in_word3_q == FR_ETYPE_RTAG);
  wire close_tag_vlan = (in_len_s1 >= LEN_TAG_VLAN) && (in_word4_q == FR_ETYPE_RTAG);
  wire close_tagged = close_vlan ? close_tag_vlan : close_tag_plain;
  wire close_encoding_err = close_tagged && (in_len_s1 < (close_vlan ? LEN_SEQ_VLAN : LEN_SEQ));
  wire [FR_SEQ_W-1:0] close_seq =
      (close_tagged && !close_encoding_err) ? (close_vlan ? in_word5_q : in_word4_q) :
      {FR_SEQ_W{1'b0}};
  wire close_write = in_close_s1 && in_kept_s1;
  reg [EVENT_LOOKUP_W-1:0] close_lookup;

  always @(*) begin
    case (in_lookup_mode_s1)
      LOOKUP_HELD: close_lookup = in_lookup_result_q;
      LOOKUP_NOW: close_lookup = {lookup_hit, lookup_stream, lookup_epoch};
      default: close_lookup = {EVENT_LOOKUP_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_late_s2      <= 1'b0;
      in_late_slot_s2 <= {FR_DESC_IDX_W{1'b0}};
    end else begin
      in_late_s2      <= close_write && (in_lookup_mode_s1 == LOOKUP_LATE);
      in_late_slot_s2 <= in_slot_s1;
    end
  end

  // Descriptor store. It is read at the slot after the head, which the head
  // register takes when the head is popped.
  wire [DESC_W-1:0] desc_wr_data;
  wire [DESC_W-1:0] desc_rd_data;
  wire [FR_DESC_IDX_W-1:0] head_slot = in_head_ptr_q[FR_DESC_IDX_W-1:0];
  wire [FR_DESC_IDX_W-1:0] head_slot_next = head_slot + 1'b1;

  assign desc_wr_data[DESC_VLAN] = close_vlan;
  assign desc_wr_data[DESC_TAGGED] = close_tagged;
  assign desc_wr_data[DESC_TS_LSB+:FR_TS_W] = in_ts_q;
  assign desc_wr_data[DESC_LEN_LSB+:FR_LEN_W] = in_len_s1;
  assign desc_wr_data[DESC_START_LSB+:FR_RX_BEAT_W] = in_start_s1;

  mms_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W)
  ) u_desc (
      .clk    (clk),
      .wr_en  (close_write),
      .wr_addr(in_slot_s1),
      .wr_data(desc_wr_data),
      .rd_addr(head_slot_next),
      .rd_data(desc_rd_data)
  );

  // Event store, written at the close stage and completed by a late lookup
  wire [ EVENT_FRAME_W-1:0] close_frame = {close_tagged, close_encoding_err, close_seq};
  wire [EVENT_LOOKUP_W-1:0] lookup_now = {lookup_hit, lookup_stream, lookup_epoch};
  wire [ FR_DESC_IDX_W-1:0] event_slot = in_event_ptr_q[FR_DESC_IDX_W-1:0];
  wire [ FR_DESC_IDX_W-1:0] event_slot_next = event_slot + 1'b1;
  wire [ EVENT_FRAME_W-1:0] stored_frame_now;
  wire [ EVENT_FRAME_W-1:0] stored_frame_after;
  wire [EVENT_LOOKUP_W-1:0] stored_lookup_now;
  wire [EVENT_LOOKUP_W-1:0] stored_lookup_after;

  mms_regfile #(
      .WIDTH (EVENT_FRAME_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W),
      .WRITES(1),
      .READS (2)
  ) u_ev_frame (
      .clk    (clk),
      .wr_en  (close_write),
      .wr_addr(in_slot_s1),
      .wr_data(close_frame),
      .rd_addr({event_slot_next, event_slot}),
      .rd_data({stored_frame_after, stored_frame_now})
  );

  mms_regfile #(
      .WIDTH (EVENT_LOOKUP_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W),
      .WRITES(2),
      .READS (2)
  ) u_ev_lookup (
      .clk    (clk),
      .wr_en  ({in_late_s2, close_write}),
      .wr_addr({in_late_slot_s2, in_slot_s1}),
      .wr_data({lookup_now, close_lookup}),
      .rd_addr({event_slot_next, event_slot}),
      .rd_data({stored_lookup_after, stored_lookup_now})
  );

  wire [FR_DESC_IDX_W-1:0] decision_slot = in_decision_ptr_q[FR_DESC_IDX_W-1:0];
  wire event_issue = in_event_valid_q && event_ready;

  // Queue pointers and per-descriptor flags. The close stage, the issue and a
  // decision always address different slots. A pop can meet the decision of
  // its own slot, and its clear must win.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_desc_ptr_q     <= {FR_DESC_PTR_W{1'b0}};
      in_event_ptr_q    <= {FR_DESC_PTR_W{1'b0}};
      in_decision_ptr_q <= {FR_DESC_PTR_W{1'b0}};
      in_head_ptr_q     <= {FR_DESC_PTR_W{1'b0}};
      in_event_ready_q  <= {FR_DESC_DEPTH{1'b0}};
      in_decided_q      <= {FR_DESC_DEPTH{1'b0}};
      in_pass_q         <= {FR_DESC_DEPTH{1'b0}};
      in_matched_q      <= {FR_DESC_DEPTH{1'b0}};
    end else begin
      if (close_write) begin
        in_desc_ptr_q <= in_desc_ptr_q + DESC_ONE;
        in_event_ready_q[in_slot_s1] <= in_lookup_mode_s1 != LOOKUP_LATE;
        in_decided_q[in_slot_s1] <= 1'b0;
      end

      if (in_late_s2) begin
        in_event_ready_q[in_late_slot_s2] <= 1'b1;
      end

      if (event_issue) begin
        in_event_ptr_q <= in_event_ptr_q + DESC_ONE;
        in_event_ready_q[event_slot] <= 1'b0;
      end

      if (decision_valid) begin
        in_decision_ptr_q <= in_decision_ptr_q + DESC_ONE;
        in_decided_q[decision_slot] <= 1'b1;
        in_pass_q[decision_slot] <= decision_pass;
        in_matched_q[decision_slot] <= decision_matched;
      end

      if (head_pop) begin
        in_head_ptr_q <= in_head_ptr_q + DESC_ONE;
        in_decided_q[head_slot] <= 1'b0;
      end
    end
  end

  // Event register. It holds the event at the event pointer once that event
  // is complete, and looks at the slot after it for the edge of an issue.
  // Writes of the same edge are forwarded, so an event leaves no later than
  // with a combinational read.
  reg event_ready_now;
  reg event_ready_after;
  reg [EVENT_FRAME_W-1:0] event_frame_now;
  reg [EVENT_FRAME_W-1:0] event_frame_after;
  reg [EVENT_LOOKUP_W-1:0] event_lookup_now;
  reg [EVENT_LOOKUP_W-1:0] event_lookup_after;

  always @(*) begin
    event_ready_now  = in_event_ready_q[event_slot];
    event_frame_now  = stored_frame_now;
    event_lookup_now = stored_lookup_now;
    if (close_write && (in_slot_s1 == event_slot)) begin
      event_ready_now  = in_lookup_mode_s1 != LOOKUP_LATE;
      event_frame_now  = close_frame;
      event_lookup_now = close_lookup;
    end
    if (in_late_s2 && (in_late_slot_s2 == event_slot)) begin
      event_ready_now  = 1'b1;
      event_lookup_now = lookup_now;
    end

    event_ready_after  = in_event_ready_q[event_slot_next];
    event_frame_after  = stored_frame_after;
    event_lookup_after = stored_lookup_after;
    if (close_write && (in_slot_s1 == event_slot_next)) begin
      event_ready_after  = in_lookup_mode_s1 != LOOKUP_LATE;
      event_frame_after  = close_frame;
      event_lookup_after = close_lookup;
    end
    if (in_late_s2 && (in_late_slot_s2 == event_slot_next)) begin
      event_ready_after  = 1'b1;
      event_lookup_after = lookup_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_event_valid_q <= 1'b0;
      in_event_data_q  <= {FR_EVENT_W{1'b0}};
    end else if (event_issue) begin
      in_event_valid_q <= event_ready_after;
      in_event_data_q  <= {event_lookup_after, event_frame_after};
    end else begin
      in_event_valid_q <= event_ready_now;
      in_event_data_q  <= {event_lookup_now, event_frame_now};
    end
  end

  // Head register. It takes the next descriptor at a pop and a newly written
  // one when the queue was empty, and follows the decision of its slot.
  // A decision for the head is also shown at once, which saves elim a cycle
  // on an idle egress. An undecided head is always the next one decided, so
  // no slot compare sits in that path.
  wire decision_head_now = decision_valid && in_head_valid_q && !in_head_decided_q;
  wire head_write_next = close_write && (in_slot_s1 == head_slot_next);
  wire [FR_DESC_PTR_W-1:0] desc_ptr_next = in_desc_ptr_q +
      {{(FR_DESC_PTR_W - 1) {1'b0}}, close_write};
  wire [FR_DESC_PTR_W-1:0] head_ptr_next = in_head_ptr_q + {{(FR_DESC_PTR_W - 1) {1'b0}}, head_pop};
  wire decision_at_head = decision_valid && (decision_slot == head_slot);
  wire decision_at_next = decision_valid && (decision_slot == head_slot_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_head_valid_q   <= 1'b0;
      in_head_desc_q    <= {DESC_W{1'b0}};
      in_head_decided_q <= 1'b0;
      in_head_pass_q    <= 1'b0;
      in_head_matched_q <= 1'b0;
    end else begin
      in_head_valid_q <= head_ptr_next != desc_ptr_next;

      if (head_pop) begin
        in_head_desc_q    <= head_write_next ? desc_wr_data : desc_rd_data;
        in_head_decided_q <= in_decided_q[head_slot_next] || decision_at_next;
        in_head_pass_q    <= decision_at_next ? decision_pass : in_pass_q[head_slot_next];
        in_head_matched_q <= decision_at_next ? decision_matched : in_matched_q[head_slot_next];
      end else if (!in_head_valid_q) begin
        in_head_desc_q    <= desc_wr_data;
        in_head_decided_q <= 1'b0;
      end else if (decision_at_head) begin
        in_head_decided_q <= 1'b1;
        in_head_pass_q    <= decision_pass;
        in_head_matched_q <= decision_matched;
      end
    end
  end

  // Beats of the head frame, released by a pop
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FR_LEN_W-1:0] head_len_round = head_len + 11'd3;
  /* verilator lint_on UNUSEDSIGNAL */
  assign head_beats = {2'b00, head_len_round[FR_LEN_W-1:2]};

  // Outputs
  assign s_tready = in_tready_q;
  assign lookup_valid = in_lookup_valid_q;
  assign lookup_key = in_lookup_key_q;
  assign event_push = close_write;
  assign event_valid = in_event_valid_q;
  assign event_data = in_event_data_q;
  assign head_valid = in_head_valid_q;
  assign head_decided = in_head_decided_q || decision_head_now;
  assign head_pass = decision_head_now ? decision_pass : in_head_pass_q;
  assign head_matched = decision_head_now ? decision_matched : in_head_matched_q;
  assign head_start = in_head_desc_q[DESC_START_LSB+:FR_RX_BEAT_W];
  assign head_len = in_head_desc_q[DESC_LEN_LSB+:FR_LEN_W];
  assign head_ts = in_head_desc_q[DESC_TS_LSB+:FR_TS_W];
  assign head_tagged = in_head_desc_q[DESC_TAGGED];
  assign head_vlan = in_head_desc_q[DESC_VLAN];
  assign cnt_frame = in_close_s1;
  assign cnt_bad = in_bad_s1;
  assign cnt_no_room = in_no_room_s1;
  assign cnt_oversize = in_over_s1;

endmodule
