// Cover points of the transmit testbench, taken from what the ports showed
module mms_txtb_cover (
    input logic clk,
    input logic rst_n
);
  import mms_txtb_pkg::*;
  import mms_txtb_model_pkg::*;

  localparam int STEP_RING = 256;
  localparam int KNOWN_EVENTS = 32;

  localparam logic [1:0] OP_SET_GATES = 2'd0;
  localparam logic [1:0] OP_SET_AND_HOLD = 2'd1;
  localparam logic [1:0] OP_SET_AND_RELEASE = 2'd2;

  // mPacket kinds, the express or preemptable class of an SMD-E frame included
  localparam int KIND_EXPRESS = 0;
  localparam int KIND_WHOLE = 1;
  localparam int KIND_SMD_S = 2;
  localparam int KIND_SMD_C = 3;
  localparam int KIND_VERIFY = 4;
  localparam int KIND_RESPOND = 5;

  // What the decision step after a hold edge chose
  localparam int WORD_IDLE = 0;
  localparam int WORD_HEADER = 1;
  localparam int WORD_DATA = 2;
  localparam int WORD_VERIFY_RESPOND = 3;
  localparam int WORD_TRAILER = 4;
  localparam int WORD_TERMINATE = 5;

  localparam int ERROR_UNDERRUN = 0;
  localparam int ERROR_EARLY = 1;
  localparam int ERROR_LATE = 2;
  localparam int ERROR_ABORT = 3;
  localparam int ERROR_FORM = 4;

  localparam int SOURCE_ENTRY = 0;
  localparam int SOURCE_CYCLE = 1;
  localparam int SOURCE_SWITCH = 2;
  localparam int SOURCE_RESTART = 3;

  // Sampled values, set with blocking assignments just before each sample()
  int sample_kind;
  bit break_minimum;
  bit break_last;
  int fragment_add;
  int sample_lane;
  int sample_deficit;
  bit ready_exp, ready_respond, ready_verify, ready_cont, ready_new;
  bit sample_hold;
  int sample_word;
  int status_change;
  bit sample_class;
  int sample_error;
  int sample_length;
  int sample_op;
  int sample_source;
  bit sample_cut;
  bit sample_running;
  bit sample_later;

  covergroup cg_tx_mpacket;
    cp_kind: coverpoint sample_kind {
      bins express = {KIND_EXPRESS};
      bins preemptable_whole = {KIND_WHOLE};
      bins smd_s = {KIND_SMD_S};
      bins smd_c = {KIND_SMD_C};
      bins verify = {KIND_VERIFY};
      bins respond = {KIND_RESPOND};
    }
  endgroup

  covergroup cg_tx_break;
    cp_size: coverpoint break_minimum {bins minimum = {1'b1}; bins longer = {1'b0};}
    cp_tail: coverpoint break_last {bins last_before_tail = {1'b1}; bins earlier = {1'b0};}
    cp_add: coverpoint fragment_add {bins add[] = {[0 : 3]};}
    x_size_tail: cross cp_size, cp_tail;
    x_add_size: cross cp_add, cp_size;
  endgroup

  covergroup cg_tx_terminate;
    cp_lane: coverpoint sample_lane {bins lane[] = {[0 : 3]};}
  endgroup

  covergroup cg_tx_deficit;
    cp_deficit: coverpoint sample_deficit {bins deficit[] = {[0 : 3]};}
  endgroup

  covergroup cg_tx_priority;
    express_respond: coverpoint ready_exp && ready_respond {bins met = {1'b1};}
    express_verify: coverpoint ready_exp && ready_verify {bins met = {1'b1};}
    express_continuation: coverpoint ready_exp && ready_cont {bins met = {1'b1};}
    express_new: coverpoint ready_exp && ready_new {bins met = {1'b1};}
    respond_verify: coverpoint ready_respond && ready_verify {bins met = {1'b1};}
  endgroup

  covergroup cg_tx_hold;
    cp_edge: coverpoint sample_hold {bins hold = {1'b1}; bins released = {1'b0};}
    cp_word: coverpoint sample_word {
      bins idle = {WORD_IDLE};
      bins header = {WORD_HEADER};
      bins data = {WORD_DATA};
      bins verify_respond = {WORD_VERIFY_RESPOND};
      bins trailer = {WORD_TRAILER};
      bins terminate = {WORD_TERMINATE};
    }
    x_edge_word: cross cp_edge, cp_word;
  endgroup

  covergroup cg_tx_verify;
    cp_change: coverpoint status_change {
      bins disabled_initial = {VSTAT_DISABLED * 8 + VSTAT_INITIAL};
      bins disabled_verifying = {VSTAT_DISABLED * 8 + VSTAT_VERIFYING};
      bins initial_verifying = {VSTAT_INITIAL * 8 + VSTAT_VERIFYING};
      bins verifying_succeeded = {VSTAT_VERIFYING * 8 + VSTAT_SUCCEEDED};
      bins verifying_failed = {VSTAT_VERIFYING * 8 + VSTAT_FAILED};
      bins verifying_initial = {VSTAT_VERIFYING * 8 + VSTAT_INITIAL};
      bins succeeded_initial = {VSTAT_SUCCEEDED * 8 + VSTAT_INITIAL};
      bins failed_initial = {VSTAT_FAILED * 8 + VSTAT_INITIAL};
      bins initial_disabled = {VSTAT_INITIAL * 8 + VSTAT_DISABLED};
      bins verifying_disabled = {VSTAT_VERIFYING * 8 + VSTAT_DISABLED};
      bins succeeded_disabled = {VSTAT_SUCCEEDED * 8 + VSTAT_DISABLED};
      bins failed_disabled = {VSTAT_FAILED * 8 + VSTAT_DISABLED};
    }
  endgroup

  covergroup cg_tx_client;
    cp_class: coverpoint sample_class {bins express = {1'b0}; bins preemptable = {1'b1};}
    cp_error: coverpoint sample_error {
      bins underrun = {ERROR_UNDERRUN};
      bins length_early = {ERROR_EARLY};
      bins length_late = {ERROR_LATE};
      bins length_form = {ERROR_FORM};
      bins abort = {ERROR_ABORT};
    }
    x_class_error: cross cp_class, cp_error;
  endgroup

  // Aborts against padding: the last beat before data word 15, in it, or later
  covergroup cg_tx_abort;
    cp_class: coverpoint sample_class {bins express = {1'b0}; bins preemptable = {1'b1};}
    cp_length: coverpoint sample_length {
      bins padded = {[1 : 56]};
      bins padded_in_last_word = {[57 : 59]};
      bins unpadded = {[60 : 16383]};
    }
    x_class_length: cross cp_class, cp_length;
  endgroup

  covergroup cg_tx_gate;
    cp_op: coverpoint sample_op {
      bins set_gate_states = {OP_SET_GATES};
      bins set_and_hold = {OP_SET_AND_HOLD};
      bins set_and_release = {OP_SET_AND_RELEASE};
    }
    cp_source: coverpoint sample_source {
      bins entry = {SOURCE_ENTRY}; bins cycle = {SOURCE_CYCLE}; bins list_switch = {SOURCE_SWITCH};
    }
    x_op_source: cross cp_op, cp_source;
    list_restart: coverpoint sample_source == SOURCE_RESTART {bins restart = {1'b1};}
    cut_entry: coverpoint sample_cut iff (sample_source == SOURCE_CYCLE) {bins cut = {1'b1};}
    switch_running: coverpoint sample_running iff (sample_source == SOURCE_SWITCH) {
      bins first_list = {1'b0}; bins running_list = {1'b1};
    }
  endgroup

  covergroup cg_tx_base;
    cp_base: coverpoint sample_later {bins past = {1'b0}; bins ahead = {1'b1};}
  endgroup

  cg_tx_mpacket cov_mpacket = new();
  cg_tx_break cov_break = new();
  cg_tx_terminate cov_terminate = new();
  cg_tx_deficit cov_deficit = new();
  cg_tx_priority cov_priority = new();
  cg_tx_hold cov_hold = new();
  cg_tx_verify cov_verify = new();
  cg_tx_client cov_client = new();
  cg_tx_abort cov_abort = new();
  cg_tx_gate cov_gate = new();
  cg_tx_base cov_base = new();

  /* verilator lint_off BLKSEQ */

  // Model decisions
  function automatic void take_model_sample(cover_sample_t s);
    case (s.point)
      COVER_READY: begin
        ready_exp = s.value[0] != 0;
        ready_respond = s.value[1] != 0;
        ready_verify = s.value[2] != 0;
        ready_cont = s.value[3][0];
        ready_new = s.value[3][1];
        cov_priority.sample();
      end
      COVER_SMD_E: begin
        sample_kind = (s.value[0] == EXP) ? KIND_EXPRESS : KIND_WHOLE;
        cov_mpacket.sample();
      end
      COVER_BREAK: begin
        break_minimum = s.value[0] != 0;
        break_last = s.value[1] != 0;
        fragment_add = s.value[2];
        cov_break.sample();
      end
      COVER_FRAME_END: begin
        sample_class = s.value[0] == PRE;
        sample_error = (s.value[1] == END_ABORT) ? ERROR_ABORT : ERROR_UNDERRUN;
        cov_client.sample();
        if (sample_error == ERROR_ABORT) begin
          sample_length = s.value[2];
          cov_abort.sample();
        end
      end
      default: ;
    endcase
  endfunction

  // Length errors as the client sent them: early when the last beat closes the
  // frame short of L, late when L is reached before the last beat or passed at it,
  // and a form error for tkeep or a length field of 0
  function automatic int length_error_kind(txtb_frame f);
    int total = 0;
    int beat = f.lerr_beat;
    if (f.beat_user[0][13:0] == 0) return ERROR_FORM;
    if (!f.beat_last[beat] && f.beat_keep[beat] != 4'hF) return ERROR_FORM;
    if (f.beat_last[beat] && keep_octets(f.beat_keep[beat]) == 0) return ERROR_FORM;
    for (int i = 0; i <= beat; i++) total += keep_octets(f.beat_keep[i]);
    return (f.beat_last[beat] && total < int'(f.beat_user[0][13:0])) ? ERROR_EARLY : ERROR_LATE;
  endfunction

  // Word of a finished mPacket taken at a step: header, data, trailer or terminate
  function automatic int word_of(txtb_mpacket p, int index);
    int data_words;
    if (index == 0) return WORD_IDLE;
    if (index == 1) return (p.kind == K_NONE) ? WORD_TERMINATE : WORD_HEADER;
    if (p.end_kind == END_ERROR) data_words = p.data.size() / 4;
    else data_words = (p.data.size() + 3) / 4;
    if (index < 2 + data_words)
      return (p.kind == K_V || p.kind == K_R) ? WORD_VERIFY_RESPOND : WORD_DATA;
    if (p.end_kind == END_ERROR || index > 2 + data_words) return WORD_TERMINATE;
    return WORD_TRAILER;
  endfunction

  function automatic void sample_hold_edge(bit rise, int word);
    sample_hold = rise;
    sample_word = word;
    cov_hold.sample();
  endfunction

  // Hold edges waiting for the word chosen at the first step at or after them
  typedef struct {
    bit rise;
    int taken_step;
  } hold_edge_t;

  hold_edge_t edges_waiting[$];
  hold_edge_t edges_in_packet[$];
  bit hold_prev;
  int vstat_prev = VSTAT_INITIAL;

  // Monitor bookkeeping
  int kinds_seen;
  int mpackets_seen;
  txtb_mpacket packet_seen;

  always @(negedge clk) begin
    if (mms_txtb.model != null) begin
      mms_txtb.model.cover_on = 1'b1;
      mms_txtb.u_exp_src.cover_on = 1'b1;
      mms_txtb.u_pre_src.cover_on = 1'b1;

      while (mms_txtb.model.cover_q.size() != 0)
      take_model_sample(mms_txtb.model.cover_q.pop_front());

      // Verify status as the model predicts it from the ports
      if (mms_txtb.model.in_reset) vstat_prev = mms_txtb.model.vstat;
      else if (mms_txtb.model.vstat != vstat_prev) begin
        status_change = vstat_prev * 8 + mms_txtb.model.vstat;
        cov_verify.sample();
        vstat_prev = mms_txtb.model.vstat;
      end

      // Length errors at the clients
      while (mms_txtb.u_exp_src.length_error_taken.size() != 0) begin
        sample_class = 1'b0;
        sample_error = length_error_kind(mms_txtb.u_exp_src.length_error_taken.pop_front());
        cov_client.sample();
      end
      while (mms_txtb.u_pre_src.length_error_taken.size() != 0) begin
        sample_class = 1'b1;
        sample_error = length_error_kind(mms_txtb.u_pre_src.length_error_taken.pop_front());
        cov_client.sample();
      end

      // Hold from gate_states and the entry ops the test gave the bench
      if (rst_n !== 1'b1 || mms_txtb.u_monitor.step_index < 1) begin
        edges_waiting.delete();
        edges_in_packet.delete();
        hold_prev = mms_txtb.model.hold_now;
      end else if (mms_txtb.model.hold_now != hold_prev) begin
        longint decided;
        int step;
        hold_edge_t waiting;
        decided = mms_txtb.cycle - 1;
        step = mms_txtb.u_monitor.step_index;
        if (mms_txtb.u_monitor.step_cycle[(step-1)%STEP_RING] == decided) step--;
        hold_prev = mms_txtb.model.hold_now;
        waiting.rise = hold_prev;
        waiting.taken_step = step + 4;
        if (!mms_txtb.model.hold_unknown_ring[mms_txtb_model::index(decided)])
          edges_waiting.push_back(waiting);
      end
    end

    // Headers, starts and terminates decoded by the line monitor
    if (mms_txtb.u_monitor.start_kind.size() < kinds_seen) kinds_seen = 0;
    while (kinds_seen < mms_txtb.u_monitor.start_kind.size()) begin
      kind_e kind;
      kind = mms_txtb.u_monitor.start_kind[kinds_seen];
      kinds_seen++;
      sample_kind = -1;
      case (kind)
        K_S: sample_kind = KIND_SMD_S;
        K_C: sample_kind = KIND_SMD_C;
        K_V: sample_kind = KIND_VERIFY;
        K_R: sample_kind = KIND_RESPOND;
        default: ;
      endcase
      if (sample_kind >= 0) cov_mpacket.sample();
    end

    if (mms_txtb.u_monitor.in_packet && mms_txtb.u_monitor.packet != packet_seen) begin
      packet_seen = mms_txtb.u_monitor.packet;
      sample_deficit = mms_txtb.u_monitor.deficit;
      cov_deficit.sample();
    end

    // The word taken at each waiting step, resolved once its mPacket has ended
    while (edges_waiting.size() != 0 &&
           edges_waiting[0].taken_step < mms_txtb.u_monitor.step_index) begin
      hold_edge_t waiting;
      waiting = edges_waiting.pop_front();
      if (mms_txtb.u_monitor.in_packet ||
          mms_txtb.u_monitor.mpackets != mpackets_seen && packet_seen != null &&
          packet_seen.taken_step.size() != 0 &&
          waiting.taken_step >= packet_seen.taken_step[0])
        edges_in_packet.push_back(waiting);
      else sample_hold_edge(waiting.rise, WORD_IDLE);
    end

    if (mms_txtb.u_monitor.mpackets != mpackets_seen) begin
      txtb_mpacket p;
      p = mms_txtb.u_monitor.packet;
      mpackets_seen = mms_txtb.u_monitor.mpackets;
      sample_lane = p.term_lane;
      cov_terminate.sample();
      while (edges_in_packet.size() != 0) begin
        hold_edge_t waiting;
        waiting = edges_in_packet.pop_front();
        foreach (p.taken_step[i])
        if (p.taken_step[i] == waiting.taken_step) sample_hold_edge(waiting.rise, word_of(p, i));
      end
    end
  end

  // Gate events as the gate model applied them, with the op of each event
  // taken from the model's queue before the event left it
  typedef struct {
    longint unsigned time_ns;
    int index;
    bit is_switch;
    bit is_restart;
    bit [1:0] op;
  } known_event_t;

  known_event_t known[$];
  int applied_seen;
  bit list_running;
  int jumps_seen;
  longint unsigned commit_seen;

  function automatic int op_of(longint unsigned time_ns, int index, bit is_switch, bit is_restart);
    for (int i = known.size() - 1; i >= 0; i--)
    if (known[i].time_ns == time_ns && known[i].index == index && known[i].is_switch == is_switch &&
        known[i].is_restart == is_restart)
      return int'(known[i].op);
    return -1;
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1 || !mms_txtb.gate_model.gate_en) list_running = 1'b0;
    if (mms_txtb.gate_model.applied.size() < applied_seen) applied_seen = 0;
    if (mms_txtb.gate_model.jumps.size() < jumps_seen) jumps_seen = 0;

    for (int i = 0; i < mms_txtb.gate_model.queue.size(); i++) begin
      known_event_t item;
      item.time_ns = mms_txtb.gate_model.queue[i].time_ns;
      item.index = mms_txtb.gate_model.queue[i].index;
      item.is_switch = mms_txtb.gate_model.queue[i].is_switch;
      item.is_restart = mms_txtb.gate_model.queue[i].is_restart;
      item.op = mms_txtb.gate_model.queue[i].op;
      if (op_of(item.time_ns, item.index, item.is_switch, item.is_restart) < 0) begin
        known.push_back(item);
        if (known.size() > KNOWN_EVENTS) void'(known.pop_front());
      end
    end

    // A jump that stops the list leaves nothing running
    while (jumps_seen < mms_txtb.gate_model.jumps.size()) begin
      if (mms_txtb.gate_model.jumps[jumps_seen].restarts) list_running = 1'b0;
      jumps_seen++;
    end

    while (applied_seen < mms_txtb.gate_model.applied.size()) begin
      int previous;
      int index;
      bit is_switch;
      bit is_restart;
      previous = applied_seen - 1;
      index = mms_txtb.gate_model.applied[applied_seen].index;
      is_switch = mms_txtb.gate_model.applied[applied_seen].is_switch;
      is_restart = mms_txtb.gate_model.applied[applied_seen].is_restart;
      sample_op =
          op_of(mms_txtb.gate_model.applied[applied_seen].time_ns, index, is_switch, is_restart);
      sample_source = is_switch ? SOURCE_SWITCH : is_restart ? SOURCE_RESTART :
          (index == 0) ? SOURCE_CYCLE : SOURCE_ENTRY;
      sample_running = list_running;
      sample_cut = 1'b0;
      if (sample_source == SOURCE_CYCLE && previous >= 0) begin
        int last;
        last = mms_txtb.gate_model.applied[previous].index;
        sample_cut = mms_txtb.gate_model.offset_of(last) + mms_txtb.gate_model.oper[last].interval >
            mms_txtb.gate_model.oper_cycle_time;
      end
      if (is_switch || is_restart) list_running = 1'b1;
      if (sample_op >= 0) cov_gate.sample();
      applied_seen++;
    end

    // Commits, with the base time ahead of now + 2,000 ns or moved forward
    if (mms_txtb.gate_model_on && mms_txtb.gate_model.pending &&
        mms_txtb.gate_model.commit_cycle != commit_seen) begin
      commit_seen  = mms_txtb.gate_model.commit_cycle;
      sample_later = mms_txtb.gate_model.pend_start == mms_txtb.gate_model.pend_base;
      cov_base.sample();
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind mms_txtb mms_txtb_cover u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
