// Elimination egress. Pass decisions queue their port in an order queue, and
// a reader takes the head frame of the port at its front, one row per cycle,
// into a small beat queue, popping the descriptor with the frame's last row
// read. The output stage builds m_rcv beats from the front of that queue and
// removes the R-TAG on the way. Discarded heads of either port are released
// as soon as they are seen.
module mms_frer_elim (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cfg_strip,
    // decisions
    input  wire        decision_valid,
    input  wire        decision_port,
    input  wire        decision_pass,
    // port A head and read port
    input  wire        a_head_valid,
    input  wire        a_head_decided,
    input  wire        a_head_pass,
    input  wire        a_head_matched,
    input  wire [10:0] a_head_start,
    input  wire [10:0] a_head_len,
    input  wire [63:0] a_head_ts,
    input  wire        a_head_tagged,
    input  wire        a_head_vlan,
    output wire        a_head_pop,
    output wire        a_rd_en,
    output wire [ 9:0] a_rd_addr,
    input  wire [63:0] a_rd_data,
    // port B head and read port
    input  wire        b_head_valid,
    input  wire        b_head_decided,
    input  wire        b_head_pass,
    input  wire        b_head_matched,
    input  wire [10:0] b_head_start,
    input  wire [10:0] b_head_len,
    input  wire [63:0] b_head_ts,
    input  wire        b_head_tagged,
    input  wire        b_head_vlan,
    output wire        b_head_pop,
    output wire        b_rd_en,
    output wire [ 9:0] b_rd_addr,
    input  wire [63:0] b_rd_data,
    // AXI4-Stream master to the host
    output wire        m_rcv_tvalid,
    input  wire        m_rcv_tready,
    output wire [31:0] m_rcv_tdata,
    output wire [ 3:0] m_rcv_tkeep,
    output wire        m_rcv_tlast,
    output wire [79:0] m_rcv_tuser
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port widths are written out above and must follow the header
  generate
    if ((FR_RX_BEAT_W != 11) || (FR_LEN_W != 11) || (FR_TS_W != 64) || (FR_RX_ROW_W != 10) ||
        (FR_ROW_W != 64) || (FR_DATA_W != 32) || (FR_HOST_TUSER_W != 80) ||
        (FR_HOST_TS_LSB != 16)) begin : g_width_check
      $error("mms_frer_elim: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

  localparam integer BEAT_CNT_W = 9;
  localparam [BEAT_CNT_W-1:0] BEAT_CNT_ONE = 9'd1;
  localparam [BEAT_CNT_W-1:0] OUT_BEATS_TWO = 9'd2;
  localparam [FR_ORDER_IDX_W:0] ORDER_ONE = 7'd1;
  localparam [FR_RX_ROW_W-1:0] ROW_ONE = 10'd1;
  localparam [FR_LEN_W-1:0] LEN_ONE_BEAT = 11'd4;
  localparam [FR_LEN_W-1:0] LEN_TWO_BEATS = 11'd8;
  localparam [FR_LEN_W-1:0] STRIP_LEN = FR_RTAG_LEN[FR_LEN_W-1:0];
  // Output beats are (length - 6 + 3) / 4 when stripped, (length + 3) / 4 otherwise
  localparam [FR_LEN_W-1:0] STRIP_ROUND = 11'h7FD;
  localparam [FR_LEN_W-1:0] PLAIN_ROUND = 11'd3;
  localparam [FR_LEN_W-1:0] STRIP_ONE_BEAT = 11'd10;
  localparam integer RTAG_BEAT = FR_RTAG_POS / 4;
  localparam integer RTAG_BEAT_VLAN = FR_RTAG_POS_VLAN / 4;
  localparam [BEAT_CNT_W-1:0] TAG_BEAT = RTAG_BEAT[BEAT_CNT_W-1:0];
  localparam [BEAT_CNT_W-1:0] TAG_BEAT_VLAN = RTAG_BEAT_VLAN[BEAT_CNT_W-1:0];
  localparam [FR_KEEP_W-1:0] KEEP_ALL = {FR_KEEP_W{1'b1}};

  // Beat queue between the reads and the output stage. The reader keeps room
  // for everything in flight, and the output stage needs up to three beats.
  localparam integer BEAT_QUEUE_DEPTH = 8;
  localparam integer BEAT_QUEUE_CNT_W = 4;
  localparam [BEAT_QUEUE_CNT_W-1:0] BEAT_QUEUE_FULL = BEAT_QUEUE_DEPTH[BEAT_QUEUE_CNT_W-1:0];
  localparam [BEAT_QUEUE_CNT_W-1:0] BEAT_QUEUE_START_MAX = BEAT_QUEUE_FULL - 4'd2;

  // Frames started by the reader and not yet sent
  localparam integer FRAME_QUEUE_DEPTH = 4;
  localparam integer FRAME_QUEUE_IDX_W = 2;
  localparam [FRAME_QUEUE_IDX_W:0] FRAME_QUEUE_FULL = FRAME_QUEUE_DEPTH[FRAME_QUEUE_IDX_W:0];

  // Frame queue entry, with the output counts both plain and stripped
  localparam integer ENTRY_STRIPPABLE = 0;
  localparam integer ENTRY_VLAN = 1;
  localparam integer ENTRY_SINGLE = 2;
  localparam integer ENTRY_SINGLE_STRIP = 3;
  localparam integer ENTRY_BEATS_LSB = 4;
  localparam integer ENTRY_OUT_BEATS_LSB = ENTRY_BEATS_LSB + BEAT_CNT_W;
  localparam integer ENTRY_OUT_BEATS_STRIP_LSB = ENTRY_OUT_BEATS_LSB + BEAT_CNT_W;
  localparam integer ENTRY_LEN_LSB = ENTRY_OUT_BEATS_STRIP_LSB + BEAT_CNT_W;
  localparam integer ENTRY_TS_LSB = ENTRY_LEN_LSB + FR_LEN_W;
  localparam integer ENTRY_W = ENTRY_TS_LSB + FR_TS_W;

  // Order queue
  reg [FR_ORDER_DEPTH-1:0] el_order_q;
  reg [FR_ORDER_IDX_W:0] el_order_wr_q;
  reg [FR_ORDER_IDX_W:0] el_order_rd_q;
  reg el_order_any_q;
  reg el_order_head_q;

  // Reader
  reg el_busy_q;
  reg el_port_q;
  reg [FR_RX_ROW_W-1:0] el_row_q;
  reg [FR_RX_ROW_W-1:0] el_rows_q;
  reg el_last_high_q;

  // Row read in flight
  reg el_land_valid_q;
  reg el_land_port_q;
  reg el_land_low_q;
  reg el_land_high_q;

  // Beat queue and frame queue
  reg [FR_DATA_W-1:0] el_beat_queue_q[0:BEAT_QUEUE_DEPTH-1];
  reg [BEAT_QUEUE_CNT_W-1:0] el_beat_queue_count_q;
  reg [ENTRY_W-1:0] el_frame_queue_q[0:FRAME_QUEUE_DEPTH-1];
  reg [FRAME_QUEUE_IDX_W:0] el_frame_queue_count_q;

  // Output stage
  reg [BEAT_CNT_W-1:0] el_out_beat_q;
  reg [BEAT_CNT_W-1:0] el_in_left_q;
  reg [BEAT_CNT_W-1:0] el_out_left_q;
  reg el_out_first_q;
  reg el_out_last_q;
  reg el_strip_q;
  reg el_at_tag_q;
  reg el_after_tag_q;
  reg el_valid_s3;
  reg [FR_DATA_W-1:0] el_data_s3;
  reg [FR_KEEP_W-1:0] el_keep_s3;
  reg el_last_s3;
  reg [FR_HOST_TUSER_W-1:0] el_user_s3;
  reg el_skid_valid_q;
  reg [FR_DATA_W-1:0] el_skid_data_q;
  reg [FR_KEEP_W-1:0] el_skid_keep_q;
  reg el_skid_last_q;
  reg [FR_HOST_TUSER_W-1:0] el_skid_user_q;

  // Order queue, with its head port and a not-empty flag kept in registers.
  // A pass decision that meets an empty queue is its front at once, so an
  // idle egress starts the read in the decision's own cycle.
  wire [FR_ORDER_IDX_W:0] order_count = el_order_wr_q - el_order_rd_q;
  wire [FR_ORDER_IDX_W:0] order_rd_next = el_order_rd_q + ORDER_ONE;
  wire order_push = decision_valid && decision_pass;
  wire order_any = el_order_any_q || order_push;
  wire order_port = el_order_any_q ? el_order_head_q : decision_port;

  // Head of the port at the front
  wire head_matched = order_port ? b_head_matched : a_head_matched;
  wire head_tagged = order_port ? b_head_tagged : a_head_tagged;
  wire head_vlan = order_port ? b_head_vlan : a_head_vlan;
  wire [FR_RX_BEAT_W-1:0] head_start = order_port ? b_head_start : a_head_start;
  wire [FR_LEN_W-1:0] head_len = order_port ? b_head_len : a_head_len;
  wire [FR_TS_W-1:0] head_ts = order_port ? b_head_ts : a_head_ts;

  // First row of the head frame. Rounded sums drop their low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FR_LEN_W-1:0] len_round = head_len + 11'd3;
  wire [BEAT_CNT_W-1:0] head_beats = len_round[FR_LEN_W-1:2];
  wire start_odd = head_start[0];
  wire first_low = !start_odd;
  wire first_high = start_odd || (head_len > LEN_ONE_BEAT);
  wire [BEAT_CNT_W-1:0] beats_span = head_beats + {{(BEAT_CNT_W - 1) {1'b0}}, start_odd};
  wire [BEAT_CNT_W-1:0] span_round = beats_span + BEAT_CNT_ONE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FR_RX_ROW_W-1:0] rows_after = {2'b00, span_round[BEAT_CNT_W-1:1]} - ROW_ONE;
  wire end_high = start_odd == head_beats[0];

  // Start conditions are formed per port and selected last, because the
  // pops feed the ports' head registers in the same cycle
  wire a_ready = a_head_valid && a_head_decided && a_head_pass;
  wire b_ready = b_head_valid && b_head_decided && b_head_pass;
  wire a_single = a_head_start[0] ? (a_head_len <= LEN_ONE_BEAT) : (a_head_len <= LEN_TWO_BEATS);
  wire b_single = b_head_start[0] ? (b_head_len <= LEN_ONE_BEAT) : (b_head_len <= LEN_TWO_BEATS);
  wire single_row = order_port ? b_single : a_single;

  // Read issue. The beat queue must hold the row in flight and this one, and
  // a first row is taken as two beats.
  wire [1:0] land_beats = el_land_valid_q ? ({1'b0, el_land_low_q} + {1'b0, el_land_high_q}) : 2'd0;
  wire continue_last = el_rows_q == ROW_ONE;
  wire continue_high = !continue_last || el_last_high_q;
  wire [1:0] continue_beats = {1'b0, continue_high} + 2'd1;
  wire [BEAT_QUEUE_CNT_W-1:0] beat_queue_pending = el_beat_queue_count_q + {2'b00, land_beats};
  wire continue_room = (beat_queue_pending + {2'b00, continue_beats}) <= BEAT_QUEUE_FULL;
  wire start_room = beat_queue_pending <= BEAT_QUEUE_START_MAX;
  wire frame_room = el_frame_queue_count_q != FRAME_QUEUE_FULL;
  wire start_ok = !el_busy_q && order_any && start_room && frame_room;
  wire a_start = start_ok && !order_port && a_ready;
  wire b_start = start_ok && order_port && b_ready;
  wire rd_start = a_start || b_start;
  wire rd_continue = el_busy_q && continue_room;
  wire continue_done = rd_continue && continue_last;
  wire rd_issue = rd_start || rd_continue;
  wire rd_port = el_busy_q ? el_port_q : order_port;
  wire [FR_RX_ROW_W-1:0] rd_row = el_busy_q ? el_row_q : head_start[FR_RX_BEAT_W-1:1];
  wire a_done = (a_start && a_single) || (continue_done && !el_port_q);
  wire b_done = (b_start && b_single) || (continue_done && el_port_q);
  wire rd_done = a_done || b_done;
  wire [FR_ORDER_IDX_W:0] order_left = order_count - {{FR_ORDER_IDX_W{1'b0}}, rd_done};
  wire [FR_ORDER_IDX_W:0] order_next = order_left + {{FR_ORDER_IDX_W{1'b0}}, order_push};

  // Descriptor pops: the frame just read, and discarded heads at once
  wire a_release = a_head_valid && a_head_decided && !a_head_pass;
  wire b_release = b_head_valid && b_head_decided && !b_head_pass;

  assign a_head_pop = a_release || a_done;
  assign b_head_pop = b_release || b_done;
  assign a_rd_en = rd_issue && !rd_port;
  assign b_rd_en = rd_issue && rd_port;
  assign a_rd_addr = rd_row;
  assign b_rd_addr = rd_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_order_q    <= {FR_ORDER_DEPTH{1'b0}};
      el_order_wr_q <= {(FR_ORDER_IDX_W + 1) {1'b0}};
      el_order_rd_q <= {(FR_ORDER_IDX_W + 1) {1'b0}};
      el_order_any_q <= 1'b0;
      el_order_head_q <= 1'b0;
    end else begin
      if (order_push) begin
        el_order_q[el_order_wr_q[FR_ORDER_IDX_W-1:0]] <= decision_port;
        el_order_wr_q <= el_order_wr_q + ORDER_ONE;
      end

      if (rd_done) begin
        el_order_rd_q <= order_rd_next;
      end

      el_order_any_q <= order_next != {(FR_ORDER_IDX_W + 1) {1'b0}};

      if (order_left == {(FR_ORDER_IDX_W + 1) {1'b0}}) begin
        el_order_head_q <= decision_port;
      end else if (rd_done) begin
        el_order_head_q <= el_order_q[order_rd_next[FR_ORDER_IDX_W-1:0]];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_busy_q       <= 1'b0;
      el_port_q       <= 1'b0;
      el_row_q        <= {FR_RX_ROW_W{1'b0}};
      el_rows_q       <= {FR_RX_ROW_W{1'b0}};
      el_last_high_q  <= 1'b0;
      el_land_valid_q <= 1'b0;
      el_land_port_q  <= 1'b0;
      el_land_low_q   <= 1'b0;
      el_land_high_q  <= 1'b0;
    end else begin
      if (rd_start && !single_row) begin
        el_busy_q      <= 1'b1;
        el_port_q      <= order_port;
        el_row_q       <= head_start[FR_RX_BEAT_W-1:1] + ROW_ONE;
        el_rows_q      <= rows_after;
        el_last_high_q <= end_high;
      end else if (rd_continue) begin
        el_busy_q <= !continue_last;
        el_row_q  <= el_row_q + ROW_ONE;
        el_rows_q <= el_rows_q - ROW_ONE;
      end

      el_land_valid_q <= rd_issue;
      el_land_port_q  <= rd_port;
      el_land_low_q   <= el_busy_q || first_low;
      el_land_high_q  <= el_busy_q ? continue_high : first_high;
    end
  end

  // Frame queue, a shift register so that the output stage reads its head
  // from flops. CTRL.STRIP is applied only when the frame's first beat
  // enters the output stage, so the entry carries both variants.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FR_LEN_W-1:0] plain_round = head_len + PLAIN_ROUND;
  wire [FR_LEN_W-1:0] strip_round = head_len + STRIP_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ ENTRY_W-1:0] frame_queue_entry;

  assign frame_queue_entry[ENTRY_STRIPPABLE] = head_tagged && head_matched;
  assign frame_queue_entry[ENTRY_VLAN] = head_vlan;
  assign frame_queue_entry[ENTRY_SINGLE] = head_len <= LEN_ONE_BEAT;
  assign frame_queue_entry[ENTRY_SINGLE_STRIP] = head_len <= STRIP_ONE_BEAT;
  assign frame_queue_entry[ENTRY_BEATS_LSB+:BEAT_CNT_W] = head_beats;
  assign frame_queue_entry[ENTRY_OUT_BEATS_LSB+:BEAT_CNT_W] = plain_round[FR_LEN_W-1:2];
  assign frame_queue_entry[ENTRY_OUT_BEATS_STRIP_LSB+:BEAT_CNT_W] = strip_round[FR_LEN_W-1:2];
  assign frame_queue_entry[ENTRY_LEN_LSB+:FR_LEN_W] = head_len;
  assign frame_queue_entry[ENTRY_TS_LSB+:FR_TS_W] = head_ts;

  wire frame_queue_pop;
  wire [FRAME_QUEUE_IDX_W:0] frame_queue_kept = el_frame_queue_count_q -
      {{FRAME_QUEUE_IDX_W{1'b0}}, frame_queue_pop};
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < FRAME_QUEUE_DEPTH; entry = entry + 1) begin
      if (rd_start && (entry == {{(32 - FRAME_QUEUE_IDX_W - 1) {1'b0}}, frame_queue_kept})) begin
        el_frame_queue_q[entry] <= frame_queue_entry;
      end else if (frame_queue_pop && (entry + 1 < FRAME_QUEUE_DEPTH)) begin
        el_frame_queue_q[entry] <= el_frame_queue_q[entry+1];
      end
    end
  end

  // Output stage. A stripped frame skips the R-TAG's beat and takes every
  // later beat from two queue entries, two octets of each. Beats left in
  // and out are counted down so that no compare with the head sits in the
  // path to the beat queue.
  wire [ENTRY_W-1:0] frame_queue_head = el_frame_queue_q[0];
  wire frame_strip = el_out_first_q ? (cfg_strip && frame_queue_head[ENTRY_STRIPPABLE]) :
      el_strip_q;
  wire frame_vlan = frame_queue_head[ENTRY_VLAN];
  wire frame_single = frame_strip ? frame_queue_head[ENTRY_SINGLE_STRIP] :
      frame_queue_head[ENTRY_SINGLE];
  wire [BEAT_CNT_W-1:0] frame_beats = frame_queue_head[ENTRY_BEATS_LSB+:BEAT_CNT_W];
  wire [BEAT_CNT_W-1:0] frame_out_beats =
      frame_strip ? frame_queue_head[ENTRY_OUT_BEATS_STRIP_LSB+:BEAT_CNT_W] :
      frame_queue_head[ENTRY_OUT_BEATS_LSB+:BEAT_CNT_W];
  wire [FR_LEN_W-1:0] frame_len = frame_queue_head[ENTRY_LEN_LSB+:FR_LEN_W] -
      (frame_strip ? STRIP_LEN : {FR_LEN_W{1'b0}});
  wire [FR_TS_W-1:0] frame_ts = frame_queue_head[ENTRY_TS_LSB+:FR_TS_W];

  wire frame_queue_any = el_frame_queue_count_q != {(FRAME_QUEUE_IDX_W + 1) {1'b0}};
  wire [BEAT_CNT_W-1:0] tag_beat = frame_vlan ? TAG_BEAT_VLAN : TAG_BEAT;

  // Row read last cycle, landing now
  wire [FR_ROW_W-1:0] row_data = el_land_port_q ? b_rd_data : a_rd_data;
  wire [FR_DATA_W-1:0] land_first = el_land_low_q ? row_data[FR_DATA_W-1:0] :
      row_data[FR_ROW_W-1:FR_DATA_W];
  wire [FR_DATA_W-1:0] land_second = row_data[FR_ROW_W-1:FR_DATA_W];

  wire out_first = el_out_first_q;
  wire out_is_last = out_first ? frame_single : el_out_last_q;
  wire out_at_tag = el_at_tag_q;
  wire out_after_tag = el_after_tag_q;
  wire [BEAT_CNT_W-1:0] beats_left = out_first ? frame_beats : el_in_left_q;
  wire [BEAT_CNT_W-1:0] out_beats_left = out_first ? frame_out_beats : el_out_left_q;
  reg [1:0] out_pop;
  reg [1:0] out_need;

  // The output stage sees the beat queue followed by the row landing now,
  // so a frame that starts on an idle egress leaves a cycle earlier
  wire beat_queue_one = el_beat_queue_count_q == 4'd1;
  wire beat_queue_two = el_beat_queue_count_q == 4'd2;
  wire beat_queue_empty = el_beat_queue_count_q == {BEAT_QUEUE_CNT_W{1'b0}};
  wire beat_queue_has_two = !beat_queue_empty && !beat_queue_one;
  wire beat_queue_has_three = beat_queue_has_two && !beat_queue_two;
  wire [FR_DATA_W-1:0] view0 = beat_queue_empty ? land_first : el_beat_queue_q[0];
  wire [FR_DATA_W-1:0] view1 = beat_queue_has_two ? el_beat_queue_q[1] :
      beat_queue_one ? land_first : land_second;
  wire [15:0] view2_low = beat_queue_has_three ? el_beat_queue_q[2][15:0] :
      beat_queue_two ? land_first[15:0] :
      land_second[15:0];
  reg [FR_DATA_W-1:0] out_data;
  reg [FR_KEEP_W-1:0] out_keep;

  // A last beat takes whatever is left of the frame, at most three beats
  always @(*) begin
    if (out_is_last) begin
      out_pop  = beats_left[1:0];
      out_need = beats_left[1:0];
    end else if (out_at_tag) begin
      out_pop  = 2'd2;
      out_need = 2'd3;
    end else if (out_after_tag) begin
      out_pop  = 2'd1;
      out_need = 2'd2;
    end else begin
      out_pop  = 2'd1;
      out_need = 2'd1;
    end
  end

  always @(*) begin
    if (out_at_tag) begin
      out_data = {view2_low, view1[31:16]};
    end else if (out_after_tag) begin
      out_data = {view1[15:0], view0[31:16]};
    end else begin
      out_data = view0;
    end

    if (!out_is_last) begin
      out_keep = KEEP_ALL;
    end else begin
      case (frame_len[1:0])
        2'd1: out_keep = 4'b0001;
        2'd2: out_keep = 4'b0011;
        2'd3: out_keep = 4'b0111;
        default: out_keep = KEEP_ALL;
      endcase
    end
  end

  // Zero the lanes past the last beat's keep, where packed rows hold the
  // next frame's octets
  wire [FR_DATA_W-1:0] keep_mask = {
    {8{out_keep[3]}}, {8{out_keep[2]}}, {8{out_keep[1]}}, {8{out_keep[0]}}
  };
  wire [FR_DATA_W-1:0] out_lanes = out_data & keep_mask;

  // m_rcv_tready only steers the output and skid registers, so the beat
  // queue's wide shift logic is timed from flops alone
  wire out_free = !el_skid_valid_q;
  wire out_load = out_free && frame_queue_any && (beat_queue_pending >= {2'b00, out_need});
  wire [FR_TUSER_LEN_W-1:0] out_user_len = out_first ?
      {{(FR_TUSER_LEN_W - FR_LEN_W) {1'b0}}, frame_len} : {FR_TUSER_LEN_W{1'b0}};

  assign frame_queue_pop = out_load && out_is_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_frame_queue_count_q <= {(FRAME_QUEUE_IDX_W + 1) {1'b0}};
      el_out_beat_q <= {BEAT_CNT_W{1'b0}};
      el_in_left_q <= {BEAT_CNT_W{1'b0}};
      el_out_left_q <= {BEAT_CNT_W{1'b0}};
      el_out_first_q <= 1'b1;
      el_out_last_q <= 1'b0;
      el_strip_q <= 1'b0;
      el_at_tag_q <= 1'b0;
      el_after_tag_q <= 1'b0;
    end else begin
      el_frame_queue_count_q <= frame_queue_kept + {{FRAME_QUEUE_IDX_W{1'b0}}, rd_start};

      // Position of the next beat, decided one beat ahead
      if (out_load) begin
        el_out_beat_q <= out_is_last ? {BEAT_CNT_W{1'b0}} : el_out_beat_q + BEAT_CNT_ONE;
        el_in_left_q <= beats_left - {{(BEAT_CNT_W - 2) {1'b0}}, out_pop};
        el_out_left_q <= out_beats_left - BEAT_CNT_ONE;
        el_out_first_q <= out_is_last;
        el_out_last_q <= out_beats_left == OUT_BEATS_TWO;
        el_strip_q <= frame_strip;
        el_at_tag_q <= !out_is_last && frame_strip && (el_out_beat_q == tag_beat - BEAT_CNT_ONE);
        el_after_tag_q <= !out_is_last && frame_strip && (el_out_beat_q >= tag_beat);
      end
    end
  end

  // Output register and skid register
  wire out_taken = !el_valid_s3 || m_rcv_tready;
  wire [FR_HOST_TUSER_W-1:0] out_user = {frame_ts, 2'b00, out_user_len};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_valid_s3 <= 1'b0;
      el_data_s3  <= {FR_DATA_W{1'b0}};
      el_keep_s3  <= {FR_KEEP_W{1'b0}};
      el_last_s3  <= 1'b0;
      el_user_s3  <= {FR_HOST_TUSER_W{1'b0}};
    end else if (out_taken) begin
      el_valid_s3 <= el_skid_valid_q || out_load;
      if (el_skid_valid_q) begin
        el_data_s3 <= el_skid_data_q;
        el_keep_s3 <= el_skid_keep_q;
        el_last_s3 <= el_skid_last_q;
        el_user_s3 <= el_skid_user_q;
      end else if (out_load) begin
        el_data_s3 <= out_lanes;
        el_keep_s3 <= out_keep;
        el_last_s3 <= out_is_last;
        el_user_s3 <= out_user;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_skid_valid_q <= 1'b0;
      el_skid_data_q  <= {FR_DATA_W{1'b0}};
      el_skid_keep_q  <= {FR_KEEP_W{1'b0}};
      el_skid_last_q  <= 1'b0;
      el_skid_user_q  <= {FR_HOST_TUSER_W{1'b0}};
    end else if (out_taken) begin
      el_skid_valid_q <= 1'b0;
    end else if (out_load) begin
      el_skid_valid_q <= 1'b1;
      el_skid_data_q  <= out_lanes;
      el_skid_keep_q  <= out_keep;
      el_skid_last_q  <= out_is_last;
      el_skid_user_q  <= out_user;
    end
  end

  // Beat queue. Entries move down by the beats the output stage took, and
  // the beats of the row read last cycle join behind what is left. Beats
  // the output stage took beyond the queue come off the landing row.
  wire [1:0] out_taken_beats = out_load ? out_pop : 2'd0;
  wire pop_short = el_beat_queue_count_q < {2'b00, out_taken_beats};
  wire [1:0] beat_queue_taken = pop_short ? el_beat_queue_count_q[1:0] : out_taken_beats;
  wire land_taken = pop_short && (out_taken_beats - el_beat_queue_count_q[1:0] == 2'd1);
  wire [BEAT_QUEUE_CNT_W-1:0] beat_queue_kept = el_beat_queue_count_q - {2'b00, beat_queue_taken};
  wire [31:0] taken_count = {30'd0, beat_queue_taken};
  wire [31:0] kept_count = {28'd0, beat_queue_kept};
  reg [FR_DATA_W-1:0] beat_queue_next[0:BEAT_QUEUE_DEPTH-1];
  integer slot;

  always @(*) begin
    for (slot = 0; slot < BEAT_QUEUE_DEPTH; slot = slot + 1) begin
      if (slot + taken_count < BEAT_QUEUE_DEPTH) begin
        beat_queue_next[slot] = el_beat_queue_q[slot+taken_count];
      end else begin
        beat_queue_next[slot] = el_beat_queue_q[slot];
      end

      if (slot == kept_count) begin
        beat_queue_next[slot] = land_taken ? land_second : land_first;
      end else if (slot == kept_count + 1) begin
        beat_queue_next[slot] = land_second;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < BEAT_QUEUE_DEPTH; slot = slot + 1) begin
      el_beat_queue_q[slot] <= beat_queue_next[slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_beat_queue_count_q <= {BEAT_QUEUE_CNT_W{1'b0}};
    end else begin
      el_beat_queue_count_q <= beat_queue_pending - {2'b00, out_taken_beats};
    end
  end

  assign m_rcv_tvalid = el_valid_s3;
  assign m_rcv_tdata  = el_data_s3;
  assign m_rcv_tkeep  = el_keep_s3;
  assign m_rcv_tlast  = el_last_s3;
  assign m_rcv_tuser  = el_user_s3;

endmodule
