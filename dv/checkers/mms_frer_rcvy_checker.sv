// Bound assertions for mms_frer_rcvy and its issue choice

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_rcvy_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          event_a_valid,
    input logic          event_a_ready,
    input logic          event_b_valid,
    input logic          event_b_ready,
    input logic          decision_valid,
    input logic          decision_port,
    input logic          decision_pass,
    input logic          decision_matched,
    input logic          decision_encoding_err,
    input logic          install_valid,
    input logic [   3:0] install_stream,
    input logic          sw_valid,
    input logic          sw_done,
    input logic          iss_frame,
    input logic          iss_port,
    input logic          iss_sw,
    input logic          iss_expiry,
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
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({iss_frame, iss_sw, iss_expiry}));

  a_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) event_a_ready |-> event_a_valid && iss_frame && !iss_port);

  a_ready_b :
  assert property (@(posedge clk) disable iff (!rst_n) event_b_ready |-> event_b_valid && iss_frame && iss_port);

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
      iss_frame |-> ##ISSUE_TO_RESULT decision_valid && decision_port == $past(
      iss_port, ISSUE_TO_RESULT
  ));

  a_decision_source :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> $past(
      iss_frame, ISSUE_TO_RESULT
  ));

  a_decision_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> (!decision_encoding_err || (decision_matched && !decision_pass)) && (decision_matched || decision_pass));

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
          !(s3_write && rcvy_s3_stream_q == stream) && !(install_valid && install_stream == stream) |=>
          $stable(
          rcvy_cnt_q[stream*RECORD_CNT_W+:RECORD_CNT_W]
      ));
    end
  endgenerate

  c_decision_discard :
  cover property (@(posedge clk) disable iff (!rst_n) decision_valid && decision_matched && !decision_pass);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) iss_frame [* 3] ##1 iss_sw);
  c_stream_in_s3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      iss_expiry && rcvy_s2_valid_q && rcvy_s2_lock_q && rcvy_s1_valid_q && rcvy_s1_lock_q);

endmodule

bind mms_frer_rcvy mms_frer_rcvy_checker u_rcvy_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .event_a_valid        (event_a_valid),
    .event_a_ready        (event_a_ready),
    .event_b_valid        (event_b_valid),
    .event_b_ready        (event_b_ready),
    .decision_valid       (decision_valid),
    .decision_port        (decision_port),
    .decision_pass        (decision_pass),
    .decision_matched     (decision_matched),
    .decision_encoding_err(decision_encoding_err),
    .install_valid        (install_valid),
    .install_stream       (install_stream),
    .sw_valid             (sw_valid),
    .sw_done              (sw_done),
    .iss_frame            (iss_frame),
    .iss_port             (iss_port),
    .iss_sw               (iss_sw),
    .iss_expiry           (iss_expiry),
    .rcvy_s1_valid_q      (rcvy_s1_valid_q),
    .rcvy_s1_lock_q       (rcvy_s1_lock_q),
    .rcvy_s1_stream_q     (rcvy_s1_stream_q),
    .rcvy_s2_valid_q      (rcvy_s2_valid_q),
    .rcvy_s2_lock_q       (rcvy_s2_lock_q),
    .rcvy_s2_stream_q     (rcvy_s2_stream_q),
    .rcvy_s3_stream_q     (rcvy_s3_stream_q),
    .s3_write             (s3_write),
    .rcvy_cnt_q           (rcvy_cnt_q)
);

// The issue choice has a checker of its own, bound to its own module
/* verilator lint_off DECLFILENAME */
module mms_frer_rcvy_issue_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        event_a_push,
    input logic        event_b_push,
    input logic        iss_frame,
    input logic        iss_port,
    input logic        iss_sw,
    input logic        iss_expiry,
    input logic [ 3:0] iss_expiry_stream,
    input logic [ 6:0] iss_close_order_wr_q,
    input logic [ 6:0] iss_close_order_rd_q,
    input logic [15:0] iss_expiry_wait_q,
    input logic [15:0] iss_expiry_busy_q,
    input logic        iss_sw_wait_q,
    input logic        iss_held_q,
    input logic [16:0] iss_held_event_q,
    input logic [16:0] priority_event,
    input logic        priority_go,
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
  assign level = iss_close_order_wr_q - iss_close_order_rd_q;

  a_close_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= FR_ORDER_DEPTH);

  a_close_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(level) + int'(event_a_push) + int'(event_b_push) - int'(iss_frame) <= FR_ORDER_DEPTH);

  a_close_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) iss_frame |-> level != 7'd0);

  // Reference order of closes, A before B in one cycle
  bit model_port[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_port.delete();
    end else begin
      if (iss_frame && model_port.size() != 0) void'(model_port.pop_front());
      if (event_a_push) model_port.push_back(1'b0);
      if (event_b_push) model_port.push_back(1'b1);
    end
  end

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_frame |-> model_port.size() != 0 && iss_port == model_port[0]);

  // Waiting and busy expiries are exclusive, and an expiry issues only while waiting
  a_exp_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_expiry_wait_q & iss_expiry_busy_q) == 16'd0);

  a_exp_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) iss_expiry |-> iss_expiry_wait_q[iss_expiry_stream]);

  a_sw_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) iss_sw |-> iss_sw_wait_q);

  // Reserved slot: a held event issues within two cycles, before the next slot cycle
  a_held_short :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(iss_held_q) |-> ##[0:1] priority_go);

  a_held_not_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n) iss_held_q |-> iss_slot_q != 2'd3);

  a_held_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) iss_held_q |-> $onehot(iss_held_event_q));

  a_prio_issues :
  assert property (@(posedge clk) disable iff (!rst_n)
      priority_go |-> (iss_sw == priority_event[FR_STREAMS]) && (iss_expiry == |priority_event[FR_STREAMS-1:0]));

  genvar stream;
  generate
    for (stream = 0; stream < FR_STREAMS; stream++) begin : g_stream
      a_exp_bound :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          iss_expiry_wait_q[stream]
      ) |-> ##[1:EXP_WAIT_BOUND] !iss_expiry_wait_q[stream]);
    end
  endgenerate

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(iss_held_q));
  c_all_expired :
  cover property (@(posedge clk) disable iff (!rst_n) &iss_expiry_wait_q);
  c_close_order_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == FR_ORDER_DEPTH);
  c_close_order_nearly_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == FR_ORDER_DEPTH - 1);
  c_sw_and_expiries :
  cover property (@(posedge clk) disable iff (!rst_n) iss_sw_wait_q && (|iss_expiry_wait_q));

endmodule

bind mms_frer_rcvy_issue mms_frer_rcvy_issue_checker u_rcvy_issue_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .event_a_push        (event_a_push),
    .event_b_push        (event_b_push),
    .iss_frame           (iss_frame),
    .iss_port            (iss_port),
    .iss_sw              (iss_sw),
    .iss_expiry          (iss_expiry),
    .iss_expiry_stream   (iss_expiry_stream),
    .iss_close_order_wr_q(iss_close_order_wr_q),
    .iss_close_order_rd_q(iss_close_order_rd_q),
    .iss_expiry_wait_q   (iss_expiry_wait_q),
    .iss_expiry_busy_q   (iss_expiry_busy_q),
    .iss_sw_wait_q       (iss_sw_wait_q),
    .iss_held_q          (iss_held_q),
    .iss_held_event_q    (iss_held_event_q),
    .priority_event      (priority_event),
    .priority_go         (priority_go),
    .iss_slot_q          (iss_slot_q)
);
/* verilator lint_on DECLFILENAME */

// Reference records of all 16 streams, applied atomically in issue order,
// for the decisions, counter reads and records of mms_frer_rcvy
/* verilator lint_off DECLFILENAME */
module mms_frer_rcvy_model_checker (
    input logic          clk,
    input logic          rst_n,
    input logic [  24:0] event_a_data,
    input logic [  24:0] event_b_data,
    input logic          iss_frame,
    input logic          iss_port,
    input logic          iss_sw,
    input logic          iss_expiry,
    input logic [   3:0] iss_expiry_stream,
    input logic [   1:0] iss_sw_op,
    input logic [   3:0] iss_sw_stream,
    input logic [   2:0] iss_sw_index,
    input logic [  31:0] rcv_epochs,
    input logic          install_valid,
    input logic [   3:0] install_stream,
    input logic [  95:0] cfg_hist_len,
    input logic [ 255:0] cfg_reset_ticks,
    input logic [  15:0] cfg_take_no_seq,
    input logic [  19:0] cfg_tick_cycles,
    input logic          cfg_tick_restart,
    input logic          decision_valid,
    input logic          decision_pass,
    input logic          decision_matched,
    input logic          decision_encoding_err,
    input logic          sw_done,
    input logic [  31:0] sw_rdata,
    input logic [  15:0] rcvy_take_any_q,
    input logic [ 255:0] rcvy_recov_seq_q,
    input logic [ 511:0] rcvy_hist_q,
    input logic [3583:0] rcvy_cnt_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  typedef struct {
    bit take_any;
    bit [15:0] recov;
    bit [31:0] hist;
    bit [31:0] cnt[FR_RC_NUM];
  } record_t;

  typedef struct {
    bit pass;
    bit matched;
    bit enc_err;
    bit counted;
    int stream;
    bit [15:0] seq;
  } decision_t;

  typedef struct {
    bit read;
    bit [31:0] data;
  } answer_t;

  // A record write as the shadow of passed numbers sees it, due once the
  // decisions issued before it have come out
  typedef struct {
    int stream;
    bit [15:0] recov;
    bit [31:0] hist;
    int after;
  } write_t;

  record_t model[FR_STREAMS];
  record_t prior[FR_STREAMS];
  int flight[FR_STREAMS];

  // Reset timers
  bit [19:0] count;
  bit armed[FR_STREAMS];
  bit [16:0] remain[FR_STREAMS];
  bit [16:0] reload_value[FR_STREAMS];
  int reload_in[FR_STREAMS];
  int disarm_in[FR_STREAMS];

  decision_t decisions[$];
  answer_t answers[$];
  write_t writes[$];
  int issued_decisions;
  int decided;

  // Events wait one cycle, so that they meet the settings and epochs of
  // the engine's stage 1 and an install of the same edge comes after them
  bit held_frame, held_sw, held_exp;
  bit [24:0] held_data;
  bit [1:0] held_op;
  bit [3:0] held_stream;
  bit [2:0] held_index;
  int exp_stream_q[$];
  int exp_due_q[$];
  int cycle;

  function automatic record_t reset_record();
    record_t r;
    r.take_any = 1'b1;
    r.recov = 16'd0;
    r.hist = 32'd0;
    foreach (r.cnt[i]) r.cnt[i] = 32'd0;
    return r;
  endfunction

  function automatic bit [31:0] window(input int length);
    bit [31:0] w;
    for (int j = 0; j < 32; j++) w[j] = j < length;
    return w;
  endfunction

  // Vector recovery of IEEE 802.1CB-2017, 7.4.3.4, as the interface
  // specification writes it
  function automatic bit recover(inout record_t r, input int length, input bit no_seq,
                                 input bit has_tag, input bit [15:0] seq, output bit reload);
    int delta;
    bit pass;
    pass   = 1'b0;
    reload = 1'b0;
    delta  = int'($signed(seq - r.recov));
    if (!has_tag) begin
      pass = no_seq;
      if (no_seq) r.cnt[FR_RC_PASSED]++;
      else r.cnt[FR_RC_TAGLESS]++;
    end else if (r.take_any) begin
      pass = 1'b1;
      r.take_any = 1'b0;
      r.recov = seq;
      r.hist = 32'd1;
      r.cnt[FR_RC_PASSED]++;
    end else if (delta >= length || delta <= -length) begin
      r.cnt[FR_RC_ROGUE]++;
    end else if (delta > 0) begin
      for (int j = length - delta; j < length; j++) begin
        if (!r.hist[j]) r.cnt[FR_RC_LOST]++;
      end
      pass = 1'b1;
      r.recov = seq;
      r.hist = (r.hist << delta) | 32'd1;
      r.cnt[FR_RC_PASSED]++;
      if (delta != 1) r.cnt[FR_RC_OUT_OF_ORDER]++;
    end else if (r.hist[-delta]) begin
      r.cnt[FR_RC_DISCARDED]++;
    end else begin
      pass = 1'b1;
      r.hist[-delta] = 1'b1;
      r.cnt[FR_RC_PASSED]++;
      r.cnt[FR_RC_OUT_OF_ORDER]++;
    end
    r.hist &= window(length);
    reload = pass && has_tag;
    return pass;
  endfunction

  function automatic bit same(input record_t a, input record_t b);
    if (a.take_any != b.take_any || a.recov != b.recov || a.hist != b.hist) return 1'b0;
    foreach (a.cnt[i]) if (a.cnt[i] != b.cnt[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic record_t engine_record(input int s);
    record_t r;
    r.take_any = rcvy_take_any_q[s];
    r.recov = rcvy_recov_seq_q[s*16+:16];
    r.hist = rcvy_hist_q[s*32+:32];
    foreach (r.cnt[i]) r.cnt[i] = rcvy_cnt_q[s*FR_RC_NUM*32+i*32+:32];
    return r;
  endfunction

  // Reference model, one step per clock edge
  bit record_ok;
  bit decision_ok;
  bit answer_ok;
  bit once_ok;
  bit [15:0] passed[FR_STREAMS][$];

  // Record write of stream s, once the model has applied it
  function automatic void note_write(int s);
    write_t w;
    w.stream = s;
    w.recov = model[s].recov;
    w.hist = model[s].hist;
    w.after = issued_decisions;
    writes.push_back(w);
  endfunction

  // Passed numbers whose history bit the write cleared may pass again
  function automatic void follow_write(write_t w);
    for (int i = passed[w.stream].size() - 1; i >= 0; i--) begin
      bit [15:0] behind;
      behind = w.recov - passed[w.stream][i];
      if (behind >= 16'd32 || !w.hist[behind[4:0]]) passed[w.stream].delete(i);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (model[s]) begin
        model[s] = reset_record();
        prior[s] = reset_record();
        flight[s] = 0;
        armed[s] = 1'b0;
        remain[s] = 17'd0;
        reload_in[s] = 0;
        disarm_in[s] = 0;
        passed[s].delete();
      end
      count = 20'd0;
      decisions.delete();
      answers.delete();
      writes.delete();
      issued_decisions = 0;
      decided = 0;
      exp_stream_q.delete();
      exp_due_q.delete();
      held_frame = 1'b0;
      held_sw = 1'b0;
      held_exp = 1'b0;
      cycle = 0;
      record_ok = 1'b1;
      decision_ok = 1'b1;
      answer_ok = 1'b1;
      once_ok = 1'b1;
    end else begin : step
      bit tick;
      bit reload;
      cycle++;

      // Records against the model, for streams without an event in flight
      record_ok = 1'b1;
      foreach (model[s]) begin
        if (!same(engine_record(s), (flight[s] != 0) ? prior[s] : model[s])) record_ok = 1'b0;
        if (flight[s] != 0) flight[s]--;
      end

      // Decisions and answers, against the model in issue order
      decision_ok = 1'b1;
      once_ok = 1'b1;
      while (writes.size() != 0 && writes[0].after <= decided) follow_write(writes.pop_front());
      if (decision_valid) begin
        decision_t d;
        d = decisions.pop_front();
        decision_ok = (decision_pass == d.pass) && (decision_matched == d.matched) &&
            (decision_encoding_err == d.enc_err);
        if (d.counted && decision_pass) begin
          foreach (passed[d.stream][i]) if (passed[d.stream][i] == d.seq) once_ok = 1'b0;
          passed[d.stream].push_back(d.seq);
        end
        decided++;
        while (writes.size() != 0 && writes[0].after <= decided) follow_write(writes.pop_front());
      end
      answer_ok = 1'b1;
      if (sw_done) begin
        answer_t a;
        a = answers.pop_front();
        answer_ok = !a.read || (sw_rdata == a.data);
      end

      // Expiries act in their stage 2 if the timer is still armed at 0
      if (exp_due_q.size() != 0 && exp_due_q[0] == cycle) begin
        int s;
        s = exp_stream_q.pop_front();
        void'(exp_due_q.pop_front());
        prior[s]  = model[s];
        flight[s] = 1;
        if (armed[s] && remain[s] == 17'd0) begin
          model[s].take_any = 1'b1;
          model[s].hist = 32'd0;
          model[s].cnt[FR_RC_RESETS]++;
          disarm_in[s] = 2;
          note_write(s);
        end
      end

      // The event issued in the previous cycle
      if (held_frame) begin
        decision_t d;
        int s;
        bit hit;
        s = int'(held_data[FR_EVENT_STREAM_LSB+:FR_STREAM_W]);
        hit = held_data[FR_EVENT_HIT];
        d.matched = hit && (held_data[FR_EVENT_EPOCH_LSB+:FR_EPOCH_W] == rcv_epochs[s*2+:2]);
        d.enc_err = d.matched && held_data[FR_EVENT_ENCODING_ERR];
        d.stream = s;
        d.seq = held_data[FR_EVENT_SEQ_LSB+:FR_SEQ_W];
        d.counted = d.matched && !d.enc_err && held_data[FR_EVENT_TAGGED];
        d.pass = !d.matched;
        if (d.matched && !d.enc_err) begin
          prior[s] = model[s];
          flight[s] = 2;
          d.pass = recover(
            model[s],
            int'(cfg_hist_len[s*6+:6]),
            cfg_take_no_seq[s],
            held_data[FR_EVENT_TAGGED],
            d.seq,
            reload
          );
          if (reload) begin
            reload_in[s] = 3;
            reload_value[s] = {1'b0, cfg_reset_ticks[s*16+:16]} + 17'd1;
          end
        end
        decisions.push_back(d);
        issued_decisions++;
        if (d.matched && !d.enc_err) note_write(s);
      end
      if (held_sw) begin
        answer_t a;
        int s;
        s = int'(held_stream);
        a.read = held_op == FR_SW_READ;
        a.data = (held_index == 3'd7) ? {15'd0, model[s].take_any, model[s].recov} :
            model[s].cnt[held_index];
        answers.push_back(a);
        if (held_op != FR_SW_READ) begin
          prior[s]  = model[s];
          flight[s] = 2;
        end
        if (held_op == FR_SW_RESET) begin
          model[s].take_any = 1'b1;
          model[s].hist = 32'd0;
          model[s].cnt[FR_RC_RESETS]++;
          disarm_in[s] = 3;
          reload_in[s] = 0;
          note_write(s);
        end else if (held_op == FR_SW_CLEAR) begin
          foreach (model[s].cnt[i]) model[s].cnt[i] = 32'd0;
          model[s].hist &= window(int'(cfg_hist_len[s*6+:6]));
          note_write(s);
        end
      end
      if (held_exp) begin
        exp_stream_q.push_back(int'(held_stream));
        exp_due_q.push_back(cycle + 1);
      end

      // Timers, written three cycles after issue
      tick  = !cfg_tick_restart && (count + 20'd1 == cfg_tick_cycles);
      count = (cfg_tick_restart || tick) ? 20'd0 : count + 20'd1;
      foreach (armed[s]) begin
        if (reload_in[s] == 1) begin
          armed[s]  = 1'b1;
          remain[s] = reload_value[s];
        end else if (disarm_in[s] == 1) begin
          armed[s] = 1'b0;
        end else if (tick && armed[s] && remain[s] != 17'd0) begin
          remain[s]--;
        end
        if (reload_in[s] != 0) reload_in[s]--;
        if (disarm_in[s] != 0) disarm_in[s]--;
      end

      // An install resets its stream after every event issued before it
      if (install_valid) begin
        int s;
        s = int'(install_stream);
        model[s] = reset_record();
        prior[s] = model[s];
        flight[s] = 0;
        armed[s] = 1'b0;
        reload_in[s] = 0;
        disarm_in[s] = 0;
        note_write(s);
      end

      held_frame = iss_frame;
      held_sw = iss_sw;
      held_exp = iss_expiry;
      held_data = iss_port ? event_b_data : event_a_data;
      held_op = iss_sw_op;
      held_stream = iss_sw ? iss_sw_stream : iss_expiry_stream;
      held_index = iss_sw_index;
    end
  end

  a_record_model :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 record_ok);

  a_decision_model :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 decision_ok);

  a_answer_model :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 answer_ok);

  a_pass_once :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 once_ok);

endmodule

bind mms_frer_rcvy mms_frer_rcvy_model_checker u_rcvy_model_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .event_a_data         (event_a_data),
    .event_b_data         (event_b_data),
    .iss_frame            (iss_frame),
    .iss_port             (iss_port),
    .iss_sw               (iss_sw),
    .iss_expiry           (iss_expiry),
    .iss_expiry_stream    (iss_expiry_stream),
    .iss_sw_op            (iss_sw_op),
    .iss_sw_stream        (iss_sw_stream),
    .iss_sw_index         (iss_sw_index),
    .rcv_epochs           (rcv_epochs),
    .install_valid        (install_valid),
    .install_stream       (install_stream),
    .cfg_hist_len         (cfg_hist_len),
    .cfg_reset_ticks      (cfg_reset_ticks),
    .cfg_take_no_seq      (cfg_take_no_seq),
    .cfg_tick_cycles      (cfg_tick_cycles),
    .cfg_tick_restart     (cfg_tick_restart),
    .decision_valid       (decision_valid),
    .decision_pass        (decision_pass),
    .decision_matched     (decision_matched),
    .decision_encoding_err(decision_encoding_err),
    .sw_done              (sw_done),
    .sw_rdata             (sw_rdata),
    .rcvy_take_any_q      (rcvy_take_any_q),
    .rcvy_recov_seq_q     (rcvy_recov_seq_q),
    .rcvy_hist_q          (rcvy_hist_q),
    .rcvy_cnt_q           (rcvy_cnt_q)
);
/* verilator lint_on DECLFILENAME */
