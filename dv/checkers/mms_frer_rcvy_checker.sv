// Bound assertions for mms_frer_rcvy and its issue choice

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_rcvy_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          ev_a_valid,
    input logic          ev_a_ready,
    input logic          ev_b_valid,
    input logic          ev_b_ready,
    input logic          dec_valid,
    input logic          dec_port,
    input logic          dec_pass,
    input logic          dec_matched,
    input logic          dec_enc_err,
    input logic          inst_valid,
    input logic [   3:0] inst_stream,
    input logic          sw_valid,
    input logic          sw_done,
    input logic          iss_frame,
    input logic          iss_port,
    input logic          iss_sw,
    input logic          iss_exp,
    input logic          rcvy_s1_valid_q,
    input logic          rcvy_s1_lock_q,
    input logic [   3:0] rcvy_s1_stream_q,
    input logic          rcvy_s2_valid_q,
    input logic          rcvy_s2_lock_q,
    input logic [   3:0] rcvy_s2_stream_q,
    input logic [   3:0] rcvy_s3_stream_q,
    input logic          s3_write,
    input logic [3583:0] rcvy_cnt_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int RECORD_CNT_W = FR_RC_NUM * FR_CNT_W;

  // Issue at edge e gives the decision or answer in cycle e + 4
  localparam int ISSUE_TO_RESULT = 4;

  // An APB event answers at most this many cycles after sw_valid rises: it
  // waits from the next cycle, the first slot cycle may be three later, 16
  // older expiries take one slot cycle each, it may be held two cycles by
  // its own interlock, and the pipeline adds four.
  localparam int SW_BOUND = 1 + 3 + 4 * FR_STREAMS + 2 + ISSUE_TO_RESULT;
  localparam int SW_MIN = 1 + ISSUE_TO_RESULT;

  // One event per issue
  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({iss_frame, iss_sw, iss_exp}));

  a_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) ev_a_ready |-> ev_a_valid && iss_frame && !iss_port);

  a_ready_b :
  assert property (@(posedge clk) disable iff (!rst_n) ev_b_ready |-> ev_b_valid && iss_frame && iss_port);

  // Interlock: never two events of one stream in the pipeline, which also
  // keeps them out of stages 1 and 2 together
  logic s3_lock;
  logic [3:0] s3_lock_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_lock <= 1'b0;
      s3_lock_stream <= 4'd0;
    end else begin
      s3_lock <= rcvy_s2_valid_q && rcvy_s2_lock_q;
      s3_lock_stream <= rcvy_s2_stream_q;
    end
  end

  a_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcvy_s1_valid_q && rcvy_s1_lock_q && rcvy_s2_valid_q && rcvy_s2_lock_q |->
      rcvy_s1_stream_q != rcvy_s2_stream_q);

  a_interlock_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_lock |-> !(rcvy_s1_valid_q && rcvy_s1_lock_q && rcvy_s1_stream_q == s3_lock_stream) &&
      !(rcvy_s2_valid_q && rcvy_s2_lock_q && rcvy_s2_stream_q == s3_lock_stream));

  // One decision per frame event, on its port, at a fixed distance, so the
  // decisions of a port come in issue order
  a_decision_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_frame |-> ##ISSUE_TO_RESULT dec_valid && dec_port == $past(
      iss_port, ISSUE_TO_RESULT
  ));

  a_decision_source :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> $past(
      iss_frame, ISSUE_TO_RESULT
  ));

  a_decision_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> (!dec_enc_err || (dec_matched && !dec_pass)) && (dec_matched || dec_pass));

  // Software events
  a_sw_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |-> sw_valid);

  a_sw_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |-> $past(iss_sw, ISSUE_TO_RESULT));

  a_sw_drops :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done |=> !sw_valid);

  a_sw_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sw_valid
  ) |-> ##[SW_MIN:SW_BOUND] sw_done);

  // Counters change only at their stream's stage-3 write or an install
  genvar stream;
  generate
    for (stream = 0; stream < FR_STREAMS; stream++) begin : g_stream
      a_counters_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(s3_write && rcvy_s3_stream_q == stream) && !(inst_valid && inst_stream == stream) |=>
          $stable(
          rcvy_cnt_q[stream*RECORD_CNT_W+:RECORD_CNT_W]
      ));
    end
  endgenerate

  c_decision_discard :
  cover property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_matched && !dec_pass);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) iss_frame [* 3] ##1 iss_sw);
  c_stream_in_s3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      iss_exp && rcvy_s2_valid_q && rcvy_s2_lock_q && rcvy_s1_valid_q && rcvy_s1_lock_q);

endmodule

bind mms_frer_rcvy mms_frer_rcvy_checker u_rcvy_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ev_a_valid      (ev_a_valid),
    .ev_a_ready      (ev_a_ready),
    .ev_b_valid      (ev_b_valid),
    .ev_b_ready      (ev_b_ready),
    .dec_valid       (dec_valid),
    .dec_port        (dec_port),
    .dec_pass        (dec_pass),
    .dec_matched     (dec_matched),
    .dec_enc_err     (dec_enc_err),
    .inst_valid      (inst_valid),
    .inst_stream     (inst_stream),
    .sw_valid        (sw_valid),
    .sw_done         (sw_done),
    .iss_frame       (iss_frame),
    .iss_port        (iss_port),
    .iss_sw          (iss_sw),
    .iss_exp         (iss_exp),
    .rcvy_s1_valid_q (rcvy_s1_valid_q),
    .rcvy_s1_lock_q  (rcvy_s1_lock_q),
    .rcvy_s1_stream_q(rcvy_s1_stream_q),
    .rcvy_s2_valid_q (rcvy_s2_valid_q),
    .rcvy_s2_lock_q  (rcvy_s2_lock_q),
    .rcvy_s2_stream_q(rcvy_s2_stream_q),
    .rcvy_s3_stream_q(rcvy_s3_stream_q),
    .s3_write        (s3_write),
    .rcvy_cnt_q      (rcvy_cnt_q)
);

// The issue choice has a checker of its own, bound to its own module
/* verilator lint_off DECLFILENAME */
module mms_frer_rcvy_issue_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        ev_a_push,
    input logic        ev_b_push,
    input logic        iss_frame,
    input logic        iss_port,
    input logic        iss_sw,
    input logic        iss_exp,
    input logic [ 3:0] iss_exp_stream,
    input logic [ 6:0] iss_coq_wr_q,
    input logic [ 6:0] iss_coq_rd_q,
    input logic [15:0] iss_exp_wait_q,
    input logic [15:0] iss_exp_busy_q,
    input logic        iss_sw_wait_q,
    input logic        iss_held_q,
    input logic [16:0] iss_held_event_q,
    input logic [16:0] prio_event,
    input logic        prio_go,
    input logic [ 1:0] iss_slot_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A waiting expiry has at most 16 events ahead of it, one per slot cycle
  // after the first, each held at most two cycles
  localparam int EXP_WAIT_BOUND = 3 + 4 * FR_STREAMS + 2 + 1;

  // Close-order queue
  logic [6:0] level;
  assign level = iss_coq_wr_q - iss_coq_rd_q;

  a_coq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= FR_ORDER_DEPTH);

  a_coq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(level) + int'(ev_a_push) + int'(ev_b_push) - int'(iss_frame) <= FR_ORDER_DEPTH);

  a_coq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) iss_frame |-> level != 7'd0);

  // Reference order of closes, A before B in one cycle
  bit model_port[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_port.delete();
    end else begin
      if (iss_frame && model_port.size() != 0) void'(model_port.pop_front());
      if (ev_a_push) model_port.push_back(1'b0);
      if (ev_b_push) model_port.push_back(1'b1);
    end
  end

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_frame |-> model_port.size() != 0 && iss_port == model_port[0]);

  // Waiting and busy expiries are exclusive, and an expiry issues only while waiting
  a_exp_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_exp_wait_q & iss_exp_busy_q) == 16'd0);

  a_exp_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) iss_exp |-> iss_exp_wait_q[iss_exp_stream]);

  a_sw_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) iss_sw |-> iss_sw_wait_q);

  // Reserved slot: a held event issues within two cycles, before the next slot cycle
  a_held_short :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(iss_held_q) |-> ##[0:1] prio_go);

  a_held_not_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n) iss_held_q |-> iss_slot_q != 2'd3);

  a_held_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) iss_held_q |-> $onehot(iss_held_event_q));

  a_prio_issues :
  assert property (@(posedge clk) disable iff (!rst_n)
      prio_go |-> (iss_sw == prio_event[FR_STREAMS]) && (iss_exp == |prio_event[FR_STREAMS-1:0]));

  genvar stream;
  generate
    for (stream = 0; stream < FR_STREAMS; stream++) begin : g_stream
      a_exp_bound :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          iss_exp_wait_q[stream]
      ) |-> ##[1:EXP_WAIT_BOUND] !iss_exp_wait_q[stream]);
    end
  endgenerate

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(iss_held_q));
  c_all_expired :
  cover property (@(posedge clk) disable iff (!rst_n) &iss_exp_wait_q);
  c_coq_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == FR_ORDER_DEPTH);
  c_sw_and_expiries :
  cover property (@(posedge clk) disable iff (!rst_n) iss_sw_wait_q && (|iss_exp_wait_q));

endmodule

bind mms_frer_rcvy_issue mms_frer_rcvy_issue_checker u_rcvy_issue_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ev_a_push       (ev_a_push),
    .ev_b_push       (ev_b_push),
    .iss_frame       (iss_frame),
    .iss_port        (iss_port),
    .iss_sw          (iss_sw),
    .iss_exp         (iss_exp),
    .iss_exp_stream  (iss_exp_stream),
    .iss_coq_wr_q    (iss_coq_wr_q),
    .iss_coq_rd_q    (iss_coq_rd_q),
    .iss_exp_wait_q  (iss_exp_wait_q),
    .iss_exp_busy_q  (iss_exp_busy_q),
    .iss_sw_wait_q   (iss_sw_wait_q),
    .iss_held_q      (iss_held_q),
    .iss_held_event_q(iss_held_event_q),
    .prio_event      (prio_event),
    .prio_go         (prio_go),
    .iss_slot_q      (iss_slot_q)
);
/* verilator lint_on DECLFILENAME */
