// Formal harness of mms_frer_rcvy_issue: free frame events, expiries and APB
// events, with the engine pipeline modelled as a shift of the issued events
module mms_frer_rcvy_issue_formal (
    input logic        clk,
    input logic        a_push_choice,
    input logic        a_valid_choice,
    input logic        a_lock_choice,
    input logic [ 3:0] a_stream_choice,
    input logic        b_push_choice,
    input logic        b_valid_choice,
    input logic        b_lock_choice,
    input logic [ 3:0] b_stream_choice,
    input logic        sw_choice,
    input logic [ 1:0] sw_op_choice,
    input logic [ 3:0] sw_stream_choice,
    input logic [ 2:0] sw_index_choice,
    input logic [15:0] due_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] PENDING_LIMIT = 2'd3;
  // sw_done comes at most this many cycles after the first cycle of sw_valid
  localparam [6:0] SW_BOUND = 7'd74;
  // A waiting expiry issues at most this many cycles after it starts waiting
  localparam [6:0] EXP_BOUND = 7'd69;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic [3:0] track_k;
  always_ff @(posedge clk) track_k <= track_k;

  // Frame events from the two ports
  logic [1:0] a_pending_q;
  logic [1:0] b_pending_q;
  wire event_a_ready;
  wire event_b_ready;
  wire event_a_push = a_push_choice && (a_pending_q != PENDING_LIMIT);
  wire event_b_push = b_push_choice && (b_pending_q != PENDING_LIMIT);
  wire event_a_valid = a_valid_choice && (a_pending_q != 2'd0);
  wire event_b_valid = b_valid_choice && (b_pending_q != 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pending_q <= 2'd0;
      b_pending_q <= 2'd0;
    end else begin
      a_pending_q <= a_pending_q + {1'b0, event_a_push} - {1'b0, event_a_ready};
      b_pending_q <= b_pending_q + {1'b0, event_b_push} - {1'b0, event_b_ready};
    end
  end

  // APB event, held until sw_done and low for a cycle after it
  logic sw_valid_q;
  logic [1:0] sw_op_q;
  logic [3:0] sw_stream_q;
  logic [2:0] sw_index_q;
  logic sw_done;
  wire sw_start = sw_choice && !sw_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_valid_q  <= 1'b0;
      sw_op_q     <= 2'd0;
      sw_stream_q <= 4'd0;
      sw_index_q  <= 3'd0;
    end else if (sw_start) begin
      sw_valid_q  <= 1'b1;
      sw_op_q     <= sw_op_choice;
      sw_stream_q <= sw_stream_choice;
      sw_index_q  <= sw_index_choice;
    end else if (sw_done) begin
      sw_valid_q <= 1'b0;
    end
  end

  wire iss_frame;
  wire iss_port;
  wire iss_sw;
  wire iss_expiry;
  wire [3:0] iss_expiry_stream;
  wire [1:0] iss_sw_op;
  wire [3:0] iss_sw_stream;
  wire [2:0] iss_sw_index;

  // Engine pipeline: stages 1 to 3, and sw_done one cycle after stage 3
  logic [3:1] pl_valid_q;
  logic [3:1] pl_lock_q;
  logic [3:1] pl_exp_q;
  logic [3:1] pl_sw_q;
  logic [3:0] pl_stream_q[3:1];

  wire issue_lock = iss_frame ? (iss_port ? b_lock_choice : a_lock_choice) : (iss_sw || iss_expiry);
  wire [3:0] issue_stream = iss_frame ? (iss_port ? b_stream_choice : a_stream_choice) :
      iss_sw ? iss_sw_stream : iss_expiry_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_valid_q <= '0;
      pl_lock_q <= '0;
      pl_exp_q <= '0;
      pl_sw_q <= '0;
      for (int stage = 1; stage <= 3; stage++) pl_stream_q[stage] <= 4'd0;
      sw_done <= 1'b0;
    end else begin
      pl_valid_q <= {pl_valid_q[2:1], iss_frame || iss_sw || iss_expiry};
      pl_lock_q <= {pl_lock_q[2:1], issue_lock};
      pl_exp_q <= {pl_exp_q[2:1], iss_expiry};
      pl_sw_q <= {pl_sw_q[2:1], iss_sw};
      pl_stream_q[1] <= issue_stream;
      pl_stream_q[2] <= pl_stream_q[1];
      pl_stream_q[3] <= pl_stream_q[2];
      sw_done <= pl_valid_q[3] && pl_sw_q[3];
    end
  end

  mms_frer_rcvy_issue dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .event_a_push      (event_a_push),
      .event_a_valid     (event_a_valid),
      .event_a_lock      (a_lock_choice),
      .event_a_stream    (a_stream_choice),
      .event_b_push      (event_b_push),
      .event_b_valid     (event_b_valid),
      .event_b_lock      (b_lock_choice),
      .event_b_stream    (b_stream_choice),
      .sw_valid          (sw_valid_q),
      .sw_op             (sw_op_q),
      .sw_stream         (sw_stream_q),
      .sw_index          (sw_index_q),
      .sw_done           (sw_done),
      .tmr_due           (due_choice),
      .expiry_done       (pl_valid_q[3] && pl_exp_q[3]),
      .expiry_done_stream(pl_stream_q[3]),
      .s1_lock           (pl_valid_q[1] && pl_lock_q[1]),
      .s1_stream         (pl_stream_q[1]),
      .s2_lock           (pl_valid_q[2] && pl_lock_q[2]),
      .s2_stream         (pl_stream_q[2]),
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

  // Cycles since sw_valid rose, and since the tracked expiry started waiting
  logic [6:0] sw_age_q;
  logic [6:0] exp_age_q;
  wire exp_waiting = dut.iss_expiry_wait_q[track_k];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_age_q  <= 7'd0;
      exp_age_q <= 7'd0;
    end else begin
      sw_age_q  <= (sw_valid_q && !sw_done && sw_age_q != 7'd127) ? sw_age_q + 7'd1 : 7'd0;
      exp_age_q <= (exp_waiting && exp_age_q != 7'd127) ? exp_age_q + 7'd1 : 7'd0;
    end
  end

  wire p_sw_bound = !sw_valid_q || sw_done || (sw_age_q < SW_BOUND);
  wire p_exp_bound = !exp_waiting || (exp_age_q < EXP_BOUND) || iss_expiry && iss_expiry_stream == track_k;

  // Lemmas. Every fourth cycle the oldest waiting event issues or is held,
  // and a held event issues within two cycles, so a waiting event's age plus
  // the cycles to the next slot cycle plus four per older waiting event that
  // is not held never grows.
  localparam integer WAITERS = FR_STREAMS + 1;
  localparam integer WAIT_SW = FR_STREAMS;
  wire [WAITERS*WAITERS-1:0] older = dut.older;
  wire [WAITERS-1:0] waiting = {dut.iss_sw_wait_q, dut.iss_expiry_wait_q};
  wire held = dut.iss_held_q;
  wire [WAITERS-1:0] held_event = dut.iss_held_event_q;
  wire [1:0] slot = dut.iss_slot_q;
  wire [1:0] to_slot = 2'd3 - slot;

  // Waiting events older than the event at index, not counting a held one
  function automatic [4:0] ahead(input integer index, input logic [WAITERS-1:0] members,
                                 input logic [WAITERS*WAITERS-1:0] order,
                                 input logic [WAITERS-1:0] skip);
    begin
      ahead = 5'd0;
      for (int other = 0; other < WAITERS; other++) begin
        if (other != index && members[other] && !skip[other] && order[other*WAITERS+index]) begin
          ahead = ahead + 5'd1;
        end
      end
    end
  endfunction

  wire [WAITERS-1:0] held_mask = held ? held_event : {WAITERS{1'b0}};

  // The age order of waiting events is transitive
  logic lemma_order;
  always_comb begin
    lemma_order = 1'b1;
    for (int i = 0; i < WAITERS; i++) begin
      for (int j = 0; j < WAITERS; j++) begin
        for (int k = 0; k < WAITERS; k++) begin
          if (i != j && j != k && i != k && waiting[i] && waiting[j] && waiting[k] &&
              older[i*WAITERS+j] && older[j*WAITERS+k] && !older[i*WAITERS+k]) begin
            lemma_order = 1'b0;
          end
        end
      end
    end
  end

  // A held event waits, is one event, and is free of the interlock in time
  logic [3:0] held_exp_stream;
  always_comb begin
    held_exp_stream = 4'd0;
    for (int stream = 0; stream < FR_STREAMS; stream++) begin
      if (held_event[stream]) held_exp_stream = 4'(stream);
    end
  end
  wire [3:0] held_stream = held_event[WAIT_SW] ? dut.iss_sw_stream_q : held_exp_stream;
  wire s1_holds = pl_valid_q[1] && pl_lock_q[1] && pl_stream_q[1] == held_stream;
  wire s2_holds = pl_valid_q[2] && pl_lock_q[2] && pl_stream_q[2] == held_stream;
  wire lemma_held = !held || ((held_event & ~waiting) == '0 && held_event != '0 &&
      (held_event & (held_event - 1'b1)) == '0 && (slot == 2'd0 || slot == 2'd1) && !s1_holds &&
      (slot == 2'd0 || !s2_holds));

  // APB event: arriving, waiting or in the pipeline, each at a bounded age
  wire [4:0] sw_ahead = ahead(WAIT_SW, waiting, older, held_mask);
  wire sw_held = held && held_event[WAIT_SW];
  wire lemma_sw_state = (!dut.iss_sw_wait_q || (sw_valid_q && !dut.iss_sw_busy_q)) &&
      (!dut.iss_sw_busy_q || sw_valid_q) && (!sw_done || dut.iss_sw_busy_q) &&
      ((pl_valid_q & pl_sw_q) == '0 || dut.iss_sw_busy_q) &&
      (!sw_valid_q || dut.iss_sw_wait_q || dut.iss_sw_busy_q || sw_age_q == 7'd0);
  wire lemma_sw_wait = !dut.iss_sw_wait_q || (sw_age_q != 7'd0 &&
      (sw_held ? (sw_age_q + {5'd0, 2'd1 - slot} <= 7'd70) :
       ({1'b0, sw_age_q} + {6'd0, to_slot} + {1'b0, sw_ahead, 2'd0} <= 8'd68)));
  wire lemma_sw_busy = !dut.iss_sw_busy_q ||
      (pl_valid_q[1] && pl_sw_q[1] && !pl_sw_q[2] && !pl_sw_q[3] && !sw_done && sw_age_q <= 7'd71) ||
      (pl_valid_q[2] && pl_sw_q[2] && !pl_sw_q[1] && !pl_sw_q[3] && !sw_done && sw_age_q <= 7'd72) ||
      (pl_valid_q[3] && pl_sw_q[3] && !pl_sw_q[1] && !pl_sw_q[2] && !sw_done && sw_age_q <= 7'd73) ||
      ((pl_valid_q & pl_sw_q) == '0 && sw_done && sw_age_q <= SW_BOUND);

  // Tracked expiry while it waits
  wire [4:0] exp_ahead = ahead(int'(track_k), waiting, older, held_mask);
  wire exp_held = held && held_event[track_k];
  wire lemma_exp_wait = !exp_waiting ||
      (exp_held ? (exp_age_q + {5'd0, 2'd1 - slot} <= EXP_BOUND) :
       ({1'b0, exp_age_q} + {6'd0, to_slot} + {1'b0, exp_ahead, 2'd0} <= 8'd67));

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_SW_BOUND
      a_sw_bound : assert property (p_sw_bound);
`endif
`ifdef CHECK_EXP_BOUND
      a_exp_bound : assert property (p_exp_bound);
`endif
`ifdef LEMMAS
      a_lemma_order : assert (lemma_order);
      a_lemma_held : assert (lemma_held);
`ifdef CHECK_SW_BOUND
      a_lemma_sw_state : assert (lemma_sw_state);
      a_lemma_sw_wait : assert (lemma_sw_wait);
      a_lemma_sw_busy : assert (lemma_sw_busy);
`endif
`ifdef CHECK_EXP_BOUND
      a_lemma_exp_wait : assert (lemma_exp_wait);
`endif
`endif
    end
  end

endmodule
