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
    output wire        lk_valid,
    output wire [60:0] lk_key,
    input  wire        lk_hit,
    input  wire [ 3:0] lk_stream,
    input  wire [ 1:0] lk_epoch,
    // recovery events and decisions
    output wire        ev_push,
    output wire        ev_valid,
    output wire [24:0] ev_data,
    input  wire        ev_ready,
    input  wire        dec_valid,
    input  wire        dec_pass,
    input  wire        dec_matched,
    // head descriptor
    output wire        hd_valid,
    output wire        hd_decided,
    output wire        hd_pass,
    output wire        hd_matched,
    output wire [10:0] hd_start,
    output wire [10:0] hd_len,
    output wire [63:0] hd_ts,
    output wire        hd_tagged,
    output wire        hd_vlan,
    input  wire        hd_pop,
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
        (FR_EV_W != 25) || (FR_RX_BEAT_W != 11) || (FR_LEN_W != 11) || (FR_TS_W != 64) ||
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
  localparam [1:0] LK_NONE = 2'd0;
  localparam [1:0] LK_HELD = 2'd1;
  localparam [1:0] LK_NOW = 2'd2;
  localparam [1:0] LK_LATE = 2'd3;

  // Descriptor fields, read at the head
  localparam integer DESC_VLAN = 0;
  localparam integer DESC_TAGGED = 1;
  localparam integer DESC_TS_LSB = 2;
  localparam integer DESC_LEN_LSB = DESC_TS_LSB + FR_TS_W;
  localparam integer DESC_START_LSB = DESC_LEN_LSB + FR_LEN_W;
  localparam integer DESC_W = DESC_START_LSB + FR_RX_BEAT_W;

  // Event fields in two arrays, since the lookup part may arrive a cycle late
  localparam integer EV_FRAME_W = FR_EV_EPOCH_LSB;
  localparam integer EV_LOOKUP_W = FR_EV_W - FR_EV_EPOCH_LSB;

  reg in_tready_q;

  // Frame being received
  reg in_mid_q;
  reg [BEAT_IDX_W-1:0] in_beat_q;
  reg in_off_q;
  reg in_noroom_q;
  reg [FR_RX_PTR_W-1:0] in_wr_ptr_q;
  reg [FR_RX_PTR_W-1:0] in_start_ptr_q;
  reg [FR_RX_PTR_W-1:0] in_rel_ptr_q;
  reg [FR_TS_W-1:0] in_ts_q;
  reg [FR_DA_W-1:0] in_da_q;
  reg [15:0] in_word3_q;
  reg [15:0] in_word4_q;
  reg [15:0] in_word5_q;

  // Lookup
  reg in_lk_valid_q;
  reg [FR_KEY_W-1:0] in_lk_key_q;
  reg in_lk_req_q;
  reg in_lk_wait_q;
  reg [EV_LOOKUP_W-1:0] in_lk_res_q;

  // Close stage, the cycle after the last beat
  reg in_close_s1;
  reg in_kept_s1;
  reg in_bad_s1;
  reg in_noroom_s1;
  reg in_over_s1;
  reg [FR_LEN_W-1:0] in_len_s1;
  reg [FR_RX_BEAT_W-1:0] in_start_s1;
  reg [FR_DESC_IDX_W-1:0] in_slot_s1;
  reg [1:0] in_lk_mode_s1;

  // Lookup result that arrives after the close stage
  reg in_late_s2;
  reg [FR_DESC_IDX_W-1:0] in_late_slot_s2;

  // Descriptor queue pointers, each with a wrap bit
  reg [FR_DESC_PTR_W-1:0] in_alloc_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_desc_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_ev_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_dec_ptr_q;
  reg [FR_DESC_PTR_W-1:0] in_hd_ptr_q;

  // Per-descriptor state
  reg [FR_DESC_DEPTH-1:0] in_ev_ready_q;
  reg [FR_DESC_DEPTH-1:0] in_decided_q;
  reg [FR_DESC_DEPTH-1:0] in_pass_q;
  reg [FR_DESC_DEPTH-1:0] in_matched_q;

  // Head and event registers seen by elim and the engine
  reg in_hd_valid_q;
  reg [DESC_W-1:0] in_hd_desc_q;
  reg in_hd_decided_q;
  reg in_hd_pass_q;
  reg in_hd_matched_q;
  reg in_ev_valid_q;
  reg [FR_EV_W-1:0] in_ev_data_q;

  // Beat on the port
  wire take = s_tvalid && in_tready_q;
  wire first = !in_mid_q;
  wire [BEAT_IDX_W-1:0] beat_idx = first ? {BEAT_IDX_W{1'b0}} : in_beat_q;
  wire frame_off = first ? !cfg_rcv_en : in_off_q;
  wire over_now = beat_idx >= OVER_BEAT;
  wire noroom_before = !first && in_noroom_q;
  wire [FR_RX_PTR_W-1:0] buf_used = in_wr_ptr_q - in_rel_ptr_q;
  wire room_now = buf_used != BUF_FULL;
  wire store = take && !frame_off && !over_now && !noroom_before && room_now;
  wire status_good = s_tuser[FR_STATUS_GOOD];
  wire [FR_DESC_PTR_W-1:0] desc_used = in_alloc_ptr_q - in_hd_ptr_q;
  wire desc_full = desc_used == DESC_FULL;
  wire noroom_frame = noroom_before || !room_now || desc_full;
  wire close = take && s_tlast;
  wire kept = !frame_off && !over_now && status_good && !noroom_frame;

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
  wire lk_request = key_beat && key_long;

  reg [1:0] close_lk_mode;

  always @(*) begin
    if (lk_request) begin
      close_lk_mode = LK_LATE;
    end else if (!in_lk_req_q || first) begin
      close_lk_mode = LK_NONE;
    end else if (in_lk_valid_q) begin
      close_lk_mode = LK_NOW;
    end else begin
      close_lk_mode = LK_HELD;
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
  wire [FR_RX_BEAT_W-1:0] hd_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tready_q    <= 1'b0;
      in_wr_ptr_q    <= {FR_RX_PTR_W{1'b0}};
      in_start_ptr_q <= {FR_RX_PTR_W{1'b0}};
      in_rel_ptr_q   <= {FR_RX_PTR_W{1'b0}};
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

      if (hd_pop) begin
        in_rel_ptr_q <= in_rel_ptr_q + {{(FR_RX_PTR_W - FR_RX_BEAT_W) {1'b0}}, hd_beats};
      end
    end
  end

  // Frame state and parse captures
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mid_q    <= 1'b0;
      in_beat_q   <= {BEAT_IDX_W{1'b0}};
      in_off_q    <= 1'b0;
      in_noroom_q <= 1'b0;
      in_ts_q     <= {FR_TS_W{1'b0}};
      in_da_q     <= {FR_DA_W{1'b0}};
      in_word3_q  <= 16'd0;
      in_word4_q  <= 16'd0;
      in_word5_q  <= 16'd0;
    end else if (take) begin
      in_mid_q    <= !s_tlast;
      in_off_q    <= frame_off;
      in_noroom_q <= !s_tlast && (noroom_before || (!frame_off && !over_now && !room_now));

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
      in_lk_valid_q <= 1'b0;
      in_lk_key_q   <= {FR_KEY_W{1'b0}};
      in_lk_req_q   <= 1'b0;
      in_lk_wait_q  <= 1'b0;
      in_lk_res_q   <= {EV_LOOKUP_W{1'b0}};
    end else begin
      in_lk_valid_q <= lk_request;
      in_lk_wait_q  <= in_lk_valid_q;

      if (lk_request) begin
        in_lk_key_q <= {in_da_q, key_vlan, key_vid};
      end

      if (close) begin
        in_lk_req_q <= 1'b0;
      end else if (lk_request) begin
        in_lk_req_q <= 1'b1;
      end

      if (in_lk_wait_q) begin
        in_lk_res_q <= {lk_hit, lk_stream, lk_epoch};
      end
    end
  end

  // Close stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_close_s1   <= 1'b0;
      in_kept_s1    <= 1'b0;
      in_bad_s1     <= 1'b0;
      in_noroom_s1  <= 1'b0;
      in_over_s1    <= 1'b0;
      in_len_s1     <= {FR_LEN_W{1'b0}};
      in_start_s1   <= {FR_RX_BEAT_W{1'b0}};
      in_slot_s1    <= {FR_DESC_IDX_W{1'b0}};
      in_lk_mode_s1 <= LK_NONE;
    end else begin
      in_close_s1  <= close;
      in_kept_s1   <= close && kept;
      in_over_s1   <= close && !frame_off && over_now;
      in_bad_s1    <= close && !frame_off && !over_now && !status_good;
      in_noroom_s1 <= close && !frame_off && !over_now && status_good && noroom_frame;

      if (close) begin
        in_len_s1     <= close_len;
        in_start_s1   <= in_start_ptr_q[FR_RX_BEAT_W-1:0];
        in_slot_s1    <= in_alloc_ptr_q[FR_DESC_IDX_W-1:0];
        in_lk_mode_s1 <= close_lk_mode;
      end
    end
  end

  // Tag parse of the closed frame. The captured words of a short frame are
  // stale, so every compare is qualified by the length.
  wire cs_vlan = (in_len_s1 >= LEN_VLAN) && (in_word3_q == FR_TPID_VLAN);
  wire cs_tag_plain = (in_len_s1 >= LEN_TAG) && (in_word3_q == FR_ETYPE_RTAG);
  wire cs_tag_vlan = (in_len_s1 >= LEN_TAG_VLAN) && (in_word4_q == FR_ETYPE_RTAG);
  wire cs_tagged = cs_vlan ? cs_tag_vlan : cs_tag_plain;
  wire cs_enc_err = cs_tagged && (in_len_s1 < (cs_vlan ? LEN_SEQ_VLAN : LEN_SEQ));
  wire [FR_SEQ_W-1:0] cs_seq = (cs_tagged && !cs_enc_err) ? (cs_vlan ? in_word5_q : in_word4_q) :
      {FR_SEQ_W{1'b0}};
  wire cs_write = in_close_s1 && in_kept_s1;
  reg [EV_LOOKUP_W-1:0] cs_lookup;

  always @(*) begin
    case (in_lk_mode_s1)
      LK_HELD: cs_lookup = in_lk_res_q;
      LK_NOW:  cs_lookup = {lk_hit, lk_stream, lk_epoch};
      default: cs_lookup = {EV_LOOKUP_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_late_s2      <= 1'b0;
      in_late_slot_s2 <= {FR_DESC_IDX_W{1'b0}};
    end else begin
      in_late_s2      <= cs_write && (in_lk_mode_s1 == LK_LATE);
      in_late_slot_s2 <= in_slot_s1;
    end
  end

  // Descriptor store. It is read at the slot after the head, which the head
  // register takes when the head is popped.
  wire [DESC_W-1:0] desc_wr_data;
  wire [DESC_W-1:0] desc_rd_data;
  wire [FR_DESC_IDX_W-1:0] hd_slot = in_hd_ptr_q[FR_DESC_IDX_W-1:0];
  wire [FR_DESC_IDX_W-1:0] hd_slot_next = hd_slot + 1'b1;

  assign desc_wr_data[DESC_VLAN] = cs_vlan;
  assign desc_wr_data[DESC_TAGGED] = cs_tagged;
  assign desc_wr_data[DESC_TS_LSB+:FR_TS_W] = in_ts_q;
  assign desc_wr_data[DESC_LEN_LSB+:FR_LEN_W] = in_len_s1;
  assign desc_wr_data[DESC_START_LSB+:FR_RX_BEAT_W] = in_start_s1;

  mms_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W)
  ) u_desc (
      .clk    (clk),
      .wr_en  (cs_write),
      .wr_addr(in_slot_s1),
      .wr_data(desc_wr_data),
      .rd_addr(hd_slot_next),
      .rd_data(desc_rd_data)
  );

  // Event store, written at the close stage and completed by a late lookup
  wire [EV_FRAME_W-1:0] cs_frame = {cs_tagged, cs_enc_err, cs_seq};
  wire [EV_LOOKUP_W-1:0] lk_now = {lk_hit, lk_stream, lk_epoch};
  wire [FR_DESC_IDX_W-1:0] ev_slot = in_ev_ptr_q[FR_DESC_IDX_W-1:0];
  wire [FR_DESC_IDX_W-1:0] ev_slot_next = ev_slot + 1'b1;
  wire [EV_FRAME_W-1:0] stored_frame_now;
  wire [EV_FRAME_W-1:0] stored_frame_after;
  wire [EV_LOOKUP_W-1:0] stored_lookup_now;
  wire [EV_LOOKUP_W-1:0] stored_lookup_after;

  mms_regfile #(
      .WIDTH (EV_FRAME_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W),
      .WRITES(1),
      .READS (2)
  ) u_ev_frame (
      .clk    (clk),
      .wr_en  (cs_write),
      .wr_addr(in_slot_s1),
      .wr_data(cs_frame),
      .rd_addr({ev_slot_next, ev_slot}),
      .rd_data({stored_frame_after, stored_frame_now})
  );

  mms_regfile #(
      .WIDTH (EV_LOOKUP_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W),
      .WRITES(2),
      .READS (2)
  ) u_ev_lookup (
      .clk    (clk),
      .wr_en  ({in_late_s2, cs_write}),
      .wr_addr({in_late_slot_s2, in_slot_s1}),
      .wr_data({lk_now, cs_lookup}),
      .rd_addr({ev_slot_next, ev_slot}),
      .rd_data({stored_lookup_after, stored_lookup_now})
  );

  wire [FR_DESC_IDX_W-1:0] dec_slot = in_dec_ptr_q[FR_DESC_IDX_W-1:0];
  wire ev_issue = in_ev_valid_q && ev_ready;

  // Queue pointers and per-descriptor flags. The close stage, the issue and a
  // decision always address different slots. A pop can meet the decision of
  // its own slot, and its clear must win.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_desc_ptr_q <= {FR_DESC_PTR_W{1'b0}};
      in_ev_ptr_q   <= {FR_DESC_PTR_W{1'b0}};
      in_dec_ptr_q  <= {FR_DESC_PTR_W{1'b0}};
      in_hd_ptr_q   <= {FR_DESC_PTR_W{1'b0}};
      in_ev_ready_q <= {FR_DESC_DEPTH{1'b0}};
      in_decided_q  <= {FR_DESC_DEPTH{1'b0}};
      in_pass_q     <= {FR_DESC_DEPTH{1'b0}};
      in_matched_q  <= {FR_DESC_DEPTH{1'b0}};
    end else begin
      if (cs_write) begin
        in_desc_ptr_q <= in_desc_ptr_q + DESC_ONE;
        in_ev_ready_q[in_slot_s1] <= in_lk_mode_s1 != LK_LATE;
        in_decided_q[in_slot_s1] <= 1'b0;
      end

      if (in_late_s2) begin
        in_ev_ready_q[in_late_slot_s2] <= 1'b1;
      end

      if (ev_issue) begin
        in_ev_ptr_q <= in_ev_ptr_q + DESC_ONE;
        in_ev_ready_q[ev_slot] <= 1'b0;
      end

      if (dec_valid) begin
        in_dec_ptr_q <= in_dec_ptr_q + DESC_ONE;
        in_decided_q[dec_slot] <= 1'b1;
        in_pass_q[dec_slot] <= dec_pass;
        in_matched_q[dec_slot] <= dec_matched;
      end

      if (hd_pop) begin
        in_hd_ptr_q <= in_hd_ptr_q + DESC_ONE;
        in_decided_q[hd_slot] <= 1'b0;
      end
    end
  end

  // Event register. It holds the event at the event pointer once that event
  // is complete, and looks at the slot after it for the edge of an issue.
  // Writes of the same edge are forwarded, so an event leaves no later than
  // with a combinational read.
  reg ev_ready_now;
  reg ev_ready_after;
  reg [EV_FRAME_W-1:0] ev_frame_now;
  reg [EV_FRAME_W-1:0] ev_frame_after;
  reg [EV_LOOKUP_W-1:0] ev_lookup_now;
  reg [EV_LOOKUP_W-1:0] ev_lookup_after;

  always @(*) begin
    ev_ready_now  = in_ev_ready_q[ev_slot];
    ev_frame_now  = stored_frame_now;
    ev_lookup_now = stored_lookup_now;
    if (cs_write && (in_slot_s1 == ev_slot)) begin
      ev_ready_now  = in_lk_mode_s1 != LK_LATE;
      ev_frame_now  = cs_frame;
      ev_lookup_now = cs_lookup;
    end
    if (in_late_s2 && (in_late_slot_s2 == ev_slot)) begin
      ev_ready_now  = 1'b1;
      ev_lookup_now = lk_now;
    end

    ev_ready_after  = in_ev_ready_q[ev_slot_next];
    ev_frame_after  = stored_frame_after;
    ev_lookup_after = stored_lookup_after;
    if (cs_write && (in_slot_s1 == ev_slot_next)) begin
      ev_ready_after  = in_lk_mode_s1 != LK_LATE;
      ev_frame_after  = cs_frame;
      ev_lookup_after = cs_lookup;
    end
    if (in_late_s2 && (in_late_slot_s2 == ev_slot_next)) begin
      ev_ready_after  = 1'b1;
      ev_lookup_after = lk_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ev_valid_q <= 1'b0;
      in_ev_data_q  <= {FR_EV_W{1'b0}};
    end else if (ev_issue) begin
      in_ev_valid_q <= ev_ready_after;
      in_ev_data_q  <= {ev_lookup_after, ev_frame_after};
    end else begin
      in_ev_valid_q <= ev_ready_now;
      in_ev_data_q  <= {ev_lookup_now, ev_frame_now};
    end
  end

  // Head register. It takes the next descriptor at a pop and a newly written
  // one when the queue was empty, and follows the decision of its slot.
  // A decision for the head is also shown at once, which saves elim a cycle
  // on an idle egress. An undecided head is always the next one decided, so
  // no slot compare sits in that path.
  wire dec_head_now = dec_valid && in_hd_valid_q && !in_hd_decided_q;
  wire hd_write_next = cs_write && (in_slot_s1 == hd_slot_next);
  wire [FR_DESC_PTR_W-1:0] desc_ptr_next = in_desc_ptr_q + {{(FR_DESC_PTR_W - 1) {1'b0}}, cs_write};
  wire [FR_DESC_PTR_W-1:0] hd_ptr_next = in_hd_ptr_q + {{(FR_DESC_PTR_W - 1) {1'b0}}, hd_pop};
  wire dec_at_head = dec_valid && (dec_slot == hd_slot);
  wire dec_at_next = dec_valid && (dec_slot == hd_slot_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_hd_valid_q   <= 1'b0;
      in_hd_desc_q    <= {DESC_W{1'b0}};
      in_hd_decided_q <= 1'b0;
      in_hd_pass_q    <= 1'b0;
      in_hd_matched_q <= 1'b0;
    end else begin
      in_hd_valid_q <= hd_ptr_next != desc_ptr_next;

      if (hd_pop) begin
        in_hd_desc_q    <= hd_write_next ? desc_wr_data : desc_rd_data;
        in_hd_decided_q <= in_decided_q[hd_slot_next] || dec_at_next;
        in_hd_pass_q    <= dec_at_next ? dec_pass : in_pass_q[hd_slot_next];
        in_hd_matched_q <= dec_at_next ? dec_matched : in_matched_q[hd_slot_next];
      end else if (!in_hd_valid_q) begin
        in_hd_desc_q    <= desc_wr_data;
        in_hd_decided_q <= 1'b0;
      end else if (dec_at_head) begin
        in_hd_decided_q <= 1'b1;
        in_hd_pass_q    <= dec_pass;
        in_hd_matched_q <= dec_matched;
      end
    end
  end

  // Beats of the head frame, released by a pop
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FR_LEN_W-1:0] hd_len_round = hd_len + 11'd3;
  /* verilator lint_on UNUSEDSIGNAL */
  assign hd_beats = {2'b00, hd_len_round[FR_LEN_W-1:2]};

  // Outputs
  assign s_tready = in_tready_q;
  assign lk_valid = in_lk_valid_q;
  assign lk_key = in_lk_key_q;
  assign ev_push = cs_write;
  assign ev_valid = in_ev_valid_q;
  assign ev_data = in_ev_data_q;
  assign hd_valid = in_hd_valid_q;
  assign hd_decided = in_hd_decided_q || dec_head_now;
  assign hd_pass = dec_head_now ? dec_pass : in_hd_pass_q;
  assign hd_matched = dec_head_now ? dec_matched : in_hd_matched_q;
  assign hd_start = in_hd_desc_q[DESC_START_LSB+:FR_RX_BEAT_W];
  assign hd_len = in_hd_desc_q[DESC_LEN_LSB+:FR_LEN_W];
  assign hd_ts = in_hd_desc_q[DESC_TS_LSB+:FR_TS_W];
  assign hd_tagged = in_hd_desc_q[DESC_TAGGED];
  assign hd_vlan = in_hd_desc_q[DESC_VLAN];
  assign cnt_frame = in_close_s1;
  assign cnt_bad = in_bad_s1;
  assign cnt_no_room = in_noroom_s1;
  assign cnt_oversize = in_over_s1;

endmodule
