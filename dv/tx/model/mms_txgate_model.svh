// Gate schedule reference model of the transmit block, stepped once per clock cycle
class mms_txgate_model;

  localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;
  localparam longint unsigned COMMIT_MARGIN = 64'd2_000;
  localparam int EVENT_LATENCY = 3;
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
    int index;
    bit [7:0] states;
    bit hold;
  } applied_t;

  // Admin configuration
  entry_t admin[DEPTH];
  bit admin_written[DEPTH];
  longint unsigned admin_base;
  int unsigned admin_cycle_time = 1_000_000;
  int admin_list_len = 1;

  // Operating configuration
  bit running;
  entry_t oper[DEPTH];
  int oper_list_len;
  longint unsigned oper_base;
  longint unsigned oper_cycle_time;
  longint unsigned list_cycle_start;
  int next_index;
  longint unsigned next_time;

  // Pending commit
  bit pending;
  entry_t pend[DEPTH];
  int pend_list_len;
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
    loose_until = 0;
    forced = 1;
    forced_from = 0;
    queue.delete();
    applied.delete();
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

  // Switch time for a commit seen at now
  static function longint unsigned start_time(longint unsigned base, longint unsigned cycle_time,
                                              longint unsigned now);
    longint unsigned margin = now + COMMIT_MARGIN;
    longint unsigned count;
    if (base > margin) return base;
    count = (margin - base) / cycle_time + 1;
    return base + count * cycle_time;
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
    pend_start = start_time(admin_base, admin_cycle_time, now);
    pending = 1;
    commit_cycle = w;
    return pend_start;
  endfunction

  function bit commit_allowed();
    return gate_en && !pending && !copy_busy;
  endfunction

  // GATE_CTRL write completing at edge w
  function void write_gate_ctrl(longint unsigned w, bit enable, bit [7:0] states);
    gate_en = enable;
    admin_states = states;
    if (!enable) begin
      pending = 0;
      running = 0;
      queue.delete();
      forced = 1;
    end
    if (forced) begin
      forced_from = w + EVENT_LATENCY;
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

  function void push_event(longint unsigned time_ns, bit is_switch, int index, entry_t value);
    event_t item;
    item.ready_cycle = cycle + EVENT_LATENCY;
    item.time_ns = time_ns;
    item.is_switch = is_switch;
    item.index = index;
    item.op = value.op;
    item.states = value.states;
    queue.push_back(item);
  endfunction

  // One clock cycle n with the ptp_time sampled at edge n; returns with the outputs of cycle n
  function void step(longint unsigned n, bit [63:0] ptp);
    longint unsigned now = to_ns(ptp);
    int guard = 0;
    cycle = n;

    // Events whose time has come, in time order
    while (guard < 100_000) begin
      bit take_switch = pending && pend_start <= now && (!running || pend_start <= next_time);
      if (take_switch) begin
        oper = pend;
        oper_list_len = pend_list_len;
        oper_cycle_time = pend_cycle_time;
        oper_base = pend_start;
        list_cycle_start = pend_start;
        running = 1;
        pending = 0;
        push_event(pend_start, 1, 0, oper[0]);
        next_index = 1;
        advance();
      end else if (running && next_time <= now) begin
        push_event(next_time, 0, next_index, oper[next_index]);
        next_index++;
        advance();
      end else break;
      guard++;
    end

    // One event reaches the outputs per cycle
    if (queue.size() > 0 && queue[0].ready_cycle <= n) begin
      event_t item = queue.pop_front();
      applied_t record;
      bit old_hold = hold;
      gate_states = item.states;
      if (item.op == 2'd1) hold = 1;
      else if (item.op == 2'd2) hold = 0;
      entry = item.index;
      if (item.is_switch) begin
        oper_bank = !oper_bank;
        copy_busy = 1;
        copy_start = n;
        forced = 0;
      end
      if (hold && !old_hold) hold_rises++;
      record.time_ns = item.time_ns;
      record.trigger_cycle = item.ready_cycle - EVENT_LATENCY;
      record.apply_cycle = n;
      record.is_switch = item.is_switch;
      record.index = item.index;
      record.states = item.states;
      record.hold = hold;
      applied.push_back(record);
    end

    if (copy_busy && n >= copy_start + COPY_CYCLES) copy_busy = 0;

    // Gate disabled, or enabled with nothing switched yet
    if (forced && n >= forced_from) begin
      gate_states = admin_states;
      hold = 0;
    end
  endfunction

  // The outputs of the current cycle are exact unless a GATE_CTRL write leaves them open
  function bit exact();
    return cycle > loose_until;
  endfunction

  // COPY_BUSY may still be 1 for up to 64 cycles after the switch
  function bit copy_settled();
    return !copy_busy;
  endfunction

  function entry_t oper_entry(int index);
    return oper[index];
  endfunction

endclass
