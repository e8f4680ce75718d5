// Packer and beat hold of the preemptable path. Fragment words are realigned
// behind up to three residual octets into full beats, and the newest beat of
// an open or pending frame stays held until its frame closes, so that a late
// abort can still put tlast and the error status on it. Up to two beats wait
// here and at most one leaves per cycle, through a registered write port.
module mms_asm_pack (
    input  wire        clk,
    input  wire        rst_n,
    // close the frame in hand, then optionally open a new one
    input  wire        pack_close_s4,
    input  wire [ 7:0] pack_close_status_s4,
    input  wire        pack_open_s4,
    input  wire [63:0] pack_open_ts_s4,
    input  wire [13:0] pack_open_room_s4,
    // append a word to the frame in hand
    input  wire        pack_append_s4,
    input  wire [31:0] pack_data_s4,
    input  wire [ 2:0] pack_bytes_s4,
    // end of the word's fragment, then final (hold for pending) or close
    input  wire        pack_end_s4,
    input  wire        pack_final_s4,
    input  wire        pack_end_close_s4,
    input  wire [ 7:0] pack_end_status_s4,
    // results
    output wire        pack_cut_s4,
    output wire        pack_short_s4,
    output wire        pack_empty_s4,
    output wire [ 1:0] pack_hold_valid_s4,
    output wire        pack_overflow_s4,
    // preemptable buffer write port
    output reg         asm_obuf_valid,
    output reg  [31:0] asm_obuf_data,
    output reg  [ 3:0] asm_obuf_keep,
    output reg         asm_obuf_last,
    output reg  [71:0] asm_obuf_user
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Beat item layout
  localparam integer ITEM_VALID = 0;
  localparam integer ITEM_HELD = 1;
  localparam integer ITEM_LAST = 2;
  localparam integer ITEM_KEEP = 3;
  localparam integer ITEM_STATUS = ITEM_KEEP + KEEP_W;
  localparam integer ITEM_DATA = ITEM_STATUS + STATUS_W;
  localparam integer ITEM_TS = ITEM_DATA + DATA_W;
  localparam integer ITEM_W = ITEM_TS + TS_W;

  // Octets, residue and realignment window
  localparam integer OCTET_W = DATA_W / KEEP_W;
  localparam integer OFFSET_W = $clog2(KEEP_W);
  localparam integer RESIDUE_W = DATA_W - OCTET_W;
  localparam integer WINDOW_W = DATA_W + RESIDUE_W;
  localparam integer LEFT_W = MAX_LEN_W - OFFSET_W;

  localparam integer FCS_LEN = 4;
  localparam integer MIN_DATA_LEN = C99_MIN_FRAME_LEN - FCS_LEN;
  localparam [STATUS_W-1:0] STATUS_ONE = {{(STATUS_W - 1) {1'b0}}, 1'b1};
  localparam [STATUS_W-1:0] STATUS_OVERSIZE = STATUS_ONE << ST_OVERSIZE;

  function [KEEP_W-1:0] keep_of;
    input [BYTES_W-1:0] count;
    begin
      case (count)
        3'd1: keep_of = 4'h1;
        3'd2: keep_of = 4'h3;
        3'd3: keep_of = 4'h7;
        default: keep_of = {KEEP_W{1'b1}};
      endcase
    end
  endfunction

  function [ITEM_W-1:0] make_item;
    input valid;
    input held;
    input last;
    input [KEEP_W-1:0] keep;
    input [STATUS_W-1:0] status;
    input [DATA_W-1:0] data;
    input [TS_W-1:0] ts;
    begin
      make_item = {ts, data, status, keep, last, held, valid};
    end
  endfunction

  // Hold and frame context
  reg [ITEM_W-1:0] hold0_s4;
  reg [ITEM_W-1:0] hold1_s4;
  reg [RESIDUE_W-1:0] pack_residue_data_s4;
  reg [OFFSET_W-1:0] pack_residue_count_s4;
  reg pack_tail_s4;
  reg [TS_W-1:0] pack_ts_s4;
  // Room before the maximum: left full beats, then allow octets
  reg [LEFT_W-1:0] pack_left_s4;
  reg [OFFSET_W-1:0] pack_allow_s4;
  reg [LEN_W-1:0] pack_octets_s4;

  wire pack_hold0_valid_s4 = hold0_s4[ITEM_VALID];
  wire pack_hold1_valid_s4 = hold1_s4[ITEM_VALID];

  // Close of the frame in hand. Its residue passed the length check at its
  // fragment's end, so the close status always stands.
  wire pack_old_residue_s4 = pack_close_s4 && (pack_residue_count_s4 != {OFFSET_W{1'b0}});
  wire pack_left_zero_s4 = pack_left_s4 == {LEFT_W{1'b0}};
  wire pack_left_one_s4 = pack_left_s4 == {{(LEFT_W - 1) {1'b0}}, 1'b1};
  wire [LEFT_W-1:0] pack_left_less_s4 = pack_left_s4 - 1'b1;

  // Room of a new frame, the maximum minus the FCS
  wire [LEFT_W-1:0] pack_open_left_s4 = pack_open_room_s4[MAX_LEN_W-1:OFFSET_W];
  wire pack_open_zero_s4 = pack_open_left_s4 == {LEFT_W{1'b0}};
  wire pack_open_one_s4 = pack_open_left_s4 == {{(LEFT_W - 1) {1'b0}}, 1'b1};
  wire [LEFT_W-1:0] pack_open_less_s4 = pack_open_left_s4 - 1'b1;
  wire [ITEM_W-1:0] pack_old_item_s4 = make_item(
      pack_old_residue_s4,
      1'b0,
      1'b1,
      keep_of(
          {1'b0, pack_residue_count_s4}
      ),
      pack_close_status_s4,
      {
        {OCTET_W{1'b0}}, pack_residue_data_s4
      },
      pack_ts_s4
  );

  // Context after close and open. A close without an open never comes with an
  // append or a fragment end, so the residue count follows the open alone. That
  // keeps the close decode out of the realignment and the cuts.
  wire pack_context_tail_s4 = !pack_close_s4 && pack_tail_s4;
  wire [OFFSET_W-1:0] pack_context_residue_count_s4 = pack_open_s4 ? {OFFSET_W{1'b0}} : pack_residue_count_s4;
  wire [RESIDUE_W-1:0] pack_context_residue_data_s4 = pack_residue_data_s4;
  wire [TS_W-1:0] pack_context_ts_s4 = pack_open_s4 ? pack_open_ts_s4 : pack_ts_s4;
  wire [LEFT_W-1:0] pack_context_left_s4 = pack_open_s4 ? pack_open_left_s4 : pack_left_s4;
  wire [LEFT_W-1:0] pack_context_less_s4 = pack_open_s4 ? pack_open_less_s4 : pack_left_less_s4;
  wire pack_context_zero_s4 = pack_open_s4 ? pack_open_zero_s4 : pack_left_zero_s4;
  wire pack_context_one_s4 = pack_open_s4 ? pack_open_one_s4 : pack_left_one_s4;
  wire [OFFSET_W-1:0] pack_context_allow_s4 =
      pack_open_s4 ? pack_open_room_s4[OFFSET_W-1:0] : pack_allow_s4;
  wire [LEN_W-1:0] pack_context_octets_s4 = pack_open_s4 ? {LEN_W{1'b0}} : pack_octets_s4;

  // Realign the word behind the residual octets
  reg [WINDOW_W-1:0] pack_window_s4;
  always @(*) begin
    pack_window_s4 = {WINDOW_W{1'b0}};
    case (pack_context_residue_count_s4)
      2'd0: pack_window_s4 = {{RESIDUE_W{1'b0}}, pack_data_s4};
      2'd1:
      pack_window_s4 = {
        {(RESIDUE_W - OCTET_W) {1'b0}}, pack_data_s4, pack_context_residue_data_s4[OCTET_W-1:0]
      };
      2'd2:
      pack_window_s4 = {
        {(RESIDUE_W - 2 * OCTET_W) {1'b0}},
        pack_data_s4,
        pack_context_residue_data_s4[2*OCTET_W-1:0]
      };
      default: pack_window_s4 = {pack_data_s4, pack_context_residue_data_s4[RESIDUE_W-1:0]};
    endcase
  end

  wire [BYTES_W-1:0] pack_add_bytes_s4 = pack_append_s4 ? pack_bytes_s4 : {BYTES_W{1'b0}};
  wire [BYTES_W-1:0] pack_total_bytes_s4 = {1'b0, pack_context_residue_count_s4} + pack_add_bytes_s4;
  wire pack_word_beat_s4 = pack_total_bytes_s4[BYTES_W-1];
  wire [OFFSET_W-1:0] pack_remainder_count_s4 = pack_total_bytes_s4[OFFSET_W-1:0];
  wire [RESIDUE_W-1:0] pack_remainder_data_s4 = pack_word_beat_s4 ?
      pack_window_s4[WINDOW_W-1:DATA_W] :
      (pack_append_s4 ? pack_window_s4[RESIDUE_W-1:0] : pack_context_residue_data_s4);

  // Cut at the maximum on the word beat
  wire pack_word_cut_s4 = pack_word_beat_s4 && pack_context_zero_s4;
  wire pack_after_zero_s4 = pack_word_beat_s4 ? pack_context_one_s4 : pack_context_zero_s4;

  // End of fragment. The partial beat is checked at every fragment end, a
  // non-final one included, because a residue carried past the room would
  // otherwise leave in a cut beat that holds octets of the next fragment.
  wire pack_end_effective_s4 = pack_end_s4 && !pack_word_cut_s4;
  wire pack_final_effective_s4 = pack_final_s4 && !pack_word_cut_s4;
  wire pack_close_effective_s4 = pack_end_close_s4 && !pack_word_cut_s4;
  wire pack_flush_cut_s4 = pack_end_effective_s4 && pack_after_zero_s4 &&
      (pack_remainder_count_s4 > pack_context_allow_s4);
  wire pack_flush_beat_s4 = pack_flush_cut_s4 ||
      ((pack_final_effective_s4 || pack_close_effective_s4) &&
       (pack_remainder_count_s4 != {OFFSET_W{1'b0}}));
  wire pack_flush_last_s4 = pack_flush_cut_s4 || pack_close_effective_s4;
  wire [STATUS_W-1:0] pack_flush_status_s4 = pack_flush_cut_s4 ? STATUS_OVERSIZE :
      (pack_close_effective_s4 ? pack_end_status_s4 : {STATUS_W{1'b0}});

  // Keep of the flush item. A plain close has emptied the residue, so the
  // idle item after it carries the keep of an empty one.
  wire [OFFSET_W-1:0] pack_flush_count_s4 = (pack_close_s4 && !pack_open_s4) ? {OFFSET_W{1'b0}} :
      pack_remainder_count_s4;

  wire pack_word_last_s4 = pack_word_cut_s4 || (pack_close_effective_s4 && !pack_flush_beat_s4);
  wire [STATUS_W-1:0] pack_word_status_s4 = pack_word_cut_s4 ? STATUS_OVERSIZE :
      (pack_word_last_s4 ? pack_end_status_s4 : {STATUS_W{1'b0}});
  wire pack_word_held_s4 = !pack_word_last_s4 && !pack_flush_beat_s4;
  wire pack_flush_held_s4 = !pack_flush_last_s4;

  wire [ITEM_W-1:0] pack_word_item_s4 = make_item(
      pack_word_beat_s4,
      pack_word_held_s4,
      pack_word_last_s4,
      {KEEP_W{1'b1}},
      pack_word_status_s4,
      pack_window_s4[DATA_W-1:0],
      pack_context_ts_s4
  );
  wire [ITEM_W-1:0] pack_flush_item_s4 = make_item(
      pack_flush_beat_s4,
      pack_flush_held_s4,
      pack_flush_last_s4,
      keep_of(
          {1'b0, pack_flush_count_s4}
      ),
      pack_flush_status_s4,
      {
        {OCTET_W{1'b0}}, pack_remainder_data_s4
      },
      pack_context_ts_s4
  );

  // Patch the held tail in the hold
  wire pack_tail_unhold_s4 = pack_tail_s4 && (pack_close_s4 ? 1'b1 :
      (pack_word_beat_s4 || pack_flush_beat_s4 || pack_close_effective_s4));
  wire pack_tail_close_s4 = pack_tail_s4 && (pack_close_s4 ? !pack_old_residue_s4 :
      (pack_close_effective_s4 && !pack_word_beat_s4 && !pack_flush_beat_s4));
  wire [STATUS_W-1:0] pack_tail_status_s4 = pack_close_s4 ? pack_close_status_s4 : pack_end_status_s4;

  function [ITEM_W-1:0] patch_tail;
    input [ITEM_W-1:0] item;
    input unhold;
    input close;
    input [STATUS_W-1:0] status;
    reg [ITEM_W-1:0] result;
    begin
      result = item;
      if (unhold) result[ITEM_HELD] = 1'b0;
      if (close) begin
        result[ITEM_LAST] = 1'b1;
        result[ITEM_STATUS+:STATUS_W] = status;
      end
      patch_tail = result;
    end
  endfunction

  // The tail is always the newest entry of the hold
  wire [ITEM_W-1:0] pack_hold0_patched_s4 = patch_tail(
      hold0_s4,
      pack_tail_unhold_s4 && !pack_hold1_valid_s4,
      pack_tail_close_s4 && !pack_hold1_valid_s4,
      pack_tail_status_s4
  );
  wire [ITEM_W-1:0] pack_hold1_patched_s4 = patch_tail(
      hold1_s4,
      pack_tail_unhold_s4 && pack_hold1_valid_s4,
      pack_tail_close_s4 && pack_hold1_valid_s4,
      pack_tail_status_s4
  );

  // New beats in order
  reg [ITEM_W-1:0] pack_new_first_s4;
  reg [ITEM_W-1:0] pack_new_second_s4;
  always @(*) begin
    if (pack_old_residue_s4) begin
      pack_new_first_s4  = pack_old_item_s4;
      pack_new_second_s4 = pack_word_beat_s4 ? pack_word_item_s4 : pack_flush_item_s4;
    end else if (pack_word_beat_s4) begin
      pack_new_first_s4  = pack_word_item_s4;
      pack_new_second_s4 = pack_flush_item_s4;
    end else begin
      pack_new_first_s4  = pack_flush_item_s4;
      pack_new_second_s4 = {ITEM_W{1'b0}};
    end
  end
  wire pack_new_extra_s4 = pack_old_residue_s4 && pack_word_beat_s4 && pack_flush_beat_s4;

  // Queue of hold plus new beats
  reg [ITEM_W-1:0] pack_queue0_s4;
  reg [ITEM_W-1:0] pack_queue1_s4;
  reg [ITEM_W-1:0] pack_queue2_s4;
  reg pack_queue3_valid_s4;
  always @(*) begin
    pack_queue3_valid_s4 = 1'b0;
    if (pack_hold1_valid_s4) begin
      pack_queue0_s4 = pack_hold0_patched_s4;
      pack_queue1_s4 = pack_hold1_patched_s4;
      pack_queue2_s4 = pack_new_first_s4;
      pack_queue3_valid_s4 = pack_new_second_s4[ITEM_VALID];
    end else if (pack_hold0_valid_s4) begin
      pack_queue0_s4 = pack_hold0_patched_s4;
      pack_queue1_s4 = pack_new_first_s4;
      pack_queue2_s4 = pack_new_second_s4;
    end else begin
      pack_queue0_s4 = pack_new_first_s4;
      pack_queue1_s4 = pack_new_second_s4;
      pack_queue2_s4 = {ITEM_W{1'b0}};
    end
  end

  wire pack_pop_s4 = pack_queue0_s4[ITEM_VALID] && !pack_queue0_s4[ITEM_HELD];

  // Frame context update
  wire pack_closed_s4 = (pack_close_s4 && !pack_open_s4) || pack_word_cut_s4 || pack_flush_cut_s4 ||
      pack_close_effective_s4;
  wire pack_tail_next_s4 = !pack_closed_s4 &&
      ((pack_word_beat_s4 && pack_word_held_s4) || (pack_flush_beat_s4 && pack_flush_held_s4) ||
       (pack_context_tail_s4 && !pack_word_beat_s4 && !pack_flush_beat_s4));
  wire [OFFSET_W-1:0] pack_residue_count_next_s4 = (pack_closed_s4 || pack_final_effective_s4) ?
      {OFFSET_W{1'b0}} : pack_remainder_count_s4;
  wire [LEFT_W-1:0] pack_left_next_s4 = pack_word_beat_s4 ? pack_context_less_s4 : pack_context_left_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold0_s4 <= {ITEM_W{1'b0}};
      hold1_s4 <= {ITEM_W{1'b0}};
      pack_residue_data_s4 <= {RESIDUE_W{1'b0}};
      pack_residue_count_s4 <= {OFFSET_W{1'b0}};
      pack_tail_s4 <= 1'b0;
      pack_ts_s4 <= {TS_W{1'b0}};
      pack_left_s4 <= {LEFT_W{1'b0}};
      pack_allow_s4 <= {OFFSET_W{1'b0}};
      pack_octets_s4 <= {LEN_W{1'b0}};
    end else begin
      hold0_s4 <= pack_pop_s4 ? pack_queue1_s4 : pack_queue0_s4;
      hold1_s4 <= pack_pop_s4 ? pack_queue2_s4 : pack_queue1_s4;
      pack_residue_data_s4 <= pack_remainder_data_s4;
      pack_residue_count_s4 <= pack_residue_count_next_s4;
      pack_tail_s4 <= pack_tail_next_s4;
      pack_ts_s4 <= pack_context_ts_s4;
      pack_left_s4 <= pack_left_next_s4;
      pack_allow_s4 <= pack_context_allow_s4;
      pack_octets_s4 <= pack_context_octets_s4 + {{(LEN_W - BYTES_W) {1'b0}}, pack_add_bytes_s4};
    end
  end

  // Write port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_obuf_valid <= 1'b0;
      asm_obuf_data  <= {DATA_W{1'b0}};
      asm_obuf_keep  <= {KEEP_W{1'b0}};
      asm_obuf_last  <= 1'b0;
      asm_obuf_user  <= {TUSER_W{1'b0}};
    end else begin
      asm_obuf_valid <= pack_pop_s4;
      asm_obuf_data <= pack_queue0_s4[ITEM_DATA+:DATA_W];
      asm_obuf_keep <= pack_queue0_s4[ITEM_KEEP+:KEEP_W];
      asm_obuf_last <= pack_queue0_s4[ITEM_LAST];
      asm_obuf_user <= {
        pack_queue0_s4[ITEM_TS+:TS_W],
        pack_queue0_s4[ITEM_LAST] ? pack_queue0_s4[ITEM_STATUS+:STATUS_W] : {STATUS_W{1'b0}}
      };
    end
  end

  assign pack_cut_s4 = pack_word_cut_s4 || pack_flush_cut_s4;
  assign pack_short_s4 = pack_octets_s4 < MIN_DATA_LEN[LEN_W-1:0];
  assign pack_empty_s4 = !pack_tail_s4 && (pack_residue_count_s4 == {OFFSET_W{1'b0}});
  assign pack_hold_valid_s4 = {pack_hold1_valid_s4, pack_hold0_valid_s4};
  assign pack_overflow_s4 = pack_new_extra_s4 || pack_queue3_valid_s4 ||
      (pack_queue2_s4[ITEM_VALID] && !pack_pop_s4);

endmodule
