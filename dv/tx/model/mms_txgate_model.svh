// Gate schedule reference model of the transmit block, stepped once per clock cycle
class mms_txgate_model;

  localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;
  localparam longint unsigned COMMIT_MARGIN = 64'd2_000;
  localparam longint unsigned SMALL_STEP = 64'd1_000;
  localparam longint unsigned QUIET_STEP = 64'd12;
  localparam int EVENT_LATENCY = 3;
  localparam int RESTART_CYCLES = 97;
  localparam int SWITCH_CYCLES = 91;
  localparam int RESTART_LIMIT = 99;
  localparam int BOTH_LIMIT = 190;
  localparam int CATCH_UP_CYCLES = 20;
  localparam int COPY_CYCLES = 64;
  localparam int DEPTH = 32;

  typedef struct {
    bit [1:0] op;
    bit [7:0] states;
    int unsigned interval;
  } entry_t;

  typedef struct {
    longint unsigned ready_cycle;
    longint unsigned time_ns;
    bit is_switch;
    bit is_restart;
    int index;
    bit [1:0] op;
    bit [7:0] states;
  } event_t;

  // Record of every event as it reached the outputs
  typedef struct {
    longint unsigned time_ns;
    longint unsigned trigger_cycle;
    longint unsigned apply_cycle;
    bit is_switch;
    bit is_restart;
    int index;
    bit [7:0] states;
    bit hold;
  } applied_t;

  // Record of every time jump seen with the gate enabled
  typedef struct {
    longint unsigned cycle;
    longint unsigned now_ns;
    longint unsigned before_ns;
    bit restarts;
    bit recomputes;
    bit switch_undone;
    longint unsigned start_ns;
    longint unsigned switch_ns;
  } jump_t;

  // Admin configuration
  entry_t admin[DEPTH];
  bit admin_written[DEPTH];
  longint unsigned admin_base;
  int unsigned admin_cycle_time = 1_000_000;
  int admin_list_len = 1;

  // Operating configuration, and the one before the last switch
  bit running;
  entry_t oper[DEPTH];
  int oper_list_len;
  longint unsigned oper_base;
  longint unsigned oper_cycle_time;
  longint unsigned list_cycle_start;
  int next_index;
  longint unsigned next_time;
  bit prior_running;
  entry_t prior_oper[DEPTH];
  int prior_list_len;
  longint unsigned prior_base;
  longint unsigned prior_cycle_time;

  // Pending commit
  bit pending;
  entry_t pend[DEPTH];
  int pend_list_len;
  longint unsigned pend_base;
  longint unsigned pend_start;
  longint unsigned pend_cycle_time;
  longint unsigned commit_cycle;

  // Gate control and outputs
  bit gate_en;
  bit [7:0] admin_states = 8'hFF;
  bit [7:0] gate_states = 8'hFF;
  bit hold;
  int entry;
  bit oper_bank;
  bit copy_busy;
  longint unsigned copy_start;
  int unsigned hold_rises;

  // Time line, with the seconds unwrapped, and time jumps
  bit have_sample;
  bit [63:0] last_ptp;
  longint unsigned last_ns;
  int unsigned time_jumps;
  jump_t jumps[$];

  // A list stopped by a jump: its restart, RESTART and the late limits
  bit jumped;
  bit resume_triggered;
  longint unsigned jump_cycle;
  bit restart_wait;
  longint unsigned restart_time;
  bit restart_flag;
  longint unsigned restart_from;
  longint unsigned restart_known_from;
  longint unsigned restart_limit;
  bit restart_late;
  longint unsigned switch_known_from;
  longint unsigned switch_limit;
  bit switch_late;
  bit stopped;
  longint unsigned stopped_from;
  longint unsigned catch_up_until;

  // Cycles whose outputs the specification leaves open
  longint unsigned loose_until;
  longint unsigned forced_from;
  bit forced;

  longint unsigned cycle;
  event_t queue[$];
  applied_t applied[$];
  int unsigned events_dropped;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (admin[i]) admin_written[i] = 0;
    admin_base = 0;
    admin_cycle_time = 1_000_000;
    admin_list_len = 1;
    running = 0;
    prior_running = 0;
    oper_list_len = 0;
    oper_base = 0;
    oper_cycle_time = 0;
    pending = 0;
    gate_en = 0;
    admin_states = 8'hFF;
    gate_states = 8'hFF;
    hold = 0;
    entry = 0;
    oper_bank = 0;
    copy_busy = 0;
    hold_rises = 0;
    have_sample = 0;
    time_jumps = 0;
    jumped = 0;
    resume_triggered = 0;
    restart_wait = 0;
    restart_flag = 0;
    restart_known_from = 0;
    restart_late = 0;
    switch_known_from = 0;
    switch_late = 0;
    stopped = 0;
    catch_up_until = 0;
    loose_until = 0;
    forced = 1;
    forced_from = 0;
    queue.delete();
    applied.delete();
    jumps.delete();
  endfunction

  // Time helpers
  static function longint unsigned to_ns(bit [63:0] ptp);
    return longint'(ptp[63:32]) * NS_PER_SEC + longint'(ptp[31:0]);
  endfunction

  static function bit [63:0] to_ptp(longint unsigned ns);
    bit [31:0] seconds = 32'(ns / NS_PER_SEC);
    bit [31:0] nanoseconds = 32'(ns % NS_PER_SEC);
    return {seconds, nanoseconds};
  endfunction

  static function string show(longint unsigned ns);
    return $sformatf("{%0d s, %0d ns}", ns / NS_PER_SEC, ns % NS_PER_SEC);
  endfunction

  // Step from sample a to sample b in ns, with the seconds taken modulo 2^32
  static function longint step_of(bit [63:0] a, bit [63:0] b);
    int seconds = int'(b[63:32] - a[63:32]);
    return longint'(seconds) * longint'(NS_PER_SEC) + longint'(b[31:0]) - longint'(a[31:0]);
  endfunction

  // Switch time for a commit seen at now
  static function longint unsigned start_time(longint unsigned base, longint unsigned cycle_time,
                                              longint unsigned now);
    longint unsigned margin = now + COMMIT_MARGIN;
    longint unsigned count;
    if (base > margin) return base;
    count = (margin - base) / cycle_time + 1;
    return base + count * cycle_time;
  endfunction

  // Restart time after a jump to now: base + N x cycle time for any integer N
  static function longint unsigned restart_start(longint unsigned base, longint unsigned cycle_time,
                                                 longint unsigned now);
    longint unsigned margin = now + COMMIT_MARGIN;
    if (base <= margin) return start_time(base, cycle_time, now);
    return base - (base - margin - 1) / cycle_time * cycle_time;
  endfunction

  // Admin writes, after the testbench has seen them accepted
  function void write_entry(int index, bit [1:0] op, bit [7:0] states, int unsigned interval);
    admin[index].op = op;
    admin[index].states = states;
    admin[index].interval = interval;
    admin_written[index] = 1;
  endfunction

  function void write_word0(int index, bit [31:0] value);
    admin[index].op = value[9:8];
    admin[index].states = value[7:0];
  endfunction

  function void write_word1(int index, bit [31:0] value);
    admin[index].interval = value;
  endfunction

  function void write_base(longint unsigned base_ns);
    admin_base = base_ns;
  endfunction

  function void write_cycle_time(int unsigned value);
    admin_cycle_time = value;
  endfunction

  function void write_list_len(int value);
    admin_list_len = value;
  endfunction

  // A commit completing at edge w; now is ptp_time sampled at edge w + 1
  function longint unsigned commit(longint unsigned w, longint unsigned now);
    pend = admin;
    pend_list_len = admin_list_len;
    pend_cycle_time = admin_cycle_time;
    pend_base = admin_base;
    pend_start = start_time(admin_base, admin_cycle_time, now);
    pending = 1;
    commit_cycle = w;
    switch_late = 0;
    return pend_start;
  endfunction

  function bit commit_allowed();
    return gate_en && !pending && !copy_busy;
  endfunction

  function void clear_counters();
    hold_rises = 0;
    time_jumps = 0;
  endfunction

  // GATE_CTRL write completing at edge w
  function void write_gate_ctrl(longint unsigned w, bit enable, bit [7:0] states);
    gate_en = enable;
    admin_states = states;
    if (!enable) begin
      pending = 0;
      running = 0;
      restart_wait = 0;
      restart_flag = 0;
      jumped = 0;
      resume_triggered = 0;
      restart_late = 0;
      switch_late = 0;
      queue.delete();
      forced = 1;
    end
    if (forced || jumped) begin
      if (forced) forced_from = w + EVENT_LATENCY;
      if (w + EVENT_LATENCY - 1 > loose_until) loose_until = w + EVENT_LATENCY - 1;
    end
  endfunction

  // Offset of entry i from its list cycle start
  function longint unsigned offset_of(int index);
    longint unsigned sum = 0;
    for (int i = 0; i < index; i++) sum += oper[i].interval;
    return sum;
  endfunction

  // Next event of the operating list after entry next_index - 1
  function void advance();
    if (next_index < oper_list_len && offset_of(next_index) < oper_cycle_time) begin
      next_time = list_cycle_start + offset_of(next_index);
    end else begin
      list_cycle_start += oper_cycle_time;
      next_index = 0;
      next_time  = list_cycle_start;
    end
  endfunction

  function void push_event(longint unsigned time_ns, bit is_switch, bit is_restart, int index,
                           entry_t value);
    event_t item;
    item.ready_cycle = cycle + EVENT_LATENCY;
    item.time_ns = time_ns;
    item.is_switch = is_switch;
    item.is_restart = is_restart;
    item.index = index;
    item.op = value.op;
    item.states = value.states;
    queue.push_back(item);
  endfunction

  // A switch in the queue that would appear in cycle n + 3 or later does not
  // take effect: the old list comes back, stopped, and the commit stays pending
  function bit undo_late_switch(longint unsigned n);
    longint unsigned apply = n - 1;
    foreach (queue[i]) begin
      apply = queue[i].ready_cycle > apply + 1 ? queue[i].ready_cycle : apply + 1;
      if (queue[i].is_switch && apply >= n + EVENT_LATENCY) begin
        while (queue.size() > i) void'(queue.pop_back());
        oper = prior_oper;
        oper_list_len = prior_list_len;
        oper_cycle_time = prior_cycle_time;
        oper_base = prior_base;
        running = prior_running;
        pending = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // A time jump in cycle n to now
  function void time_jump(longint unsigned n, longint unsigned now, longint unsigned previous);
    jump_t record;
    bit waiting = jumped && !resume_triggered;
    bit had_list;
    time_jumps++;
    record.cycle = n;
    record.now_ns = now;
    record.before_ns = previous;
    record.start_ns = 0;
    record.switch_ns = 0;
    record.switch_undone = undo_late_switch(n);
    had_list = running || jumped;
    record.restarts = had_list;
    record.recomputes = pending;

    // A pending commit takes a new switch time by the commit rule. Times
    // passed before they are known take effect once both are known.
    if (pending) begin
      pend_start = start_time(pend_base, pend_cycle_time, now);
      switch_known_from = n + RESTART_CYCLES + SWITCH_CYCLES;
      switch_limit = n + BOTH_LIMIT;
      switch_late = 0;
      record.switch_ns = pend_start;
    end

    // An operating list stops and restarts at S; its events from cycle n on never take effect
    if (had_list) begin
      restart_time = restart_start(oper_base, oper_cycle_time, now);
      restart_wait = 1;
      restart_known_from = pending ? switch_known_from : n + RESTART_CYCLES;
      restart_limit = pending ? switch_limit : n + RESTART_LIMIT;
      restart_late = 0;
      record.start_ns = restart_time;
      running = 0;
      stopped = 1;
      stopped_from = n + EVENT_LATENCY;
      jump_cycle = n;
      resume_triggered = 0;
      if (!waiting) restart_from = n + EVENT_LATENCY;
      jumped = 1;
      restart_flag = 1;
    end
    jumps.push_back(record);
  endfunction

  // One clock cycle n with the ptp_time sampled at edge n; returns with the outputs of cycle n
  function void step(longint unsigned n, bit [63:0] ptp);
    longint difference = step_of(last_ptp, ptp);
    longint unsigned previous = last_ns;
    longint unsigned now = have_sample ? longint'(last_ns) + difference : to_ns(ptp);
    bit small_forward = 0;
    bit restart_known;
    bit switch_known;
    int pushed = 0;
    int guard = 0;
    cycle = n;

    // Step of this cycle against the sample of the cycle before
    if (have_sample && gate_en) begin
      if (difference > longint'(SMALL_STEP) || difference < -longint'(SMALL_STEP))
        time_jump(n, now, previous);
      else if (difference > longint'(QUIET_STEP)) small_forward = 1;
    end
    have_sample = 1;
    last_ptp = ptp;
    last_ns = now;

    // A restart or switch time passed before it is known takes effect once
    // known: by cycle j + 99 alone, or with a commit pending the earlier one
    // by j + 190 and the later one after the events between them
    restart_known = n >= restart_known_from;
    switch_known = n >= switch_known_from;
    if (restart_wait && restart_time <= now && !restart_known) restart_late = 1;
    if (pending && pend_start <= now && !switch_known) switch_late = 1;
    if (restart_late && restart_limit > loose_until) loose_until = restart_limit;
    if (switch_late && switch_limit > loose_until) loose_until = switch_limit;

    // Events whose time has come, in time order
    while (guard < 100_000) begin
      bit take_switch = pending && pend_start <= now && switch_known
          && (!running || pend_start <= next_time) && (!restart_wait || pend_start <= restart_time);
      bit take_restart = restart_wait && restart_time <= now && restart_known;
      if (take_switch) begin
        prior_running = running || jumped;
        prior_oper = oper;
        prior_list_len = oper_list_len;
        prior_cycle_time = oper_cycle_time;
        prior_base = oper_base;
        oper = pend;
        oper_list_len = pend_list_len;
        oper_cycle_time = pend_cycle_time;
        oper_base = pend_start;
        list_cycle_start = pend_start;
        running = 1;
        pending = 0;
        restart_wait = 0;
        if (jumped) resume_triggered = 1;
        push_event(pend_start, 1, 0, 0, oper[0]);
        next_index = 1;
        advance();
      end else if (take_restart) begin
        oper_base = restart_time;
        list_cycle_start = restart_time;
        running = 1;
        restart_wait = 0;
        resume_triggered = 1;
        push_event(restart_time, 0, 1, 0, oper[0]);
        next_index = 1;
        advance();
      end else if (running && next_time <= now) begin
        push_event(next_time, 0, 0, next_index, oper[next_index]);
        next_index++;
        advance();
      end else break;
      guard++;
      pushed++;
    end

    // A late restart or switch may bring passed events of its list with it
    if (pushed > 0 && (restart_late || switch_late)) begin
      longint unsigned limit = restart_late ? restart_limit : switch_limit;
      limit += CATCH_UP_CYCLES * pushed;
      if (limit > loose_until) loose_until = limit;
      if (!restart_wait) restart_late = 0;
      if (!pending) switch_late = 0;
    end

    // Events passed by a small step forward catch up at one per 20 cycles or faster
    if (pushed > 0 && (small_forward || n <= catch_up_until)) begin
      if (catch_up_until < n) catch_up_until = n;
      catch_up_until += CATCH_UP_CYCLES * pushed + EVENT_LATENCY + 4;
      if (catch_up_until > loose_until) loose_until = catch_up_until;
    end

    // Events of the stopped list still in the queue at cycle j + 3 are dropped
    if (stopped && n >= stopped_from) begin
      while (queue.size() > 0 && queue[0].ready_cycle - EVENT_LATENCY < jump_cycle) begin
        void'(queue.pop_front());
        events_dropped++;
      end
      stopped = 0;
    end

    // One event reaches the outputs per cycle
    if (queue.size() > 0 && queue[0].ready_cycle <= n) begin
      event_t item = queue.pop_front();
      applied_t record;
      longint unsigned trigger = item.ready_cycle - EVENT_LATENCY;
      bit old_hold = hold;
      gate_states = item.states;

      // A switch or restart clears hold, and only Set-And-Hold-MAC sets it again
      if (item.is_switch || item.is_restart) hold = item.op == 2'd1;
      else if (item.op == 2'd1) hold = 1;
      else if (item.op == 2'd2) hold = 0;
      entry = item.index;
      if (item.is_switch) begin
        oper_bank = !oper_bank;
        copy_busy = 1;
        copy_start = n;
        forced = 0;
      end
      if ((item.is_switch || item.is_restart) && (!jumped || trigger >= jump_cycle)) begin
        jumped = 0;
        resume_triggered = 0;
        restart_flag = 0;
      end
      if (hold && !old_hold) hold_rises++;
      record.time_ns = item.time_ns;
      record.trigger_cycle = trigger;
      record.apply_cycle = n;
      record.is_switch = item.is_switch;
      record.is_restart = item.is_restart;
      record.index = item.index;
      record.states = item.states;
      record.hold = hold;
      applied.push_back(record);
    end

    if (copy_busy && n >= copy_start + COPY_CYCLES) copy_busy = 0;

    // Gate disabled, enabled with nothing switched yet, or stopped by a jump
    if (forced && n >= forced_from || jumped && n >= restart_from) begin
      gate_states = admin_states;
      hold = 0;
    end
  endfunction

  // Outputs of the current cycle are exact unless a GATE_CTRL write or a catch-up leaves them open
  function bit exact();
    return cycle > loose_until;
  endfunction

  // Outputs held at ADMIN_GATE_STATES with hold low: gate disabled or stopped by a jump
  function bit outputs_forced();
    return forced && cycle >= forced_from || jumped && cycle >= restart_from;
  endfunction

  // STATUS.ENTRY describes the operating list, which a jump stops without changing it
  function bit entry_defined();
    return !(forced && cycle >= forced_from);
  endfunction

  // STATUS.RESTART, and whether the specification fixes it in this cycle
  function bit restart_status();
    return restart_flag && cycle >= restart_from;
  endfunction

  function bit restart_known();
    return !(restart_flag && cycle < restart_from);
  endfunction

  // COPY_BUSY may still be 1 for up to 64 cycles after the switch
  function bit copy_settled();
    return !copy_busy;
  endfunction

  function entry_t oper_entry(int index);
    return oper[index];
  endfunction

endclass
