// Sequence recovery engine for the 16 receive streams. One event issues per
// cycle into a three-stage pipeline: stage 1 reads the stream's record and
// settings, stage 2 runs the vector recovery algorithm of IEEE 802.1CB-2017,
// 7.4.3.4, and stage 3 adds the counters, writes the record and reloads the
// timer. Decisions and software answers leave registered, four cycles after
// issue. The issue rules keep two events of one stream out of stages 1 and 2
// together, so every stage-1 read sees all earlier writes without a bypass.
module mms_frer_rcvy (
    input  wire         clk,
    input  wire         rst_n,
    // frame events
    input  wire         event_a_push,
    input  wire         event_a_valid,
    input  wire [ 24:0] event_a_data,
    output wire         event_a_ready,
    input  wire         event_b_push,
    input  wire         event_b_valid,
    input  wire [ 24:0] event_b_data,
    output wire         event_b_ready,
    // decisions
    output wire         decision_valid,
    output wire         decision_port,
    output wire         decision_pass,
    output wire         decision_matched,
    output wire         decision_encoding_err,
    // recovery table
    input  wire [ 31:0] rcv_epochs,
    input  wire         install_valid,
    input  wire [  3:0] install_stream,
    // settings
    input  wire [ 95:0] cfg_hist_len,
    input  wire [255:0] cfg_reset_ticks,
    input  wire [ 15:0] cfg_take_no_seq,
    input  wire [ 19:0] cfg_tick_cycles,
    input  wire         cfg_tick_restart,
    // software events
    input  wire         sw_valid,
    input  wire [  1:0] sw_op,
    input  wire [  3:0] sw_stream,
    input  wire [  2:0] sw_index,
    output wire         sw_done,
    output wire [ 31:0] sw_rdata
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] KIND_FRAME = 2'd0;
  localparam [1:0] KIND_SW = 2'd1;
  localparam [1:0] KIND_EXPIRY = 2'd2;
  localparam integer LOST_W = 6;
  localparam integer HIST_INDEX_W = 5;
  localparam integer RECORD_CNT_W = FR_RC_NUM * FR_CNT_W;
  localparam [FR_SEQ_W-1:0] DELTA_ONE = {{(FR_SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [FR_HIST_W-1:0] HIST_ONE = {{(FR_HIST_W - 1) {1'b0}}, 1'b1};
  localparam [FR_REMAIN_W-1:0] REMAIN_ONE = {{(FR_REMAIN_W - 1) {1'b0}}, 1'b1};
  localparam [FR_CNT_W-1:0] CNT_ONE = {{(FR_CNT_W - 1) {1'b0}}, 1'b1};

  // Records: TakeAny, RecovSeqNum, SequenceHistory and seven counters
  reg [FR_STREAMS-1:0] rcvy_take_any_q;
  reg [FR_STREAMS*FR_SEQ_W-1:0] rcvy_recov_seq_q;
  reg [FR_STREAMS*FR_HIST_W-1:0] rcvy_hist_q;
  reg [FR_STREAMS*RECORD_CNT_W-1:0] rcvy_cnt_q;

  // Timers
  wire [FR_STREAMS-1:0] tmr_due;

  // Issue
  wire iss_frame;
  wire iss_port;
  wire iss_sw;
  wire iss_expiry;
  wire [FR_STREAM_W-1:0] iss_expiry_stream;
  wire [FR_SW_OP_W-1:0] iss_sw_op;
  wire [FR_STREAM_W-1:0] iss_sw_stream;
  wire [FR_RC_INDEX_W-1:0] iss_sw_index;

  // Stage registers
  reg rcvy_s1_valid_q;
  reg [1:0] rcvy_s1_kind_q;
  reg rcvy_s1_lock_q;
  reg [FR_STREAM_W-1:0] rcvy_s1_stream_q;
  reg rcvy_s2_valid_q;
  reg [1:0] rcvy_s2_kind_q;
  reg rcvy_s2_lock_q;
  reg [FR_STREAM_W-1:0] rcvy_s2_stream_q;
  reg rcvy_s3_valid_q;
  reg [1:0] rcvy_s3_kind_q;
  reg [FR_STREAM_W-1:0] rcvy_s3_stream_q;
  reg rcvy_sw_done_q;

  // Frame event fields
  wire event_a_hit = event_a_data[FR_EVENT_HIT];
  wire event_b_hit = event_b_data[FR_EVENT_HIT];
  wire event_a_lock = event_a_hit && !event_a_data[FR_EVENT_ENCODING_ERR];
  wire event_b_lock = event_b_hit && !event_b_data[FR_EVENT_ENCODING_ERR];

  mms_frer_rcvy_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .event_a_push      (event_a_push),
      .event_a_valid     (event_a_valid),
      .event_a_lock      (event_a_lock),
      .event_a_stream    (event_a_data[FR_EVENT_STREAM_LSB+:FR_STREAM_W]),
      .event_b_push      (event_b_push),
      .event_b_valid     (event_b_valid),
      .event_b_lock      (event_b_lock),
      .event_b_stream    (event_b_data[FR_EVENT_STREAM_LSB+:FR_STREAM_W]),
      .sw_valid          (sw_valid),
      .sw_op             (sw_op),
      .sw_stream         (sw_stream),
      .sw_index          (sw_index),
      .sw_done           (rcvy_sw_done_q),
      .tmr_due           (tmr_due),
      .expiry_done       (rcvy_s3_valid_q && (rcvy_s3_kind_q == KIND_EXPIRY)),
      .expiry_done_stream(rcvy_s3_stream_q),
      .s1_lock           (rcvy_s1_valid_q && rcvy_s1_lock_q),
      .s1_stream         (rcvy_s1_stream_q),
      .s2_lock           (rcvy_s2_valid_q && rcvy_s2_lock_q),
      .s2_stream         (rcvy_s2_stream_q),
      .iss_frame         (iss_frame),
      .iss_port          (iss_port),
      .iss_sw            (iss_sw),
      .iss_expiry        (iss_expiry),
      .iss_expiry_stream (iss_expiry_stream),
      .iss_sw_op         (iss_sw_op),
      .iss_sw_stream     (iss_sw_stream),
      .iss_sw_index      (iss_sw_index),
      .event_a_ready     (event_a_ready),
      .event_b_ready     (event_b_ready)
  );

  // Issue into stage 1
  wire [FR_EVENT_W-1:0] iss_event = iss_port ? event_b_data : event_a_data;
  wire iss_valid = iss_frame || iss_sw || iss_expiry;

  reg rcvy_s1_port_q;
  reg rcvy_s1_hit_q;
  reg [FR_EPOCH_W-1:0] rcvy_s1_epoch_q;
  reg rcvy_s1_tagged_q;
  reg rcvy_s1_encoding_err_q;
  reg [FR_SEQ_W-1:0] rcvy_s1_seq_q;
  reg [FR_SW_OP_W-1:0] rcvy_s1_op_q;
  reg [FR_RC_INDEX_W-1:0] rcvy_s1_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcvy_s1_valid_q <= 1'b0;
      rcvy_s1_kind_q <= KIND_FRAME;
      rcvy_s1_lock_q <= 1'b0;
      rcvy_s1_stream_q <= {FR_STREAM_W{1'b0}};
      rcvy_s1_port_q <= 1'b0;
      rcvy_s1_hit_q <= 1'b0;
      rcvy_s1_epoch_q <= {FR_EPOCH_W{1'b0}};
      rcvy_s1_tagged_q <= 1'b0;
      rcvy_s1_encoding_err_q <= 1'b0;
      rcvy_s1_seq_q <= {FR_SEQ_W{1'b0}};
      rcvy_s1_op_q <= FR_SW_READ;
      rcvy_s1_index_q <= {FR_RC_INDEX_W{1'b0}};
    end else begin
      rcvy_s1_valid_q <= iss_valid;
      if (iss_frame) begin
        rcvy_s1_kind_q <= KIND_FRAME;
        rcvy_s1_lock_q <= iss_event[FR_EVENT_HIT] && !iss_event[FR_EVENT_ENCODING_ERR];
        rcvy_s1_stream_q <= iss_event[FR_EVENT_STREAM_LSB+:FR_STREAM_W];
        rcvy_s1_port_q <= iss_port;
        rcvy_s1_hit_q <= iss_event[FR_EVENT_HIT];
        rcvy_s1_epoch_q <= iss_event[FR_EVENT_EPOCH_LSB+:FR_EPOCH_W];
        rcvy_s1_tagged_q <= iss_event[FR_EVENT_TAGGED];
        rcvy_s1_encoding_err_q <= iss_event[FR_EVENT_ENCODING_ERR];
        rcvy_s1_seq_q <= iss_event[FR_EVENT_SEQ_LSB+:FR_SEQ_W];
      end else if (iss_sw) begin
        rcvy_s1_kind_q <= KIND_SW;
        rcvy_s1_lock_q <= 1'b1;
        rcvy_s1_stream_q <= iss_sw_stream;
        rcvy_s1_op_q <= iss_sw_op;
        rcvy_s1_index_q <= iss_sw_index;
      end else if (iss_expiry) begin
        rcvy_s1_kind_q   <= KIND_EXPIRY;
        rcvy_s1_lock_q   <= 1'b1;
        rcvy_s1_stream_q <= iss_expiry_stream;
      end
    end
  end

  // Stage 1: record, settings and the table epoch of the stream
  wire [FR_EPOCH_W-1:0] s1_table_epoch = rcv_epochs[rcvy_s1_stream_q*FR_EPOCH_W+:FR_EPOCH_W];
  wire [FR_HIST_LEN_W-1:0] s1_hist_len = cfg_hist_len[rcvy_s1_stream_q*FR_HIST_LEN_W+:FR_HIST_LEN_W];
  wire [FR_TICKS_W-1:0] s1_reset_ticks = cfg_reset_ticks[rcvy_s1_stream_q*FR_TICKS_W+:FR_TICKS_W];
  wire [FR_HIST_W-1:0] s1_hist = rcvy_hist_q[rcvy_s1_stream_q*FR_HIST_W+:FR_HIST_W];
  reg [FR_HIST_W-1:0] s1_window;

  // Window of the history length, bits below hist_len
  always @(*) begin : window_decode
    integer bit_index;
    for (bit_index = 0; bit_index < FR_HIST_W; bit_index = bit_index + 1) begin
      s1_window[bit_index] = bit_index < s1_hist_len;
    end
  end

  // Stage 1: window position of the sequence number. Both differences are
  // formed so that neither needs a negation after the subtract, and the
  // subtract sits here to keep stage 2 to the shift and the popcount.
  wire [FR_SEQ_W-1:0] s1_recov = rcvy_recov_seq_q[rcvy_s1_stream_q*FR_SEQ_W+:FR_SEQ_W];
  wire [FR_SEQ_W-1:0] delta = rcvy_s1_seq_q - s1_recov;
  wire [FR_SEQ_W-1:0] delta_back = s1_recov - rcvy_s1_seq_q;
  wire [FR_HIST_LEN_W-1:0] delta_low = delta[FR_HIST_LEN_W-1:0];
  wire [FR_HIST_LEN_W-1:0] back_low = delta_back[FR_HIST_LEN_W-1:0];
  wire s1_ahead = (delta[FR_SEQ_W-1:FR_HIST_LEN_W] == {(FR_SEQ_W - FR_HIST_LEN_W) {1'b0}}) &&
      (delta_low != {FR_HIST_LEN_W{1'b0}}) && (delta_low < s1_hist_len);
  wire s1_behind = (delta_back[FR_SEQ_W-1:FR_HIST_LEN_W] == {(FR_SEQ_W - FR_HIST_LEN_W) {1'b0}}) &&
      (back_low < s1_hist_len);

  reg rcvy_s2_port_q;
  reg rcvy_s2_matched_q;
  reg [FR_EPOCH_W-1:0] rcvy_s2_table_epoch_q;
  reg rcvy_s2_tagged_q;
  reg rcvy_s2_encoding_err_q;
  reg [FR_SEQ_W-1:0] rcvy_s2_seq_q;
  reg [FR_SW_OP_W-1:0] rcvy_s2_op_q;
  reg [FR_RC_INDEX_W-1:0] rcvy_s2_index_q;
  reg rcvy_s2_take_any_q;
  reg [FR_SEQ_W-1:0] rcvy_s2_recov_q;
  reg [FR_HIST_W-1:0] rcvy_s2_hist_q;
  reg [FR_HIST_W-1:0] rcvy_s2_window_q;
  reg rcvy_s2_take_no_seq_q;
  reg [FR_REMAIN_W-1:0] rcvy_s2_reload_q;
  reg rcvy_s2_ahead_q;
  reg rcvy_s2_behind_q;
  reg rcvy_s2_in_order_q;
  reg [HIST_INDEX_W-1:0] rcvy_s2_shift_q;
  reg [HIST_INDEX_W-1:0] rcvy_s2_back_bit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcvy_s2_valid_q <= 1'b0;
      rcvy_s2_kind_q <= KIND_FRAME;
      rcvy_s2_lock_q <= 1'b0;
      rcvy_s2_stream_q <= {FR_STREAM_W{1'b0}};
      rcvy_s2_port_q <= 1'b0;
      rcvy_s2_matched_q <= 1'b0;
      rcvy_s2_table_epoch_q <= {FR_EPOCH_W{1'b0}};
      rcvy_s2_tagged_q <= 1'b0;
      rcvy_s2_encoding_err_q <= 1'b0;
      rcvy_s2_seq_q <= {FR_SEQ_W{1'b0}};
      rcvy_s2_op_q <= FR_SW_READ;
      rcvy_s2_index_q <= {FR_RC_INDEX_W{1'b0}};
      rcvy_s2_take_any_q <= 1'b0;
      rcvy_s2_recov_q <= {FR_SEQ_W{1'b0}};
      rcvy_s2_hist_q <= {FR_HIST_W{1'b0}};
      rcvy_s2_window_q <= {FR_HIST_W{1'b0}};
      rcvy_s2_take_no_seq_q <= 1'b0;
      rcvy_s2_reload_q <= {FR_REMAIN_W{1'b0}};
      rcvy_s2_ahead_q <= 1'b0;
      rcvy_s2_behind_q <= 1'b0;
      rcvy_s2_in_order_q <= 1'b0;
      rcvy_s2_shift_q <= {HIST_INDEX_W{1'b0}};
      rcvy_s2_back_bit_q <= {HIST_INDEX_W{1'b0}};
    end else begin
      rcvy_s2_valid_q <= rcvy_s1_valid_q;
      if (rcvy_s1_valid_q) begin
        rcvy_s2_kind_q <= rcvy_s1_kind_q;
        rcvy_s2_lock_q <= rcvy_s1_lock_q;
        rcvy_s2_stream_q <= rcvy_s1_stream_q;
        rcvy_s2_port_q <= rcvy_s1_port_q;
        rcvy_s2_matched_q <= rcvy_s1_hit_q && (rcvy_s1_epoch_q == s1_table_epoch);
        rcvy_s2_table_epoch_q <= s1_table_epoch;
        rcvy_s2_tagged_q <= rcvy_s1_tagged_q;
        rcvy_s2_encoding_err_q <= rcvy_s1_encoding_err_q;
        rcvy_s2_seq_q <= rcvy_s1_seq_q;
        rcvy_s2_op_q <= rcvy_s1_op_q;
        rcvy_s2_index_q <= rcvy_s1_index_q;
        rcvy_s2_take_any_q <= rcvy_take_any_q[rcvy_s1_stream_q];
        rcvy_s2_recov_q <= s1_recov;
        rcvy_s2_hist_q <= s1_hist & s1_window;
        rcvy_s2_window_q <= s1_window;
        rcvy_s2_take_no_seq_q <= cfg_take_no_seq[rcvy_s1_stream_q];
        rcvy_s2_reload_q <= {1'b0, s1_reset_ticks} + REMAIN_ONE;
        rcvy_s2_ahead_q <= s1_ahead;
        rcvy_s2_behind_q <= s1_behind;
        rcvy_s2_in_order_q <= delta == DELTA_ONE;
        rcvy_s2_shift_q <= delta[HIST_INDEX_W-1:0];
        rcvy_s2_back_bit_q <= delta_back[HIST_INDEX_W-1:0];
      end
    end
  end

  // Stage 2: shifted history, and the unset bits that leave the window
  wire [HIST_INDEX_W-1:0] shift = rcvy_s2_shift_q;
  wire [HIST_INDEX_W-1:0] back_bit = rcvy_s2_back_bit_q;
  wire back_seen = rcvy_s2_hist_q[back_bit];

  wire [FR_HIST_W-1:0] hist_ahead = ((rcvy_s2_hist_q << shift) | HIST_ONE) & rcvy_s2_window_q;
  wire [FR_HIST_W-1:0] hist_behind = rcvy_s2_hist_q | (HIST_ONE << back_bit);
  wire [FR_HIST_W-1:0] leaving = rcvy_s2_window_q & ~(rcvy_s2_window_q >> shift);
  wire [FR_HIST_W-1:0] lost_bits = leaving & ~rcvy_s2_hist_q;
  reg [LOST_W-1:0] lost_count;

  always @(*) begin : lost_popcount
    integer bit_index;
    lost_count = {LOST_W{1'b0}};
    for (bit_index = 0; bit_index < FR_HIST_W; bit_index = bit_index + 1) begin
      lost_count = lost_count + {{(LOST_W - 1) {1'b0}}, lost_bits[bit_index]};
    end
  end

  // Stage 2: outcome
  reg s2_pass;
  reg s2_write;
  reg s2_reload;
  reg s2_disarm;
  reg s2_clear;
  reg s2_take_any;
  reg [FR_SEQ_W-1:0] s2_recov;
  reg [FR_HIST_W-1:0] s2_hist;
  reg [FR_RC_NUM-1:0] s2_inc;
  reg s2_lost;

  always @(*) begin
    s2_pass = 1'b0;
    s2_write = 1'b0;
    s2_reload = 1'b0;
    s2_disarm = 1'b0;
    s2_clear = 1'b0;
    s2_take_any = rcvy_s2_take_any_q;
    s2_recov = rcvy_s2_recov_q;
    s2_hist = rcvy_s2_hist_q;
    s2_inc = {FR_RC_NUM{1'b0}};
    s2_lost = 1'b0;
    case (rcvy_s2_kind_q)
      KIND_FRAME: begin
        if (!rcvy_s2_matched_q) begin
          s2_pass = 1'b1;
        end else if (rcvy_s2_encoding_err_q) begin
          s2_pass = 1'b0;
        end else if (!rcvy_s2_tagged_q) begin
          s2_write = 1'b1;
          s2_pass = rcvy_s2_take_no_seq_q;
          s2_inc[FR_RC_PASSED] = rcvy_s2_take_no_seq_q;
          s2_inc[FR_RC_TAGLESS] = !rcvy_s2_take_no_seq_q;
        end else if (rcvy_s2_take_any_q) begin
          s2_write = 1'b1;
          s2_pass = 1'b1;
          s2_reload = 1'b1;
          s2_take_any = 1'b0;
          s2_recov = rcvy_s2_seq_q;
          s2_hist = HIST_ONE;
          s2_inc[FR_RC_PASSED] = 1'b1;
        end else if (rcvy_s2_ahead_q) begin
          s2_write = 1'b1;
          s2_pass = 1'b1;
          s2_reload = 1'b1;
          s2_recov = rcvy_s2_seq_q;
          s2_hist = hist_ahead;
          s2_inc[FR_RC_PASSED] = 1'b1;
          s2_inc[FR_RC_OUT_OF_ORDER] = !rcvy_s2_in_order_q;
          s2_lost = 1'b1;
        end else if (rcvy_s2_behind_q && !back_seen) begin
          s2_write = 1'b1;
          s2_pass = 1'b1;
          s2_reload = 1'b1;
          s2_hist = hist_behind;
          s2_inc[FR_RC_PASSED] = 1'b1;
          s2_inc[FR_RC_OUT_OF_ORDER] = 1'b1;
        end else if (rcvy_s2_behind_q) begin
          s2_write = 1'b1;
          s2_inc[FR_RC_DISCARDED] = 1'b1;
        end else begin
          s2_write = 1'b1;
          s2_inc[FR_RC_ROGUE] = 1'b1;
        end
      end
      KIND_EXPIRY: begin
        if (tmr_due[rcvy_s2_stream_q]) begin
          s2_write = 1'b1;
          s2_disarm = 1'b1;
          s2_take_any = 1'b1;
          s2_hist = {FR_HIST_W{1'b0}};
          s2_inc[FR_RC_RESETS] = 1'b1;
        end
      end
      default: begin
        if (rcvy_s2_op_q == FR_SW_RESET) begin
          s2_write = 1'b1;
          s2_disarm = 1'b1;
          s2_take_any = 1'b1;
          s2_hist = {FR_HIST_W{1'b0}};
          s2_inc[FR_RC_RESETS] = 1'b1;
        end else if (rcvy_s2_op_q == FR_SW_CLEAR) begin
          s2_write = 1'b1;
          s2_clear = 1'b1;
        end
      end
    endcase
  end

  reg rcvy_s3_port_q;
  reg rcvy_s3_pass_q;
  reg rcvy_s3_matched_q;
  reg rcvy_s3_encoding_err_q;
  reg rcvy_s3_write_q;
  reg rcvy_s3_reload_q;
  reg rcvy_s3_disarm_q;
  reg rcvy_s3_clear_q;
  reg [FR_EPOCH_W-1:0] rcvy_s3_table_epoch_q;
  reg rcvy_s3_take_any_q;
  reg [FR_SEQ_W-1:0] rcvy_s3_recov_q;
  reg [FR_HIST_W-1:0] rcvy_s3_hist_q;
  reg [FR_RC_NUM-1:0] rcvy_s3_inc_q;
  reg [LOST_W-1:0] rcvy_s3_lost_q;
  reg [FR_REMAIN_W-1:0] rcvy_s3_reload_ticks_q;
  reg rcvy_s3_read_q;
  reg [FR_RC_INDEX_W-1:0] rcvy_s3_index_q;
  reg [RECORD_CNT_W-1:0] rcvy_s3_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcvy_s3_valid_q <= 1'b0;
      rcvy_s3_kind_q <= KIND_FRAME;
      rcvy_s3_stream_q <= {FR_STREAM_W{1'b0}};
      rcvy_s3_port_q <= 1'b0;
      rcvy_s3_pass_q <= 1'b0;
      rcvy_s3_matched_q <= 1'b0;
      rcvy_s3_encoding_err_q <= 1'b0;
      rcvy_s3_write_q <= 1'b0;
      rcvy_s3_reload_q <= 1'b0;
      rcvy_s3_disarm_q <= 1'b0;
      rcvy_s3_clear_q <= 1'b0;
      rcvy_s3_table_epoch_q <= {FR_EPOCH_W{1'b0}};
      rcvy_s3_take_any_q <= 1'b0;
      rcvy_s3_recov_q <= {FR_SEQ_W{1'b0}};
      rcvy_s3_hist_q <= {FR_HIST_W{1'b0}};
      rcvy_s3_inc_q <= {FR_RC_NUM{1'b0}};
      rcvy_s3_lost_q <= {LOST_W{1'b0}};
      rcvy_s3_reload_ticks_q <= {FR_REMAIN_W{1'b0}};
      rcvy_s3_read_q <= 1'b0;
      rcvy_s3_index_q <= {FR_RC_INDEX_W{1'b0}};
      rcvy_s3_cnt_q <= {RECORD_CNT_W{1'b0}};
    end else begin
      rcvy_s3_valid_q <= rcvy_s2_valid_q;
      if (rcvy_s2_valid_q) begin
        rcvy_s3_kind_q <= rcvy_s2_kind_q;
        rcvy_s3_stream_q <= rcvy_s2_stream_q;
        rcvy_s3_port_q <= rcvy_s2_port_q;
        rcvy_s3_pass_q <= s2_pass;
        rcvy_s3_matched_q <= rcvy_s2_matched_q;
        rcvy_s3_encoding_err_q <= rcvy_s2_matched_q && rcvy_s2_encoding_err_q;
        rcvy_s3_write_q <= s2_write;
        rcvy_s3_reload_q <= s2_reload;
        rcvy_s3_disarm_q <= s2_disarm;
        rcvy_s3_clear_q <= s2_clear;
        rcvy_s3_table_epoch_q <= rcvy_s2_table_epoch_q;
        rcvy_s3_take_any_q <= s2_take_any;
        rcvy_s3_recov_q <= s2_recov;
        rcvy_s3_hist_q <= s2_hist;
        rcvy_s3_inc_q <= s2_inc;
        rcvy_s3_lost_q <= s2_lost ? lost_count : {LOST_W{1'b0}};
        rcvy_s3_reload_ticks_q <= rcvy_s2_reload_q;
        rcvy_s3_read_q <= (rcvy_s2_kind_q == KIND_SW) && (rcvy_s2_op_q == FR_SW_READ);
        rcvy_s3_index_q <= rcvy_s2_index_q;
        rcvy_s3_cnt_q <= rcvy_cnt_q[rcvy_s2_stream_q*RECORD_CNT_W+:RECORD_CNT_W];
      end
    end
  end

  // Stage 3: counters of the stream. They are taken from the record in stage
  // 2, which the interlock allows, so that the adds start from registers.
  wire [RECORD_CNT_W-1:0] s3_cnt = rcvy_s3_cnt_q;
  reg  [RECORD_CNT_W-1:0] s3_cnt_next;

  always @(*) begin : counter_add
    integer index;
    for (index = 0; index < FR_RC_NUM; index = index + 1) begin
      s3_cnt_next[index*FR_CNT_W+:FR_CNT_W] =
          (rcvy_s3_clear_q ? {FR_CNT_W{1'b0}} : s3_cnt[index*FR_CNT_W+:FR_CNT_W]) +
          (rcvy_s3_inc_q[index] ? CNT_ONE : {FR_CNT_W{1'b0}});
    end
    s3_cnt_next[FR_RC_LOST*FR_CNT_W+:FR_CNT_W] = s3_cnt[FR_RC_LOST*FR_CNT_W+:FR_CNT_W] +
        {{(FR_CNT_W - LOST_W) {1'b0}}, rcvy_s3_lost_q};
    if (rcvy_s3_clear_q) s3_cnt_next[FR_RC_LOST*FR_CNT_W+:FR_CNT_W] = {FR_CNT_W{1'b0}};
  end

  // A write is dropped when the stream was installed after its stage 1,
  // because the install has already reset the record and the timer.
  wire s3_current = rcv_epochs[rcvy_s3_stream_q*FR_EPOCH_W+:FR_EPOCH_W] == rcvy_s3_table_epoch_q;
  wire s3_write = rcvy_s3_valid_q && rcvy_s3_write_q && s3_current;

  // Record write, or reset on an install
  genvar stream;
  generate
    for (stream = 0; stream < FR_STREAMS; stream = stream + 1) begin : g_record
      wire install = install_valid && (install_stream == stream);
      wire write = s3_write && (rcvy_s3_stream_q == stream);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rcvy_take_any_q[stream] <= 1'b1;
          rcvy_recov_seq_q[stream*FR_SEQ_W+:FR_SEQ_W] <= {FR_SEQ_W{1'b0}};
          rcvy_hist_q[stream*FR_HIST_W+:FR_HIST_W] <= {FR_HIST_W{1'b0}};
          rcvy_cnt_q[stream*RECORD_CNT_W+:RECORD_CNT_W] <= {RECORD_CNT_W{1'b0}};
        end else if (install) begin
          rcvy_take_any_q[stream] <= 1'b1;
          rcvy_recov_seq_q[stream*FR_SEQ_W+:FR_SEQ_W] <= {FR_SEQ_W{1'b0}};
          rcvy_hist_q[stream*FR_HIST_W+:FR_HIST_W] <= {FR_HIST_W{1'b0}};
          rcvy_cnt_q[stream*RECORD_CNT_W+:RECORD_CNT_W] <= {RECORD_CNT_W{1'b0}};
        end else if (write) begin
          rcvy_take_any_q[stream] <= rcvy_s3_take_any_q;
          rcvy_recov_seq_q[stream*FR_SEQ_W+:FR_SEQ_W] <= rcvy_s3_recov_q;
          rcvy_hist_q[stream*FR_HIST_W+:FR_HIST_W] <= rcvy_s3_hist_q;
          rcvy_cnt_q[stream*RECORD_CNT_W+:RECORD_CNT_W] <= s3_cnt_next;
        end
      end
    end
  endgenerate

  // Timers
  mms_frer_rcvy_timer u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_tick_cycles (cfg_tick_cycles),
      .cfg_tick_restart(cfg_tick_restart),
      .reload_valid    (s3_write && rcvy_s3_reload_q),
      .reload_stream   (rcvy_s3_stream_q),
      .reload_ticks    (rcvy_s3_reload_ticks_q),
      .disarm_valid    (s3_write && rcvy_s3_disarm_q),
      .disarm_stream   (rcvy_s3_stream_q),
      .install_valid   (install_valid),
      .install_stream  (install_stream),
      .tmr_due         (tmr_due)
  );

  // Decision and software answer
  // Index 7 reads the state word after the seven counters
  wire [FR_CNT_W-1:0] state_word = {
    {(FR_CNT_W - FR_SEQ_W - 1) {1'b0}}, rcvy_s3_take_any_q, rcvy_s3_recov_q
  };
  wire [(FR_RC_NUM+1)*FR_CNT_W-1:0] read_words = {state_word, s3_cnt};
  wire [FR_CNT_W-1:0] read_word = read_words[rcvy_s3_index_q*FR_CNT_W+:FR_CNT_W];

  reg rcvy_decision_valid_q;
  reg rcvy_decision_port_q;
  reg rcvy_decision_pass_q;
  reg rcvy_decision_matched_q;
  reg rcvy_decision_encoding_err_q;
  reg [FR_CNT_W-1:0] rcvy_sw_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcvy_decision_valid_q <= 1'b0;
      rcvy_decision_port_q <= 1'b0;
      rcvy_decision_pass_q <= 1'b0;
      rcvy_decision_matched_q <= 1'b0;
      rcvy_decision_encoding_err_q <= 1'b0;
      rcvy_sw_done_q <= 1'b0;
      rcvy_sw_rdata_q <= {FR_CNT_W{1'b0}};
    end else begin
      rcvy_decision_valid_q <= rcvy_s3_valid_q && (rcvy_s3_kind_q == KIND_FRAME);
      rcvy_decision_port_q <= rcvy_s3_port_q;
      rcvy_decision_pass_q <= rcvy_s3_pass_q;
      rcvy_decision_matched_q <= rcvy_s3_matched_q;
      rcvy_decision_encoding_err_q <= rcvy_s3_encoding_err_q;
      rcvy_sw_done_q <= rcvy_s3_valid_q && (rcvy_s3_kind_q == KIND_SW);
      rcvy_sw_rdata_q <= (rcvy_s3_valid_q && rcvy_s3_read_q) ? read_word : {FR_CNT_W{1'b0}};
    end
  end

  assign decision_valid = rcvy_decision_valid_q;
  assign decision_port = rcvy_decision_port_q;
  assign decision_pass = rcvy_decision_pass_q;
  assign decision_matched = rcvy_decision_matched_q;
  assign decision_encoding_err = rcvy_decision_encoding_err_q;
  assign sw_done = rcvy_sw_done_q;
  assign sw_rdata = rcvy_sw_rdata_q;

  // Port widths are written out above and must follow the header
  generate
    if ((FR_EVENT_W != 25) || (FR_STREAMS * FR_EPOCH_W != 32) || (FR_STREAM_W != 4) ||
        (FR_STREAMS * FR_HIST_LEN_W != 96) || (FR_STREAMS * FR_TICKS_W != 256) ||
        (FR_STREAMS != 16) || (FR_TICK_CYCLES_W != 20) || (FR_SW_OP_W != 2) ||
        (FR_RC_INDEX_W != 3) || (FR_CNT_W != 32)) begin : g_width_check
      $error("mms_frer_rcvy: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

endmodule
