// Start time of a gate list from its base time, one request at a time. A new
// request or an abort drops the one in progress. For a commit the base is
// taken as it is when it lies later than the given time plus the commit
// margin. Otherwise, and always for a restart (start_any), we form the
// distance between base and margin point in ns with a shift-add multiply of
// its seconds by 10^9, two bits a cycle, take its remainder by the cycle time
// with a one-bit shift-subtract, and step from the margin point to the next
// time on the grid of the base. A request takes 91 cycles, 94 for a restart
// with its base ahead, or 9 for a base that a commit keeps.
module mms_gcl_start_time (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start_req,
    input  wire        start_any,
    input  wire        start_abort,
    input  wire [63:0] start_now,
    input  wire [63:0] start_base,
    input  wire [29:0] start_cycle,
    input  wire [31:0] start_interval,
    output wire        start_busy,
    output wire        start_margin_known,
    output wire [63:0] start_margin,
    output reg         start_done,
    output reg  [63:0] start_time,
    output reg  [63:0] start_entry0_end
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEC_LSB = PTP_W / 2;
  localparam integer HALF_W = PTP_W / 2;

  // Seconds times 10^9 plus ns stays below 2^62
  localparam integer ELAPSED_W = 62;
  localparam integer HIGH_W = HALF_W + 1;
  localparam integer COUNT_W = 6;
  localparam integer MULTIPLY_LAST = HALF_W / 2 - 1;
  localparam integer REMAINDER_LAST = ELAPSED_W - 1;
  localparam [COUNT_W-1:0] MULTIPLY_STEPS = MULTIPLY_LAST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] REMAINDER_STEPS = REMAINDER_LAST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  localparam [HIGH_W-1:0] SEC_X1 = {1'b0, TX_NS_PER_SEC};
  localparam [HIGH_W-1:0] SEC_X2 = SEC_X1 << 1;
  localparam [HIGH_W-1:0] SEC_X3 = SEC_X1 + SEC_X2;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_MARGIN = 4'd1;
  localparam [STATE_W-1:0] ST_COMPARE = 4'd2;
  localparam [STATE_W-1:0] ST_BORROW = 4'd3;
  localparam [STATE_W-1:0] ST_MULTIPLY = 4'd4;
  localparam [STATE_W-1:0] ST_REMAINDER = 4'd5;
  localparam [STATE_W-1:0] ST_OFFSET = 4'd6;
  localparam [STATE_W-1:0] ST_START = 4'd7;
  localparam [STATE_W-1:0] ST_ENTRY0 = 4'd8;
  localparam [STATE_W-1:0] ST_SWAP = 4'd9;

  reg  [STATE_W-1:0] start_state;
  reg  [COUNT_W-1:0] start_count;

  reg                start_any_q;
  reg  [  PTP_W-1:0] start_now_q;
  reg  [  PTP_W-1:0] start_base_q;
  reg  [   NS_W-1:0] start_cycle_q;
  reg  [ HALF_W-1:0] start_interval_q;
  reg                start_later;
  reg                start_swapped;
  reg  [ HALF_W-1:0] start_sec_diff;
  reg  [ HALF_W-1:0] start_sec_less;
  reg  [   HALF_W:0] start_ns_diff;
  reg  [ HIGH_W-1:0] start_high;
  reg  [ HALF_W-1:0] start_low;
  reg  [   NS_W-1:0] start_remainder;

  // Shared adder, its operands registered one cycle ahead
  reg                start_add_go;
  reg  [  PTP_W-1:0] start_add_time;
  reg  [ HALF_W-1:0] start_add_delta;
  wire               start_add_done;
  wire [  PTP_W-1:0] start_add_sum;

  assign start_busy = start_state != ST_IDLE;

  // The switch time of a commit always lies past the margin point, known from
  // the compare on
  assign start_margin_known = !start_any_q && start_state != ST_IDLE && start_state != ST_MARGIN;
  assign start_margin = start_now_q;

  mms_gcl_time_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_start(start_add_go),
      .add_kill (start_req || start_abort),
      .add_time (start_add_time),
      .add_delta(start_add_delta),
      .add_done (start_add_done),
      .add_sum  (start_add_sum)
  );

  // Multiply step. The product moves right two bits a step, so the ns loaded
  // into the high half at the start end up added to it at weight one.
  reg [HIGH_W-1:0] start_multiple;

  always @(*) begin
    case (start_low[1:0])
      2'd0: start_multiple = {HIGH_W{1'b0}};
      2'd1: start_multiple = SEC_X1;
      2'd2: start_multiple = SEC_X2;
      default: start_multiple = SEC_X3;
    endcase
  end

  wire [HIGH_W-1:0] start_high_sum = start_high + start_multiple;

  // Remainder step on the elapsed time {high, low}, highest bit first
  localparam integer TOP_BIT = ELAPSED_W - HALF_W - 1;
  wire [NS_W:0] start_shifted = {start_remainder, start_high[TOP_BIT]};
  wire [NS_W+1:0] start_trial = {1'b0, start_shifted} - {2'b0, start_cycle_q};

  // A base ahead of the margin point is kept by a commit. A restart steps
  // back to the grid point just past the margin point, from the distance
  // base - margin, for which base and margin point swap registers and the
  // differences are formed again.
  wire start_keep = start_later && !start_any_q;
  wire start_reverse = (start_later || start_swapped) && start_any_q;

  // Base past the margin point, with the seconds compared modulo 2^32 so
  // that the order holds across their wrap
  wire [HALF_W-1:0] start_sec_behind = start_now_q[PTP_W-1:SEC_LSB] - start_base_q[PTP_W-1:SEC_LSB];
  wire start_sec_equal = start_now_q[PTP_W-1:SEC_LSB] == start_base_q[PTP_W-1:SEC_LSB];
  wire start_base_later = start_sec_equal ? start_base_q[HALF_W-1:0] > start_now_q[HALF_W-1:0] :
      start_sec_behind[HALF_W-1];

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_state  <= ST_IDLE;
      start_count  <= COUNT_ZERO;
      start_any_q  <= 1'b0;
      start_done   <= 1'b0;
      start_add_go <= 1'b0;
    end else begin
      start_done   <= 1'b0;
      start_add_go <= 1'b0;
      if (start_req) begin
        start_state  <= ST_MARGIN;
        start_any_q  <= start_any;
        start_add_go <= 1'b1;
      end else if (start_abort) begin
        start_state <= ST_IDLE;
      end else begin
        case (start_state)
          ST_MARGIN: if (start_add_done) start_state <= ST_COMPARE;
          ST_COMPARE: start_state <= ST_BORROW;
          ST_BORROW: begin
            if (start_keep) begin
              start_state  <= ST_ENTRY0;
              start_add_go <= 1'b1;
            end else if (start_reverse && !start_swapped) begin
              start_state <= ST_SWAP;
            end else begin
              start_state <= ST_MULTIPLY;
              start_count <= MULTIPLY_STEPS;
            end
          end
          ST_MULTIPLY: begin
            start_count <= start_count - COUNT_ONE;
            if (start_count == COUNT_ZERO) begin
              start_state <= ST_REMAINDER;
              start_count <= REMAINDER_STEPS;
            end
          end
          ST_REMAINDER: begin
            start_count <= start_count - COUNT_ONE;
            if (start_count == COUNT_ZERO) begin
              start_state <= ST_OFFSET;
            end
          end
          ST_SWAP: start_state <= ST_COMPARE;
          ST_OFFSET: begin
            start_state  <= ST_START;
            start_add_go <= 1'b1;
          end
          ST_START: begin
            if (start_add_done) begin
              start_state  <= ST_ENTRY0;
              start_add_go <= 1'b1;
            end
          end
          ST_ENTRY0: begin
            if (start_add_done) begin
              start_state <= ST_IDLE;
              start_done  <= 1'b1;
            end
          end
          default: start_state <= ST_IDLE;
        endcase
      end
    end
  end

  // Step from the margin point. Behind the base it is the remainder itself,
  // or a whole cycle when the margin point lies on the grid, and past the
  // base the cycle time less the remainder.
  wire [NS_W-1:0] start_step_back = start_cycle_q - start_remainder;
  wire start_on_grid = start_remainder == {NS_W{1'b0}};
  wire [NS_W-1:0] start_step = start_reverse && !start_on_grid ? start_remainder : start_step_back;

  // Adder operands
  always @(posedge clk) begin
    if (start_req) begin
      start_add_time  <= start_now;
      start_add_delta <= GCL_COMMIT_MARGIN;
    end else if (start_state == ST_BORROW) begin
      start_add_time  <= start_base_q;
      start_add_delta <= start_interval_q;
    end else if (start_state == ST_OFFSET) begin
      start_add_time  <= start_swapped ? start_base_q : start_now_q;
      start_add_delta <= {{(HALF_W - NS_W) {1'b0}}, start_step};
    end else if (start_state == ST_START) begin
      start_add_time  <= start_add_sum;
      start_add_delta <= start_interval_q;
    end
  end

  // Distance in ns. After a swap start_now_q holds the base and start_base_q
  // the margin point.
  always @(posedge clk) begin
    if (start_req) begin
      start_base_q     <= start_base;
      start_cycle_q    <= start_cycle;
      start_interval_q <= start_interval;
    end else if (start_state == ST_SWAP) begin
      start_base_q <= start_now_q;
    end

    if (start_state == ST_MARGIN && start_add_done) begin
      start_now_q <= start_add_sum;
    end else if (start_state == ST_SWAP) begin
      start_now_q <= start_base_q;
    end

    if (start_req) begin
      start_swapped <= 1'b0;
    end else if (start_state == ST_SWAP) begin
      start_swapped <= 1'b1;
    end

    if (start_state == ST_COMPARE) begin
      start_later    <= start_base_later;
      start_sec_diff <= start_sec_behind;
      start_sec_less <= start_now_q[PTP_W-1:SEC_LSB] + ~start_base_q[PTP_W-1:SEC_LSB];
      start_ns_diff  <= {1'b0, start_now_q[HALF_W-1:0]} - {1'b0, start_base_q[HALF_W-1:0]};
    end

    if (start_state == ST_BORROW) begin
      start_time <= start_base_q;
      if (start_ns_diff[HALF_W]) begin
        start_low  <= start_sec_less;
        start_high <= {1'b0, start_ns_diff[HALF_W-1:0] + TX_NS_PER_SEC};
      end else begin
        start_low  <= start_sec_diff;
        start_high <= {1'b0, start_ns_diff[HALF_W-1:0]};
      end
    end else if (start_state == ST_MULTIPLY) begin
      start_low  <= {start_high_sum[1:0], start_low[HALF_W-1:2]};
      start_high <= {2'b00, start_high_sum[HIGH_W-1:2]};
    end else if (start_state == ST_REMAINDER) begin
      start_low  <= {start_low[HALF_W-2:0], 1'b0};
      start_high <= {start_high[HIGH_W-2:0], start_low[HALF_W-1]};
    end

    if (start_state == ST_BORROW) begin
      start_remainder <= {NS_W{1'b0}};
    end else if (start_state == ST_REMAINDER) begin
      if (start_trial[NS_W+1]) begin
        start_remainder <= start_shifted[NS_W-1:0];
      end else begin
        start_remainder <= start_trial[NS_W-1:0];
      end
    end

    if (start_state == ST_START && start_add_done) begin
      start_time <= start_add_sum;
    end
    if (start_state == ST_ENTRY0 && start_add_done) begin
      start_entry0_end <= start_add_sum;
    end
  end

endmodule
