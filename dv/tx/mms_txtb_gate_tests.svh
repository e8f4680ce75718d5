// Gate schedule, register and reset tests of the transmit testbench
`include "model/mms_txgate_model.svh"

// Gate model and its cycle count
mms_txgate_model gate_model = new();
longint unsigned gate_edges;
always @(posedge clk) gate_edges <= gate_edges + 1;

int gate_passed;
int gate_failed;

function automatic void gate_check(bit condition, string what);
  if (condition) gate_passed++;
  else begin
    gate_failed++;
    $display("%0d FAIL %s", gate_edges, what);
  end
endfunction

function automatic void gate_figure(string name, longint value, string target, bit met);
  $display("figure: %s = %0d (target %s)", name, value, target);
  gate_check(met, $sformatf("figure %s = %0d misses its target %s", name, value, target));
endfunction

// Seeded generator of its own, so that the gate stimulus does not shift other draws
longint unsigned gate_rng = 64'h2545_F491_4F6C_DD1D;

function automatic int unsigned gate_rnd();
  gate_rng ^= gate_rng << 13;
  gate_rng ^= gate_rng >> 7;
  gate_rng ^= gate_rng << 17;
  return gate_rng[63:32];
endfunction

function automatic longint gate_range(longint lo, longint hi);
  if (hi <= lo) return lo;
  return lo + longint'({gate_rnd(), gate_rnd()} % (hi - lo + 1));
endfunction

// ptp_time runs at 16 ns every 5 cycles, 3.2 ns a cycle, from origins the tests set
typedef struct {
  longint unsigned edge_index;
  longint unsigned ns;
} gate_origin_t;

bit gate_drives_time;
gate_origin_t gate_time_origins[$];

function automatic longint unsigned gate_time_at(longint unsigned n);
  for (int i = gate_time_origins.size() - 1; i >= 0; i--)
  if (gate_time_origins[i].edge_index <= n)
    return gate_time_origins[i].ns + (n - gate_time_origins[i].edge_index) * 16 / 5;
  if (gate_time_origins.size() > 0) return gate_time_origins[0].ns;
  return 0;
endfunction

// From edge n on, ptp_time counts on from ns; later origins are dropped
function automatic void gate_time_from(longint unsigned n, longint unsigned ns);
  gate_origin_t origin;
  while (gate_time_origins.size() > 0 && gate_time_origins[$].edge_index >= n)
  void'(gate_time_origins.pop_back());
  origin.edge_index = n;
  origin.ns = ns;
  gate_time_origins.push_back(origin);
  gate_drives_time = 1;
endfunction

// From the next edge on, ptp_time counts on from ns
function automatic void gate_set_time(longint unsigned ns);
  gate_time_from(gate_edges + 1, ns);
endfunction

function automatic longint unsigned gate_now();
  return gate_time_at(gate_edges + 1);
endfunction

always @(negedge clk)
  if (gate_drives_time)
    ptp_time = mms_txgate_model::to_ptp(gate_time_at(gate_edges + 1));

// First edge at or after from whose sampled time is at or past ns
function automatic longint unsigned gate_edge_of(longint unsigned ns, longint unsigned from);
  longint unsigned n = from;
  while (gate_time_at(n) < ns) n++;
  return n;
endfunction

// Per-cycle comparison of gate_states and the model state for the STATUS checks
bit gate_model_on;
int gate_state_errors;
longint unsigned gate_cycles_compared;
bit [15:0] gate_history[longint unsigned];

// gate_states on the pins, kept as the cycles in which it changed
typedef struct {
  longint unsigned cycle;
  bit [7:0] value;
} gate_pin_change_t;
gate_pin_change_t gate_pin_changes[$];

function automatic bit [7:0] gate_pin_at(longint unsigned n);
  for (int i = gate_pin_changes.size() - 1; i >= 0; i--)
  if (gate_pin_changes[i].cycle <= n) return gate_pin_changes[i].value;
  return 8'hFF;
endfunction

function automatic bit [15:0] gate_pack();
  return {
    3'd0,
    gate_model.restart_known(),
    gate_model.restart_status(),
    !gate_model.exact(),
    gate_model.copy_busy,
    gate_model.oper_bank,
    gate_model.pending,
    !gate_model.entry_defined(),
    5'(gate_model.entry),
    gate_model.hold
  };
endfunction

always @(negedge clk) begin
  if (gate_model_on && rst_n === 1'b1) begin
    longint unsigned n;
    n = gate_edges + 1;
    gate_model.step(n, mms_txgate_model::to_ptp(gate_time_at(n)));
    gate_history[n] = gate_pack();
    if (model != null && gate_model.applied.size() > 0 && gate_model.applied[$].apply_cycle == n
        && (gate_model.applied[$].is_switch || gate_model.applied[$].is_restart))
      model.list_start(gate_model.applied[$].hold);
    if (gate_pin_changes.size() == 0 || gate_pin_changes[$].value !== gate_states) begin
      gate_pin_change_t change;
      change.cycle = n;
      change.value = gate_states;
      gate_pin_changes.push_back(change);
    end
    if (gate_model.exact()) begin
      gate_cycles_compared++;
      if (gate_states !== gate_model.gate_states) begin
        gate_state_errors++;
        if (gate_state_errors <= 10)
          $display(
              "%0d gate_states 0x%02x, model 0x%02x (ptp %s, hold %0d, entry %0d)",
              n,
              gate_states,
              gate_model.gate_states,
              mms_txgate_model::show(
                  gate_time_at(n)
              ),
              gate_model.hold,
              gate_model.entry
          );
      end
    end
  end
end

// Accepted writes reach the model at the edge that completes them
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) gate_model.reset();
  else if (psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0) begin
    longint unsigned w;
    w = gate_edges + 1;
    case (paddr & 12'hFFC)
      TX_REG_GATE_CTRL: gate_model.write_gate_ctrl(w, pwdata[TX_GATE_EN], pwdata[15:8]);
      TX_REG_CMD: begin
        if (pwdata[TX_CMD_CNT_CLEAR]) gate_model.clear_counters();
        if (pwdata[TX_CMD_COMMIT]) void'(gate_model.commit(w, gate_time_at(w + 1)));
      end
      TX_REG_ADMIN_BASE_NS:
      gate_model.write_base(
          gate_model.admin_base / mms_txgate_model::NS_PER_SEC *
                              mms_txgate_model::NS_PER_SEC + pwdata);
      TX_REG_ADMIN_BASE_SEC:
      gate_model.write_base(
          longint'(pwdata) * mms_txgate_model::NS_PER_SEC +
                              gate_model.admin_base % mms_txgate_model::NS_PER_SEC);
      TX_REG_ADMIN_CYCLE_TIME: gate_model.write_cycle_time(pwdata);
      TX_REG_ADMIN_LIST_LEN: gate_model.write_list_len(int'(pwdata));
      default:
      if (paddr >= TX_REG_LIST_BASE) begin
        if (paddr[2]) gate_model.write_word1(int'((paddr - TX_REG_LIST_BASE) >> 3), pwdata);
        else gate_model.write_word0(int'((paddr - TX_REG_LIST_BASE) >> 3), pwdata);
      end
    endcase
  end
end

// ptp_time samples for the bench model's TIME_JUMPS
always @(posedge clk) if (model != null) model.time_sample(cycle, rst_n !== 1'b1, ptp_time);

// Edge of the last completed access, seen on the bus
longint unsigned gate_apb_edge;
always @(posedge clk) if (psel && penable && pready === 1'b1) gate_apb_edge = gate_edges + 1;

// Register access
longint unsigned gate_access_edge;

task automatic gate_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                           output bit error);
  u_apb.access(write, addr, wdata, rdata, error);
  gate_access_edge = gate_apb_edge;
endtask


task automatic gate_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
  bit [31:0] unused;
  bit error;
  gate_access(1, addr, data, unused, error);
  gate_check(error == expect_error, $sformatf(
             "write 0x%03x = 0x%08x: pslverr %0d, %0d expected", addr, data, error, expect_error));
endtask

task automatic gate_read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
  bit error;
  gate_access(0, addr, 0, data, error);
  gate_check(error == expect_error, $sformatf(
             "read 0x%03x: pslverr %0d, %0d expected", addr, error, expect_error));
endtask

task automatic gate_expect(bit [11:0] addr, bit [31:0] value, string what);
  bit [31:0] data;
  gate_read(addr, data);
  gate_check(data == value, $sformatf(
             "%s (0x%03x) reads 0x%08x, 0x%08x expected", what, addr, data, value));
endtask

// STATUS reads, checked against the model history afterwards
typedef struct {
  longint unsigned edge_index;
  bit [31:0] value;
} gate_status_t;
gate_status_t gate_status_reads[$];

task automatic gate_status(output bit [31:0] value);
  gate_status_t record;
  gate_read(TX_REG_STATUS, value);
  record.edge_index = gate_access_edge;
  record.value = value;
  gate_status_reads.push_back(record);
endtask

// Wait, reading STATUS back to back
task automatic gate_wait(longint unsigned cycles);
  longint unsigned end_edge = gate_edges + cycles;
  bit [31:0] value;
  while (gate_edges + 4 < end_edge) gate_status(value);
  while (gate_edges < end_edge) @(negedge clk);
endtask

task automatic gate_wait_until_edge(longint unsigned n);
  while (gate_edges < n) @(negedge clk);
endtask

// A STATUS field must match the model when the model held it over the cycles before the read
localparam int GATE_STATUS_WINDOW = 8;

function automatic void gate_check_status_reads();
  int checked = 0;
  int errors = 0;
  foreach (gate_status_reads[i]) begin
    longint unsigned c = gate_status_reads[i].edge_index;
    bit [31:0] value = gate_status_reads[i].value;
    bit [15:0] expected;
    bit steady = 1;
    bit differs;
    if (c < GATE_STATUS_WINDOW || !gate_history.exists(c)) continue;
    expected = gate_history[c];
    for (longint unsigned k = c - GATE_STATUS_WINDOW; k <= c; k++) begin
      bit [15:0] held = gate_history.exists(k) ? gate_history[k] : 16'h0400;
      if (held[8:0] != expected[8:0] || held[12:10] != {expected[12:11], 1'b0}) steady = 0;
    end
    if (!steady) continue;
    checked++;
    differs = value[TX_STATUS_HOLD] != expected[0] || value[TX_STATUS_PENDING] != expected[7]
          || value[TX_STATUS_OPER_BANK] != expected[8] || !expected[6] && value[13:9] != expected[5:1]
          || expected[12] && value[TX_STATUS_RESTART] != expected[11];
    if (differs) begin
      errors++;
      if (errors <= 5)
        $display(
            "STATUS 0x%08x at %0d: model HOLD %0d ENTRY %0d PENDING %0d OPER_BANK %0d RESTART %0d%s",
            value,
            c,
            expected[0],
            expected[5:1],
            expected[7],
            expected[8],
            expected[11],
            expected[12] ? "" : " (open)"
        );
    end
  end
  gate_check(errors == 0, $sformatf(
             "%0d of %0d steady STATUS reads differ from the model", errors, checked));
  $display("STATUS reads checked against the model: %0d of %0d", checked, gate_status_reads.size());
  gate_check(checked > 0, "some STATUS reads fell in steady stretches");
endfunction

// Configuration writes
task automatic gate_write_entry(int index, bit [1:0] op, bit [7:0] states, int unsigned interval,
                                bit expect_error = 0);
  gate_write(TX_REG_LIST_BASE + 12'(8 * index), {22'd0, op, states}, expect_error);
  gate_write(TX_REG_LIST_BASE + 12'(8 * index + 4), interval, expect_error);
endtask

task automatic gate_write_base(longint unsigned base, bit expect_error = 0);
  gate_write(TX_REG_ADMIN_BASE_SEC, 32'(base / mms_txgate_model::NS_PER_SEC), expect_error);
  gate_write(TX_REG_ADMIN_BASE_NS, 32'(base % mms_txgate_model::NS_PER_SEC), expect_error);
endtask

task automatic gate_write_config(longint unsigned base, int unsigned cycle_time, int length);
  gate_write_base(base);
  gate_write(TX_REG_ADMIN_CYCLE_TIME, cycle_time);
  gate_write(TX_REG_ADMIN_LIST_LEN, length);
endtask

// A random list of length entries, with every one of the 32 entries defined
task automatic gate_write_random_list(int length, int unsigned interval_min,
                                      int unsigned interval_max);
  for (int i = 0; i < mms_txgate_model::DEPTH; i++)
    gate_write_entry(i, 2'(gate_range(0, 2)), 8'(gate_rnd()), 32'(gate_range(
                     interval_min, interval_max)));
endtask

task automatic gate_enable(bit [7:0] admin_states);
  gate_write(TX_REG_GATE_CTRL, {16'd0, admin_states, 7'd0, 1'b1});
endtask

// Commit; returns the switch time the model predicts, or 0 when refused
task automatic gate_commit(output longint unsigned start, input bit expect_error = 0);
  gate_write(TX_REG_CMD, 32'h2, expect_error);
  start = expect_error ? 0 : gate_model.pend_start;
endtask

// Waits until the switch the model predicts has reached the outputs
// Commit completing at edge w: the setup phase goes out in the cycle before
task automatic gate_commit_at(longint unsigned w, output longint unsigned start);
  gate_wait_until_edge(w - 3);
  gate_commit(start);
endtask

task automatic gate_wait_switch(longint unsigned start);
  longint unsigned trigger = gate_edge_of(start, gate_edges);
  gate_wait(trigger + 3 - gate_edges + 1);
endtask

// Enable the gate and start the comparison once the write has settled. The
// timing of GATE_CTRL writes is checked by the gate disable test alone, so
// that one fault there does not fail every gate test.
task automatic gate_enable_settled(bit [7:0] admin_states);
  gate_enable(admin_states);
  repeat (8) @(negedge clk);
  gate_start_model();
endtask

task automatic gate_start_model();
  gate_model_on = 1;
endtask

task automatic gate_finish_model();
  gate_check(gate_state_errors == 0, $sformatf(
             "gate_states differs from the model in %0d of %0d cycles",
             gate_state_errors,
             gate_cycles_compared
             ));
  gate_check(gate_cycles_compared > 0, "gate_states compared in some cycles");
  gate_check_status_reads();
endtask

task automatic gate_expect_counter(int index, bit [31:0] value, string what);
  gate_expect(TX_REG_CNT_BASE + 12'(4 * index), value, what);
endtask

// Gate event figure: cycles from the first cycle at or past each event time to its outputs
task automatic gate_event_latency();
  int lowest = 1_000_000;
  int highest = -1;
  foreach (gate_model.applied[i]) begin
    int latency = int'(gate_model.applied[i].apply_cycle - gate_model.applied[i].trigger_cycle);
    bit close = i > 0 && gate_model.applied[i].trigger_cycle < gate_model.applied[i-1].apply_cycle;
    if (close) continue;
    if (latency < lowest) lowest = latency;
    if (latency > highest) highest = latency;
  end
  $display("gate events reached the outputs: %0d", gate_model.applied.size());
  gate_check(gate_model.applied.size() > 0, "some gate events took effect");
  if (highest >= 0) begin
    gate_figure("gate_event_latency_min", lowest, "3 cycles", lowest == 3);
    gate_figure("gate_event_latency_max", highest, "3 cycles", highest == 3);
  end
endtask

// Tests

// Several random lists over many list cycles, with commits that cut running cycles
task automatic gate_test_events();
  longint unsigned start;
  gate_set_time(longint'(gate_rnd()) * mms_txgate_model::NS_PER_SEC + gate_range(0, 999_999_999));
  gate_enable_settled(8'(gate_rnd()));
  for (int round = 0; round < 6; round++) begin
    int length = int'(gate_range(1, round == 5 ? 32 : 8));
    int unsigned cycle_time;
    longint unsigned base;
    gate_write_random_list(length, 64, 700);
    case (round % 3)
      0: cycle_time = 32'(gate_range(64 * length, 600 * length));
      1: cycle_time = 32'(gate_range(64, 1_000));
      default: cycle_time = 32'(gate_range(1_000, 6_000));
    endcase
    base = chance_gate(50) ? gate_now() - gate_range(0, 1_000_000_000) :
        gate_now() + gate_range(2_500, 20_000);
    gate_write_config(base, cycle_time, length);
    gate_commit(start);
    $display("round %0d: %0d entries, cycle time %0d ns, switch at %s", round, length, cycle_time,
             mms_txgate_model::show(start));
    gate_wait_switch(start);
    gate_wait(gate_range(2_000, 8_000));
  end
  gate_wait(2_000);
  gate_finish_model();
  gate_event_latency();
  gate_expect_counter(4, gate_model.hold_rises, "HOLD counts every rise of hold");
endtask

function automatic bit chance_gate(int percent);
  return gate_rnd() % 100 < percent;
endfunction

// Switch time for base times in the past, at the margin and in the future
task automatic gate_test_commits();
  longint unsigned start;
  gate_set_time(64'd1_000_000_000 * 64'd1_234_567 + 64'd999_990_000);
  gate_enable_settled(8'hA5);
  gate_write_random_list(4, 64, 300);
  for (int kind = 0; kind < 6; kind++) begin
    longint unsigned w;
    longint unsigned now;
    longint unsigned base;
    longint unsigned expected;
    int unsigned cycle_time = kind == 0 ? 999_999_937 : 1_000 + 7 * kind;
    string what;

    // The commit completes at edge w, and now is the time sampled at w + 1
    gate_write(TX_REG_ADMIN_CYCLE_TIME, cycle_time);
    gate_write(TX_REG_ADMIN_LIST_LEN, 4);
    w = gate_edges + 40;

    // Before any list runs, time is set so that the far-past switch comes 10 us after the margin
    if (kind == 0) begin
      longint unsigned target = 64'd5 + 64'd1_234_567 * cycle_time - 64'd2_000 - 64'd10_000;
      gate_set_time(target - (w + 1 - (gate_edges + 1)) * 16 / 5);
    end
    now = gate_time_at(w + 1);
    case (kind)
      0: begin
        what = "base far in the past";
        base = 64'd5;
        expected = base + ((now + 2_000 - base) / cycle_time + 1) * cycle_time;
      end
      1: begin
        what = "base just behind now";
        base = now - 1;
        expected = base + 2 * cycle_time;
      end
      2: begin
        what = "base exactly now plus the margin";
        base = now + 2_000;
        expected = base + cycle_time;
      end
      3: begin
        what = "base one ns past now plus the margin";
        base = now + 2_001;
        expected = base;
      end
      4: begin
        what = "base in the future";
        base = now + 40_000;
        expected = base;
      end
      default: begin
        what = "base one cycle time behind the margin";
        base = now + 2_000 - cycle_time;
        expected = base + 2 * cycle_time;
      end
    endcase
    gate_write_base(base);
    gate_commit_at(w, start);
    gate_check(gate_access_edge == w, $sformatf(
               "%s: commit completed at edge %0d, %0d planned", what, gate_access_edge, w));
    gate_check(start == expected, $sformatf(
               "%s: model switch time %s, %s by hand",
               what,
               mms_txgate_model::show(
                   start
               ),
               mms_txgate_model::show(
                   expected
               )
               ));
    $display("%s: now %s, base %s, switch %s", what, mms_txgate_model::show(now),
             mms_txgate_model::show(base), mms_txgate_model::show(start));
    gate_check_switch(start, what);
  end
  gate_finish_model();
endtask

// A pending commit switches when the model says and the OPER registers show it
task automatic gate_check_switch(longint unsigned start, string what);
  bit [31:0] value;
  longint unsigned trigger = gate_edge_of(start, gate_edges);
  gate_status(value);
  gate_check(value[TX_STATUS_PENDING], $sformatf("%s: PENDING after the commit", what));
  gate_wait(trigger + 3 - gate_edges + 1);
  gate_check(gate_model.applied.size() > 0 && gate_model.applied[$].is_switch, $sformatf(
             "%s: the switch reached the outputs", what));
  gate_status(value);
  gate_check(!value[TX_STATUS_PENDING], $sformatf("%s: PENDING clear after the switch", what));
  gate_expect(TX_REG_OPER_BASE_SEC, 32'(start / mms_txgate_model::NS_PER_SEC), $sformatf(
              "%s: OPER_BASE_SEC", what));
  gate_expect(TX_REG_OPER_BASE_NS, 32'(start % mms_txgate_model::NS_PER_SEC), $sformatf(
              "%s: OPER_BASE_NS", what));
  gate_expect(TX_REG_OPER_CYCLE_TIME, 32'(gate_model.oper_cycle_time), $sformatf(
              "%s: OPER_CYCLE_TIME", what));
  gate_expect(TX_REG_OPER_LIST_LEN, gate_model.oper_list_len, $sformatf("%s: OPER_LIST_LEN", what));
  gate_wait(80);
endtask

// Base 0 and a cycle time of 250,000 ns committed at 1.7 x 10^9 s
task automatic gate_test_epoch();
  longint unsigned start;
  longint unsigned w;
  longint unsigned now = 64'd1_700_000_000 * mms_txgate_model::NS_PER_SEC + 64'd123_456_789;
  longint unsigned expected = 64'd1_700_000_000 * mms_txgate_model::NS_PER_SEC + 64'd123_500_000;
  gate_set_time(now - 640);
  gate_enable_settled(8'h3C);
  gate_write_entry(0, 2'd1, 8'h01, 100_000);
  gate_write_entry(1, 2'd2, 8'hFE, 100_000);
  gate_write_config(0, 250_000, 2);

  // Commit so that the time sampled after it is the example's now
  w = gate_edge_of(now, gate_edges) - 1;
  gate_check(gate_time_at(w + 1) == now, "the example's now falls on an edge");
  gate_commit_at(w, start);
  gate_check(gate_access_edge == w, "commit completed at the planned edge");
  gate_check(start == expected, $sformatf(
             "model switch time %s, %s in the example",
             mms_txgate_model::show(
                 start
             ),
             mms_txgate_model::show(
                 expected
             )
             ));
  gate_check_switch(start, "epoch-aligned commit");
  gate_wait(2 * 250_000 * 5 / 16);

  // A base exactly at now plus the margin, then one in the past whose
  // nanoseconds exceed those of now, so that the difference borrows a second
  for (int kind = 0; kind < 2; kind++) begin
    longint unsigned base;
    string what;
    w   = gate_edges + 40;
    now = gate_time_at(w + 1);
    if (kind == 0) begin
      what = "base exactly now plus the margin";
      base = now + 2_000;
      expected = base + 250_000;
    end else begin
      what = "base in the past with its own nanoseconds";
      base = (now / mms_txgate_model::NS_PER_SEC - 2) * mms_txgate_model::NS_PER_SEC +
          64'd999_876_543;
      expected = base + ((now + 2_000 - base) / 250_000 + 1) * 250_000;
    end
    gate_check(base % mms_txgate_model::NS_PER_SEC != 0, $sformatf(
               "%s: base nanoseconds are not 0", what));
    gate_write_base(base);
    gate_commit_at(w, start);
    gate_check(gate_access_edge == w, $sformatf("%s: commit completed at the planned edge", what));
    gate_check(start == expected, $sformatf(
               "%s: model switch time %s, %s by hand",
               what,
               mms_txgate_model::show(
                   start
               ),
               mms_txgate_model::show(
                   expected
               )
               ));
    gate_check_switch(start, what);
    gate_wait(250_000 * 5 / 16);
  end
  gate_finish_model();
  gate_event_latency();
endtask

// Admin list copy-back and admin access while the copy runs
task automatic gate_test_copyback();
  longint unsigned start;
  longint unsigned trigger;
  bit [31:0] value;
  bit [31:0] words[64];
  gate_set_time(64'd1_000_000_000 * 64'd77 + gate_range(0, 999_000_000));
  gate_enable_settled(8'h0F);
  gate_write_random_list(5, 100, 400);
  gate_write_config(gate_now() + 5_000, 1_700, 5);
  for (int i = 0; i < 64; i++) gate_read(TX_REG_LIST_BASE + 12'(4 * i), words[i]);
  gate_commit(start);

  // While pending: list reads allowed, admin writes refused
  gate_read(TX_REG_LIST_BASE + 12'h8, value);
  gate_check(value == words[2], "list read while pending returns the entry");
  gate_write(TX_REG_LIST_BASE, 32'h0000_0155, 1);
  gate_write(TX_REG_ADMIN_LIST_LEN, 3, 1);
  gate_write(TX_REG_ADMIN_CYCLE_TIME, 5_000, 1);
  gate_write(TX_REG_ADMIN_BASE_NS, 7, 1);
  gate_write(TX_REG_ADMIN_BASE_SEC, 7, 1);

  // Accesses in the copy, right after the switch
  trigger = gate_edge_of(start, gate_edges);
  gate_wait_until_edge(trigger + 2);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_COPY_BUSY], $sformatf(
             "COPY_BUSY at edge %0d, the cycle after the switch", gate_access_edge));
  gate_write(TX_REG_LIST_BASE + 12'h10, 32'h0000_0001, 1);
  gate_write(TX_REG_LIST_BASE + 12'h14, 32'd500, 1);
  gate_write(TX_REG_ADMIN_BASE_NS, 9, 1);
  gate_write(TX_REG_ADMIN_BASE_SEC, 9, 1);
  gate_write(TX_REG_ADMIN_CYCLE_TIME, 900, 1);
  gate_write(TX_REG_ADMIN_LIST_LEN, 2, 1);
  gate_read(TX_REG_LIST_BASE + 12'h8, value, 1);
  gate_check(value == 0, "list read during the copy returns 0");
  gate_commit(start, 1);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_COPY_BUSY], $sformatf("still COPY_BUSY at edge %0d", gate_access_edge
             ));
  gate_check(value[TX_STATUS_CONFIG_ERR], "CONFIG_ERR after the refused commit");
  gate_expect_counter(13, 1, "COMMIT_REFUSED after a commit during the copy");

  // The copy ends within 64 cycles
  begin
    longint unsigned busy_edge = gate_access_edge;
    do begin
      gate_read(TX_REG_STATUS, value);
      if (value[TX_STATUS_COPY_BUSY]) busy_edge = gate_access_edge;
    end while (value[TX_STATUS_COPY_BUSY] && gate_edges < trigger + 400);
    gate_figure("copy_busy_after_switch", longint'(busy_edge) - longint'(trigger + 3),
                "64 cycles at most", busy_edge < trigger + 3 + 64);
  end

  // Read-back equals what was committed, none of the refused writes landed
  for (int i = 0; i < 64; i++)
    gate_expect(TX_REG_LIST_BASE + 12'(4 * i), words[i], $sformatf(
                "admin list word %0d after the copy", i));
  gate_expect(TX_REG_ADMIN_LIST_LEN, 5, "ADMIN_LIST_LEN after the copy");
  gate_expect(TX_REG_ADMIN_CYCLE_TIME, 1_700, "ADMIN_CYCLE_TIME after the copy");
  gate_write(TX_REG_STATUS, 32'h80);

  // A new base time alone installs the same list again
  gate_write_base(gate_now() + 9_000);
  gate_commit(start);
  gate_check_switch(start, "new base time alone");
  for (int i = 0; i < 5; i++)
    gate_check(
        gate_model.oper[i].states == words[2*i][7:0] && gate_model.oper[i].interval == words[2*i+1],
        $sformatf("operating entry %0d is the committed one", i));
  gate_wait(3_000);

  // A read-modify-write of one entry keeps the others
  gate_read(TX_REG_LIST_BASE + 12'h18, value);
  gate_write(TX_REG_LIST_BASE + 12'h18, {value[31:10], 2'd2, 8'h77});
  gate_write_base(gate_now() + 6_000);
  gate_commit(start);
  gate_check_switch(start, "one entry changed");
  gate_wait(3_000);
  gate_finish_model();
endtask

// Events close together: an entry cut short by the cycle end, a switch just after an old event
task automatic gate_test_close_events();
  longint unsigned start;
  gate_set_time(64'd1_000_000_000 * 64'd4_000 + gate_range(0, 999_000_000));
  gate_enable_settled(8'h00);

  // 936 ns and 200 ns in 1,000 ns: the second entry is cut to 64 ns
  gate_write_entry(0, 2'd1, 8'h11, 936);
  gate_write_entry(1, 2'd2, 8'h22, 200);
  gate_write_config(gate_now() + 4_000, 1_000, 2);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(3_000);

  // 990 ns and 100 ns: the second entry is cut to 10 ns, shorter than a clock cycle apart in places
  gate_write_entry(0, 2'd2, 8'h33, 990);
  gate_write_entry(1, 2'd1, 8'h44, 100);
  gate_write_entry(2, 2'd0, 8'h55, 100);
  gate_write_config(gate_now() + 4_000, 1_000, 3);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(3_000);

  // Switch one clock cycle after an event of the old list, then in the same cycle
  for (int gap = 1; gap >= 0; gap--) begin
    longint unsigned event_time;
    longint unsigned event_edge;
    longint unsigned switch_time;
    int cycles_ahead = 5;
    do begin
      event_time = gate_model.list_cycle_start + cycles_ahead * gate_model.oper_cycle_time;
      event_edge = gate_edge_of(event_time, gate_edges);
      cycles_ahead++;
    end while (!gap && gate_time_at(
        event_edge
    ) == event_time && cycles_ahead < 40);
    switch_time = gap ? gate_time_at(event_edge + 1) : event_time + 1;
    $display("old event at %s (edge %0d), switch at %s", mms_txgate_model::show(event_time),
             event_edge, mms_txgate_model::show(switch_time));
    gate_write_entry(0, 2'd1, 8'h66 + 8'(gap), 500);
    gate_write_entry(1, 2'd2, 8'h77 + 8'(gap), 300);
    gate_write_config(switch_time, 803, 2);
    gate_commit(start);
    gate_check(start == switch_time, "the switch time is the future base");
    gate_check(gate_edge_of(switch_time, gate_edges) == event_edge + gap, $sformatf(
               "switch %0d cycles after the old event", gap));
    gate_wait_switch(start);
    gate_check(
        gate_model.applied.size() >= 2 && !gate_model.applied[$-1].is_switch
                 && gate_model.applied[$-1].time_ns == event_time,
        "the old event came just before the switch");
    gate_wait(3_000);
  end
  gate_finish_model();
  gate_event_latency();
endtask

// Intervals, cycle times, base nanoseconds, list lengths and ops at and beyond their limits
task automatic gate_test_limits();
  bit [31:0] value;
  gate_write_entry(3, 2'd0, 8'h12, 1_000);
  gate_write(TX_REG_LIST_BASE + 12'h1C, 63, 1);
  gate_write(TX_REG_LIST_BASE + 12'h1C, 0, 1);
  gate_write(TX_REG_LIST_BASE + 12'h1C, 1_000_000_000, 1);
  gate_write(TX_REG_LIST_BASE + 12'h1C, 1_200_000_000, 1);
  gate_write(TX_REG_LIST_BASE + 12'h1C, 32'hFFFF_FFFF, 1);
  gate_expect(TX_REG_LIST_BASE + 12'h1C, 1_000, "interval after refused writes");
  gate_write(TX_REG_LIST_BASE + 12'h1C, 64);
  gate_expect(TX_REG_LIST_BASE + 12'h1C, 64, "interval at the minimum");
  gate_write(TX_REG_LIST_BASE + 12'h1C, 999_999_999);
  gate_expect(TX_REG_LIST_BASE + 12'h1C, 999_999_999, "interval at the maximum");
  gate_write(TX_REG_LIST_BASE + 12'h18, 32'h0000_0312, 1);
  gate_write(TX_REG_LIST_BASE + 12'h18, 32'h0000_0277);
  gate_expect(TX_REG_LIST_BASE + 12'h18, 32'h0000_0277, "word 0 with op 2");
  gate_expect(TX_REG_LIST_BASE + 12'h1C, 999_999_999, "word 1 kept by a word 0 write");

  gate_write(TX_REG_ADMIN_CYCLE_TIME, 63, 1);
  gate_write(TX_REG_ADMIN_CYCLE_TIME, 1_000_000_000, 1);
  gate_write(TX_REG_ADMIN_CYCLE_TIME, 32'h8000_0040, 1);
  gate_expect(TX_REG_ADMIN_CYCLE_TIME, 1_000_000, "cycle time after refused writes");
  gate_write(TX_REG_ADMIN_CYCLE_TIME, 64);
  gate_expect(TX_REG_ADMIN_CYCLE_TIME, 64, "cycle time at the minimum");
  gate_write(TX_REG_ADMIN_CYCLE_TIME, 999_999_999);
  gate_expect(TX_REG_ADMIN_CYCLE_TIME, 999_999_999, "cycle time at the maximum");

  gate_write(TX_REG_ADMIN_BASE_NS, 1_000_000_000, 1);
  gate_write(TX_REG_ADMIN_BASE_NS, 32'hC000_0000, 1);
  gate_write(TX_REG_ADMIN_BASE_NS, 999_999_999);
  gate_expect(TX_REG_ADMIN_BASE_NS, 999_999_999, "base nanoseconds at the maximum");
  gate_write(TX_REG_ADMIN_BASE_SEC, 32'hFFFF_FFFF);
  gate_expect(TX_REG_ADMIN_BASE_SEC, 32'hFFFF_FFFF, "base seconds, all 32 bits");

  gate_write(TX_REG_ADMIN_LIST_LEN, 0, 1);
  gate_write(TX_REG_ADMIN_LIST_LEN, 33, 1);
  gate_write(TX_REG_ADMIN_LIST_LEN, 32'h0000_0041, 1);
  gate_expect(TX_REG_ADMIN_LIST_LEN, 1, "list length after refused writes");
  gate_write(TX_REG_ADMIN_LIST_LEN, 32);
  gate_expect(TX_REG_ADMIN_LIST_LEN, 32, "list length at the maximum");
  gate_write(TX_REG_ADMIN_LIST_LEN, 1);
  gate_expect(TX_REG_ADMIN_LIST_LEN, 1, "list length at the minimum");
  gate_read(TX_REG_STATUS, value);
  gate_check(!value[TX_STATUS_CONFIG_ERR], "refused admin writes leave CONFIG_ERR clear");

  // Entries at the limits run as the model says
  gate_set_time(64'd1_000_000_000 * 64'd12 + 64'd999_000_000);
  gate_enable_settled(8'h81);
  gate_write_entry(0, 2'd1, 8'h01, 64);
  gate_write_entry(1, 2'd2, 8'h02, 64);
  gate_write_entry(2, 2'd0, 8'h04, 999_999_999);
  gate_write_config(gate_now() + 3_000, 999_999_999, 3);
  begin
    longint unsigned start;
    gate_commit(start);
    gate_wait_switch(start);
    gate_wait(400);
  end
  // The shortest list cycle
  gate_write_entry(0, 2'd1, 8'h08, 64);
  gate_write_config(gate_now() + 3_000, 64, 1);
  begin
    longint unsigned start;
    gate_commit(start);
    gate_wait_switch(start);
    gate_wait(2_000);
  end
  gate_finish_model();
endtask

// Commits that meet a pending commit, the copy or a disabled gate
task automatic gate_test_commit_meet();
  longint unsigned start;
  longint unsigned refused;
  longint unsigned ignored;
  bit [31:0] value;
  gate_set_time(64'd1_000_000_000 * 64'd900 + gate_range(0, 999_000_000));

  // Gate disabled
  gate_write_random_list(3, 100, 300);
  gate_write_config(gate_now() + 5_000, 1_000, 3);
  gate_commit(ignored, 1);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_CONFIG_ERR] && !value[TX_STATUS_PENDING],
             "commit with the gate disabled is refused");
  refused = 1;
  gate_write(TX_REG_STATUS, 32'h80);
  gate_read(TX_REG_STATUS, value);
  gate_check(!value[TX_STATUS_CONFIG_ERR], "CONFIG_ERR cleared by writing 1");

  // While pending: refused, and the pending configuration stays
  gate_enable_settled(8'hC3);
  gate_commit(start);
  gate_write(TX_REG_CMD, 32'h3, 1);
  refused++;
  gate_expect_counter(13, refused, "a refused commit with CNT_CLEAR counts and clears nothing");
  gate_commit(ignored, 1);
  refused++;
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_PENDING] && value[TX_STATUS_CONFIG_ERR],
             "commit while pending is refused and the commit stays pending");
  gate_check_switch(start, "switch of the commit that stayed pending");
  gate_wait(1_000);

  // During the copy
  gate_write_config(gate_now() + 5_000, 1_300, 2);
  gate_commit(start);
  gate_wait_until_edge(gate_edge_of(start, gate_edges) + 3);
  gate_commit(ignored, 1);
  refused++;
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_COPY_BUSY] && !value[TX_STATUS_PENDING],
             "commit during the copy refused, nothing pending");
  gate_expect_counter(13, refused, "COMMIT_REFUSED counts every refused commit");
  gate_wait(2_000);

  // A commit in the cycle of a gate event still goes pending
  begin
    longint unsigned event_edge;
    longint unsigned event_time = gate_model.list_cycle_start + 2 * gate_model.oper_cycle_time;
    event_edge = gate_edge_of(event_time, gate_edges);
    gate_write_base(gate_now() + 8_000);
    gate_commit_at(event_edge, start);
    gate_check(gate_access_edge == event_edge, "commit in the cycle of a gate event");
    gate_read(TX_REG_STATUS, value);
    gate_check(value[TX_STATUS_PENDING], "commit in the cycle of a gate event goes pending");
    gate_check_switch(start, "commit made in the cycle of an event");
  end
  gate_wait(1_000);
  gate_finish_model();
endtask

// Gate disable with a commit pending and during the copy, then enabled again
task automatic gate_test_disable();
  longint unsigned start;
  longint unsigned dropped;
  bit [31:0] value;
  gate_set_time(64'd1_000_000_000 * 64'd3_000 + gate_range(0, 999_000_000));
  gate_enable_settled(8'h5A);
  gate_write_random_list(4, 100, 500);
  gate_write_config(gate_now() + 3_000, 1_600, 4);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(1_500);

  // Disable with a commit pending
  gate_write_base(gate_now() + 6_000);
  gate_commit(dropped);
  gate_write(TX_REG_GATE_CTRL, 32'h0000_E700);
  gate_read(TX_REG_STATUS, value);
  gate_check(!value[TX_STATUS_PENDING], "PENDING falls when the gate is disabled");
  gate_expect(TX_REG_OPER_CYCLE_TIME, 1_600, "the stopped list stays readable");
  gate_wait(gate_edge_of(dropped, gate_edges) + 200 - gate_edges);
  gate_check(gate_states === 8'hE7, "no switch of the dropped commit");

  // Enabled again: admin states until a commit switches
  gate_write(TX_REG_GATE_CTRL, 32'h0000_1801);
  gate_wait(300);
  gate_check(gate_states === 8'h18, "ADMIN_GATE_STATES after enabling again");
  gate_write_base(gate_now() + 4_000);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(1_000);

  // Disable during the copy: the copy completes
  gate_write_base(gate_now() + 4_000);
  gate_commit(start);
  gate_wait_until_edge(gate_edge_of(start, gate_edges) + 3);
  gate_write(TX_REG_GATE_CTRL, 32'h0000_9900);
  begin
    int polls = 0;
    do begin
      gate_read(TX_REG_STATUS, value);
      polls++;
    end while (value[TX_STATUS_COPY_BUSY] && polls < 100);
    gate_check(!value[TX_STATUS_COPY_BUSY], "the copy completes with the gate disabled");
  end
  gate_check(gate_states === 8'h99, "ADMIN_GATE_STATES after disabling in the copy");
  gate_wait(500);
  gate_finish_model();
endtask

// First edge that samples rst_n high after a reset
longint unsigned gate_reset_edge;
bit gate_reset_low;
always @(posedge clk) begin
  if (rst_n === 1'b1 && gate_reset_low) gate_reset_edge = gate_edges + 1;
  gate_reset_low = rst_n !== 1'b1;
end

// Bus rules seen at every edge: pready out of reset, prdata 0 outside a read
bit gate_bus_watch;
int gate_bus_errors;
always @(posedge clk) begin
  if (gate_bus_watch && rst_n === 1'b1 && gate_edges > gate_reset_edge + 1) begin
    if (pready !== 1'b1 || !(psel && !pwrite) && prdata !== 32'd0) begin
      gate_bus_errors++;
      if (gate_bus_errors <= 5)
        $display(
            "%0d APB: pready %b, prdata 0x%08x with psel %b pwrite %b",
            gate_edges + 1,
            pready,
            prdata,
            psel,
            pwrite
        );
    end
  end
end

// Reset values, access rules and pslverr cases of every register
task automatic gate_test_registers();
  bit [31:0] value;
  bit error;
  bit [11:0] unmapped[$] = '{
      12'h024,
      12'h028,
      12'h03C,
      12'h064,
      12'h0FC,
      12'h140,
      12'h1FC,
      12'h300,
      12'h7FC,
      12'hFFC
  };
  bit [11:0] read_only[$] = '{
      TX_REG_ID,
      TX_REG_HOLD_ADVANCE,
      TX_REG_RELEASE_ADVANCE,
      TX_REG_OPER_BASE_NS,
      TX_REG_OPER_BASE_SEC,
      TX_REG_OPER_CYCLE_TIME,
      TX_REG_OPER_LIST_LEN
  };

  // Reset with the link down, so that STATUS holds its reset value
  set_link(0);
  apply_reset(4);
  gate_bus_watch = 1;
  gate_expect(TX_REG_ID, 32'h4D4D_5411, "ID");
  gate_expect(TX_REG_CTRL, 32'h0000_0003, "CTRL after reset");
  gate_expect(TX_REG_CMD, 0, "CMD reads 0");
  gate_expect(TX_REG_VERIFY_TIME, 3_125_000, "VERIFY_TIME after reset");
  gate_expect(TX_REG_VERIFY_LIMIT, 3, "VERIFY_LIMIT after reset");
  gate_expect(TX_REG_START_WORDS, 32'h0000_0802, "START_WORDS after reset");
  gate_expect(TX_REG_STATUS, 32'h0000_0001, "STATUS after reset, link down");
  gate_expect(TX_REG_HOLD_ADVANCE, 35, "HOLD_ADVANCE after reset");
  gate_expect(TX_REG_RELEASE_ADVANCE, 4, "RELEASE_ADVANCE after reset");
  gate_expect(TX_REG_GATE_CTRL, 32'h0000_FF00, "GATE_CTRL after reset");
  gate_expect(TX_REG_ADMIN_BASE_NS, 0, "ADMIN_BASE_NS after reset");
  gate_expect(TX_REG_ADMIN_BASE_SEC, 0, "ADMIN_BASE_SEC after reset");
  gate_expect(TX_REG_ADMIN_CYCLE_TIME, 1_000_000, "ADMIN_CYCLE_TIME after reset");
  gate_expect(TX_REG_ADMIN_LIST_LEN, 1, "ADMIN_LIST_LEN after reset");
  gate_expect(TX_REG_OPER_BASE_NS, 0, "OPER_BASE_NS after reset");
  gate_expect(TX_REG_OPER_BASE_SEC, 0, "OPER_BASE_SEC after reset");
  gate_expect(TX_REG_OPER_CYCLE_TIME, 0, "OPER_CYCLE_TIME after reset");
  gate_expect(TX_REG_OPER_LIST_LEN, 0, "OPER_LIST_LEN after reset");
  for (int i = 0; i < TX_CNT_NUM; i++)
    gate_expect(TX_REG_CNT_BASE + 12'(4 * i), 0, $sformatf("counter %0d after reset", i));
  gate_check(gate_states === 8'hFF, "gate_states after reset");

  // ID, and paddr[1:0] ignored
  for (int low = 1; low < 4; low++)
    gate_expect(TX_REG_ID + 12'(low), 32'h4D4D_5411, "ID, low address bits set");
  gate_write(TX_REG_CTRL + 12'h2, 32'h0000_0001);
  gate_expect(TX_REG_CTRL, 32'h0000_0001, "CTRL written with low address bits set");

  // Read-write fields and reserved bits
  gate_write(TX_REG_CTRL, 32'hFFFF_FFFF);
  gate_expect(TX_REG_CTRL, 32'h0000_0037, "CTRL, reserved bits");
  for (int add = 0; add < 4; add++) begin
    gate_write(TX_REG_CTRL, 32'h0000_0005 | 32'(add) << 4);
    gate_expect(TX_REG_HOLD_ADVANCE, 35 + 16 * add, $sformatf("HOLD_ADVANCE for ADD_FRAG %0d", add
                ));
    gate_expect(TX_REG_RELEASE_ADVANCE, 4, $sformatf("RELEASE_ADVANCE for ADD_FRAG %0d", add));
  end
  gate_write(TX_REG_VERIFY_TIME, 32'hFFFF_FFFF);
  gate_expect(TX_REG_VERIFY_TIME, 32'h03FF_FFFF, "VERIFY_TIME, 26 bits");
  gate_write(TX_REG_VERIFY_TIME, 0);
  gate_expect(TX_REG_VERIFY_TIME, 0, "VERIFY_TIME 0");
  gate_write(TX_REG_VERIFY_LIMIT, 32'hFFFF_FFFF);
  gate_expect(TX_REG_VERIFY_LIMIT, 32'h0000_00FF, "VERIFY_LIMIT, 8 bits");
  gate_write(TX_REG_START_WORDS, 32'hFFFF_FFFF);
  gate_expect(TX_REG_START_WORDS, 32'h0000_1F1F, "START_WORDS, reserved bits");
  gate_write(TX_REG_START_WORDS, 32'h0000_0800, 1);
  gate_write(TX_REG_START_WORDS, 32'h0000_0003, 1);
  gate_write(TX_REG_START_WORDS, 32'h0000_E0E0, 1);
  gate_expect(TX_REG_START_WORDS, 32'h0000_1F1F, "START_WORDS after refused writes");
  gate_write(TX_REG_START_WORDS, 32'h0000_0101);
  gate_expect(TX_REG_START_WORDS, 32'h0000_0101, "START_WORDS of 1 and 1");
  gate_write(TX_REG_GATE_CTRL, 32'hFFFF_FFFE);
  gate_expect(TX_REG_GATE_CTRL, 32'h0000_FF00, "GATE_CTRL, reserved bits");
  gate_write(TX_REG_GATE_CTRL, 32'h0000_3C00);
  gate_expect(TX_REG_GATE_CTRL, 32'h0000_3C00, "GATE_CTRL admin states");
  repeat (4) @(negedge clk);
  gate_check(gate_states === 8'h3C, "gate_states follows ADMIN_GATE_STATES while disabled");
  gate_write(TX_REG_ADMIN_BASE_SEC, 32'hDEAD_BEEF);
  gate_expect(TX_REG_ADMIN_BASE_SEC, 32'hDEAD_BEEF, "ADMIN_BASE_SEC");
  gate_write(TX_REG_ADMIN_BASE_NS, 32'd123_456_789);
  gate_expect(TX_REG_ADMIN_BASE_NS, 32'd123_456_789, "ADMIN_BASE_NS");
  gate_write(TX_REG_LIST_BASE + 12'h0F8, 32'hFFFF_F1A5);
  gate_expect(TX_REG_LIST_BASE + 12'h0F8, 32'h0000_01A5, "list word 0, reserved bits");
  gate_write(TX_REG_LIST_BASE + 12'h0FC, 32'd777);
  gate_expect(TX_REG_LIST_BASE + 12'h0FC, 32'd777, "list word 1 of entry 31");

  // Read-only registers and counters refuse writes and keep their value
  foreach (read_only[i]) begin
    bit [31:0] previous;
    gate_read(read_only[i], previous);
    gate_write(read_only[i], ~previous, 1);
    gate_expect(read_only[i], previous, $sformatf("0x%03x after a refused write", read_only[i]));
  end
  for (int i = 0; i < TX_CNT_NUM; i++) gate_write(TX_REG_CNT_BASE + 12'(4 * i), 32'hFFFF_FFFF, 1);

  // Unmapped addresses
  foreach (unmapped[i]) begin
    gate_read(unmapped[i], value, 1);
    gate_check(value == 0, $sformatf("unmapped 0x%03x reads 0", unmapped[i]));
    gate_write(unmapped[i], 32'hFFFF_FFFF, 1);
  end

  // STATUS: writes never fail and only CONFIG_ERR clears
  gate_write(TX_REG_CMD, 32'h2, 1);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_CONFIG_ERR], "CONFIG_ERR after a commit with the gate disabled");
  gate_expect_counter(13, 1, "COMMIT_REFUSED after a commit with the gate disabled");
  gate_write(TX_REG_STATUS, 32'hFFFF_FF7F);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_CONFIG_ERR], "CONFIG_ERR kept by a STATUS write without bit 7");
  gate_write(TX_REG_STATUS, 32'h0000_0080);
  gate_read(TX_REG_STATUS, value);
  gate_check(!value[TX_STATUS_CONFIG_ERR], "CONFIG_ERR cleared by writing 1");

  // Counter clear
  gate_write(TX_REG_CMD, 32'h1);
  gate_expect_counter(13, 0, "COMMIT_REFUSED after CNT_CLEAR");
  gate_write(TX_REG_CMD, 32'h3, 1);
  gate_expect_counter(13, 1, "CNT_CLEAR with a refused commit is not done");

  // With the link up the verify status leaves initial
  set_link(1);
  repeat (10) @(negedge clk);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_LINK_UP], "STATUS.LINK_UP follows the port");
  gate_check(gate_bus_errors == 0, $sformatf(
             "%0d cycles broke the pready or prdata rule", gate_bus_errors));
  gate_bus_watch = 0;
endtask

// Counter clear against a rise of hold in the same cycle, and a cycle apart
task automatic gate_test_counter_clear();
  longint unsigned start;
  int offsets[$] = '{0, -1, 1, -20, 20};
  gate_set_time(64'd1_000_000_000 * 64'd55 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hFF);
  gate_write_entry(0, 2'd1, 8'h0F, 2_000);
  gate_write_entry(1, 2'd2, 8'hF0, 2_000);
  gate_write_config(gate_now() + 5_000, 4_000, 2);
  gate_commit(start);
  gate_wait_switch(start);
  foreach (offsets[i]) begin
    longint unsigned rise_time = gate_model.list_cycle_start + 2 * 4_000;
    longint unsigned rise_edge = gate_edge_of(rise_time, gate_edges) + 3;
    longint unsigned clear_edge = longint'(longint'(rise_edge) + offsets[i]);
    bit [31:0] count;
    gate_write_at(clear_edge, TX_REG_CMD, 32'h1);
    gate_check(gate_access_edge == clear_edge, "clear completed at the planned edge");
    repeat (30) @(negedge clk);
    gate_read(TX_REG_CNT_BASE + 12'(4 * 4), count);
    $display("clear %0d cycles from the rise of hold: HOLD reads %0d", offsets[i], count);
    if (offsets[i] == 0)
      gate_check(count == 1, "a rise of hold in the cycle of the clear counts after it");
    else if (offsets[i] > 0) gate_check(count == 0, "a rise of hold before the clear is cleared");
    else gate_check(count == 1, "a rise of hold after the clear counts");
  end
  gate_finish_model();
endtask

// Write completing at edge w: the setup phase goes out in the cycle before
task automatic gate_write_at(longint unsigned w, bit [11:0] addr, bit [31:0] data,
                             bit expect_error = 0);
  gate_wait_until_edge(w - 3);
  gate_write(addr, data, expect_error);
endtask

// First express beat and first cycle of tready after each reset
longint unsigned gate_first_beat_edge;
longint unsigned gate_tready_rise;
always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    gate_first_beat_edge = 0;
    gate_tready_rise = 0;
  end else if (gate_first_beat_edge == 0 && s_exp_tvalid === 1'b1 && s_exp_tready === 1'b1)
    gate_first_beat_edge = gate_edges + 1;
end
always @(negedge clk)
  if (rst_n === 1'b1 && gate_tready_rise == 0 && s_exp_tready === 1'b1)
    gate_tready_rise = gate_edges + 1;

// Outputs while rst_n is low and up to edge r + 1
int gate_reset_output_errors;
longint unsigned gate_reset_cycles_checked;

task automatic gate_check_reset_outputs(string when);
  bit bad = xgmii_txd !== 32'h0707_0707 || xgmii_txc !== 4'hF || pready !== 1'b0
        || pslverr !== 1'b0 || prdata !== 32'd0 || gate_states !== 8'hFF
        || s_exp_tready !== 1'b0 || s_pre_tready !== 1'b0;
  gate_reset_cycles_checked++;
  if (bad) begin
    gate_reset_output_errors++;
    if (gate_reset_output_errors <= 5)
      $display(
          "%0d %s: txd 0x%08x txc 0x%x pready %b pslverr %b prdata 0x%08x gate_states 0x%02x tready %b %b",
          gate_edges,
          when,
          xgmii_txd,
          xgmii_txc,
          pready,
          pslverr,
          prdata,
          gate_states,
          s_exp_tready,
          s_pre_tready
      );
  end
endtask

// Reset in mid-traffic with a gate list running and a commit pending, then
// a client beat and an APB access in the first cycle after the reset
task automatic gate_test_reset();
  longint unsigned start;
  longint unsigned r;
  longint unsigned w0_cycle;
  longint unsigned first_beat;
  bit [31:0] value;
  bit error;
  txtb_frame frame;

  // Traffic, a running list with hold and a pending commit
  gate_set_time(64'd1_000_000_000 * 64'd600 + gate_range(0, 999_000_000));
  set_state_op(8'h0F, 1);
  set_state_op(8'hF0, 2);
  gate_enable_settled(8'h3C);
  gate_write_entry(0, 2'd1, 8'h0F, 1_500);
  gate_write_entry(1, 2'd2, 8'hF0, 2_500);
  gate_write_config(gate_now() + 4_000, 4_000, 2);
  gate_commit(start);
  gate_wait_switch(start);
  gate_write(TX_REG_CTRL, 32'h0000_0013);
  send_random(EXP, 30, 1, 300);
  send_random(PRE, 30, 60, 1500);
  gate_wait(3_000 + gate_range(0, 500));
  gate_write_base(gate_now() + 50_000);
  gate_commit(start);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_PENDING], "a commit is pending before the reset");
  gate_finish_model();
  gate_model_on = 0;

  // Reset with the link down, so that no verify comes first after it
  @(negedge clk);
  gate_check(u_monitor.in_packet, "an mPacket is on the line when the reset falls");
  link_up = 1'b0;
  rst_n   = 1'b0;
  #0.1;
  gate_check_reset_outputs("just after rst_n fell");
  repeat (int'(gate_range(
      2, 6
  ))) begin
    @(negedge clk);
    gate_check_reset_outputs("in reset");
  end

  // Release, with a one-beat express frame waiting at its client
  frame = new_frame(EXP, 4);
  send(frame);
  rst_n = 1'b1;
  @(posedge clk);
  r = gate_edges + 1;
  @(negedge clk);
  gate_check(gate_reset_edge == r, $sformatf("reset edge %0d seen as %0d", r, gate_reset_edge));
  gate_check_reset_outputs("in cycle r + 1");

  // APB setup phase sampled at edge r + 2, access phase at r + 3
  gate_access(0, TX_REG_ID, 0, value, error);
  gate_check(!error && value == 32'h4D4D_5411, "first access after the reset reads ID");
  gate_figure("reset_first_apb_completion", longint'(gate_access_edge) - longint'(r), "edge r + 3",
              gate_access_edge == r + 3);
  while (gate_edges < r + 4) @(negedge clk);
  first_beat = gate_first_beat_edge;
  gate_figure("reset_tready_rise", longint'(gate_tready_rise) - longint'(r), "cycle r + 3",
              gate_tready_rise == r + 3);
  gate_figure("reset_first_client_beat", longint'(first_beat) - longint'(r), "edge r + 3",
              first_beat == r + 3);
  gate_check(gate_reset_output_errors == 0, $sformatf(
             "%0d of %0d reset cycles with outputs other than the reset values",
             gate_reset_output_errors,
             gate_reset_cycles_checked
             ));

  // W0 of that frame on the pins in cycle e + 6 of a quiet line
  w0_cycle = 0;
  while (gate_edges < r + 20 && w0_cycle == 0) begin
    @(negedge clk);
    if (xgmii_txd === 32'h5555_55FB && xgmii_txc === 4'h1) w0_cycle = gate_edges + 1;
    else if (!(xgmii_txd === 32'h0707_0707 && xgmii_txc === 4'hF))
      gate_check(0, $sformatf(
                 "cycle %0d after the reset: word 0x%08x/%x", gate_edges + 1, xgmii_txd, xgmii_txc
                 ));
  end
  gate_figure("reset_express_w0", longint'(w0_cycle) - longint'(first_beat), "cycle e + 6",
              w0_cycle == first_beat + 6);

  // Everything back at its reset value
  gate_expect(TX_REG_CTRL, 32'h0000_0003, "CTRL after the reset");
  gate_expect(TX_REG_GATE_CTRL, 32'h0000_FF00, "GATE_CTRL after the reset");
  gate_expect(TX_REG_STATUS, 32'h0000_0001, "STATUS after the reset, link down");
  gate_expect(TX_REG_OPER_CYCLE_TIME, 0, "OPER_CYCLE_TIME after the reset");
  gate_expect(TX_REG_OPER_LIST_LEN, 0, "OPER_LIST_LEN after the reset");
  gate_expect(TX_REG_ADMIN_CYCLE_TIME, 1_000_000, "ADMIN_CYCLE_TIME after the reset");
  gate_expect(TX_REG_ADMIN_LIST_LEN, 1, "ADMIN_LIST_LEN after the reset");
  gate_expect(TX_REG_START_WORDS, 32'h0000_0802, "START_WORDS after the reset");
  gate_check(gate_states === 8'hFF, "gate_states after the reset");
  gate_wait_cycles_settle(200);
  gate_check(gate_states === 8'hFF, "no switch of the commit pending at the reset");

  // Traffic again, with the link up
  set_link(1);
  send_random(EXP, 10, 1, 200);
  send_random(PRE, 10, 60, 600);
  wait_sent();
endtask

task automatic gate_wait_cycles_settle(int cycles);
  repeat (cycles) @(negedge clk);
endtask

// gate_states from the end of reset on, without a single cycle elsewhere
task automatic gate_test_reset_states();
  int errors = 0;
  longint unsigned r;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  r = gate_edges + 1;
  repeat (40) begin
    @(negedge clk);
    if (gate_states !== 8'hFF) begin
      errors++;
      $display("cycle r + %0d: gate_states 0x%02x", gate_edges + 1 - r, gate_states);
    end
  end
  gate_check(errors == 0, $sformatf(
             "gate_states other than ADMIN_GATE_STATES 0xFF in %0d cycles after the reset", errors
             ));
endtask

// Random lists under preemptable and express traffic. The bench model is
// told the op behind each gate_states value (op in states[7:6]), so that it
// checks hold on the line against gate_states while this model checks
// gate_states against ptp_time.
task automatic gate_test_hold_traffic();
  longint unsigned start;
  for (int states = 0; states < 192; states++) set_state_op(8'(states), states >> 6);
  gate_set_time(64'd1_000_000_000 * 64'd321 + gate_range(0, 999_000_000));
  gate_write(TX_REG_CTRL, 32'h0000_0007 | 32'(gate_range(0, 1)) << 4);
  gate_enable_settled(8'h15);
  send_random(PRE, 120, 1, 1500);
  send_random(EXP, 60, 1, 300);
  u_exp_src.gap_percent = 60;
  u_exp_src.gap_max = 300;
  for (int round = 0; round < 4; round++) begin
    int length = int'(gate_range(2, 6));
    for (int i = 0; i < mms_txgate_model::DEPTH; i++)
    gate_write_entry(i, 2'(gate_range(0, 2)), 8'(gate_rnd()) & 8'h3F, 32'(gate_range(200, 3_000)));
    for (int i = 0; i < length; i++) begin
      bit [1:0] op = gate_model.admin[i].op;
      gate_write(TX_REG_LIST_BASE + 12'(8 * i), {22'd0, op, op, gate_model.admin[i].states[5:0]});
    end
    gate_write_config(gate_now() + gate_range(3_000, 10_000), 32'(gate_range(1_000, 9_000)),
                      length);
    gate_commit(start);
    gate_wait_switch(start);
    gate_wait(gate_range(4_000, 9_000));
  end
  gate_finish_model();
  gate_event_latency();
  wait_sent();
endtask

// Hold at a switch of lists
function automatic void switch_expect_hold(bit [31:0] value, bit hold, string what);
  gate_check(value[TX_STATUS_HOLD] == hold, $sformatf(
             "%s: STATUS 0x%08x at edge %0d, HOLD %0d expected", what, value, gate_access_edge, hold
             ));
endfunction

// Line edges as the gate model counts them. The variable cycle lags gate_edges
// + 1 by one, so an edge the monitor records as c is edge c + 1 here.
function automatic longint unsigned switch_edge(longint line_edge);
  return line_edge < 0 ? 0 : line_edge + 1;
endfunction

// Edge that took the W0 of the first mPacket of kind after edge from, 0 if none
function automatic longint unsigned switch_start_after(kind_e kind, longint unsigned from);
  foreach (u_monitor.start_taken[i])
  if (u_monitor.start_kind[i] == kind && switch_edge(u_monitor.start_taken[i]) > from)
    return switch_edge(u_monitor.start_taken[i]);
  return 0;
endfunction

// A waiting preemptable mPacket taken at edge w0, released by hold falling in cycle l
function automatic void switch_expect_release(longint unsigned w0, longint unsigned l, string what);
  gate_check(w0 != 0, $sformatf("%s: the waiting preemptable mPacket started", what));
  if (w0 == 0) return;
  gate_check(w0 > l, $sformatf("%s: W0 taken at edge %0d, hold low from cycle %0d", what, w0, l));
  gate_figure("release_to_preemptable_w0", longint'(w0) - longint'(l), "4 cycles (RELEASE_ADVANCE)",
              w0 == l + 4);
endfunction

// A list whose hold is high or low (+old_hold=1 or 0) is followed by one whose
// entry 0 has op +entry_op=N. At 10 Gb/s a preemptable frame that waits for
// hold is taken exactly 4 cycles after hold falls, and one offered while hold
// is low goes out as on a quiet line.
task automatic gate_test_switch_hold();
  int entry_op = 0;
  int old_hold = 1;
  bit [1:0] next_op;
  bit new_hold;
  longint unsigned start;
  longint unsigned t;
  longint unsigned release_cycle;
  longint rule_edge;
  txtb_frame frame;
  bit [31:0] value;
  string what;
  void'($value$plusargs("entry_op=%d", entry_op));
  void'($value$plusargs("old_hold=%d", old_hold));
  next_op = entry_op == 1 ? 2'd2 : 2'd0;
  new_hold = entry_op == 1;
  what = $sformatf("switch with hold %0d to entry 0 op %0d", old_hold, entry_op);
  set_state_op(8'h11, old_hold ? 1 : 2);
  set_state_op(8'h22, entry_op);
  set_state_op(8'h44, next_op);
  gate_set_time(64'd1_000_000_000 * 64'd5_200 + gate_range(0, 999_000_000));
  gate_write(TX_REG_CTRL, 32'h0000_0007);
  gate_enable_settled(8'h80);

  // List A of one entry
  gate_write_entry(0, old_hold ? 2'd1 : 2'd2, 8'h11, 20_000);
  gate_write_config(gate_now() + 3_000, 20_000, 1);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(100);
  gate_status(value);
  switch_expect_hold(value, old_hold, $sformatf("%s, list A", what));

  // A frame that waits for hold, or one offered after the switch
  frame = new_frame(PRE, 200);
  if (old_hold) send(frame);

  // List B, SetGateStates throughout unless entry 0 holds
  gate_write_entry(0, 2'(entry_op), 8'h22, 6_000);
  gate_write_entry(1, next_op, 8'h44, 6_000);
  gate_write_config(gate_now() + 6_000, 12_000, 2);
  gate_commit(start);
  t = gate_edge_of(start, gate_edges);
  $display("%s: list B switches in cycle t = %0d", what, t);
  if (!old_hold) begin
    frame.not_before = t + 3 + 30;
    send(frame);
  end
  gate_wait_until_edge(t - 12);
  gate_status(value);
  switch_expect_hold(value, old_hold, $sformatf("%s, before the switch", what));
  gate_wait_until_edge(t + 3 + 10);
  gate_status(value);
  switch_expect_hold(value, new_hold, $sformatf("%s, after the switch", what));
  gate_check(value[13:9] == 0, $sformatf("%s: STATUS.ENTRY 0 after the switch", what));

  // Hold falls at the switch, at the release of entry 1, or not at all
  release_cycle = t + 3;
  if (entry_op == 1) release_cycle = gate_edge_of(start + 6_000, t) + 3;
  gate_wait_until_edge(release_cycle + 200);
  wait_cycles(LAG + 60);
  gate_status(value);
  switch_expect_hold(value, 0, $sformatf("%s, later", what));
  rule_edge = frame.taken(frame.beats() < 8 ? frame.beats() - 1 : 7);
  if (switch_edge(rule_edge) + 2 > release_cycle) begin
    gate_check(frame.w0_taken == rule_edge + 6, $sformatf(
               "%s: W0 taken at edge %0d, start rule met at edge %0d, e + 6 expected",
               what,
               frame.w0_taken,
               rule_edge
               ));
  end else switch_expect_release(switch_edge(frame.w0_taken), release_cycle, what);
  gate_finish_model();
  gate_expect_counter(TX_CNT_HOLD, gate_model.hold_rises, "HOLD counts every rise of hold");
endtask

// A preemptable frame broken for hold waits between fragments when a list
// whose entry 0 is SetGateStates switches in. Its continuation is taken 4
// cycles after the switch shows.
task automatic gate_test_switch_mid_frame();
  longint unsigned start;
  longint unsigned hold_time;
  longint unsigned hold_cycle;
  longint unsigned t;
  longint unsigned continuation;
  txtb_frame frame;
  bit [31:0] value;
  set_state_op(8'h11, 2);
  set_state_op(8'h12, 1);
  set_state_op(8'h22, 0);
  set_state_op(8'h44, 0);
  gate_set_time(64'd1_000_000_000 * 64'd5_300 + gate_range(0, 999_000_000));
  gate_write(TX_REG_CTRL, 32'h0000_0007);
  gate_enable_settled(8'h80);

  // List A releases and then holds for the rest of a long cycle
  gate_write_entry(0, 2'd2, 8'h11, 20_000);
  gate_write_entry(1, 2'd1, 8'h12, 180_000);
  gate_write_config(gate_now() + 3_000, 200_000, 2);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(100);
  hold_time  = start + 20_000;
  hold_cycle = gate_edge_of(hold_time, gate_edges) + 3;

  // List B switches in 3,000 ns after hold rises, SetGateStates throughout
  gate_write_entry(0, 2'd0, 8'h22, 6_000);
  gate_write_entry(1, 2'd0, 8'h44, 6_000);
  gate_write_config(hold_time + 3_000, 12_000, 2);
  gate_commit(start);
  t = gate_edge_of(start, gate_edges);

  // A 1,500-octet frame is on the line when hold rises
  frame = new_frame(PRE, 1500);
  frame.not_before = hold_cycle - 150;
  send(frame);
  gate_wait_until_edge(t - 12);
  gate_status(value);
  switch_expect_hold(value, 1, "mid-frame switch, before it");
  gate_wait_until_edge(t + 3 + 10);
  gate_status(value);
  switch_expect_hold(value, 0, "mid-frame switch, after it");
  gate_wait_until_edge(t + 300);
  wait_cycles(LAG + 60);

  gate_check(frame.w0_taken > 0 && switch_edge(frame.w0_taken) < hold_cycle, $sformatf(
             "mid-frame switch: frame started at edge %0d, before hold rose in cycle %0d",
             switch_edge(
                 frame.w0_taken
             ),
             hold_cycle
             ));
  gate_check(model.breaks == 1, $sformatf("mid-frame switch: %0d breaks, 1 expected", model.breaks
             ));
  continuation = switch_start_after(K_C, hold_cycle);
  gate_check(continuation == 0 || continuation > t, $sformatf(
             "mid-frame switch: continuation taken at edge %0d, before the switch in cycle %0d",
             continuation,
             t
             ));
  continuation = switch_start_after(K_C, t);
  switch_expect_release(continuation, t + 3, "mid-frame switch, continuation");
  gate_finish_model();
  gate_expect_counter(TX_CNT_HOLD, gate_model.hold_rises, "HOLD counts every rise of hold");
endtask

// Steps of ptp_time back and forward, small ones and time jumps, on a running list
task automatic gate_test_jumps();
  longint unsigned start;
  gate_set_time(64'd1_000_000_000 * 64'd8_000 + gate_range(0, 999_000_000));
  gate_enable_settled(8'h00);
  for (int i = 0; i < 4; i++)
    gate_write_entry(i, 2'(i % 3), 8'h10 * 8'(i + 1) + 8'(i), 32'(gate_range(300, 900)));
  gate_write_config(gate_now() + 4_000, 5_000, 4);
  gate_commit(start);
  gate_wait_switch(start);
  gate_wait(2_000);
  for (int jump = 0; jump < 6; jump++) begin
    bit forward = jump % 2;
    longint unsigned n = gate_edges + 2;
    longint unsigned distance;
    if (forward) begin
      distance = 64'(gate_range(3_000, 12_000));
      gate_time_from(n, gate_time_at(n) + distance);
      $display("step forward by %0d ns at edge %0d", distance, n);
    end else begin
      distance = 64'(gate_range(100, 4_000));
      gate_time_from(n, gate_time_at(n) - distance);
      $display("step back by %0d ns at edge %0d", distance, n);
    end
    gate_wait(gate_range(2_000, 4_000));
  end
  gate_finish_model();
  $display("time jumps seen by the model: %0d, events dropped by them: %0d", gate_model.time_jumps,
           gate_model.events_dropped);
  gate_expect_counter(4, gate_model.hold_rises, "HOLD counts every rise of hold");
  gate_expect_counter(TX_CNT_TIME_JUMPS, gate_model.time_jumps, "TIME_JUMPS counts every jump");
endtask

`include "mms_txtb_jump_tests.svh"

// Dispatch
task automatic run_gate_test(input string name);
  void'($value$plusargs("seed=%d", gate_rng));
  gate_rng = gate_rng ^ 64'h9E37_79B9_7F4A_7C15;
  case (name)
    "gate_events": gate_test_events();
    "gate_commits": gate_test_commits();
    "gate_epoch": gate_test_epoch();
    "gate_copyback": gate_test_copyback();
    "gate_close_events": gate_test_close_events();
    "gate_limits": gate_test_limits();
    "gate_commit_meet": gate_test_commit_meet();
    "gate_disable": gate_test_disable();
    "gate_jumps": gate_test_jumps();
    "gate_jump_back": gate_test_jump_back();
    "gate_jump_back_short": gate_test_jump_back_short();
    "gate_jump_forward_far": gate_test_jump_forward_far();
    "gate_jump_forward_entry": gate_test_jump_forward_entry();
    "gate_jump_pending": gate_test_jump_pending();
    "gate_jump_copyback": gate_test_jump_copyback();
    "gate_jump_twice": gate_test_jump_twice();
    "gate_jump_commit": gate_test_jump_commit();
    "gate_jump_disable": gate_test_jump_disable();
    "gate_jump_limit": gate_test_jump_limit();
    "gate_jump_event": gate_test_jump_event();
    "gate_jump_random": gate_test_jump_random();
    "gate_jump_traffic": gate_test_jump_traffic();
    "gate_jump_late": gate_test_jump_late();
    "gate_jump_reset": gate_test_jump_reset();
    "gate_jump_wrap": gate_test_jump_wrap();
    "gate_hold_traffic": gate_test_hold_traffic();
    "gate_switch_hold": gate_test_switch_hold();
    "gate_switch_mid_frame": gate_test_switch_mid_frame();
    "gate_jump_restart_hold": gate_test_jump_restart_hold();
    "registers": gate_test_registers();
    "counter_clear": gate_test_counter_clear();
    "reset_traffic": gate_test_reset();
    "reset_states": gate_test_reset_states();
    default: gate_check(0, $sformatf("unknown test %s", name));
  endcase
  $display("%s: %0d gate checks passed, %0d failed", name, gate_passed, gate_failed);
  passed += gate_passed;

  // The bench model is not told of the lists here, so its counter and STATUS checks are skipped
  if (!(name inside {"reset_traffic", "gate_hold_traffic", "gate_jump_traffic", "gate_switch_hold",
                     "gate_switch_mid_frame", "gate_jump_restart_hold"}))
    end_test();
endtask
