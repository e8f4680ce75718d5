// Transaction-level reference model and scoreboard of the transmit block
`timescale 1ns / 1ps
package mms_txtb_model_pkg;
  import mms_txtb_pkg::*;

  localparam int RING = 1 << 17;
  localparam int LAG = 100;

  // Register values as decisions in one cycle see them
  typedef struct packed {
    bit [31:0] ctrl;
    bit [25:0] verify_time;
    bit [7:0]  verify_limit;
    bit [4:0]  start_exp;
    bit [4:0]  start_pre;
    bit        gate_en;
  } regs_t;

  typedef struct {
    longint cycle;
    int kind;  // 0 start, 1 done, 2 idle
    txtb_mpacket packet;
  } line_event_t;

  typedef struct {
    longint cycle;
    kind_e kind;
    bit breakable;
    int add_frag;
    bit pre;
  } start_entry_t;

  // Decisions of the model that the coverage build samples
  typedef enum int {
    COVER_READY,
    COVER_SMD_E,
    COVER_BREAK,
    COVER_FRAME_END
  } cover_point_e;

  typedef struct {
    cover_point_e point;
    int value[4];
  } cover_sample_t;

  class mms_txtb_model;
    int errors;
    longint now = -1;
    longint t = -1;
    int period = 1;

    // Inputs and derived state per cycle
    regs_t regs_ring[RING];
    bit hold_ring[RING];
    bit link_ring[RING];
    bit step_ring[RING];
    bit reset_ring[RING];
    bit respond_pulse_ring[RING];
    bit verify_pulse_ring[RING];
    bit boundary_ring[RING];
    longint steps_before_ring[RING];
    longint steps_before;
    regs_t regs_now;
    bit hold_now;
    bit [7:0] gates_prev;
    int state_op[256];
    bit hold_known;
    bit gate_used;
    bit hold_unknown_ring[RING];
    int epoch_real;

    // Model state, advanced LAG cycles behind the pins
    int epoch;
    bit in_reset;
    longint reset_release = -1;
    line_event_t events[$];
    txtb_frame exp_q[$];
    txtb_frame pre_q[$];
    txtb_frame prev_frame[2];
    txtb_frame open_pre;
    bit frag_active;
    txtb_frame active_frame;
    longint exp_last_word = -1;
    longint drop_cycle[2];
    txtb_mpacket reassembled_q[$];
    end_e reassembled_end_q[$];
    start_entry_t start_log[$];
    longint counters[C_NUM];

    // Verify and respond process
    int vstat = VSTAT_INITIAL;
    bit verify_req;
    longint verify_req_edge;
    longint verify_clear_edge = -100;
    bit verify_loose;
    int verify_count;
    bit verify_waiting;
    longint verify_expiry;
    bit respond_req;
    bit respond_loose;
    longint respond_req_edge;
    bit p_active;
    longint pa_change_edge[$];
    bit pa_change_value[$];
    int verify_starts;
    int respond_starts;

    // Figures
    int exp_delay_max = -1;
    int exp_delay_max_any = -1;
    longint gate_off_edge = -100;
    int exp_delay_count;
    int exp_delay_excluded;
    longint hold_octet_max = -1;
    int hold_checked_words;
    int breaks;
    int quiet_latency_min = 1 << 30;
    int quiet_latency_max = -1;
    int quiet_latency_count;
    int frames_matched;

    // Filled only while the coverage build reads it
    bit cover_on;
    cover_sample_t cover_q[$];

    function void note_cover(cover_point_e point, int a, int b = 0, int c = 0, int d = 0);
      cover_sample_t s;
      if (!cover_on) return;
      s.point = point;
      s.value = '{a, b, c, d};
      cover_q.push_back(s);
    endfunction

    // Requests ready at an mPacket start
    function void note_ready(longint c);
      bit free = !hold_at(c);
      int respond = free && respond_definite(c);
      int verify = free && verify_definite(c);
      int preemptable = free ? int'({pre_offered(c) == 1, continuation_ready(c)}) : 0;
      note_cover(COVER_READY, exp_offered(c) == 1, respond, verify, preemptable);
    endfunction

    function new();
      regs_now = reset_regs();
      foreach (state_op[i]) state_op[i] = 0;
      for (int i = 0; i < RING; i++) begin
        regs_ring[i] = regs_now;
        link_ring[i] = 1;
      end
    endfunction

    static function regs_t reset_regs();
      regs_t r;
      r.ctrl = 32'h3;
      r.verify_time = 26'd3_125_000;
      r.verify_limit = 8'd3;
      r.start_exp = 5'd2;
      r.start_pre = 5'd8;
      r.gate_en = 0;
      return r;
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 60) $display("%0d FAIL %s", now, what);
    endfunction


    static function int index(longint cycle);
      return int'(cycle & (RING - 1));
    endfunction

    // Lookups
    function regs_t regs_at(longint cycle);
      if (cycle < 0) return reset_regs();
      return regs_ring[index(cycle)];
    endfunction

    function int add_frag_at(longint cycle);
      regs_t r = regs_at(cycle);
      return int'(r.ctrl[5:4]);
    endfunction

    function bit tx_en_at(longint cycle);
      regs_t r = regs_at(cycle);
      return r.ctrl[0];
    endfunction

    function bit hold_at(longint cycle);
      return (cycle < 0) ? 1'b0 : hold_ring[index(cycle)];
    endfunction

    // hold high or, with the gate on and no entry ops known, possibly high
    function bit hold_maybe(longint cycle);
      return (cycle < 0) ? 1'b0 : hold_ring[index(cycle)] || hold_unknown_ring[index(cycle)];
    endfunction

    function void set_state_op(bit [7:0] states, int op);
      state_op[states] = op;
      hold_known = 1;
    endfunction

    // A switch or restart of the gate list shows on the next sample
    bit list_start_seen;
    bit list_start_hold;

    function void list_start(bit hold);
      list_start_seen = 1;
      list_start_hold = hold;
    endfunction

    function void commit_refused(longint cycle);
      refused_edges.push_back(cycle);
    endfunction
    longint refused_edges[$];

    // ptp_time samples: a step of more than 1,000 ns with GATE_EN set is a time jump
    bit ptp_known;
    bit [63:0] ptp_last;
    longint jump_edges[$];

    function void time_sample(longint cycle, bit reset, bit [63:0] ptp);
      int seconds = int'(ptp[63:32] - ptp_last[63:32]);
      longint nanoseconds = longint'(ptp[31:0]) - longint'(ptp_last[31:0]);
      longint step = longint'(seconds) * 1_000_000_000 + nanoseconds;
      regs_t r = regs_at(cycle);
      if (reset || $isunknown(ptp)) begin
        ptp_known = 0;
        return;
      end
      if (ptp_known && r.gate_en && (step > 1_000 || step < -1_000)) jump_edges.push_back(cycle);
      ptp_last  = ptp;
      ptp_known = 1;
    endfunction

    function bit link_at(longint cycle);
      return (cycle < 0) ? 1'b1 : link_ring[index(cycle)];
    endfunction

    function longint steps_before_cycle(longint cycle);
      return steps_before_ring[index(cycle)];
    endfunction

    // link_up low in some cycle of [first, last]
    function bit link_down_between(longint first, longint last);
      for (longint c = first; c <= last; c++) if (!link_at(c)) return 1;
      return 0;
    endfunction

    // Steps from the first step at or after cycle from up to the step in cycle to
    function longint steps_between(longint from, longint to);
      return steps_before_cycle(to) - steps_before_cycle(from);
    endfunction

    // p_active for decisions in a cycle: 0, 1, or 2 where a change lands in its window
    function int p_active_at(longint cycle);
      for (int i = pa_change_edge.size() - 1; i >= 0; i--) begin
        if (pa_change_edge[i] < cycle) begin
          if (cycle >= pa_change_edge[i] + 3) return pa_change_value[i];
          return 2;
        end
      end
      return 0;
    endfunction

    // Inputs of one edge, from the testbench, and the model run behind them
    function void sample (longint cycle, bit reset, bit step, bit link, bit respond_pulse,
                          bit verify_pulse, bit [7:0] gates);
      int i = index(cycle);
      now = cycle;
      if (reset) begin
        regs_now = reset_regs();
        hold_now = 0;
      end else if (list_start_seen) begin
        hold_now = list_start_hold;
      end else if (gates != gates_prev) begin
        if (regs_now.gate_en && state_op[gates] == 1) hold_now = 1;
        if (state_op[gates] == 2) hold_now = 0;
      end
      list_start_seen = 0;
      if (!regs_now.gate_en) hold_now = 0;
      gates_prev = gates;
      regs_ring[i] = regs_now;
      hold_ring[i] = hold_now;
      hold_unknown_ring[i] = (regs_now.gate_en && !hold_known) || cycle <= gate_off_edge + 3;
      link_ring[i] = link;
      step_ring[i] = step;
      reset_ring[i] = reset;
      respond_pulse_ring[i] = respond_pulse;
      verify_pulse_ring[i] = verify_pulse;
      boundary_ring[i] = 0;
      steps_before_ring[i] = steps_before;
      if (step) steps_before++;
      // the model reads one cycle ahead for register writes completing at an edge
      regs_ring[index(cycle+1)] = regs_now;
      advance(cycle - LAG);
    endfunction

    // A register write completing at edge cycle, without pslverr
    function void reg_write(longint cycle, bit [11:0] addr, bit [31:0] data);
      case (addr & 12'hFFC)
        R_CTRL: regs_now.ctrl = data & 32'h37;
        R_VERIFY_TIME: regs_now.verify_time = data[25:0];
        R_VERIFY_LIMIT: regs_now.verify_limit = data[7:0];
        R_START_WORDS: begin
          regs_now.start_exp = data[4:0];
          regs_now.start_pre = data[12:8];
        end
        R_GATE_CTRL: begin
          // hold falls between w + 1 and w + 3 when the gate goes off
          if (regs_now.gate_en && !data[0]) gate_off_edge = cycle;
          if (data[0]) gate_used = 1;
          regs_now.gate_en = data[0];
        end
        R_CMD: if (data[0]) clear_at(cycle);
        default: ;
      endcase
      regs_ring[index(cycle+1)] = regs_now;
    endfunction

    longint clear_edges[$];
    function void clear_at(longint cycle);
      clear_edges.push_back(cycle);
    endfunction

    function void add_frame(txtb_frame f);
      f.epoch = epoch_real;
      if (f.cls == EXP) exp_q.push_back(f);
      else pre_q.push_back(f);
    endfunction

    function void reset_seen();
      epoch_real++;
    endfunction

    // Line events from the monitor, taken in decision order
    function void line_start(txtb_mpacket p);
      line_event_t e;
      e.cycle  = p.decision[0];
      e.kind   = 0;
      e.packet = p;
      events.push_back(e);
    endfunction

    // Every mPacket as the monitor finished it, for directed checks of the line
    txtb_mpacket line_log[$];

    function void line_done(txtb_mpacket p);
      line_event_t e;
      line_log.push_back(p);
      e.cycle  = p.last_decision();
      e.kind   = 1;
      e.packet = p;
      events.push_back(e);
    endfunction

    function void line_idle(longint cycle);
      line_event_t e;
      if (cycle < 0) return;
      e.cycle = cycle;
      e.kind  = 2;
      events.push_back(e);
    endfunction

    function void frame_closed(octets_t data, end_e end_kind, int fragments);
      txtb_mpacket p = new();
      p.data = data;
      p.end_kind = end_kind;
      p.frag_no = fragments;
      p.frame_no = epoch_real;
      reassembled_q.push_back(p);
    endfunction

    function void advance(longint upto);
      while (t < upto) begin
        t++;
        step_model(t);
      end
    endfunction

    function void count(counter_e which);
      counters[which]++;
    endfunction

    // One cycle of the model: line events chosen in it, then the causes of its edge
    function void step_model(longint c);
      int i = index(c);
      if (reset_ring[i]) begin
        if (!in_reset) epoch++;
        in_reset = 1;
        reset_model();
        while (events.size() != 0 && events[0].cycle <= c) void'(events.pop_front());
        return;
      end
      if (in_reset) begin
        in_reset = 0;
        reset_release = c;
      end
      while (events.size() != 0 && events[0].cycle <= c) begin
        line_event_t e = events.pop_front();
        case (e.kind)
          0: on_start(e.packet);
          1: on_done(e.packet);
          default: on_idle(e.cycle);
        endcase
      end
      while (clear_edges.size() != 0 && clear_edges[0] <= c) begin
        void'(clear_edges.pop_front());
        foreach (counters[k]) counters[k] = 0;
      end
      if (hold_ring[i] && !hold_ring[index(c-1)] && c > 0) count(C_HOLD);
      while (refused_edges.size() != 0 && refused_edges[0] <= c) begin
        void'(refused_edges.pop_front());
        count(C_COMMIT_REFUSED);
      end
      while (jump_edges.size() != 0 && jump_edges[0] <= c) begin
        void'(jump_edges.pop_front());
        count(C_TIME_JUMPS);
      end
      if (open_pre != null && step_ring[i] && !link_ring[i] && !open_pre.abandoned) begin
        open_pre.abandoned = 1;
        if (!frag_active) finish_frame(open_pre, "abandoned");
      end
      verify_edge(c);
    endfunction

    function void reset_model();
      txtb_frame keep[$];
      foreach (exp_q[k]) if (exp_q[k].epoch >= epoch) keep.push_back(exp_q[k]);
      exp_q = keep;
      keep.delete();
      foreach (pre_q[k]) if (pre_q[k].epoch >= epoch) keep.push_back(pre_q[k]);
      pre_q = keep;
      prev_frame[0] = null;
      prev_frame[1] = null;
      open_pre = null;
      frag_active = 0;
      active_frame = null;
      exp_last_word = -1;
      // the monitor runs ahead of the model, so only closes from before the reset go
      while (reassembled_q.size() != 0 && reassembled_q[0].frame_no < epoch)
      void'(reassembled_q.pop_front());
      foreach (counters[k]) counters[k] = 0;
      vstat = VSTAT_INITIAL;
      verify_req = 0;
      verify_count = 0;
      verify_waiting = 0;
      respond_req = 0;
      respond_loose = 0;
      if (p_active) begin
        pa_change_edge.push_back(t);
        pa_change_value.push_back(0);
      end
      p_active = 0;
    endfunction

    // Verify status and requests at edge c
    function void verify_edge(longint c);
      regs_t r = regs_at(c + 1);
      regs_t prior = regs_at(c);
      bit pre_en = r.ctrl[1];
      bit verify_dis = r.ctrl[2];
      bit link = link_at(c);
      bit new_pa;
      if (!pre_en || verify_dis) begin
        if (verify_req) verify_clear_edge = c;
        vstat = VSTAT_DISABLED;
        verify_req = 0;
        verify_count = 0;
        verify_waiting = 0;
      end else if (!link) begin
        if (verify_req) verify_clear_edge = c;
        vstat = VSTAT_INITIAL;
        verify_req = 0;
        verify_count = 0;
        verify_waiting = 0;
      end else if (vstat == VSTAT_DISABLED || vstat == VSTAT_INITIAL) begin
        vstat = VSTAT_VERIFYING;
        verify_req = 1;
        verify_req_edge = c;
        verify_count = 0;
        verify_waiting = 0;
      end else if (vstat == VSTAT_VERIFYING) begin
        if (respond_pulse_ring[index(c)]) begin
          vstat = VSTAT_SUCCEEDED;
          verify_waiting = 0;
          // the specification leaves open whether a request still pending is sent
          if (verify_req) verify_loose = 1;
          verify_req = 0;
        end else if (verify_waiting && c == verify_expiry) begin
          int limit = (prior.verify_limit == 0) ? 1 : int'(prior.verify_limit);
          verify_waiting = 0;
          if (verify_count < limit) begin
            verify_req = 1;
            verify_req_edge = c;
          end else vstat = VSTAT_FAILED;
        end
      end
      if (verify_pulse_ring[index(c)] && link) begin
        // a pulse at the edge of a CTRL write that changes PRE_EN may see either value
        if (prior.ctrl[1] != r.ctrl[1]) respond_loose = 1;
        else if (prior.ctrl[1]) begin
          if (!respond_req) respond_req_edge = c;
          respond_req = 1;
        end
      end
      new_pa = pre_en && link && (vstat == VSTAT_SUCCEEDED || verify_dis);
      if (new_pa != p_active) begin
        pa_change_edge.push_back(c);
        pa_change_value.push_back(new_pa);
        p_active = new_pa;
      end
    endfunction

    function bit respond_definite(longint c);
      return respond_req && c >= respond_req_edge + 1;
    endfunction

    function bit verify_definite(longint c);
      return verify_req && c >= verify_req_edge + 3;
    endfunction

    // Start rule of a frame at the head of its buffer, for decisions in cycle c
    function bit rule_met(txtb_frame f, longint c);
      regs_t r = regs_at(c);
      int words = (f.cls == EXP) ? int'(r.start_exp) : int'(r.start_pre);
      int closing = (f.lerr_beat >= 0) ? f.lerr_beat : f.beats() - 1;
      int beat = (words - 1 < closing) ? words - 1 : closing;
      longint taken = f.taken(beat);
      return taken >= 0 && taken <= c - 2;
    endfunction

    function bit head_free(int cls, longint c);
      txtb_frame p = prev_frame[cls];
      if (p == null) return 1;
      if (p.take_edge.size() < p.beats()) return 0;
      return p.take_edge[p.beats()-1] <= c - 2;
    endfunction

    function txtb_frame head(int cls);
      if (cls == EXP) return (exp_q.size() != 0) ? exp_q[0] : null;
      return (pre_q.size() != 0) ? pre_q[0] : null;
    endfunction

    // An express frame offered in cycle c: 0, 1, or 2 when the order is free
    function int exp_offered(longint c);
      txtb_frame f = head(EXP);
      if (f == null || f.started) return 0;
      if (!head_free(EXP, c)) return 0;
      if (!rule_met(f, c)) return 0;
      if (drop_cycle[EXP] >= c - 1 && drop_cycle[EXP] > 0) return 2;
      return 1;
    endfunction

    function int pre_offered(longint c);
      txtb_frame f = head(PRE);
      if (open_pre != null || f == null || f.started) return 0;
      if (!head_free(PRE, c)) return 0;
      if (!rule_met(f, c)) return 0;
      if (f.dropped() || (drop_cycle[PRE] >= c - 1 && drop_cycle[PRE] > 0)) return 2;
      return 1;
    endfunction

    function bit continuation_ready(longint c);
      int beat;
      if (open_pre == null || frag_active || open_pre.abandoned) return 0;
      if (!link_at(c)) return 0;
      beat = open_pre.sent_octets / 4;
      if (beat >= open_pre.used_beats() && beat != open_pre.lerr_beat) return 1;
      return open_pre.taken(beat) >= 0 && open_pre.taken(beat) <= c - 2;
    endfunction

    // Frames dropped at their first beat go at the boundary where they would start
    // Frames dropped at their first beat go at the boundary where they would
    // start: an express frame at any boundary with TX_EN, a preemptable one only
    // at an idle boundary where nothing ahead of it is ready
    function void drop_heads(longint c, bit idle);
      for (int cls = 0; cls < 2; cls++) begin
        txtb_frame f = head(cls);
        bit eligible;
        if (f == null || !f.dropped() || f.started || !head_free(
                cls, c
            ) || !rule_met(
                f, c
            ) || !tx_en_at(
                c
            ))
          continue;
        if (cls == EXP) eligible = 1;
        else
          eligible = idle && open_pre == null && !hold_maybe(
              c
          ) && exp_offered(
              c
          ) == 0 && !respond_req && !verify_req;
        if (!eligible) continue;
        count(cls == EXP ? C_EXP_LEN_ERR : C_PRE_LEN_ERR);
        drop_cycle[cls] = c;
        prev_frame[cls] = f;
        if (cls == EXP) void'(exp_q.pop_front());
        else void'(pre_q.pop_front());
      end
    endfunction

    // Edge that completed the start rule of the next express frame, -1 if none yet
    function longint exp_rule_edge(longint c);
      txtb_frame f = head(EXP);
      regs_t r = regs_at(c);
      int closing;
      int beat;
      if (f == null || f.started) return -1;
      closing = (f.lerr_beat >= 0) ? f.lerr_beat : f.beats() - 1;
      beat = (int'(r.start_exp) - 1 < closing) ? int'(r.start_exp) - 1 : closing;
      return f.taken(beat);
    endfunction

    // Boundary with an idle word: nothing may be ready
    function void on_idle(longint c);
      if (reset_release < 0 || c < reset_release + 1) return;
      boundary_ring[index(c)] = 1;
      drop_heads(c, 1);
      // a drop takes the boundary, and the next mPacket may start a step later
      if (drop_cycle[EXP] == c || drop_cycle[PRE] == c) return;
      if (!tx_en_at(c) || !tx_en_at(c - 1)) return;
      if (exp_offered(c) == 1)
        fail($sformatf("idle chosen in cycle %0d while %s is offered", c, head(EXP).name()));
      if (hold_maybe(c)) return;
      if (respond_definite(c))
        fail($sformatf(
             "idle chosen in cycle %0d while a respond is requested (pulse at edge %0d, next express rule met at edge %0d, offered %0d, head free %0d)",
             c,
             respond_req_edge,
             exp_rule_edge(
                 c
             ),
             exp_offered(
                 c
             ),
             head_free(
                 EXP, c
             )
             ));
      if (verify_definite(c))
        fail($sformatf("idle chosen in cycle %0d while a verify is requested", c));
      if (continuation_ready(c))
        fail($sformatf(
             "idle chosen in cycle %0d while the continuation of %s is ready (beat %0d taken at edge %0d)",
             c,
             open_pre.name(),
             open_pre.sent_octets / 4,
             open_pre.taken(
                 open_pre.sent_octets / 4
             )
             ));
      if (pre_offered(c) == 1)
        fail($sformatf("idle chosen in cycle %0d while %s is offered", c, head(PRE).name()));
    endfunction

    // Priority and state checks when an mPacket starts
    function void on_start(txtb_mpacket p);
      longint c = p.w0_decision();
      start_entry_t s;
      boundary_ring[index(c)] = 1;
      drop_heads(c, 0);
      note_ready(c);
      if (!tx_en_at(c)) fail($sformatf("%s while TX_EN is 0", p.name()));
      if (p.kind != K_E && exp_offered(c) == 1)
        fail($sformatf("%s while %s is offered", p.name(), head(EXP).name()));
      if (p.kind != K_E && hold_at(c)) fail($sformatf("%s while hold is high", p.name()));
      if (p.kind == K_V && respond_definite(c))
        fail($sformatf("%s while a respond is requested", p.name()));
      if ((p.kind == K_S || p.kind == K_C) && (respond_definite(c) || verify_definite(c)))
        fail($sformatf("%s ahead of a requested verify or respond", p.name()));
      s.cycle = c;
      s.kind = p.kind;
      s.add_frag = add_frag_at(c);
      s.breakable = 0;
      s.pre = p.kind == K_S || p.kind == K_C || p.kind == K_NONE;
      case (p.kind)
        K_V: begin
          verify_starts++;
          if (!verify_req && !verify_loose && c > verify_clear_edge + 2)
            fail($sformatf("%s with no verify requested", p.name()));
          if (verify_req && c < verify_req_edge + 1)
            fail($sformatf("%s before its request", p.name()));
          verify_loose = 0;
          verify_req   = 0;
          if (vstat == VSTAT_VERIFYING) begin
            regs_t r = regs_at(c);
            verify_count++;
            verify_waiting = 1;
            verify_expiry  = c + ((r.verify_time == 0) ? 1 : longint'(r.verify_time));
          end
          count(C_VERIFY);
        end
        K_R: begin
          respond_starts++;
          if (!respond_definite(c) && !respond_loose)
            fail($sformatf("%s with no respond requested", p.name()));
          respond_req   = 0;
          respond_loose = 0;
          count(C_RESPOND);
        end
        K_S, K_NONE, K_C: begin
          txtb_frame f;
          bit continuation;
          continuation = p.kind == K_C || (p.kind == K_NONE && open_pre != null);
          if (continuation) begin
            f = open_pre;
            if (f == null) begin
              fail($sformatf("%s with no preempted frame", p.name()));
              return;
            end
            if (f.abandoned) fail($sformatf("%s of an abandoned frame", p.name()));
            if (!link_at(c)) fail($sformatf("%s starts while link_up is low", p.name()));
            if (p.kind == K_C) begin
              int beat = f.sent_octets / 4;
              if ((beat < f.used_beats() || beat == f.lerr_beat) && (f.taken(
                      beat
                  ) < 0 || f.taken(
                      beat
                  ) > c - 2))
                fail($sformatf(
                     "%s of %s before its next beat %0d was taken (edge %0d)",
                     p.name(),
                     f.name(),
                     beat,
                     f.taken(
                         beat
                     )
                     ));
            end
          end else begin
            if (open_pre != null) begin
              fail($sformatf("%s while %s waits for its continuation", p.name(), open_pre.name()));
              open_pre = null;
            end
            f = take_pre();
            if (f == null) begin
              fail($sformatf("%s with no preemptable frame offered", p.name()));
              return;
            end
            if (p.kind == K_S && p_active_at(c) == 0)
              fail($sformatf("%s while p_active is low", p.name()));
            if (!rule_met(f, c) || !head_free(PRE, c))
              fail($sformatf("%s for %s before it was offered", p.name(), f.name()));
            if (!link_at(c)) fail($sformatf("%s while link_up is low", p.name()));
            f.started  = 1;
            f.w0_taken = p.w0_taken_cycle;
            f.w0_cycle = c;
            open_pre   = f;
          end
          // a continuation whose W1 became the error end was being sent, so it counts
          if (continuation) count(C_FRAG);
          s.breakable  = p_active_at(c) == 1;
          frag_active  = 1;
          active_frame = f;
        end
        default: ;
      endcase
      start_log.push_back(s);
      if (start_log.size() > 64) void'(start_log.pop_front());
    endfunction

    function txtb_frame take_pre();
      while (pre_q.size() != 0 && pre_q[0].dropped()) begin
        count(C_PRE_LEN_ERR);
        prev_frame[PRE] = pre_q.pop_front();
      end
      return (pre_q.size() != 0) ? pre_q.pop_front() : null;
    endfunction

    function txtb_frame take_exp();
      while (exp_q.size() != 0 && exp_q[0].dropped()) begin
        count(C_EXP_LEN_ERR);
        prev_frame[EXP] = exp_q.pop_front();
      end
      return (exp_q.size() != 0) ? exp_q.pop_front() : null;
    endfunction

    function bit content_matches(txtb_frame f, txtb_mpacket p);
      if (f == null) return 0;
      foreach (p.data[i]) if (p.data[i] != f.line_octet(i)) return 0;
      return 1;
    endfunction

    function void on_done(txtb_mpacket p);
      txtb_frame f;
      if (p.end_kind == END_CUT) begin
        frag_active = 0;
        return;
      end
      case (p.kind)
        K_E: begin
          txtb_frame ef = (exp_q.size() != 0) ? exp_q[0] : null;
          txtb_frame pf = (open_pre == null && pre_q.size() != 0) ? pre_q[0] : null;
          while (ef != null && ef.dropped()) begin
            void'(take_exp());
            ef = (exp_q.size() != 0) ? exp_q[0] : null;
          end
          while (pf != null && pf.dropped()) begin
            void'(take_pre());
            pf = (pre_q.size() != 0) ? pre_q[0] : null;
          end
          if (content_matches(ef, p)) begin
            f = take_exp();
            if (!rule_met(f, p.w0_decision()) || !head_free(EXP, p.w0_decision()))
              fail($sformatf(
                   "%s started in cycle %0d before it was offered", f.name(), p.w0_decision()));
            express_figures(f, p);
            note_cover(COVER_SMD_E, EXP);
          end else if (content_matches(pf, p)) begin
            f = take_pre();
            f.whole_e = 1;
            note_cover(COVER_SMD_E, PRE);
            if (!rule_met(f, p.w0_decision()) || !head_free(PRE, p.w0_decision()))
              fail($sformatf(
                   "%s started in cycle %0d before it was offered", f.name(), p.w0_decision()));
            foreach (start_log[i]) if (start_log[i].cycle == p.w0_decision()) start_log[i].pre = 1;
            if (p_active_at(p.w0_decision()) == 1 && link_at(p.w0_decision()))
              fail($sformatf("%s sent with SMD-E while p_active is high", f.name()));
            if (hold_at(p.w0_decision())) fail($sformatf("%s starts while hold is high", f.name()));
            if (exp_offered(p.w0_decision()) == 1)
              fail($sformatf("%s starts while an express frame is offered", f.name()));
            if (respond_definite(p.w0_decision()) || verify_definite(p.w0_decision()))
              fail($sformatf("%s starts ahead of a requested verify or respond", f.name()));
          end else begin
            fail($sformatf(
                 "%s matches neither the next express nor the next preemptable frame", p.name()));
            if (ef != null) void'(take_exp());
            return;
          end
          f.started  = 1;
          f.w0_taken = p.w0_taken_cycle;
          f.w0_cycle = p.w0_decision();
          check_packet(f, p, 0, 0);
        end
        K_S, K_C, K_NONE: begin
          f = active_frame;
          frag_active = 0;
          if (f == null) return;
          check_packet(f, p, f.sent_octets, p.kind != K_NONE && breakable_start(p));
          hold_bound(p, f);
        end
        default: ;
      endcase
    endfunction

    function bit breakable_start(txtb_mpacket p);
      return p_active_at(p.w0_decision()) == 1;
    endfunction

    // Data words, break rule and end of one mPacket of frame f, whose data starts at offset
    function void check_packet(txtb_frame f, txtb_mpacket p, int offset, bit breakable);
      int words = (p.data.size() + 3) / 4;
      int add = add_frag_at(p.w0_decision());
      int padded = f.padded_length();
      bit final_end = p.end_kind == END_FCS || p.end_kind == END_ABORT;
      check_content(f, p, offset);
      if (p_active_at(p.w0_decision()) == 2 && (p.kind == K_S || p.kind == K_C)) breakable = 0;
      for (int w = 1; w <= words; w++) begin
        int beat = offset / 4 + w - 1;
        longint dc = p.decision[w+1];
        if ((p.kind == K_S || p.kind == K_C) && step_ring[index(dc)] && !link_at(dc))
          fail($sformatf(
               "%s: data word %0d chosen in cycle %0d while link_up is low", f.name(), beat + 1, dc
               ));
        if (beat < f.used_beats()) begin
          if (f.taken(beat) < 0 || f.taken(beat) > dc - 2)
            fail($sformatf(
                 "%s: data word %0d chosen in cycle %0d, its beat taken at edge %0d",
                 f.name(),
                 beat + 1,
                 dc,
                 f.taken(
                     beat
                 )
                 ));
        end else if (f.lerr_beat >= 0) begin
          fail($sformatf("%s: data word %0d sent for a length-error beat", f.name(), beat + 1));
        end
        if (breakable && p_active_at(p.w0_decision()) == 1 && !hold_unknown_ring[index(dc)]) begin
          int before_fragment = (w - 1) * 4;
          int before_frame = offset + (w - 1) * 4;
          bit rule2 = before_fragment + 4 >= 60 + 64 * add;
          bit rule3 = padded - before_frame - 4 >= 60;
          int offered = exp_offered(dc);
          bit rule1 = offered == 1 || hold_at(dc);
          bit must = rule1 && rule2 && rule3;
          bit is_break = w == words && p.end_kind == END_MCRC;
          if (is_break && !must && offered != 2)
            fail($sformatf(
                 "%s: break after data word %0d (cycle %0d) where the rule allows none (express %0d, hold %0d, fragment %0d octets, %0d to follow)",
                 f.name(),
                 beat + 1,
                 dc,
                 offered,
                 hold_at(
                     dc
                 ),
                 before_fragment + 4,
                 padded - before_frame - 4
                 ));
          if (!is_break && must && !(w == words && p.end_kind == END_ERROR))
            fail($sformatf(
                 "%s: no break after data word %0d (cycle %0d) where the rule demands one",
                 f.name(),
                 beat + 1,
                 dc
                 ));
        end
      end
      if (p.end_kind == END_MCRC) begin
        note_cover(COVER_BREAK, p.data.size() == 60 + 64 * add,
                   padded - offset - p.data.size() < 64, add);
        if (!breakable && p_active_at(p.w0_decision()) != 2)
          fail($sformatf("%s broken in a fragment that started without p_active", f.name()));
        f.broken = 1;
        f.fragments++;
        f.sent_octets = offset + p.data.size();
        f.last_word_cycle = p.last_decision();
        breaks++;
        if (f.abandoned) finish_frame(f, "abandoned");
        return;
      end
      f.sent_octets = offset + p.data.size();
      f.last_word_cycle = p.last_decision();
      if (final_end) begin
        if (f.lerr_beat >= 0)
          fail($sformatf("%s has a length-error beat but ends with %s", f.name(), p.end_kind.name()
               ));
        if (f.sent_octets != padded)
          fail($sformatf("%s: %0d octets sent, %0d expected", f.name(), f.sent_octets, padded));
        if ((p.end_kind == END_ABORT) != f.abort)
          fail($sformatf("%s ends with %s, abort bit %0d", f.name(), p.end_kind.name(), f.abort));
        if (f.abort) begin
          count(f.cls == EXP ? C_EXP_ABORT : C_PRE_ABORT);
          note_cover(COVER_FRAME_END, f.cls, END_ABORT, f.len_field);
        end
        // link_up low after the last data word of the final fragment: the frame
        // ends normally and is not abandoned
        f.abandoned = 0;
        finish_frame(f, "");
      end else if (p.end_kind == END_ERROR) begin
        int beat = f.sent_octets / 4;
        longint dc = p.last_decision();
        bit missing = beat < f.beats() && (f.taken(
            beat
        ) < 0 || f.taken(
            beat
        ) > dc - 2) && (f.lerr_beat < 0 || beat <= f.lerr_beat);
        if ((p.kind == K_S || p.kind == K_C || p.kind == K_NONE) && !link_at(dc)) begin
          f.abandoned = 1;
          finish_frame(f, "abandoned");
          compare_reassembled(f);
        end else if (missing && beat < ((f.lerr_beat >= 0) ? f.lerr_beat + 1 : f.beats())) begin
          count(f.cls == EXP ? C_EXP_UNDERRUN : C_PRE_UNDERRUN);
          note_cover(COVER_FRAME_END, f.cls, END_ERROR, f.len_field);
          finish_frame(f, "underrun");
        end else if (beat == f.lerr_beat) begin
          count(f.cls == EXP ? C_EXP_LEN_ERR : C_PRE_LEN_ERR);
          finish_frame(f, "length error");
        end else begin
          fail($sformatf(
               "%s: error end in place of data word %0d (cycle %0d) with no underrun, length error or link loss",
               f.name(),
               beat + 1,
               dc
               ));
          finish_frame(f, "");
        end
      end else begin
        finish_frame(f, "");
      end
    endfunction

    function void check_content(txtb_frame f, txtb_mpacket p, int offset);
      foreach (p.data[i])
      if (p.data[i] != f.line_octet(offset + i)) begin
        fail($sformatf(
             "%s: octet %0d is 0x%02x, expected 0x%02x",
             f.name(),
             offset + i,
             p.data[i],
             f.line_octet(
                 offset + i
             )
             ));
        break;
      end
    endfunction

    function void finish_frame(txtb_frame f, string how);
      if (f.finished) return;
      f.finished = 1;
      frames_matched++;
      if (f.cls == EXP) count(C_EXP_FRAMES);
      else if (f.broken) count(C_PRE_PREEMPTED);
      else count(C_PRE_WHOLE);
      if (how == "abandoned") count(C_PRE_ABANDONED);
      prev_frame[f.cls] = f;
      if (f == open_pre) open_pre = null;
      if (f.cls == PRE && !f.whole_e && how != "abandoned") compare_reassembled(f);
    endfunction

    function void compare_reassembled(txtb_frame f);
      txtb_mpacket r;
      while (reassembled_q.size() != 0 && reassembled_q[0].end_kind == END_CUT)
      void'(reassembled_q.pop_front());
      if (reassembled_q.size() == 0) begin
        fail($sformatf("%s: the monitor reassembled no frame for it", f.name()));
        return;
      end
      r = reassembled_q.pop_front();
      if (r.data.size() != f.sent_octets)
        fail($sformatf(
             "%s reassembled from %0d fragments with %0d octets, %0d expected",
             f.name(),
             r.frag_no,
             r.data.size(),
             f.sent_octets
             ));
      else
        foreach (r.data[i])
        if (r.data[i] != f.line_octet(i)) begin
          fail($sformatf("%s reassembled: octet %0d differs", f.name(), i));
          break;
        end
      if (r.frag_no != f.fragments + 1)
        fail($sformatf(
             "%s reassembled from %0d fragments, %0d sent", f.name(), r.frag_no, f.fragments + 1));
    endfunction

    // Express wait against the bound, for frames with no express frame ahead
    function void express_figures(txtb_frame f, txtb_mpacket p);
      int closing = (f.lerr_beat >= 0) ? f.lerr_beat : f.beats() - 1;
      regs_t r = regs_at(p.w0_decision());
      int words = int'(r.start_exp);
      int beat = (words - 1 < closing) ? words - 1 : closing;
      longint e = f.taken(beat);
      longint o = e + 2;
      start_entry_t prior;
      bit found = 0;
      int add;
      longint wait_steps;
      int bound;
      if (e < 0) return;
      f.offer_edge = e;
      f.w0_taken   = p.w0_taken_cycle;
      if (exp_last_word < o - 1 && head_free(
              EXP, o
          ) && steps_between(
              o, p.w0_decision()
          ) == 0) begin
        int latency = int'(p.w0_taken_cycle - e);
        if (latency < quiet_latency_min) quiet_latency_min = latency;
        if (latency > quiet_latency_max) quiet_latency_max = latency;
        quiet_latency_count++;
      end
      if (exp_last_word >= o - 1 || !head_free(EXP, o)) begin
        exp_delay_excluded++;
        exp_last_word = p.last_decision();
        return;
      end
      exp_last_word = p.last_decision();
      for (int i = start_log.size() - 1; i >= 0; i--)
      if (start_log[i].cycle < p.w0_decision()) begin
        prior = start_log[i];
        found = 1;
        break;
      end
      for (longint c = o - 4; c <= p.w0_decision(); c++)
      if (!tx_en_at(c) || p_active_at(c) != 1) begin
        exp_delay_excluded++;
        return;
      end
      if (found && prior.pre && !prior.breakable) begin
        exp_delay_excluded++;
        return;
      end
      add = (found && prior.pre) ? prior.add_frag : add_frag_at(o);
      wait_steps = steps_between(o, p.w0_decision());
      bound = 35 + 16 * add;
      if (wait_steps > bound)
        fail($sformatf(
             "%s waited %0d steps from its offer in cycle %0d, bound %0d",
             f.name(),
             wait_steps,
             o,
             bound
             ));
      if (period == 1) begin
        int delay = int'(p.w0_taken_cycle - e);
        if (add == 0 && delay > exp_delay_max) exp_delay_max = delay;
        if (delay > exp_delay_max_any) exp_delay_max_any = delay;
      end
      exp_delay_count++;
    endfunction

    // Preemptable octets after hold, for a fragment that started with p_active
    function void hold_bound(txtb_mpacket p, txtb_frame f);
      int add = add_frag_at(p.w0_decision());
      if (p_active_at(p.w0_decision()) != 1 || p.kind == K_NONE) return;
      for (int w = 2; w < p.decision.size(); w++) begin
        longint dc = p.decision[w];
        bit last_word = w == p.decision.size() - 1;
        bit has_octets = !(last_word && (p.term_lane == 0 || p.end_kind == END_ERROR));
        if (has_octets && hold_at(dc) && hold_known) begin
          longint rise = dc;
          longint after;
          while (rise > now - RING + 8 && hold_at(rise - 1)) rise--;
          after = p.taken_step[w] - steps_before_cycle(rise);
          hold_checked_words++;
          if (after > hold_octet_max) hold_octet_max = after;
          if (after > 35 + 16 * add)
            fail($sformatf(
                 "%s: preemptable octet taken %0d steps after hold rose in cycle %0d, HOLD_ADVANCE %0d",
                 f.name(),
                 after,
                 rise,
                 35 + 16 * add
                 ));
        end
      end
    endfunction

    // End of a test: every frame sent and nothing left owed
    function void final_check();
      foreach (exp_q[i])
      if (exp_q[i].epoch >= epoch && !exp_q[i].dropped())
        fail($sformatf("%s never sent", exp_q[i].name()));
      foreach (pre_q[i])
      if (pre_q[i].epoch >= epoch && !pre_q[i].dropped())
        fail($sformatf("%s never sent", pre_q[i].name()));
      if (open_pre != null) fail($sformatf("%s never completed", open_pre.name()));
      if (respond_req) fail("a respond requested and never sent");
    endfunction

  endclass

endpackage
