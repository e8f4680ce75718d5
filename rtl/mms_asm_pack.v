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
    // end of the word's fragment: final (hold for pending) or close
    input  wire        pack_final_s4,
    input  wire        pack_end_close_s4,
    input  wire [ 7:0] pack_end_status_s4,
    // results
    output wire        pack_cut_s4,
    output wire        pack_cut_old_s4,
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
  localparam integer IT_VALID = 0;
  localparam integer IT_HELD = 1;
  localparam integer IT_LAST = 2;
  localparam integer IT_KEEP = 3;
  localparam integer IT_STATUS = IT_KEEP + KEEP_W;
  localparam integer IT_DATA = IT_STATUS + STATUS_W;
  localparam integer IT_TS = IT_DATA + DATA_W;
  localparam integer ITEM_W = IT_TS + TS_W;

  localparam integer LEFT_W = MAX_LEN_W - 2;
  localparam integer RES_W = 24;
  localparam integer WIN_W = 56;
  localparam integer MIN_DATA_LEN = C99_MIN_FRAME_LEN - 4;
  localparam [STATUS_W-1:0] STATUS_OVERSIZE = 8'h01 << ST_OVERSIZE;

  function [KEEP_W-1:0] keep_of;
    input [2:0] count;
    begin
      case (count)
        3'd1: keep_of = 4'h1;
        3'd2: keep_of = 4'h3;
        3'd3: keep_of = 4'h7;
        default: keep_of = 4'hF;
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
  reg [RES_W-1:0] res_data_s4;
  reg [1:0] res_count_s4;
  reg tail_s4;
  reg [TS_W-1:0] ts_s4;
  // Room before the maximum: left full beats, then allow octets
  reg [LEFT_W-1:0] left_s4;
  reg [1:0] allow_s4;
  reg [LEN_W-1:0] octets_s4;

  wire hold0_valid = hold0_s4[IT_VALID];
  wire hold1_valid = hold1_s4[IT_VALID];

  // Close of the frame in hand
  wire old_res = pack_close_s4 && (res_count_s4 != 2'd0);
  wire left_zero = left_s4 == {LEFT_W{1'b0}};
  wire left_one = left_s4 == {{(LEFT_W - 1) {1'b0}}, 1'b1};
  wire [LEFT_W-1:0] left_less = left_s4 - 1'b1;
  wire old_cut = old_res && left_zero && (res_count_s4 > allow_s4);

  // Room of a new frame, the maximum minus the FCS
  wire [MAX_LEN_W-1:0] open_room = pack_open_room_s4;
  wire [LEFT_W-1:0] open_left = open_room[MAX_LEN_W-1:2];
  wire open_zero = open_left == {LEFT_W{1'b0}};
  wire open_one = open_left == {{(LEFT_W - 1) {1'b0}}, 1'b1};
  wire [LEFT_W-1:0] open_less = open_left - 1'b1;
  wire [STATUS_W-1:0] old_status = old_cut ? STATUS_OVERSIZE : pack_close_status_s4;
  wire [ITEM_W-1:0] item_old = make_item(
      old_res, 1'b0, 1'b1, keep_of({1'b0, res_count_s4}), old_status, {8'd0, res_data_s4}, ts_s4
  );

  // Context after close and open
  wire ctx_tail = !pack_close_s4 && tail_s4;
  wire [1:0] ctx_res_count = (pack_close_s4 || pack_open_s4) ? 2'd0 : res_count_s4;
  wire [RES_W-1:0] ctx_res_data = res_data_s4;
  wire [TS_W-1:0] ctx_ts = pack_open_s4 ? pack_open_ts_s4 : ts_s4;
  wire [LEFT_W-1:0] ctx_left = pack_open_s4 ? open_left : left_s4;
  wire [LEFT_W-1:0] ctx_less = pack_open_s4 ? open_less : left_less;
  wire ctx_zero = pack_open_s4 ? open_zero : left_zero;
  wire ctx_one = pack_open_s4 ? open_one : left_one;
  wire [1:0] ctx_allow = pack_open_s4 ? open_room[1:0] : allow_s4;
  wire [LEN_W-1:0] ctx_octets = pack_open_s4 ? {LEN_W{1'b0}} : octets_s4;

  // Realign the word behind the residual octets
  reg [WIN_W-1:0] window;
  always @(*) begin
    window = {WIN_W{1'b0}};
    case (ctx_res_count)
      2'd0: window = {24'd0, pack_data_s4};
      2'd1: window = {16'd0, pack_data_s4, ctx_res_data[7:0]};
      2'd2: window = {8'd0, pack_data_s4, ctx_res_data[15:0]};
      default: window = {pack_data_s4, ctx_res_data[23:0]};
    endcase
  end

  wire [2:0] add_bytes = pack_append_s4 ? pack_bytes_s4 : 3'd0;
  wire [2:0] total = {1'b0, ctx_res_count} + add_bytes;
  wire word_beat = total[2];
  wire [1:0] rem_count = total[1:0];
  wire [RES_W-1:0] rem_data = word_beat ? window[55:32] :
      (pack_append_s4 ? window[23:0] : ctx_res_data);

  // Cut at the maximum on the word beat
  wire word_cut = word_beat && ctx_zero;
  wire after_zero = word_beat ? ctx_one : ctx_zero;

  // End of fragment
  wire final_eff = pack_final_s4 && !word_cut;
  wire close_eff = pack_end_close_s4 && !word_cut;
  wire flush_beat = (final_eff || close_eff) && (rem_count != 2'd0);
  wire flush_cut = flush_beat && after_zero && (rem_count > ctx_allow);
  wire flush_last = flush_cut || close_eff;
  wire [STATUS_W-1:0] flush_status = flush_cut ? STATUS_OVERSIZE :
      (close_eff ? pack_end_status_s4 : {STATUS_W{1'b0}});

  wire word_last = word_cut || (close_eff && !flush_beat);
  wire [STATUS_W-1:0] word_status = word_cut ? STATUS_OVERSIZE :
      (word_last ? pack_end_status_s4 : {STATUS_W{1'b0}});
  wire word_held = !word_last && !flush_beat;
  wire flush_held = !flush_last;

  wire [ITEM_W-1:0] item_word = make_item(
      word_beat, word_held, word_last, 4'hF, word_status, window[31:0], ctx_ts
  );
  wire [ITEM_W-1:0] item_flush = make_item(
      flush_beat,
      flush_held,
      flush_last,
      keep_of(
          {1'b0, rem_count}
      ),
      flush_status,
      {
        8'd0, rem_data
      },
      ctx_ts
  );

  // Patch the held tail in the hold
  wire tail_unhold = tail_s4 && (pack_close_s4 ? 1'b1 : (word_beat || flush_beat || close_eff));
  wire tail_close = tail_s4 && (pack_close_s4 ? !old_res : (close_eff && !word_beat && !flush_beat));
  wire [STATUS_W-1:0] tail_status = pack_close_s4 ? pack_close_status_s4 : pack_end_status_s4;

  function [ITEM_W-1:0] patch_tail;
    input [ITEM_W-1:0] item;
    input unhold;
    input close;
    input [STATUS_W-1:0] status;
    reg [ITEM_W-1:0] result;
    begin
      result = item;
      if (unhold) result[IT_HELD] = 1'b0;
      if (close) begin
        result[IT_LAST] = 1'b1;
        result[IT_STATUS+:STATUS_W] = status;
      end
      patch_tail = result;
    end
  endfunction

  // The tail is always the newest entry of the hold
  wire [ITEM_W-1:0] hold0_patched = patch_tail(
      hold0_s4, tail_unhold && !hold1_valid, tail_close && !hold1_valid, tail_status
  );
  wire [ITEM_W-1:0] hold1_patched = patch_tail(
      hold1_s4, tail_unhold && hold1_valid, tail_close && hold1_valid, tail_status
  );

  // New beats in order
  reg [ITEM_W-1:0] new0;
  reg [ITEM_W-1:0] new1;
  always @(*) begin
    if (old_res) begin
      new0 = item_old;
      new1 = word_beat ? item_word : item_flush;
    end else if (word_beat) begin
      new0 = item_word;
      new1 = item_flush;
    end else begin
      new0 = item_flush;
      new1 = {ITEM_W{1'b0}};
    end
  end
  wire              extra_new = old_res && word_beat && flush_beat;

  // Queue of hold plus new beats
  reg  [ITEM_W-1:0] list0;
  reg  [ITEM_W-1:0] list1;
  reg  [ITEM_W-1:0] list2;
  reg               list3_valid;
  always @(*) begin
    list3_valid = 1'b0;
    if (hold1_valid) begin
      list0 = hold0_patched;
      list1 = hold1_patched;
      list2 = new0;
      list3_valid = new1[IT_VALID];
    end else if (hold0_valid) begin
      list0 = hold0_patched;
      list1 = new0;
      list2 = new1;
    end else begin
      list0 = new0;
      list1 = new1;
      list2 = {ITEM_W{1'b0}};
    end
  end

  wire pop = list0[IT_VALID] && !list0[IT_HELD];

  // Frame context update
  wire closed_now = (pack_close_s4 && !pack_open_s4) || word_cut || flush_cut || close_eff;
  wire tail_next = !closed_now &&
      ((word_beat && word_held) || (flush_beat && flush_held) ||
       (ctx_tail && !word_beat && !flush_beat));
  wire [1:0] res_next = (closed_now || final_eff) ? 2'd0 : rem_count;
  wire [LEFT_W-1:0] left_next = word_beat ? ctx_less : ctx_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold0_s4 <= {ITEM_W{1'b0}};
      hold1_s4 <= {ITEM_W{1'b0}};
      res_data_s4 <= {RES_W{1'b0}};
      res_count_s4 <= 2'd0;
      tail_s4 <= 1'b0;
      ts_s4 <= {TS_W{1'b0}};
      left_s4 <= {LEFT_W{1'b0}};
      allow_s4 <= 2'd0;
      octets_s4 <= {LEN_W{1'b0}};
    end else begin
      hold0_s4 <= pop ? list1 : list0;
      hold1_s4 <= pop ? list2 : list1;
      res_data_s4 <= rem_data;
      res_count_s4 <= res_next;
      tail_s4 <= tail_next;
      ts_s4 <= ctx_ts;
      left_s4 <= left_next;
      allow_s4 <= ctx_allow;
      octets_s4 <= ctx_octets + {{(LEN_W - 3) {1'b0}}, add_bytes};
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
      asm_obuf_valid <= pop;
      asm_obuf_data <= list0[IT_DATA+:DATA_W];
      asm_obuf_keep <= list0[IT_KEEP+:KEEP_W];
      asm_obuf_last <= list0[IT_LAST];
      asm_obuf_user <= {
        list0[IT_TS+:TS_W], list0[IT_LAST] ? list0[IT_STATUS+:STATUS_W] : {STATUS_W{1'b0}}
      };
    end
  end

  assign pack_cut_s4 = word_cut || flush_cut;
  assign pack_cut_old_s4 = old_cut;
  assign pack_short_s4 = octets_s4 < MIN_DATA_LEN[LEN_W-1:0];
  assign pack_empty_s4 = !tail_s4 && (res_count_s4 == 2'd0);
  assign pack_hold_valid_s4 = {hold1_valid, hold0_valid};
  assign pack_overflow_s4 = extra_new || list3_valid || (list2[IT_VALID] && !pop);

endmodule
