// Transaction-level reference model of mms_frer
`timescale 1ns / 1ps
package mms_frtb_model_pkg;
  import mms_frtb_pkg::*;

  `include "mms_frer_defs.vh"
  `include "mms_frer_regmap.vh"

  // A frame that an output must carry, beat for beat
  class frtb_expect;
    byte unsigned data[$];
    int len_field;
    bit [63:0] ts;
    longint close_edge;
    int port;
    string what;
    // m_rcv only: the octets as received, the R-TAG position of a tagged
    // frame of a matched stream (-1 otherwise), the form STRIP gives it (0
    // whole, 1 stripped, 2 either, with the whole form in alt) and the
    // m_rcv beat count at its end
    byte unsigned received[$];
    int tag_pos = -1;
    int form;
    frtb_expect alt;
    longint position;
  endclass

  // A kept receive frame that holds buffer space until its release
  class frtb_held;
    int beats;
    bit passed;
    longint position;
    longint close;
  endclass

  // A port counter event that counts at an edge from lo to hi, and a maybe
  // event that may not count at all
  typedef struct {
    int index;
    longint lo;
    longint hi;
    bit maybe;
  } frtb_count_event;

  // A receive counter shows its event within COUNT_LATE cycles of the close
  // while no other frame event waits. Past that we let each waiting frame
  // event push the bound back by APPLY_STEP cycles, and no more than
  // WAITING_MAX of them can wait, one for each descriptor but its own.
  localparam int COUNT_LATE = 16;
  localparam int APPLY_LATE = 8;
  localparam int APPLY_STEP = 4;
  localparam int WAITING_MAX = 2 * FR_DESC_DEPTH - 1;

  // A matched s_gen frame: GenSeqNum advances one edge after its commit and
  // GEN_SENT counts two edges after it
  typedef struct {
    int stream;
    longint commit;
  } frtb_commit_event;

  // Per-stream recovery record and timer
  class frtb_record;
    bit take_any = 1;
    bit [15:0] recov_seq;
    bit [31:0] history;
    int unsigned counters[FR_RC_NUM];
    bit armed;
    longint reload_edge;
    // The count runs from a start between timer_base and timer_base +
    // timer_spread, with left_lo to left_hi ticks to go, and the reset acts
    // between the edges expire_lo and expire_hi
    longint timer_base;
    longint timer_spread;
    longint left_lo;
    longint left_hi;
    longint expire_lo;
    longint expire_hi;
    longint last_close;

    function automatic frtb_record clone();
      frtb_record r = new();
      r.take_any = take_any;
      r.recov_seq = recov_seq;
      r.history = history;
      r.counters = counters;
      r.armed = armed;
      r.reload_edge = reload_edge;
      r.timer_base = timer_base;
      r.timer_spread = timer_spread;
      r.left_lo = left_lo;
      r.left_hi = left_hi;
      r.expire_lo = expire_lo;
      r.expire_hi = expire_hi;
      r.last_close = last_close;
      return r;
    endfunction
  endclass

  class frtb_model;
    // Settings
    bit rcv_en;
    bit gen_en;
    bit strip;
    bit [1:0] default_ports;
    int unsigned tick_cycles;
    int unsigned stall_cycles;
    int hist_len[FR_STREAMS];
    bit take_no_seq[FR_STREAMS];
    int reset_ticks[FR_STREAMS];

    // Staging and tables
    bit [31:0] rcv_stage[3];
    bit [31:0] gen_stage[3];
    bit rcv_valid[FR_STREAMS];
    bit [FR_KEY_W-1:0] rcv_key[FR_STREAMS];
    bit [1:0] rcv_epoch[FR_STREAMS];
    bit gen_valid[FR_STREAMS];
    bit [FR_KEY_W-1:0] gen_key[FR_STREAMS];
    bit [1:0] gen_mask[FR_STREAMS];
    bit [1:0] gen_epoch[FR_STREAMS];
    longint gen_last_commit[FR_STREAMS];
    // last beat of the last unmatched s_gen frame that committed, and a
    // DEFAULT_PORTS write that moved it to other ports
    longint unmatched_edge = -1_000_000;
    frtb_frame unmatched_frame;
    bit gen_rerouted;

    // State and counters
    frtb_record rec[FR_STREAMS];
    bit [15:0] gen_seq[FR_STREAMS];
    int unsigned gen_sent[FR_STREAMS];
    int unsigned port_cnt[FR_CNT_NUM];

    // Counts whose edge is still open. port_cnt, port_slack, gen_seq and
    // gen_sent hold every event so far, and a read leaves out those not yet
    // shown. A read completing at edge c shows the state after edge c - lag,
    // where the testbench gives the lag.
    frtb_count_event port_events[$];
    frtb_commit_event gen_commits[$];
    longint rcv_apply_by = -1_000_000;
    longint last_clear = -1_000_000;

    // Receive frames that a directed test knows the specification drops for
    // lack of room, by their timestamp
    bit no_room_ts[bit [63:0]];

    // Receive buffers: kept frames per port in close order, m_rcv beats
    // expected and taken so far, and the room found by the frame in progress
    // (0 room, 1 no room, 2 either). A passed frame may be released once at
    // most release_ahead beats of it and earlier frames are still to leave
    // m_rcv, a discarded one from the edge after its close, and surely by
    // decide_late edges after it.
    bit room_model = 1;
    frtb_held held[2][$];
    longint rcv_position;
    longint rcv_taken;
    // an m_rcv beat taken at the edge being looked at
    bit rcv_take_now;
    int room_state[2];
    // passed frames still to close that may take either STRIP value
    int strip_pending;
    int release_ahead = 10;
    int decide_late = 24;
    // counts that a frame kept or dropped for no room may add
    int unsigned port_slack[FR_CNT_NUM];
    int unsigned rc_slack[FR_STREAMS][FR_RC_NUM];
    bit last_pass;
    // the last s_gen frame: committed, the ports it goes to, its length out
    bit last_gen_committed;
    bit [1:0] last_gen_ports;
    int last_gen_length;

    // Outputs still to come
    frtb_expect expect_rcv[$];
    frtb_expect expect_a[$];
    frtb_expect expect_b[$];

    // Ticks fall at edges tick_base + k * tick_cycles, k >= 1. A pass is
    // applied within 8 edges of its close, and a frame closed within 8
    // edges of the tick that runs the count out may see either state.
    longint tick_base;
    int timer_apply = 8;
    int timer_margin = 8;

    int errors;
    int ambiguous;
    int events;
    int passes;
    int discards;
    int resets_by_timer;
    bit trace;

    // Only the first branch sends cover notes
    bit noting;
    int decision;
    int decision_delta;

    function new();
      foreach (rec[s]) rec[s] = new();
      reset();
    endfunction

    function automatic void note_error(string what);
      errors++;
      if (errors <= 40) $display("model: FAIL %s", what);
    endfunction

    function automatic void note_ambiguous(string what);
      ambiguous++;
      if (ambiguous <= 20)
        $display("model: outcome depends on timing the specification leaves open: %s", what);
    endfunction

    // Everything returns to its reset value, and nothing in flight survives
    function automatic void reset();
      rcv_en = FR_CTRL_RESET[FR_CTRL_RCV_EN];
      gen_en = FR_CTRL_RESET[FR_CTRL_GEN_EN];
      strip = FR_CTRL_RESET[FR_CTRL_STRIP];
      default_ports = FR_CTRL_RESET[FR_CTRL_DEFAULT_LSB+:2];
      tick_cycles = FR_TICK_CYCLES_RESET;
      stall_cycles = FR_STALL_CYCLES_RESET;
      for (int s = 0; s < FR_STREAMS; s++) begin
        hist_len[s] = FR_HIST_LEN_RESET;
        take_no_seq[s] = 0;
        reset_ticks[s] = FR_RESET_TICKS_RESET;
        rcv_valid[s] = 0;
        rcv_key[s] = '0;
        rcv_epoch[s] = 0;
        gen_valid[s] = 0;
        gen_key[s] = '0;
        gen_mask[s] = 0;
        gen_epoch[s] = 0;
        gen_last_commit[s] = -1_000_000;
        clear_record(s);
        rec[s].last_close = -1_000_000;
        gen_seq[s] = 0;
        gen_sent[s] = 0;
      end
      foreach (rcv_stage[i]) rcv_stage[i] = 0;
      foreach (gen_stage[i]) gen_stage[i] = 0;
      foreach (port_cnt[i]) port_cnt[i] = 0;
      port_events.delete();
      gen_commits.delete();
      rcv_apply_by = -1_000_000;
      last_clear   = -1_000_000;
      expect_rcv.delete();
      expect_a.delete();
      expect_b.delete();
      held[0].delete();
      held[1].delete();
      rcv_position = 0;
      rcv_taken = 0;
      room_state = '{0, 0};
      strip_pending = 0;
      unmatched_edge = -1_000_000;
      foreach (port_slack[i]) port_slack[i] = 0;
      foreach (rc_slack[s, i]) rc_slack[s][i] = 0;
    endfunction

    // Deep copy, for a second branch where the specification allows two outcomes
    function automatic frtb_model clone();
      frtb_model m = new();
      m.rcv_en = rcv_en;
      m.gen_en = gen_en;
      m.strip = strip;
      m.default_ports = default_ports;
      m.tick_cycles = tick_cycles;
      m.stall_cycles = stall_cycles;
      m.hist_len = hist_len;
      m.take_no_seq = take_no_seq;
      m.reset_ticks = reset_ticks;
      m.rcv_stage = rcv_stage;
      m.gen_stage = gen_stage;
      m.rcv_valid = rcv_valid;
      m.rcv_key = rcv_key;
      m.rcv_epoch = rcv_epoch;
      m.gen_valid = gen_valid;
      m.gen_key = gen_key;
      m.gen_mask = gen_mask;
      m.gen_epoch = gen_epoch;
      m.gen_last_commit = gen_last_commit;
      m.unmatched_edge = unmatched_edge;
      m.unmatched_frame = unmatched_frame;
      m.gen_rerouted = gen_rerouted;
      foreach (rec[s]) m.rec[s] = rec[s].clone();
      m.gen_seq = gen_seq;
      m.gen_sent = gen_sent;
      m.port_cnt = port_cnt;
      m.port_events = port_events;
      m.gen_commits = gen_commits;
      m.rcv_apply_by = rcv_apply_by;
      m.last_clear = last_clear;
      m.no_room_ts = no_room_ts;
      m.room_model = room_model;
      m.held[0] = held[0];
      m.held[1] = held[1];
      m.rcv_position = rcv_position;
      m.rcv_taken = rcv_taken;
      m.rcv_take_now = rcv_take_now;
      m.room_state = room_state;
      m.strip_pending = strip_pending;
      m.release_ahead = release_ahead;
      m.decide_late = decide_late;
      m.port_slack = port_slack;
      m.rc_slack = rc_slack;
      m.expect_rcv = expect_rcv;
      m.expect_a = expect_a;
      m.expect_b = expect_b;
      m.tick_base = tick_base;
      m.timer_apply = timer_apply;
      m.timer_margin = timer_margin;
      m.errors = errors;
      m.ambiguous = ambiguous;
      m.events = events;
      m.passes = passes;
      m.discards = discards;
      m.resets_by_timer = resets_by_timer;
      m.trace = trace;
      return m;
    endfunction

    // Everything by which two branches could still differ
    function automatic string signature();
      string text = $sformatf("%p %p %p %0d", port_cnt, port_slack, rc_slack, rcv_position);
      foreach (port_events[i])
      text = {
        text,
        $sformatf(
            " c%0d:%0d-%0d%0d",
            port_events[i].index,
            port_events[i].lo,
            port_events[i].hi,
            port_events[i].maybe
        )
      };
      foreach (rec[s])
      text = {
        text,
        $sformatf(
            " %0d %0d %h %p %0d %0d",
            rec[s].take_any,
            rec[s].recov_seq,
            rec[s].history,
            rec[s].counters,
            rec[s].armed,
            rec[s].reload_edge
        )
      };
      foreach (expect_rcv[i]) text = {text, $sformatf(" %h", expect_rcv[i].ts)};
      for (int port = 0; port < 2; port++)
      foreach (held[port][i])
      text = {
        text,
        $sformatf(
            " %0d:%0d%0d@%0d", port, held[port][i].beats, held[port][i].passed, held[port][i].close
        )
      };
      return text;
    endfunction

    // Port counter events. A skip is known only later, so its window may
    // hold the last clear or end before it.
    function automatic void count_port(int index, longint lo, longint hi, bit maybe = 0);
      frtb_count_event event_seen;
      if (hi < last_clear) return;
      if (lo < last_clear) maybe = 1;
      if (maybe) port_slack[index]++;
      else port_cnt[index]++;
      settle_events(lo);
      event_seen.index = index;
      event_seen.lo = lo;
      event_seen.hi = hi;
      event_seen.maybe = maybe;
      port_events.push_back(event_seen);
    endfunction

    // Last edge at which a port counter event of edge lo may show
    function automatic longint count_hi(longint lo);
      return lo + COUNT_LATE > rcv_apply_by + APPLY_LATE ? lo + COUNT_LATE :
          rcv_apply_by + APPLY_LATE;
    endfunction

    // A kept receive frame closed at edge close joins the engine's queue
    function automatic void frame_event_queued(longint close);
      if (rcv_apply_by >= close && rcv_apply_by + APPLY_STEP > close + APPLY_LATE)
        rcv_apply_by += APPLY_STEP;
      else rcv_apply_by = close + APPLY_LATE;
      if (rcv_apply_by > close + APPLY_LATE + WAITING_MAX * APPLY_STEP)
        rcv_apply_by = close + APPLY_LATE + WAITING_MAX * APPLY_STEP;
    endfunction

    // Events that every later read shows need no tracking
    function automatic void settle_events(longint now);
      for (int i = port_events.size() - 1; i >= 0; i--)
      if (port_events[i].hi < now - 2) port_events.delete(i);
      while (gen_commits.size() != 0 && gen_commits[0].commit + 2 < now - 2)
      void'(gen_commits.pop_front());
    endfunction

    // CMD.CNT_CLEAR at edge now. An event at the clear's edge or later
    // counts after it, one before it is lost, and one whose window holds the
    // clear may go either way.
    function automatic void clear_counters(longint now);
      last_clear = now;
      settle_events(now);
      foreach (port_cnt[i]) port_cnt[i] = 0;
      foreach (port_slack[i]) port_slack[i] = 0;
      for (int i = port_events.size() - 1; i >= 0; i--) begin
        if (port_events[i].hi < now) begin
          port_events.delete(i);
          continue;
        end
        if (port_events[i].lo < now) port_events[i].maybe = 1;
        if (port_events[i].maybe) port_slack[port_events[i].index]++;
        else port_cnt[port_events[i].index]++;
      end
      foreach (gen_sent[s]) gen_sent[s] = 0;
      foreach (gen_commits[i])
      if (gen_commits[i].commit + 2 >= now) gen_sent[gen_commits[i].stream]++;
    endfunction

    // SKIPPED events of an egress whose discard mode ended at edge leave
    // all show by edge leave + 34
    function automatic void skips_close(int index, longint leave);
      foreach (port_events[i])
      if (port_events[i].index == index && port_events[i].hi > leave + 34)
        port_events[i].hi = leave + 34;
    endfunction

    // Values a read of port counter index that shows edge shown may return
    function automatic void port_read_range(int index, longint shown, output longint low,
                                            output longint high);
      low  = port_cnt[index];
      high = longint'(port_cnt[index]) + port_slack[index];
      foreach (port_events[i])
      if (port_events[i].index == index) begin
        if (!port_events[i].maybe && port_events[i].hi > shown) low--;
        if (port_events[i].lo > shown) high--;
      end
      // a test that sets port_cnt itself may leave fewer counts than events
      if (low < 0) low = 0;
    endfunction

    // Commits of stream s whose GenSeqNum step (shift 1) or GEN_SENT count
    // (shift 2) falls after edge shown
    function automatic int commits_after(int s, longint shown, int shift);
      int count = 0;
      foreach (gen_commits[i])
      if (gen_commits[i].stream == s && gen_commits[i].commit + shift > shown) count++;
      return count;
    endfunction

    // A read of addr that shows the state after edge shown against the
    // model: 1 when value may be read, with what the model allows in want
    function automatic bit read_check(bit [11:0] addr, longint shown, bit [31:0] value,
                                      output string want);
      bit [11:0] a = {addr[11:2], 2'b00};
      bit [31:0] exact;
      if (a >= FR_REG_CNT_BASE && a < FR_REG_CNT_BASE + 4 * FR_CNT_NUM) begin
        longint low, high;
        port_read_range((a - FR_REG_CNT_BASE) >> 2, shown, low, high);
        want = low == high ? $sformatf("0x%08x", 32'(low)) : $sformatf("%0d to %0d", low, high);
        return value >= low && value <= high;
      end
      if (a >= FR_REG_STREAM && a < FR_REG_RCVY_CNT && a[3:2] >= 2) begin
        int s = (a - FR_REG_STREAM) >> 4;
        int hidden = commits_after(s, shown, a[3:2] == 2 ? 1 : 2);
        exact = a[3:2] == 2 ? 32'(16'(gen_seq[s] - hidden)) : gen_sent[s] - hidden;
        want  = $sformatf("0x%08x", exact);
        foreach (gen_commits[i])
        if (gen_commits[i].stream == s)
          want = {want, $sformatf(", commit at edge %0d", gen_commits[i].commit)};
        return value == exact;
      end
      if (!read_value(addr, exact)) begin
        want = "any value";
        return 1;
      end
      want = $sformatf("0x%08x", exact);
      return value == exact;
    endfunction

    // A port counter read that shows edge shown, with every event of it
    // shown by then: the value read settles the maybe events
    function automatic void resolve_port(int index, longint shown, bit [31:0] value);
      longint low, high;
      port_read_range(index, shown, low, high);
      if (value < low || value > high) return;
      foreach (port_events[i])
      if (port_events[i].index == index && port_events[i].hi > shown) return;
      for (int i = port_events.size() - 1; i >= 0; i--)
      if (port_events[i].index == index) port_events.delete(i);
      port_cnt[index]   = value;
      port_slack[index] = 0;
    endfunction

    // Frames surely released by edge now leave the list
    function automatic void prune(longint now);
      for (int port = 0; port < 2; port++)
      while (held[port].size() != 0) begin
        frtb_held h = held[port][0];
        if (h.passed ? rcv_taken >= h.position : now > h.close + decide_late)
          void'(held[port].pop_front());
        else break;
      end
    endfunction

    // Beats and frames the port's buffer holds at edge now, at least and at
    // most, before the beat of that edge is stored
    function automatic void held_bounds(int port, longint now, output int beats_lo,
                                        output int beats_hi, output int frames_lo,
                                        output int frames_hi);
      bit prev_sure = 1, prev_possible = 1;
      beats_lo  = 0;
      beats_hi  = 0;
      frames_lo = 0;
      frames_hi = 0;
      while (held[port].size() != 0) begin
        frtb_held h = held[port][0];
        if (h.passed ? rcv_taken >= h.position : now > h.close + decide_late)
          void'(held[port].pop_front());
        else break;
      end
      foreach (held[port][i]) begin
        frtb_held h = held[port][i];
        bit sure, possible;
        sure = prev_sure && (h.passed ? rcv_taken >= h.position : now > h.close + decide_late);
        possible = prev_possible && (h.passed ? rcv_taken + rcv_take_now + release_ahead >= h.position :
            now > h.close);
        if (!sure) begin
          beats_hi += h.beats;
          frames_hi++;
        end
        if (!possible) begin
          beats_lo += h.beats;
          frames_lo++;
        end
        prev_sure = sure;
        prev_possible = possible;
      end
    endfunction

    // Room for beat number stored of the frame in progress, taken at edge now
    function automatic void room_beat(int port, longint now, int stored);
      int beats_lo, beats_hi, frames_lo, frames_hi;
      if (!room_model || room_state[port] == 1) return;
      held_bounds(port, now, beats_lo, beats_hi, frames_lo, frames_hi);
      if (beats_lo + stored >= 2 * FR_RX_ROWS) room_state[port] = 1;
      else if (beats_hi + stored >= 2 * FR_RX_ROWS) room_state[port] = 2;
    endfunction

    // A free descriptor at the frame's last beat
    function automatic void room_last(int port, longint now);
      int beats_lo, beats_hi, frames_lo, frames_hi;
      if (!room_model || room_state[port] == 1) return;
      held_bounds(port, now, beats_lo, beats_hi, frames_lo, frames_hi);
      if (frames_lo >= FR_DESC_DEPTH) room_state[port] = 1;
      else if (frames_hi >= FR_DESC_DEPTH) room_state[port] = 2;
    endfunction

    function automatic void clear_record(int s);
      rec[s].take_any  = 1;
      rec[s].recov_seq = 0;
      rec[s].history   = 0;
      foreach (rec[s].counters[i]) rec[s].counters[i] = 0;
      rec[s].armed = 0;
    endfunction

    // Lookups, lowest matching entry first
    function automatic bit lookup(bit gen, bit [FR_KEY_W-1:0] key, output int stream,
                                  output bit [1:0] epoch, output bit [1:0] mask);
      stream = 0;
      epoch  = 0;
      mask   = 0;
      for (int s = 0; s < FR_STREAMS; s++) begin
        if (!gen && rcv_valid[s] && rcv_key[s] == key) begin
          stream = s;
          epoch  = rcv_epoch[s];
          return 1;
        end
        if (gen && gen_valid[s] && gen_key[s] == key) begin
          stream = s;
          epoch  = gen_epoch[s];
          mask   = gen_mask[s];
          return 1;
        end
      end
      return 0;
    endfunction

    // Ticks at edges up to e, and the edge of the n-th tick after edge e
    function automatic longint ticks_by(longint e);
      if (e < tick_base) return 0;
      return (e - tick_base) / tick_cycles;
    endfunction

    function automatic longint tick_after(longint e, longint n);
      return tick_base + (ticks_by(e) + n) * tick_cycles;
    endfunction

    function automatic void reset_released(longint edge_r);
      tick_base = edge_r + 1;
    endfunction

    // Timer expiry of stream s, applied lazily when the model next looks at it
    function automatic void expire_until(int s, longint now);
      if (!rec[s].armed) return;
      if (now >= rec[s].expire_hi) begin
        rec[s].armed = 0;
        rec[s].take_any = 1;
        rec[s].history = 0;
        rec[s].counters[FR_RC_RESETS]++;
        resets_by_timer++;
        if (noting) cover_note(NOTE_RESET, 0);
      end else if (now > rec[s].expire_lo)
        note_ambiguous($sformatf(
                       "stream %0d event at edge %0d, inside the reset window of edges %0d to %0d after a pass closed at %0d",
                       s,
                       now,
                       rec[s].expire_lo,
                       rec[s].expire_hi,
                       rec[s].reload_edge
                       ));
    endfunction

    function automatic void expire_all(longint now);
      for (int s = 0; s < FR_STREAMS; s++) expire_until(s, now);
    endfunction

    function automatic void set_window(int s);
      rec[s].expire_lo = tick_after(rec[s].timer_base, rec[s].left_lo) - timer_margin;
      rec[s].expire_hi = tick_after(rec[s].timer_base + rec[s].timer_spread, rec[s].left_hi) +
          timer_margin;
    endfunction

    function automatic void reload(int s, longint now);
      rec[s].armed = 1;
      rec[s].reload_edge = now;
      rec[s].timer_base = now;
      rec[s].timer_spread = timer_apply;
      rec[s].left_lo = reset_ticks[s] + 1;
      rec[s].left_hi = reset_ticks[s] + 1;
      set_window(s);
    endfunction

    // A TICK_CYCLES write at edge now restarts the prescaler from edge now + 1
    // and keeps every count
    function automatic void retime(longint now, int unsigned new_cycles);
      for (int s = 0; s < FR_STREAMS; s++) begin
        longint done_min, done_max;
        expire_until(s, now);
        if (!rec[s].armed) continue;
        done_max = ticks_by(now) - ticks_by(rec[s].timer_base);
        done_min = ticks_by(now) - ticks_by(rec[s].timer_base + rec[s].timer_spread);
        if (done_min < 0) done_min = 0;
        rec[s].left_lo -= done_max;
        rec[s].left_hi -= done_min;
        rec[s].timer_base   = now;
        rec[s].timer_spread = 0;
      end
      tick_base   = now + 1;
      tick_cycles = new_cycles;
      for (int s = 0; s < FR_STREAMS; s++) begin
        if (!rec[s].armed) continue;
        if (rec[s].left_hi < 1) begin
          // ran out within the margin before the write
          rec[s].expire_lo = now;
          rec[s].expire_hi = now + timer_margin;
        end else begin
          if (rec[s].left_lo < 1) rec[s].left_lo = 1;
          set_window(s);
          if (rec[s].left_lo == 1 && rec[s].left_hi > 1) rec[s].expire_lo = now;
        end
      end
    endfunction

    // History bits at or above H are cleared whenever the record is written.
    // We take every frame event of the stream but an encoding error, and
    // every command, as a write.
    function automatic void trim_history(int s);
      for (int i = hist_len[s]; i < 32; i++) rec[s].history[i] = 0;
    endfunction

    // Vector recovery of one tagged frame of a matched stream; 1 = pass
    function automatic bit recover(int s, bit [15:0] seq, longint now);
      frtb_record r = rec[s];
      int hl = hist_len[s];
      int delta;
      decision_delta = 0;
      if (r.take_any) begin
        decision = DEC_TAKE_ANY;
        r.take_any = 0;
        r.recov_seq = seq;
        r.history = 1;
        r.counters[FR_RC_PASSED]++;
        reload(s, now);
        return 1;
      end
      delta = int'($signed(16'(seq - r.recov_seq)));
      decision_delta = delta;
      if (delta >= hl || delta <= -hl) begin
        decision = DEC_ROGUE;
        r.counters[FR_RC_ROGUE]++;
        return 0;
      end
      if (delta > 0) begin
        bit [31:0] shifted;
        decision = delta == 1 ? DEC_IN_ORDER : DEC_AHEAD;
        for (int i = hl - delta; i < hl; i++) if (!r.history[i]) r.counters[FR_RC_LOST]++;
        shifted = r.history << delta;
        shifted[0] = 1;
        for (int i = hl; i < 32; i++) shifted[i] = 0;
        r.history   = shifted;
        r.recov_seq = seq;
        r.counters[FR_RC_PASSED]++;
        if (delta != 1) r.counters[FR_RC_OUT_OF_ORDER]++;
        reload(s, now);
        return 1;
      end
      if (r.history[-delta]) begin
        decision = DEC_DUPLICATE;
        r.counters[FR_RC_DISCARDED]++;
        return 0;
      end
      decision = DEC_BEHIND;
      r.history[-delta] = 1;
      r.counters[FR_RC_PASSED]++;
      r.counters[FR_RC_OUT_OF_ORDER]++;
      reload(s, now);
      return 1;
    endfunction

    // A receive frame whose last beat was taken at f.last_edge. en is RCV_EN
    // in its first beat's cycle; looked_up, hit, stream and epoch come from
    // the lookup made after its key beat.
    function automatic void rx_frame(int port, frtb_frame f, bit en, bit looked_up, bit hit,
                                     int stream, bit [1:0] epoch, bit no_room = 0);
      int base = port ? FR_CNT_B_FRAMES : FR_CNT_A_FRAMES;
      int length = f.data.size();
      bit vlan, has_tag, enc_err, matched, pass;
      int p;
      bit [15:0] seq;
      string what;
      longint close = f.last_edge;

      count_port(base, close, count_hi(close));
      if (!en) begin
        if (noting) cover_note(NOTE_RX_DROP, 0, port);
        return;
      end
      if (length > FR_MAX_LEN) begin
        count_port(base + FR_CNT_A_OVERSIZE - FR_CNT_A_FRAMES, close, count_hi(close));
        if (noting) cover_note(NOTE_RX_DROP, 1, port);
        return;
      end
      if (!f.status[FR_STATUS_GOOD]) begin
        count_port(base + FR_CNT_A_BAD - FR_CNT_A_FRAMES, close, count_hi(close));
        if (noting) cover_note(NOTE_RX_DROP, 2, port);
        return;
      end
      if (no_room_ts.exists(f.ts) || no_room) begin
        count_port(base + FR_CNT_A_NO_ROOM - FR_CNT_A_FRAMES, close, count_hi(close));
        if (noting) cover_note(NOTE_RX_DROP, 3, port);
        last_pass = 0;
        return;
      end

      events++;
      frame_event_queued(close);
      vlan = frame_vlan(f.data);
      p = vlan ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
      has_tag = length >= p + 2 && f.data[p] == 8'hF1 && f.data[p+1] == 8'hC1;
      enc_err = has_tag && length < p + FR_RTAG_LEN;
      seq = enc_err ? 16'd0 : {f.data[p+4], f.data[p+5]};
      matched = looked_up && hit && epoch == rcv_epoch[stream];
      what = $sformatf("port %s frame of %0d octets closed at edge %0d", port ? "B" : "A", length,
                       f.last_edge);

      if (matched) begin
        expire_until(stream, f.last_edge);
        rec[stream].last_close = f.last_edge;
      end
      decision_delta = 0;
      if (!matched) begin
        pass = 1;
        decision = DEC_UNMATCHED;
        count_port(base + FR_CNT_A_UNMATCHED - FR_CNT_A_FRAMES, close, count_hi(close));
      end else if (enc_err) begin
        pass = 0;
        decision = DEC_ENC_ERR;
        count_port(base + FR_CNT_A_ENC_ERR - FR_CNT_A_FRAMES, close, count_hi(close));
      end else if (!has_tag) begin
        pass = take_no_seq[stream];
        decision = pass ? DEC_TAGLESS_PASS : DEC_TAGLESS;
        if (pass) rec[stream].counters[FR_RC_PASSED]++;
        else rec[stream].counters[FR_RC_TAGLESS]++;
      end else pass = recover(stream, seq, f.last_edge);
      if (noting)
        cover_note(NOTE_DECISION, decision, decision_delta, matched ? hist_len[stream] : 0, port);
      if (matched && !enc_err) trim_history(stream);

      if (trace)
        $display(
            "model: %s, %s stream %0d seq %0d: %s",
            what,
            matched ? "matched" : "unmatched",
            stream,
            seq,
            pass ? "pass" : "discard"
        );
      last_pass = pass;
      if (!pass) begin
        frtb_held h = new();
        h.beats = beats_of(length);
        h.close = f.last_edge;
        held[port].push_back(h);
        discards++;
        return;
      end
      passes++;
      begin
        frtb_expect e = new();
        frtb_held   h = new();
        e.received = f.data;
        e.tag_pos = (has_tag && matched) ? p : -1;
        e.ts = f.ts;
        e.close_edge = f.last_edge;
        e.port = port;
        e.what = $sformatf("%s, seq %0d", what, seq);
        e = rcv_form(e, strip_pending > 0 ? 2 : strip);
        if (strip_pending > 0) strip_pending--;
        if (noting)
          cover_note(NOTE_RCV_OUT, strip && has_tag && matched, vlan, has_tag && matched,
                     (e.len_field - 1) % 4 + 1);
        rcv_position += rcv_beats(e);
        e.position = rcv_position;
        expect_rcv.push_back(e);
        h.beats = beats_of(length);
        h.passed = 1;
        h.close = f.last_edge;
        h.position = rcv_position;
        held[port].push_back(h);
      end
    endfunction

    // A passed frame as m_rcv carries it: form 0 whole, 1 stripped, 2
    // either. Only tagged frames of matched streams are stripped.
    function automatic frtb_expect rcv_form(frtb_expect from, int form);
      frtb_expect e = new();
      e.received = from.received;
      e.tag_pos = from.tag_pos;
      e.ts = from.ts;
      e.close_edge = from.close_edge;
      e.port = from.port;
      e.what = from.what;
      e.position = from.position;
      e.form = from.tag_pos < 0 ? 0 : form;
      e.data = from.received;
      e.len_field = from.received.size();
      if (e.form != 0) begin
        for (int i = 0; i < FR_RTAG_LEN; i++) e.data.delete(e.tag_pos);
        e.len_field -= FR_RTAG_LEN;
      end
      if (e.form == 2) e.alt = rcv_form(from, 0);
      return e;
    endfunction

    // Beats a passed frame takes on m_rcv. A frame of either form counts
    // whole, so the room bounds may place its release up to two beats late.
    function automatic int rcv_beats(frtb_expect e);
      return beats_of(e.form == 1 ? e.len_field : e.received.size());
    endfunction

    // A STRIP write at edge now. The frame on m_rcv (or the next to start)
    // and the one after it may take either value, and every later frame the
    // new one. With one frame waiting, the next frame to pass is the one
    // after it. The m_rcv positions of the frames behind a changed one move.
    function automatic void strip_write(bit value);
      longint moved_at[$];
      int moved_by[$];
      if (value == strip) return;
      strip = value;
      strip_pending = expect_rcv.size() == 1 ? 1 : 0;
      foreach (expect_rcv[i]) begin
        frtb_expect e = expect_rcv[i];
        frtb_expect changed = rcv_form(e, (i < 2 || e.form == 2) ? 2 : value);
        if (rcv_beats(changed) != rcv_beats(e)) begin
          moved_at.push_back(e.position);
          moved_by.push_back(rcv_beats(changed) - rcv_beats(e));
        end
        expect_rcv[i] = changed;
      end
      foreach (expect_rcv[i])
      expect_rcv[i].position += position_shift(expect_rcv[i].position, moved_at, moved_by);
      for (int port = 0; port < 2; port++)
      foreach (held[port][i])
      if (held[port][i].passed) begin
        int shift = position_shift(held[port][i].position, moved_at, moved_by);
        if (shift != 0) begin
          frtb_held h = new();
          h.beats = held[port][i].beats;
          h.passed = 1;
          h.close = held[port][i].close;
          h.position = held[port][i].position + shift;
          held[port][i] = h;
        end
      end
      foreach (moved_by[i]) rcv_position += moved_by[i];
    endfunction

    function automatic int position_shift(longint position, longint moved_at[$], int moved_by[$]);
      int shift = 0;
      foreach (moved_at[i]) if (moved_at[i] <= position) shift += moved_by[i];
      return shift;
    endfunction

    // A frame that would be discarded, found room or not as the
    // specification leaves open. Both branches take the same counts, as slack
    // on NO_ROOM and on the discard counter, so that they merge once the
    // kept copy is released; only the kept branch holds buffer space.
    function automatic void rx_frame_either(int port, frtb_frame f, bit en, bit looked_up, bit hit,
                                            int stream, bit [1:0] epoch, bit kept);
      int unsigned rc_before[FR_RC_NUM];
      int first_new;
      if (looked_up && hit) expire_until(stream, f.last_edge);
      settle_events(f.last_edge);
      first_new = port_events.size();
      rc_before = rec[stream].counters;
      rx_frame(port, f, en, looked_up, hit, stream, epoch);
      for (int i = first_new; i < port_events.size(); i++)
      if (port_events[i].index != (port ? FR_CNT_B_FRAMES : FR_CNT_A_FRAMES)) begin
        port_cnt[port_events[i].index]--;
        port_slack[port_events[i].index]++;
        port_events[i].maybe = 1;
      end
      for (int i = 0; i < FR_RC_NUM; i++)
      if (rec[stream].counters[i] != rc_before[i]) begin
        rc_slack[stream][i] += rec[stream].counters[i] - rc_before[i];
        rec[stream].counters[i] = rc_before[i];
      end
      count_port(port ? FR_CNT_B_NO_ROOM : FR_CNT_A_NO_ROOM, f.last_edge, count_hi(f.last_edge), 1);
      if (!kept) void'(held[port].pop_back());
    endfunction

    // An s_gen frame: en is GEN_EN in its first beat's cycle, len_field
    // tuser[13:0] of its first beat, abort tuser[15] of its last beat, and
    // keep_error a beat whose tkeep breaks the format. It is called at the
    // edge of the last beat, after the write of that edge, so an install up
    // to that edge makes the frame unmatched. An install at the next edge
    // is flagged, and a DEFAULT_PORTS write there is applied by reroute.
    function automatic void gen_frame(frtb_frame f, bit en, int len_field, bit abort,
                                      bit keep_error, bit looked_up, bit hit, int stream,
                                      bit [1:0] epoch, bit [1:0] mask, bit keep_error_middle = 0);
      int length = f.data.size();
      bit matched;
      bit [1:0] ports;
      bit [15:0] seq;
      bit vlan;
      longint close = f.last_edge;
      count_port(FR_CNT_GEN_FRAMES, close, count_hi(close));
      last_gen_committed = 0;
      if (!en) begin
        if (noting) cover_note(NOTE_GEN_DROP, 0);
        return;
      end
      if (abort) begin
        count_port(FR_CNT_GEN_ABORT, close, count_hi(close));
        if (noting) cover_note(NOTE_GEN_DROP, 1);
        return;
      end
      matched = looked_up && hit && epoch == gen_epoch[stream];
      if (looked_up && hit) gen_last_commit[stream] = f.last_edge;
      if (keep_error || len_field == 0 || len_field != length || len_field > FR_MAX_LEN ||
          (matched && len_field > FR_GEN_TAGGED_MAX)) begin
        count_port(FR_CNT_GEN_LEN_ERR, close, count_hi(close));
        // the first length rule that holds, in the specification's order
        if (noting)
          cover_note(NOTE_GEN_DROP,
                     len_field == 0 ? 2 : len_field > FR_MAX_LEN ? 3 :
                     keep_error_middle ? 4 : keep_error ? 5 :
                     len_field != length ? 6 : 7);
        return;
      end
      if (matched) begin
        frtb_commit_event commit;
        seq = gen_seq[stream];
        gen_seq[stream]++;
        gen_sent[stream]++;
        commit.stream = stream;
        commit.commit = close + 2;
        settle_events(close);
        gen_commits.push_back(commit);
        ports = mask;
      end else begin
        count_port(FR_CNT_GEN_UNMATCHED, close, count_hi(close));
        ports = default_ports;
        unmatched_edge = f.last_edge;
        unmatched_frame = f;
      end
      vlan = frame_vlan(f.data);
      last_gen_committed = 1;
      last_gen_ports = ports;
      last_gen_length = matched ? length + FR_RTAG_LEN : length;
      if (noting) cover_note(NOTE_GEN_OUT, matched, ports, vlan, (last_gen_length - 1) % 4 + 1);
      for (int port = 0; port < 2; port++) begin
        if (ports[port]) begin
          frtb_expect e = new();
          e.data = f.data;
          e.len_field = length;
          if (matched) begin
            int p = vlan ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
            byte unsigned tag[6] = '{8'hF1, 8'hC1, 8'h00, 8'h00, seq[15:8], seq[7:0]};
            for (int i = FR_RTAG_LEN - 1; i >= 0; i--) e.data.insert(p, tag[i]);
            e.len_field = length + FR_RTAG_LEN;
          end
          e.close_edge = f.last_edge;
          e.port = port;
          e.what = $sformatf(
              "s_gen frame of %0d octets closed at edge %0d%s",
              length,
              f.last_edge,
              matched ? $sformatf(
                  ", stream %0d seq %0d", stream, seq
              ) : ""
          );
          if (port == 0) expect_a.push_back(e);
          else expect_b.push_back(e);
        end
      end
    endfunction

    // The unmatched frame whose last beat was taken at the edge before a
    // DEFAULT_PORTS write commits at the next edge, so it takes the new ports
    function automatic void reroute(bit [1:0] ports);
      frtb_frame f = unmatched_frame;
      for (int i = expect_a.size() - 1; i >= 0; i--)
      if (expect_a[i].close_edge == unmatched_edge) expect_a.delete(i);
      for (int i = expect_b.size() - 1; i >= 0; i--)
      if (expect_b[i].close_edge == unmatched_edge) expect_b.delete(i);
      for (int port = 0; port < 2; port++)
      if (ports[port]) begin
        frtb_expect e = new();
        e.data = f.data;
        e.len_field = f.data.size();
        e.close_edge = f.last_edge;
        e.port = port;
        e.what =
            $sformatf("s_gen frame of %0d octets closed at edge %0d", f.data.size(), f.last_edge);
        if (port == 0) expect_a.push_back(e);
        else expect_b.push_back(e);
      end
      last_gen_ports = ports;
      gen_rerouted   = 1;
    endfunction

    // Register writes. Returns the pslverr that the specification gives; the
    // state changes only on a write without error.
    function automatic bit write_error(bit [11:0] addr, bit [31:0] data);
      bit [11:0] a = {addr[11:2], 2'b00};
      if (a == FR_REG_CTRL || a == FR_REG_CMD || a == FR_REG_STALL_CYCLES) return 0;
      if (a == FR_REG_TICK_CYCLES) return data[FR_TICK_CYCLES_W-1:0] == 0;
      if (a == FR_REG_STREAM_CMD) return data[FR_SCMD_RESET] == data[FR_SCMD_CLEAR];
      if (a >= FR_REG_RCV_DA_HI && a <= FR_REG_GEN_INSTALL) return 0;
      if (a >= FR_REG_STREAM && a < FR_REG_RCVY_CNT) begin
        case (a[3:2])
          2'd0: return data[5:0] < FR_HIST_LEN_MIN || data[5:0] > FR_HIST_LEN_MAX;
          2'd1: return 0;
          default: return 1;
        endcase
      end
      return 1;
    endfunction

    function automatic void reg_write(longint now, bit [11:0] addr, bit [31:0] data);
      bit [11:0] a = {addr[11:2], 2'b00};
      if (write_error(addr, data)) return;
      case (a)
        FR_REG_CTRL: begin
          if (data[FR_CTRL_DEFAULT_LSB+:2] != default_ports) begin
            if (now == unmatched_edge + 1) reroute(data[FR_CTRL_DEFAULT_LSB+:2]);
            else if (now == unmatched_edge + 2)
              note_ambiguous("DEFAULT_PORTS written at the commit of an unmatched s_gen frame");
          end
          rcv_en = data[FR_CTRL_RCV_EN];
          gen_en = data[FR_CTRL_GEN_EN];
          strip_write(data[FR_CTRL_STRIP]);
          default_ports = data[FR_CTRL_DEFAULT_LSB+:2];
        end
        FR_REG_CMD: if (data[FR_CMD_CNT_CLEAR]) clear_counters(now);
        FR_REG_TICK_CYCLES: retime(now, data[FR_TICK_CYCLES_W-1:0]);
        FR_REG_STALL_CYCLES: stall_cycles = data[FR_STALL_W-1:0];
        FR_REG_STREAM_CMD: begin
          int s = data[FR_SCMD_STREAM_LSB+:FR_STREAM_W];
          expire_until(s, now);
          if (noting) cover_note(NOTE_RESET, data[FR_SCMD_RESET] ? (rec[s].armed ? 1 : 2) : 3);
          if (data[FR_SCMD_RESET]) begin
            rec[s].take_any = 1;
            rec[s].history  = 0;
            rec[s].counters[FR_RC_RESETS]++;
            rec[s].armed = 0;
          end else begin
            foreach (rec[s].counters[i]) rec[s].counters[i] = 0;
            foreach (rc_slack[s][i]) rc_slack[s][i] = 0;
            trim_history(s);
          end
        end
        FR_REG_RCV_DA_HI: rcv_stage[0] = data;
        FR_REG_RCV_DA_LO: rcv_stage[1] = data;
        FR_REG_RCV_VLAN: rcv_stage[2] = data;
        FR_REG_GEN_DA_HI: gen_stage[0] = data;
        FR_REG_GEN_DA_LO: gen_stage[1] = data;
        FR_REG_GEN_VLAN: gen_stage[2] = data;
        FR_REG_RCV_INSTALL: install(0, now, data);
        FR_REG_GEN_INSTALL: install(1, now, data);
        default:
        if (a >= FR_REG_STREAM && a < FR_REG_RCVY_CNT) begin
          int s = (a - FR_REG_STREAM) >> 4;
          if (a[3:2] == 0) begin
            hist_len[s] = data[5:0];
            take_no_seq[s] = data[FR_RCFG_TAKE_NO_SEQ];
          end else if (a[3:2] == 1) reset_ticks[s] = data[FR_TICKS_W-1:0];
        end
      endcase
    endfunction

    function automatic bit [FR_KEY_W-1:0] stage_key(bit [31:0] stage[3]);
      bit vlan = stage[2][FR_VLAN_PRESENT];
      return make_key({stage[0][15:0], stage[1]}, vlan, stage[2][11:0]);
    endfunction

    function automatic void install(bit gen, longint now, bit [31:0] data);
      int s = data[FR_INSTALL_INDEX_LSB+:FR_STREAM_W];
      bit valid = data[FR_INSTALL_VALID];
      if (!gen) begin
        if (now - rec[s].last_close < 8)
          note_ambiguous($sformatf(
                         "receive install of entry %0d %0d edges after a frame of it closed",
                         s,
                         now - rec[s].last_close
                         ));
        rcv_valid[s] = valid;
        rcv_key[s]   = stage_key(rcv_stage);
        rcv_epoch[s]++;
        clear_record(s);
        foreach (rc_slack[s][i]) rc_slack[s][i] = 0;
      end else begin
        if (now - gen_last_commit[s] == 1)
          note_ambiguous($sformatf("generation install of entry %0d one edge after a frame of it", s
                         ));
        gen_valid[s] = valid;
        gen_key[s]   = stage_key(gen_stage);
        gen_mask[s]  = gen_stage[2][FR_VLAN_MASK_LSB+:2];
        gen_epoch[s]++;
        gen_seq[s]  = 0;
        gen_sent[s] = 0;
        for (int i = gen_commits.size() - 1; i >= 0; i--)
        if (gen_commits[i].stream == s) gen_commits.delete(i);
      end
    endfunction

    // Value a register read must return, where the model knows it
    function automatic bit read_value(bit [11:0] addr, output bit [31:0] value);
      bit [11:0] a = {addr[11:2], 2'b00};
      value = 0;
      if (a == FR_REG_ID) value = FR_ID_VALUE;
      else if (a == FR_REG_CTRL)
        value = 32'(rcv_en) << FR_CTRL_RCV_EN | 32'(gen_en) << FR_CTRL_GEN_EN |
            32'(strip) << FR_CTRL_STRIP | 32'(default_ports) << FR_CTRL_DEFAULT_LSB;
      else if (a == FR_REG_TICK_CYCLES) value = tick_cycles;
      else if (a == FR_REG_CMD || a == FR_REG_STREAM_CMD || a == FR_REG_RCV_INSTALL ||
               a == FR_REG_GEN_INSTALL)
        value = 0;
      else if (a == FR_REG_RCV_DA_HI) value = rcv_stage[0] & 32'h0000_FFFF;
      else if (a == FR_REG_RCV_DA_LO) value = rcv_stage[1];
      else if (a == FR_REG_RCV_VLAN) value = rcv_stage[2] & 32'h0000_1FFF;
      else if (a == FR_REG_GEN_DA_HI) value = gen_stage[0] & 32'h0000_FFFF;
      else if (a == FR_REG_GEN_DA_LO) value = gen_stage[1];
      else if (a == FR_REG_GEN_VLAN) value = gen_stage[2] & 32'h0003_1FFF;
      else if (a == FR_REG_STATUS) return 0;
      else if (a == FR_REG_STALL_CYCLES) value = stall_cycles;
      else if (a >= FR_REG_CNT_BASE && a < FR_REG_CNT_BASE + 4 * FR_CNT_NUM)
        value = port_cnt[(a-FR_REG_CNT_BASE)>>2];
      else if ((a >= FR_REG_RCV_TABLE && a < FR_REG_RCV_TABLE + 16 * FR_STREAMS) ||
               (a >= FR_REG_GEN_TABLE && a < FR_REG_GEN_TABLE + 16 * FR_STREAMS)) begin
        bit gen = a >= FR_REG_GEN_TABLE;
        int s = (a - (gen ? FR_REG_GEN_TABLE : FR_REG_RCV_TABLE)) >> 4;
        bit [FR_KEY_W-1:0] key = gen ? gen_key[s] : rcv_key[s];
        case (a[3:2])
          2'd0:
          value = 32'(gen ? gen_valid[s] : rcv_valid[s]) << FR_TABLE_VALID |
              32'(gen ? gen_epoch[s] : rcv_epoch[s]) << FR_TABLE_EPOCH_LSB |
              32'(key[FR_KEY_W-1-:16]);
          2'd1: value = key[FR_KEY_DA_LSB+:32];
          2'd2:
          value = 32'(key[FR_KEY_VID_LSB+:FR_VID_W]) | 32'(key[FR_KEY_VLAN]) << FR_VLAN_PRESENT |
              (gen ? 32'(gen_mask[s]) << FR_VLAN_MASK_LSB : 0);
          default: value = 0;
        endcase
      end else if (a >= FR_REG_STREAM && a < FR_REG_RCVY_CNT) begin
        int s = (a - FR_REG_STREAM) >> 4;
        case (a[3:2])
          2'd0: value = 32'(hist_len[s]) | 32'(take_no_seq[s]) << FR_RCFG_TAKE_NO_SEQ;
          2'd1: value = reset_ticks[s];
          2'd2: value = gen_seq[s];
          default: value = gen_sent[s];
        endcase
      end else if (a >= FR_REG_RCVY_CNT && a < FR_REG_RCVY_CNT + 32 * FR_STREAMS) begin
        int s = (a - FR_REG_RCVY_CNT) >> 5;
        int i = (a >> 2) & 7;
        if (i == FR_RC_STATE) value = {15'd0, rec[s].take_any, rec[s].recov_seq};
        else value = rec[s].counters[i];
      end
      return 1;
    endfunction

    function automatic int outstanding();
      return expect_rcv.size() + expect_a.size() + expect_b.size();
    endfunction
  endclass

endpackage
