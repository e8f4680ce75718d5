// Issue choice of the recovery engine. Frame events leave in the order their
// frames closed, kept as a queue of port bits, and the non-frame events (the
// one APB event and one expiry per stream) wait in a list ordered by an age
// matrix. Every fourth cycle the oldest waiting non-frame event gets the slot,
// and an event never issues while an earlier event of its stream is in
// stage 1 or 2.
module mms_frer_rcvy_issue (
    input  wire        clk,
    input  wire        rst_n,
    // frame events
    input  wire        event_a_push,
    input  wire        event_a_valid,
    input  wire        event_a_lock,
    input  wire [ 3:0] event_a_stream,
    input  wire        event_b_push,
    input  wire        event_b_valid,
    input  wire        event_b_lock,
    input  wire [ 3:0] event_b_stream,
    // APB event
    input  wire        sw_valid,
    input  wire [ 1:0] sw_op,
    input  wire [ 3:0] sw_stream,
    input  wire [ 2:0] sw_index,
    input  wire        sw_done,
    // timer expiries
    input  wire [15:0] tmr_due,
    input  wire        expiry_done,
    input  wire [ 3:0] expiry_done_stream,
    // streams held in stages 1 and 2
    input  wire        s1_lock,
    input  wire [ 3:0] s1_stream,
    input  wire        s2_lock,
    input  wire [ 3:0] s2_stream,
    // choice
    output wire        iss_frame,
    output wire        iss_port,
    output wire        iss_sw,
    output wire        iss_expiry,
    output wire [ 3:0] iss_expiry_stream,
    output wire [ 1:0] iss_sw_op,
    output wire [ 3:0] iss_sw_stream,
    output wire [ 2:0] iss_sw_index,
    output wire        event_a_ready,
    output wire        event_b_ready
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Waiting list: expiry of stream i at index i, the APB event last
  localparam integer WAITERS = FR_STREAMS + 1;
  localparam integer WAIT_SW = FR_STREAMS;
  localparam integer CLOSE_ORDER_PTR_W = FR_ORDER_IDX_W + 1;
  localparam [CLOSE_ORDER_PTR_W-1:0] CLOSE_ORDER_ONE = {{(CLOSE_ORDER_PTR_W - 1) {1'b0}}, 1'b1};
  localparam [1:0] SLOT_RESERVED = 2'd3;
  localparam PORT_B = 1'b1;

  // Close-order queue
  reg [FR_ORDER_DEPTH-1:0] iss_close_order_bits_q;
  reg [CLOSE_ORDER_PTR_W-1:0] iss_close_order_wr_q;
  reg [CLOSE_ORDER_PTR_W-1:0] iss_close_order_rd_q;

  wire [CLOSE_ORDER_PTR_W-1:0] close_order_wr_b = iss_close_order_wr_q +
      {{(CLOSE_ORDER_PTR_W - 1) {1'b0}}, event_a_push};
  wire [CLOSE_ORDER_PTR_W-1:0] close_order_wr_next = close_order_wr_b +
      {{(CLOSE_ORDER_PTR_W - 1) {1'b0}}, event_b_push};
  wire close_order_empty = iss_close_order_wr_q == iss_close_order_rd_q;
  wire close_order_head = iss_close_order_bits_q[iss_close_order_rd_q[FR_ORDER_IDX_W-1:0]];

  genvar slot;
  generate
    for (slot = 0; slot < FR_ORDER_DEPTH; slot = slot + 1) begin : g_close_order
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          iss_close_order_bits_q[slot] <= 1'b0;
        end else if (event_a_push && (iss_close_order_wr_q[FR_ORDER_IDX_W-1:0] == slot)) begin
          iss_close_order_bits_q[slot] <= 1'b0;
        end else if (event_b_push && (close_order_wr_b[FR_ORDER_IDX_W-1:0] == slot)) begin
          iss_close_order_bits_q[slot] <= 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_close_order_wr_q <= {CLOSE_ORDER_PTR_W{1'b0}};
      iss_close_order_rd_q <= {CLOSE_ORDER_PTR_W{1'b0}};
    end else begin
      iss_close_order_wr_q <= close_order_wr_next;
      if (iss_frame) iss_close_order_rd_q <= iss_close_order_rd_q + CLOSE_ORDER_ONE;
    end
  end

  // APB event, taken into registers as it arrives. It waits at least one
  // cycle, so the issue choice never starts from the register slave's pins.
  reg                      iss_sw_wait_q;
  reg                      iss_sw_busy_q;
  reg  [   FR_SW_OP_W-1:0] iss_sw_op_q;
  reg  [  FR_STREAM_W-1:0] iss_sw_stream_q;
  reg  [FR_RC_INDEX_W-1:0] iss_sw_index_q;

  wire                     sw_arrive = sw_valid && !iss_sw_wait_q && !iss_sw_busy_q;
  wire                     sw_read = iss_sw_op_q == FR_SW_READ;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_sw_op_q <= FR_SW_READ;
      iss_sw_stream_q <= {FR_STREAM_W{1'b0}};
      iss_sw_index_q <= {FR_RC_INDEX_W{1'b0}};
    end else if (sw_arrive) begin
      iss_sw_op_q <= sw_op;
      iss_sw_stream_q <= sw_stream;
      iss_sw_index_q <= sw_index;
    end
  end

  assign iss_sw_op = iss_sw_op_q;
  assign iss_sw_stream = iss_sw_stream_q;
  assign iss_sw_index = iss_sw_index_q;

  // Interlock
  wire [FR_STREAMS-1:0] lock_s1 = s1_lock ? ({{(FR_STREAMS - 1) {1'b0}}, 1'b1} << s1_stream) :
      {FR_STREAMS{1'b0}};
  wire [FR_STREAMS-1:0] lock_s2 = s2_lock ? ({{(FR_STREAMS - 1) {1'b0}}, 1'b1} << s2_stream) :
      {FR_STREAMS{1'b0}};
  wire [FR_STREAMS-1:0] lock_streams = lock_s1 | lock_s2;
  wire a_blocked = event_a_lock && lock_streams[event_a_stream];
  wire b_blocked = event_b_lock && lock_streams[event_b_stream];
  wire sw_blocked = lock_streams[iss_sw_stream_q];
  wire [WAITERS-1:0] blocked = {sw_blocked, lock_streams};

  // Frame event at the head
  wire frame_ok = !close_order_empty && ((close_order_head == PORT_B) ?
      (event_b_valid && !b_blocked) : (event_a_valid && !a_blocked));

  // Waiting non-frame events
  reg [FR_STREAMS-1:0] iss_expiry_wait_q;
  reg [FR_STREAMS-1:0] iss_expiry_busy_q;

  wire [FR_STREAMS-1:0] expiry_arrive = tmr_due & ~iss_expiry_wait_q & ~iss_expiry_busy_q;
  wire [WAITERS-1:0] arrive = {sw_arrive, expiry_arrive};
  wire [WAITERS-1:0] waiting = {iss_sw_wait_q, iss_expiry_wait_q};

  // Age matrix. Bit (i, j) with i < j is set when i is older than j. Events
  // that arrive together are ordered by index, so the APB event comes after
  // expiries of the same cycle.
  wire [WAITERS*WAITERS-1:0] older;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < WAITERS; row = row + 1) begin : g_age_row
      assign older[row*WAITERS+row] = 1'b1;
      for (col = row + 1; col < WAITERS; col = col + 1) begin : g_age_col
        reg iss_older_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            iss_older_q <= 1'b0;
          end else if (arrive[col]) begin
            iss_older_q <= 1'b1;
          end else if (arrive[row]) begin
            iss_older_q <= 1'b0;
          end
        end

        assign older[row*WAITERS+col] = iss_older_q;
        assign older[col*WAITERS+row] = !iss_older_q;
      end
    end
  endgenerate

  // Oldest member of a set of waiting events, one-hot
  function [WAITERS-1:0] oldest;
    input [WAITERS-1:0] members;
    input [WAITERS*WAITERS-1:0] order;
    integer i;
    begin
      oldest = {WAITERS{1'b0}};
      for (i = 0; i < WAITERS; i = i + 1) begin
        oldest[i] = members[i] && (&(~members | order[i*WAITERS+:WAITERS]));
      end
    end
  endfunction

  wire [WAITERS-1:0] oldest_all = oldest(waiting, older);
  wire [WAITERS-1:0] oldest_free_expiry = oldest({1'b0, iss_expiry_wait_q & ~lock_streams}, older);

  // Reserved slot, with priority kept while its event is interlocked
  reg [1:0] iss_slot_q;
  reg iss_held_q;
  reg [WAITERS-1:0] iss_held_event_q;

  wire slot_reserved = iss_slot_q == SLOT_RESERVED;
  wire [WAITERS-1:0] priority_event = iss_held_q ? iss_held_event_q :
      slot_reserved ? oldest_all : {WAITERS{1'b0}};
  wire priority_go = |(priority_event & ~blocked);

  // Normal order: frame head, command, oldest free expiry, counter read
  wire sw_ok = iss_sw_wait_q && !sw_blocked;
  wire cmd_ok = sw_ok && !sw_read;
  wire expiry_ok = |oldest_free_expiry;
  wire read_ok = sw_ok && sw_read;

  assign iss_frame = !priority_go && frame_ok;
  assign iss_port  = close_order_head;
  wire normal_sw = !priority_go && !frame_ok && (cmd_ok || (!expiry_ok && read_ok));
  wire normal_expiry = !priority_go && !frame_ok && !cmd_ok && expiry_ok;

  wire [WAITERS-1:0] issue_event = priority_go ? priority_event :
      normal_sw ? {1'b1, {FR_STREAMS{1'b0}}} :
      normal_expiry ? oldest_free_expiry : {WAITERS{1'b0}};

  assign iss_sw = issue_event[WAIT_SW];
  assign iss_expiry = |issue_event[FR_STREAMS-1:0];

  // Stream of the issued expiry
  function [FR_STREAM_W-1:0] encode;
    input [FR_STREAMS-1:0] onehot;
    integer i;
    begin
      encode = {FR_STREAM_W{1'b0}};
      for (i = 0; i < FR_STREAMS; i = i + 1) begin
        encode = encode | (onehot[i] ? i[FR_STREAM_W-1:0] : {FR_STREAM_W{1'b0}});
      end
    end
  endfunction

  assign iss_expiry_stream = encode(issue_event[FR_STREAMS-1:0]);

  assign event_a_ready = iss_frame && (close_order_head != PORT_B);
  assign event_b_ready = iss_frame && (close_order_head == PORT_B);

  // Waiting and busy flags. An expiry stays busy until its stage 3 so that
  // the still-due timer does not raise it a second time.
  wire [FR_STREAMS-1:0] expiry_done_streams = expiry_done ?
      ({{(FR_STREAMS - 1) {1'b0}}, 1'b1} << expiry_done_stream) : {FR_STREAMS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_expiry_wait_q <= {FR_STREAMS{1'b0}};
      iss_expiry_busy_q <= {FR_STREAMS{1'b0}};
      iss_sw_wait_q <= 1'b0;
      iss_sw_busy_q <= 1'b0;
    end else begin
      iss_expiry_wait_q <= (iss_expiry_wait_q | expiry_arrive) & ~issue_event[FR_STREAMS-1:0];
      iss_expiry_busy_q <= (iss_expiry_busy_q | issue_event[FR_STREAMS-1:0]) & ~expiry_done_streams;
      iss_sw_wait_q <= (iss_sw_wait_q || sw_arrive) && !iss_sw;
      iss_sw_busy_q <= (iss_sw_busy_q || iss_sw) && !sw_done;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_slot_q <= 2'd0;
      iss_held_q <= 1'b0;
      iss_held_event_q <= {WAITERS{1'b0}};
    end else begin
      iss_slot_q <= iss_slot_q + 2'd1;
      if (priority_go) begin
        iss_held_q <= 1'b0;
      end else if (!iss_held_q && slot_reserved && (|oldest_all)) begin
        iss_held_q <= 1'b1;
        iss_held_event_q <= oldest_all;
      end
    end
  end

  // Port widths are written out above and must follow the header
  generate
    if ((FR_STREAM_W != 4) || (FR_SW_OP_W != 2) || (FR_RC_INDEX_W != 3) || (FR_STREAMS != 16))
        begin : g_width_check
      $error("mms_frer_rcvy_issue: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

endmodule
