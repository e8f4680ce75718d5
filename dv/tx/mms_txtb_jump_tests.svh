// Time step tests of the gate schedule

localparam longint unsigned JUMP_SEC = mms_txgate_model::NS_PER_SEC;

// ptp_time at edge n becomes ns; n lies at least two edges ahead, so that
// the pins and the model see the same sample whichever runs first
function automatic void jump_at(longint unsigned n, longint unsigned ns);
  gate_check(n >= gate_edges + 2, $sformatf("jump planned at edge %0d, now %0d", n, gate_edges));
  gate_time_from(n, ns);
endfunction

// A step of delta ns at edge n, against the sample of edge n - 1
function automatic void jump_by(longint unsigned n, longint delta);
  jump_at(n, longint'(gate_time_at(n - 1)) + delta);
endfunction

// Wait up to edge e, reading STATUS back to back
task automatic jump_wait_until(longint unsigned e);
  if (e > gate_edges) gate_wait(e - gate_edges);
endtask

// Restart time by the rule, counted out one cycle time at a time
function automatic longint unsigned jump_hand_restart(
    longint unsigned base, longint unsigned cycle_time, longint unsigned now);
  longint unsigned start = base;
  while (start > now + 2_000) start -= cycle_time;
  while (start <= now + 2_000) start += cycle_time;
  return start;
endfunction

// Switch time by the commit rule, counted out the same way
function automatic longint unsigned jump_hand_switch(
    longint unsigned base, longint unsigned cycle_time, longint unsigned now);
  longint unsigned start = base;
  if (start > now + 2_000) return start;
  while (start <= now + 2_000) start += cycle_time;
  return start;
endfunction

// A list whose states differ from entry to entry and from the admin states
bit [1:0] jump_ops[8] = '{2'd1, 2'd0, 2'd2, 2'd0, 2'd1, 2'd2, 2'd0, 2'd2};

task automatic jump_write_list(int length, int unsigned interval);
  for (int i = 0; i < length; i++)
    gate_write_entry(i, jump_ops[i%8], 8'(1 << (i % 8)) | 8'(i / 8) << 1, interval);
endtask

task automatic jump_run_list(longint unsigned base, int unsigned cycle_time, int length,
                             output longint unsigned start);
  gate_write_config(base, cycle_time, length);
  gate_commit(start);
  gate_wait_switch(start);
endtask

// The pins held ADMIN_GATE_STATES from j + 3 and left it at the restart;
// returns the first cycle from j + 3 on with other states
function automatic longint unsigned jump_pin_restart(longint unsigned j, bit [7:0] admin_states);
  longint unsigned first = 0;
  bit [7:0] seen = gate_pin_at(j + 3);
  gate_check(seen == admin_states, $sformatf(
             "gate_states 0x%02x in cycle j + 3 = %0d, ADMIN_GATE_STATES 0x%02x expected",
             seen,
             j + 3,
             admin_states
             ));
  foreach (gate_pin_changes[i])
  if (first == 0 && gate_pin_changes[i].cycle > j + 3 && gate_pin_changes[i].value != admin_states)
    first = gate_pin_changes[i].cycle;
  return first;
endfunction

function automatic int jump_pin_changes(longint unsigned from, longint unsigned to);
  int count = 0;
  foreach (gate_pin_changes[i])
  if (gate_pin_changes[i].cycle >= from && gate_pin_changes[i].cycle <= to) count++;
  return count;
endfunction

task automatic jump_expect_status(bit restart, bit pending, string what);
  bit [31:0] value;
  gate_status(value);
  gate_check(value[TX_STATUS_RESTART] == restart, $sformatf(
             "%s: STATUS.RESTART %0d at edge %0d, %0d expected",
             what,
             value[TX_STATUS_RESTART],
             gate_access_edge,
             restart
             ));
  gate_check(value[TX_STATUS_PENDING] == pending, $sformatf(
             "%s: STATUS.PENDING %0d at edge %0d, %0d expected",
             what,
             value[TX_STATUS_PENDING],
             gate_access_edge,
             pending
             ));
endtask

task automatic jump_expect_entry(string what);
  bit [31:0] value;
  gate_status(value);
  gate_check(value[13:9] == 5'(gate_model.entry), $sformatf(
             "%s: STATUS.ENTRY %0d at edge %0d, %0d expected",
             what,
             value[13:9],
             gate_access_edge,
             gate_model.entry
             ));
endtask

task automatic jump_expect_count(string what);
  gate_expect_counter(TX_CNT_TIME_JUMPS, gate_model.time_jumps, $sformatf("%s: TIME_JUMPS", what));
endtask

task automatic jump_expect_oper_base(longint unsigned start, string what);
  gate_expect(TX_REG_OPER_BASE_SEC, 32'(start / JUMP_SEC), $sformatf("%s: OPER_BASE_SEC", what));
  gate_expect(TX_REG_OPER_BASE_NS, 32'(start % JUMP_SEC), $sformatf("%s: OPER_BASE_NS", what));
endtask

// Cycle comparison and STATUS reads, then HOLD and TIME_JUMPS
task automatic jump_finish();
  gate_finish_model();
  gate_expect_counter(TX_CNT_HOLD, gate_model.hold_rises, "HOLD counts every rise of hold");
  jump_expect_count("at the end");
endtask

// A time worked out by the model against the one it must equal
function automatic void jump_check_time(longint unsigned seen, longint unsigned wanted,
                                        string what);
  string seen_text = mms_txgate_model::show(seen);
  string wanted_text = mms_txgate_model::show(wanted);
  gate_check(seen == wanted, $sformatf("%s %s, %s expected", what, seen_text, wanted_text));
endfunction

// A jump planned at edge n restarts the operating list. Checks the model's
// record against the hand rule (and against expected when it is not 0), the
// pins and STATUS from j + 3, the restart against the bound, and the
// registers and counter after it.
task automatic jump_expect_restart(longint unsigned n, longint unsigned expected, string what);
  mms_txgate_model::jump_t record;
  longint unsigned start;
  longint unsigned trigger;
  longint unsigned bound;
  longint unsigned pin_cycle;
  longint unsigned by_hand;
  string before_text;
  string after_text;
  longint unsigned cycle_time = gate_model.oper_cycle_time;
  int list_len = gate_model.oper_list_len;
  bit bank = gate_model.oper_bank;
  bit [7:0] admin_states = gate_model.admin_states;
  bit [31:0] value;

  gate_wait_until_edge(n + 3);
  gate_check(gate_model.jumps.size() > 0 && gate_model.jumps[$].cycle == n, $sformatf(
             "%s: the model saw the jump at edge %0d", what, n));
  if (gate_model.jumps.size() == 0) return;
  record = gate_model.jumps[$];
  gate_check(record.restarts && !record.recomputes, $sformatf(
             "%s: the jump restarts the list, with no commit pending", what));
  start   = record.start_ns;
  by_hand = jump_hand_restart(gate_model.oper_base, cycle_time, record.now_ns);
  jump_check_time(start, by_hand, $sformatf("%s: model restart time", what));
  if (expected != 0) jump_check_time(start, expected, $sformatf("%s: restart time", what));
  before_text = mms_txgate_model::show(record.before_ns);
  after_text  = mms_txgate_model::show(record.now_ns);
  $display("%s: jump at edge %0d from %s to %s, restart at %s", what, n, before_text, after_text,
           mms_txgate_model::show(start));

  // Stopped, with RESTART set and ENTRY kept, until the restart; the count shows by j + 16
  gate_wait(6);
  jump_expect_status(1, 0, what);
  jump_expect_entry(what);
  gate_wait_until_edge(n + 16 - 3);
  jump_expect_count($sformatf("%s, from j + 16", what));
  trigger = gate_edge_of(start, gate_edges);
  jump_wait_until(trigger + 3 - 12);
  jump_expect_status(1, 0, $sformatf("%s, just before the restart", what));
  gate_wait_until_edge(trigger + 3 + 1);

  // Restart seen on the pins within the bound
  bound = gate_edge_of(record.now_ns + 2_000 + cycle_time, n) + 3;
  pin_cycle = jump_pin_restart(n, admin_states);
  gate_check(pin_cycle != 0 && pin_cycle <= bound, $sformatf(
             "%s: restart on the pins in cycle %0d, bound %0d", what, pin_cycle, bound));
  gate_check(pin_cycle == trigger + 3, $sformatf(
             "%s: restart on the pins in cycle %0d, %0d by the model", what, pin_cycle, trigger + 3
             ));
  $display("%s: restart %0d cycles after the jump, bound %0d", what, pin_cycle - n, bound - n);

  // Registers after the restart: no bank toggle, no copy
  gate_status(value);
  gate_check(!value[TX_STATUS_RESTART], $sformatf("%s: RESTART clear after the restart", what));
  gate_check(value[TX_STATUS_OPER_BANK] == bank, $sformatf("%s: OPER_BANK kept", what));
  gate_check(!value[TX_STATUS_COPY_BUSY], $sformatf("%s: no copy-back at the restart", what));
  jump_expect_oper_base(start, what);
  gate_expect(TX_REG_OPER_CYCLE_TIME, 32'(cycle_time), $sformatf("%s: OPER_CYCLE_TIME kept", what));
  gate_expect(TX_REG_OPER_LIST_LEN, list_len, $sformatf("%s: OPER_LIST_LEN kept", what));
  jump_expect_count(what);
endtask

// A jump planned at edge n while a commit is pending: the model's record
// against the commit rule from now (now_j, or the commit's own sample when the
// commit came in the jump's cycle) and against the any-N rule for the restart
task automatic jump_expect_recompute(longint unsigned n, longint unsigned now,
                                     longint unsigned expected, string what);
  mms_txgate_model::jump_t record;
  longint unsigned by_hand;
  string before_text;
  string after_text;
  gate_wait_until_edge(n + 3);
  gate_check(gate_model.jumps.size() > 0 && gate_model.jumps[$].cycle == n, $sformatf(
             "%s: the model saw the jump at edge %0d", what, n));
  if (gate_model.jumps.size() == 0) return;
  record = gate_model.jumps[$];
  gate_check(record.recomputes, $sformatf("%s: a commit is pending at the jump", what));
  by_hand = jump_hand_switch(gate_model.pend_base, gate_model.pend_cycle_time, now);
  jump_check_time(gate_model.pend_start, by_hand, $sformatf("%s: model switch time", what));
  if (expected != 0)
    jump_check_time(gate_model.pend_start, expected, $sformatf("%s: switch time", what));
  if (record.restarts) begin
    by_hand = jump_hand_restart(gate_model.oper_base, gate_model.oper_cycle_time, record.now_ns);
    jump_check_time(record.start_ns, by_hand, $sformatf("%s: model restart time", what));
  end
  before_text = mms_txgate_model::show(record.before_ns);
  after_text  = mms_txgate_model::show(record.now_ns);
  $display("%s: jump at edge %0d from %s to %s, switch at %s, restart %s", what, n, before_text,
           after_text, mms_txgate_model::show(gate_model.pend_start),
           record.restarts ? mms_txgate_model::show(record.start_ns) : "none");
endtask

// After a jump at edge n with a commit pending: the restart at S when it comes
// before the switch, then (when until_switch is set) the switch with its bank
// toggle. RESTART is 1 until the first of the two, PENDING until the switch.
task automatic jump_follow(longint unsigned n, bit until_switch, string what);
  bit restart_first = gate_model.restart_wait && (!gate_model.pending ||
      gate_model.restart_time < gate_model.pend_start);
  bit stopped = gate_model.jumped;
  bit bank = gate_model.oper_bank;
  bit [7:0] admin_states = gate_model.admin_states;
  longint unsigned switch_time = gate_model.pend_start;
  longint unsigned trigger;
  longint unsigned pin_cycle;
  bit [31:0] value;

  gate_wait_until_edge(n + 9);
  jump_expect_status(stopped, gate_model.pending, $sformatf("%s, after the jump", what));
  gate_wait_until_edge(n + 16 - 3);
  jump_expect_count($sformatf("%s, from j + 16", what));

  // Restart first: the old list back at S, the commit still pending. A
  // switch within 12 cycles of it leaves no room for the reads in between.
  if (restart_first) begin
    longint unsigned start = gate_model.restart_time;
    trigger = gate_edge_of(start, gate_edges);
    jump_wait_until(trigger + 3 - 12);
    jump_expect_status(1, 1, $sformatf("%s, just before the restart", what));
    gate_wait_until_edge(trigger + 3 + 1);
    pin_cycle = jump_pin_restart(n, admin_states);
    gate_check(
        pin_cycle == trigger + 3, $sformatf(
        "%s: restart on the pins in cycle %0d, %0d by the model", what, pin_cycle, trigger + 3));
    $display("%s: restart at %s, %0d cycles after the jump", what, mms_txgate_model::show(start),
             pin_cycle - n);
    if (gate_edge_of(switch_time, gate_edges) > gate_edges + 12) begin
      gate_status(value);
      gate_check(!value[TX_STATUS_RESTART] && value[TX_STATUS_PENDING], $sformatf(
                 "%s: RESTART clear and PENDING set after the restart", what));
      gate_check(value[TX_STATUS_OPER_BANK] == bank, $sformatf("%s: OPER_BANK kept", what));
      jump_expect_oper_base(start, $sformatf("%s, restart", what));
    end
  end
  if (!until_switch) return;

  // The switch, held back to its own time
  trigger = gate_edge_of(switch_time, gate_edges);
  if (trigger > gate_edges + 12) begin
    jump_wait_until(trigger + 3 - 12);
    jump_expect_status(stopped && !restart_first, 1, $sformatf("%s, just before the switch", what));
  end
  gate_wait_until_edge(trigger + 3 + 1);
  if (stopped && !restart_first) begin
    gate_check(jump_pin_changes(n + 4, trigger + 2) == 0, $sformatf(
               "%s: gate_states held from j + 3 up to the switch", what));
    gate_check(gate_pin_at(trigger + 3) == gate_model.oper[0].states, $sformatf(
               "%s: the switch on the pins in cycle %0d", what, trigger + 3));
  end
  gate_status(value);
  gate_check(!value[TX_STATUS_PENDING] && !value[TX_STATUS_RESTART], $sformatf(
             "%s: PENDING and RESTART clear after the switch", what));
  gate_check(value[TX_STATUS_OPER_BANK] != bank, $sformatf("%s: OPER_BANK toggled", what));
  gate_check(value[TX_STATUS_COPY_BUSY], $sformatf("%s: copy-back after the switch", what));
  jump_expect_oper_base(switch_time, $sformatf("%s, switch", what));
  $display("%s: switch at %s", what, mms_txgate_model::show(switch_time));
  gate_wait(80);
endtask

// Step back by 1 s on a list of 8 entries with a cycle time of 250,000 ns
task automatic gate_test_jump_back();
  longint unsigned start;
  longint unsigned base = 64'd100 * JUMP_SEC;
  longint unsigned n;
  gate_set_time(base - 10_000);
  gate_enable_settled(8'hC3);
  jump_write_list(8, 30_000);
  gate_write_config(base, 250_000, 8);
  gate_commit(start);
  gate_check(start == base, "switch at the future base {100 s, 0 ns}");
  gate_check_switch(start, "list from {100 s, 0 ns}");
  gate_wait(5_000);

  // Forward to just before {101 s, 300,000,000 ns}, where the list restarts
  n = gate_edges + 4;
  jump_at(n, 64'd101 * JUMP_SEC + 64'd299_997_500);
  jump_expect_restart(n, 64'd101 * JUMP_SEC + 64'd300_000_000,
                      "forward to {101 s, 299,997,500 ns}");

  // Back by 1 s from {101 s, 300,000,500 ns}
  n = gate_edge_of(64'd101 * JUMP_SEC + 64'd300_000_500, gate_edges);
  jump_at(n, 64'd100 * JUMP_SEC + 64'd300_000_500);
  jump_expect_restart(n, 64'd100 * JUMP_SEC + 64'd300_250_000, "back by 1 s");
  gate_wait(90_000);

  // Back past the base: {100 s, 0 ns} in 300,000 ns, now_j = {99 s, 999,000,000 ns}, N = -3
  gate_write(TX_REG_GATE_CTRL, 32'h0000_C300);
  gate_set_time(base - 10_000);
  gate_wait(20);
  gate_write(TX_REG_GATE_CTRL, 32'h0000_C301);
  gate_write_config(base, 300_000, 8);
  gate_commit(start);
  gate_check_switch(start, "second list from {100 s, 0 ns}");
  gate_wait(20_000);
  n = gate_edges + 4;
  jump_at(n, base - 1_000_000);
  jump_expect_restart(n, base - 900_000, "back past the base to {99 s, 999,000,000 ns}");
  gate_wait(100_000);
  jump_finish();
endtask

// Steps back by more than 1,000 ns and less than one cycle time
task automatic gate_test_jump_back_short();
  longint unsigned start;
  longint distances[3] = '{1_500, 17_000, 39_999};
  gate_set_time(64'd1_000_000_000 * 64'd2_100 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 9_000);
  jump_run_list(gate_now() - gate_range(0, 1_000_000), 40_000, 4, start);
  foreach (distances[i]) begin
    longint unsigned n;
    gate_wait(gate_range(1_000, 14_000));
    n = gate_edges + 4;
    jump_by(n, -distances[i]);
    jump_expect_restart(n, 0, $sformatf("back by %0d ns", distances[i]));
    gate_wait(gate_range(500, 3_000));
  end
  gate_wait(14_000);
  jump_finish();
endtask

// Step forward by 1 s over a list of 8 entries in 250,000 ns: no replay
task automatic gate_test_jump_forward_far();
  longint unsigned start;
  longint unsigned n;
  longint unsigned applied_before;
  longint unsigned restart_cycle = 0;
  int replayed = 0;
  gate_set_time(64'd1_000_000_000 * 64'd500 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(8, 30_000);
  jump_run_list(0, 250_000, 8, start);
  gate_wait(gate_range(20_000, 90_000));
  n = gate_edges + 4;
  applied_before = gate_model.applied.size();
  jump_by(n, 1_000_000_000);
  jump_expect_restart(n, 0, "forward by 1 s");

  // Nothing between j + 3 and the restart, on the pins or in the model
  for (int i = applied_before; i < gate_model.applied.size(); i++)
    if (gate_model.applied[i].trigger_cycle >= n && !gate_model.applied[i].is_restart) replayed++;
    else if (gate_model.applied[i].is_restart) restart_cycle = gate_model.applied[i].apply_cycle;
  gate_check(replayed == 0, $sformatf("%0d events of the passed second took effect", replayed));
  gate_check(restart_cycle > n + 4 && jump_pin_changes(n + 4, restart_cycle - 1) == 0,
             "gate_states held from j + 3 up to the restart");
  gate_figure("jump_forward_restart_ns", (restart_cycle - 3 - n) * 16 / 5, "252,000 ns at most",
              (restart_cycle - 3 - n) * 16 / 5 <= 252_000 + 4);
  gate_wait(90_000);
  jump_finish();
endtask

// Steps forward of more than 1,000 ns that stay inside one entry
task automatic gate_test_jump_forward_entry();
  longint unsigned start;
  int entries[2] = '{1, 3};
  gate_set_time(64'd1_000_000_000 * 64'd3_300 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 20_000);
  jump_run_list(gate_now() + 3_000, 80_000, 4, start);
  foreach (entries[i]) begin
    longint unsigned entry_time;
    longint unsigned n;
    longint distance = gate_range(1_001, 12_000);
    string what;
    entry_time = gate_model.list_cycle_start + 64'(entries[i]) * 20_000;
    if (entry_time < gate_now() + 1_000) entry_time += 80_000;
    n = gate_edge_of(entry_time + 2_000, gate_edges);
    jump_by(n, distance);
    gate_check(gate_time_at(n) < entry_time + 20_000, "the jump lands inside the same entry");
    what = $sformatf("forward by %0d ns inside entry %0d", distance, entries[i]);
    jump_expect_restart(n, 0, what);
    gate_wait(30_000);
  end
  jump_finish();
endtask

// Jumps while a commit is pending, with its switch time known and while it
// may still be computed, and a commit in the cycle of the jump. The list
// restarts at S unless the switch comes first.
task automatic gate_test_jump_pending();
  longint unsigned start;
  longint unsigned base;
  longint unsigned n;
  longint unsigned w;
  int delays[7] = '{0, 1, 2, 3, 5, 8, 20};
  gate_set_time(64'd1_000_000_000 * 64'd7_000 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 2_000);
  jump_run_list(gate_now() + 3_000, 10_000, 4, start);
  gate_wait(3_000);

  // Base still past now_j + 2,000 ns: kept, and the list runs from S up to it
  base = gate_now() + 80_000;
  gate_write_config(base, 7_000, 3);
  gate_commit(start);
  gate_wait(300);
  n = gate_edges + 4;
  jump_by(n, 30_000);
  jump_expect_recompute(n, gate_time_at(n), base, "base kept");
  jump_follow(n, 1, "base kept");
  gate_wait(2_000);

  // Base 1 ms ahead and steps of 1,500 ns back and forward in the wait
  for (int round = 0; round < 2; round++) begin
    string what = $sformatf("base 1 ms ahead, %s 1,500 ns", round == 0 ? "back" : "forward");
    base = gate_now() + 1_000_000;
    gate_write_config(base, 7_000, 3);
    gate_commit(start);
    gate_wait(gate_range(1_000, 20_000));
    n = gate_edges + 4;
    jump_by(n, round == 0 ? -1_500 : 1_500);
    jump_expect_recompute(n, gate_time_at(n), base, what);
    gate_check(gate_model.restart_wait && gate_model.restart_time < base, $sformatf(
               "%s: the list restarts before the switch", what));
    jump_follow(n, 1, what);
    gate_wait(2_000);
  end

  // A switch time passed by the jump: computed again
  base = gate_now() + 20_000;
  gate_write_config(base, 7_000, 3);
  gate_commit(start);
  gate_wait(300);
  n = gate_edges + 4;
  jump_by(n, 1_000_000_000);
  jump_expect_recompute(n, gate_time_at(n), 0, "passed by 1 s");
  jump_follow(n, 1, "passed by 1 s");
  gate_wait(2_000);

  // A switch time at S, which ends the wait, and one 1 ns after it
  for (int round = 0; round < 2; round++) begin
    string what = round == 0 ? "switch at S" : "switch 1 ns after S";
    base = gate_model.oper_base + 64'(round);
    gate_write_config(base, 32'(gate_model.oper_cycle_time), 3);
    gate_commit(start);
    gate_wait(300);
    n = gate_edges + 4;
    jump_by(n, -4_000);
    jump_expect_recompute(n, gate_time_at(n), 0, what);
    gate_check(
        (gate_model.restart_wait && gate_model.restart_time < gate_model.pend_start) ==
                   (round == 1),
        $sformatf("%s: the order the case is meant for", what));
    jump_follow(n, 1, what);
    gate_wait(2_000);
  end

  // Back by 2 s: the base lies far ahead and is kept, the list restarts; a
  // second jump brings time near the base
  base = gate_now() + 10_000;
  gate_write_config(base, 7_000, 3);
  gate_commit(start);
  gate_wait(300);
  n = gate_edges + 4;
  jump_by(n, -2_000_000_000);
  jump_expect_recompute(n, gate_time_at(n), base, "back by 2 s");
  jump_follow(n, 0, "back by 2 s");
  gate_wait(2_000);
  n = gate_edges + 4;
  jump_at(n, base - 6_000);
  jump_expect_recompute(n, gate_time_at(n), base, "forward again to 6,000 ns before the base");
  jump_follow(n, 1, "forward again to 6,000 ns before the base");
  gate_wait(2_000);

  // Jumps a few cycles after the commit, while its switch time may still be computed
  foreach (delays[i]) begin
    longint distance = i % 2 ? -50_000 : 50_000;
    string  what = $sformatf("jump of %0d ns %0d cycles after the commit", distance, delays[i]);
    w = gate_edges + 40;
    base = gate_time_at(w + 1) - gate_range(0, 300_000);
    gate_write_config(base, 7_000, 3);
    w = gate_edges + 40;
    n = w + 64'(delays[i]);
    jump_by(n, distance);
    gate_commit_at(w, start);
    gate_check(gate_access_edge == w, $sformatf(
               "commit completed at edge %0d, %0d planned", gate_access_edge, w));

    // In the jump's own cycle the commit takes its own sample, which lies past the jump
    if (delays[i] == 0) begin
      gate_wait_until_edge(n + 3);
      jump_check_time(gate_model.pend_start, jump_hand_switch(base, 7_000, gate_time_at(w + 1)),
                      $sformatf("%s: model switch time", what));
    end else jump_expect_recompute(n, gate_time_at(n), 0, what);
    jump_follow(n, 1, what);
    gate_wait(2_000);
  end
  jump_finish();
endtask

// A jump during the copy-back: the copy completes and the restart makes no copy
task automatic gate_test_jump_copyback();
  longint unsigned start;
  longint unsigned trigger;
  longint unsigned n;
  bit [31:0] value;
  bit [31:0] words[64];
  gate_set_time(64'd1_000_000_000 * 64'd77 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 2_000);
  jump_run_list(gate_now() + 3_000, 9_000, 4, start);
  gate_wait(2_000);

  // A second list, and a jump 10 cycles after its switch
  jump_write_list(5, 600);
  gate_write_config(gate_now() + 5_000, 3_300, 5);
  for (int i = 0; i < 64; i++) gate_read(TX_REG_LIST_BASE + 12'(4 * i), words[i]);
  gate_commit(start);
  trigger = gate_edge_of(start, gate_edges);
  n = trigger + 3 + 10;
  jump_by(n, -4_000);
  gate_wait_until_edge(n + 1);
  gate_read(TX_REG_STATUS, value);
  gate_check(value[TX_STATUS_COPY_BUSY], $sformatf(
             "COPY_BUSY at edge %0d, just after the jump", gate_access_edge));
  begin
    longint unsigned busy_edge = gate_access_edge;
    do begin
      gate_read(TX_REG_STATUS, value);
      if (value[TX_STATUS_COPY_BUSY]) busy_edge = gate_access_edge;
    end while (value[TX_STATUS_COPY_BUSY] && gate_edges < trigger + 400);
    gate_figure("copy_busy_after_switch_with_jump", longint'(busy_edge) - longint'(trigger + 3),
                "64 cycles at most", busy_edge < trigger + 3 + 64);
  end
  for (int i = 0; i < 64; i++)
    gate_expect(TX_REG_LIST_BASE + 12'(4 * i), words[i], $sformatf(
                "admin list word %0d after the copy", i));
  jump_expect_restart(n, 0, "back by 4,000 ns during the copy-back");
  for (int i = 0; i < 64; i++)
    gate_expect(TX_REG_LIST_BASE + 12'(4 * i), words[i], $sformatf(
                "admin list word %0d after the restart", i));
  gate_wait(3_000);
  jump_finish();
endtask

// A second jump before the restart computes the restart time again
task automatic gate_test_jump_twice();
  longint unsigned start;
  longint steps[2][2] = '{'{-3_000, 2_000_000_000}, '{5_000, -20_000}};
  gate_set_time(64'd1_000_000_000 * 64'd4_400 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 7_000);
  jump_run_list(gate_now() + 3_000, 30_000, 4, start);
  foreach (steps[i]) begin
    longint unsigned first;
    longint unsigned n;
    gate_wait(gate_range(2_000, 9_000));
    n = gate_edges + 4;
    jump_by(n, steps[i][0]);
    gate_wait_until_edge(n + 100);
    first = gate_model.restart_time;
    jump_expect_status(1, 0, "after the first jump");
    n = gate_edges + 4;
    jump_by(n, steps[i][1]);
    jump_expect_restart(n, 0, $sformatf("jumps of %0d ns and %0d ns", steps[i][0], steps[i][1]));
    $display("first restart time %s replaced", mms_txgate_model::show(first));
    gate_wait(3_000);
  end
  jump_finish();
endtask

// Commits while the restart time is still being computed. Every round runs a
// list, plans a jump to 5,000 ns before a grid point G of it, so that S = G,
// and commits at edge j + d, for every d from 0 to 100, which spans the 97
// cycles in which the restart time becomes known and a few cycles past them.
// Half the rounds jump forward (base behind the new time), half jump back past
// the base (N negative). The new base lies 1 ns before S, at S, half a cycle
// time after S, or in the past with a grid point at M or at M + 1 ns, where M
// is the commit's own sample plus 2,000 ns. A switch time computed from any
// other sample moves by one cycle time in the last two.
task automatic gate_test_jump_commit_computing();
  longint unsigned start;
  int rounds = 0;
  int switch_first = 0;
  int unsigned intervals[4] = '{1_100, 1_700, 2_300, 900};
  string base_names[8] = '{
      "S - 1",
      "S",
      "S + half a cycle",
      "in the past, grid at M + 1",
      "S - 1",
      "S",
      "S + half a cycle",
      "in the past, grid at M"
  };
  gate_set_time(64'd1_000_000_000 * 64'd5_800 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  foreach (intervals[i]) gate_write_entry(i, jump_ops[i], 8'(1 << i), intervals[i]);
  jump_run_list(gate_now() + 3_000, 6_000, 4, start);
  gate_wait(2_000);
  for (int back = 0; back < 2; back++) begin
    for (int d = 0; d <= 100; d++) begin
      longint unsigned cycle_time = gate_model.oper_cycle_time;
      longint unsigned new_cycle = 64'd6_000 + 64'd1_000 * 64'(d % 3);
      longint unsigned grid;
      longint unsigned base;
      longint unsigned n;
      longint unsigned w;
      string what;

      // Restart point G on the running list's grid
      if (back) grid = gate_model.oper_base - 2 * cycle_time;
      else begin
        grid = gate_model.oper_base;
        while (grid < gate_now() + 30_000) grid += cycle_time;
      end
      n = gate_edges + 40;
      w = n + 64'(d);
      jump_at(n, grid - 5_000);
      case (d % 4)
        0: base = grid - 1;
        1: base = grid;
        2: base = grid + new_cycle / 2 + 1;
        default: base = gate_time_at(w + 1) + 2_000 + 64'(d % 8 == 3) - 64'(1 + d % 3) * new_cycle;
      endcase
      what = $sformatf(
          "%s, commit at j + %0d, base %s",
          back ? "back past the base" : "forward",
          d,
          base_names[d%8]
      );
      gate_write_config(base, 32'(new_cycle), 3);

      // The commit completing at edge w = j + d
      gate_commit_at(w, start);
      gate_check(gate_access_edge == w, $sformatf(
                 "%s: commit completed at edge %0d, %0d planned", what, gate_access_edge, w));

      // List reads while the commit waits, which move the list read index off entry 0
      for (int k = 0; gate_edges < n + 110; k++) begin
        int index = 1 + k % 3;
        mms_txgate_model::entry_t entry = gate_model.admin[index];
        if (k % 2)
          gate_expect(TX_REG_LIST_BASE + 12'(8 * index + 4), entry.interval, $sformatf(
                      "%s: interval of admin entry %0d", what, index));
        else
          gate_expect(TX_REG_LIST_BASE + 12'(8 * index), {22'd0, entry.op, entry.states}, $sformatf(
                      "%s: word 0 of admin entry %0d", what, index));
      end
      gate_wait_until_edge(n + 3);
      gate_check(gate_model.jumps.size() > 0 && gate_model.jumps[$].cycle == n, $sformatf(
                 "%s: the model saw the jump at edge %0d", what, n));
      if (gate_model.jumps.size() == 0) break;
      gate_check(gate_model.jumps[$].restarts && !gate_model.jumps[$].recomputes, $sformatf(
                 "%s: the jump restarts the list with nothing pending", what));
      jump_check_time(gate_model.jumps[$].start_ns, jump_hand_restart(
                      gate_model.oper_base, cycle_time, gate_time_at(n)), $sformatf(
                      "%s: model restart time", what));
      jump_check_time(gate_model.jumps[$].start_ns, grid, $sformatf("%s: restart time", what));

      // The switch time follows the commit rule from the commit's own sample
      jump_check_time(start, jump_hand_switch(base, new_cycle, gate_time_at(w + 1)), $sformatf(
                      "%s: switch time", what));
      if (!(gate_model.restart_wait && gate_model.restart_time < start)) switch_first++;
      jump_follow(n, 1, what);

      // A full list cycle of the new list before the next jump
      gate_wait(3_000);
      rounds++;
    end
  end
  $display("rounds %0d, switch at or before S in %0d", rounds, switch_first);
  gate_check(rounds == 202, "every round ran");
  gate_check(switch_first > 0 && switch_first < rounds, "both orders of restart and switch occur");
  jump_finish();
endtask

// A commit while RESTART is 1 goes pending; the list still restarts at S
// unless the switch comes first
task automatic gate_test_jump_commit();
  longint unsigned start;
  if ($test$plusargs("computing")) begin
    gate_test_jump_commit_computing();
    return;
  end
  gate_set_time(64'd1_000_000_000 * 64'd5_500 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 5_000);
  jump_run_list(gate_now() + 3_000, 20_000, 4, start);
  for (int round = 0; round < 2; round++) begin
    string what = round == 0 ? "commit while RESTART is 1, switch after S" :
        "commit while RESTART is 1, switch 1 ns before S";
    longint unsigned cycle_start;
    longint unsigned n;
    longint unsigned restart;
    longint unsigned base;

    // A step back by 5,000 ns to 1,000 ns into a list cycle, so that S lies 19,000 ns ahead
    gate_wait(gate_range(2_000, 6_000));
    cycle_start = gate_model.list_cycle_start;
    while (cycle_start < gate_now() + 1_000) cycle_start += 20_000;
    n = gate_edge_of(cycle_start + 6_000, gate_edges) + 1;
    jump_at(n, cycle_start + 1_000);
    gate_wait_until_edge(n + 100);
    restart = gate_model.restart_time;
    jump_check_time(restart, cycle_start + 20_000, $sformatf("%s: restart time", what));
    jump_expect_status(1, 0, "after the jump");

    // Round 0 switches three cycle times after S, round 1 just before it
    jump_write_list(3, 1_500);
    base = round == 0 ? restart + 3 * 20_000 + 1_234 : restart - 1;
    gate_write_config(base, 20_000, 3);
    gate_commit(start);
    jump_check_time(start, base, $sformatf("%s: switch time", what));
    jump_expect_status(1, 1, $sformatf("%s, accepted", what));
    jump_follow(n, 1, what);
    gate_wait(3_000);
  end
  jump_finish();
endtask

// GATE_EN cleared during the wait drops the restart; no count while disabled
task automatic gate_test_jump_disable();
  int offsets[4] = '{-1, 0, 1, 10};
  longint unsigned start;
  longint unsigned n;
  longint unsigned restart;
  bit [31:0] value;
  int unsigned count;
  gate_set_time(64'd1_000_000_000 * 64'd6_600 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 3_000);
  jump_run_list(gate_now() + 3_000, 12_000, 4, start);
  gate_wait(2_000);
  n = gate_edges + 4;
  jump_by(n, -6_000);
  gate_wait_until_edge(n + 200);
  restart = gate_model.restart_time;
  jump_expect_status(1, 0, "after the jump");
  gate_write(TX_REG_GATE_CTRL, 32'h0000_5A00);
  gate_wait(20);
  jump_expect_status(0, 0, "GATE_EN cleared during the wait");
  gate_wait_until_edge(gate_edge_of(restart, gate_edges) + 500);
  gate_check(gate_states === 8'h5A, "no restart after GATE_EN was cleared");
  jump_expect_status(0, 0, "past the dropped restart time");
  count = gate_model.time_jumps;
  jump_expect_count("before a jump with the gate disabled");

  // Disabled: not counted
  n = gate_edges + 4;
  jump_by(n, 1_000_000_000);
  gate_wait(200);
  gate_check(gate_model.time_jumps == count, "the model counts no jump with the gate disabled");
  jump_expect_count("jump with the gate disabled");

  // Enabled with no list and nothing pending: counted only
  gate_write(TX_REG_GATE_CTRL, 32'h0000_6601);
  gate_wait(200);
  n = gate_edges + 4;
  jump_by(n, -3_000);
  gate_wait(200);
  gate_check(gate_model.time_jumps == count + 1, "a jump with no list running is counted");
  jump_expect_count("jump with no list running");
  jump_expect_status(0, 0, "jump with no list running");
  gate_check(gate_states === 8'h66, "ADMIN_GATE_STATES after a jump with no list running");

  // Enabled with no list and a commit pending: the switch time is computed
  // again, RESTART stays 0
  begin
    longint unsigned base = gate_now() - 4_000;
    gate_write_config(base, 12_000, 4);
    gate_commit(start);
    gate_wait(200);
    n = gate_edges + 4;
    jump_by(n, 30_000);
    jump_expect_recompute(n, gate_time_at(n), 0, "jump with no list and a commit pending");
    gate_check(!gate_model.jumps[$].restarts, "no list to restart");
    jump_follow(n, 1, "jump with no list and a commit pending");
  end

  // A jump that restarts the list again
  gate_wait(2_000);
  n = gate_edges + 4;
  jump_by(n, -2_500);
  jump_expect_restart(n, 0, "jump after enabling again");
  gate_wait(2_000);

  // GATE_EN cleared at edge j - 1, j, j + 1 and j + 10: the jump counts
  // from j on, and no restart follows
  foreach (offsets[i]) begin
    longint unsigned w;
    bit [7:0] states = 8'h30 + 8'(i);
    string what = $sformatf(
        "GATE_EN cleared at edge j %s %0d",
        offsets[i] < 0 ? "-" : "+",
        offsets[i] < 0 ? -offsets[i] : offsets[i]
    );
    gate_write(TX_REG_GATE_CTRL, 32'h0000_C301);
    jump_run_list(gate_now() + 3_000, 12_000, 4, start);
    gate_wait(gate_range(1_000, 3_000));
    count = gate_model.time_jumps;
    n = gate_edges + 40;
    w = longint'(n) + offsets[i];
    jump_by(n, -4_000);
    gate_write_at(w, TX_REG_GATE_CTRL, {16'd0, states, 8'd0});
    gate_check(gate_access_edge == w, $sformatf(
               "%s: write completed at edge %0d", what, gate_access_edge));
    gate_wait(20);
    gate_check(gate_model.time_jumps == count + (offsets[i] >= 0), $sformatf(
               "%s: the model counts the jump only with GATE_EN 1 in cycle j", what));
    jump_expect_status(0, 0, what);
    jump_expect_count(what);
    gate_wait_until_edge(gate_edge_of(gate_time_at(n) + 2_000 + 12_000, gate_edges) + 100);
    gate_check(gate_pin_at(w + 3) == states && jump_pin_changes(w + 4, gate_edges) == 0, $sformatf(
               "%s: ADMIN_GATE_STATES 0x%02x from w + 3 on, no restart", what, states));
  end
  jump_finish();
endtask

// Steps of exactly 1,000 ns are small, steps of 1,001 ns are jumps
task automatic gate_test_jump_limit();
  longint unsigned start;
  longint steps[6] = '{-1_000, 1_000, -1_001, 1_001, -999, 999};
  gate_set_time(64'd1_000_000_000 * 64'd8_800 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 3_000);
  jump_run_list(gate_now() + 3_000, 12_000, 4, start);
  foreach (steps[i]) begin
    longint unsigned n;
    int unsigned count = gate_model.time_jumps;
    bit jump = steps[i] > 1_000 || steps[i] < -1_000;
    gate_wait(gate_range(1_000, 4_000));
    n = gate_edges + 4;
    jump_by(n, steps[i]);
    if (jump) jump_expect_restart(n, 0, $sformatf("step of %0d ns", steps[i]));
    else begin
      gate_wait_until_edge(n + 200);
      gate_check(gate_model.time_jumps == count, $sformatf(
                 "step of %0d ns is small in the model", steps[i]));
      jump_expect_status(0, 0, $sformatf("step of %0d ns", steps[i]));
      jump_expect_count($sformatf("step of %0d ns", steps[i]));
    end
  end
  gate_wait(4_000);
  jump_finish();
endtask

// A jump in the cycles around a gate event: the event takes effect only when
// its cycle t lies before the jump
task automatic gate_test_jump_event();
  longint unsigned start;
  int offsets[5] = '{-1, 0, 1, 2, 1};
  gate_set_time(64'd1_000_000_000 * 64'd9_100 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 2_500);
  jump_run_list(gate_now() + 3_000, 10_000, 4, start);
  foreach (offsets[i]) begin
    longint unsigned event_time;
    longint unsigned t;
    longint unsigned n;
    longint distance = i == 4 ? -2_000 : 2_000;
    bit [7:0] earlier = gate_model.oper[1].states;
    bit [7:0] after = gate_model.oper[2].states;
    gate_wait(gate_range(1_000, 3_000));
    event_time = gate_model.list_cycle_start + 5_000;
    if (event_time < gate_now() + 2_000) event_time += 10_000;
    t = gate_edge_of(event_time, gate_edges);
    n = t + 64'(offsets[i]);
    jump_by(n, distance);
    jump_expect_restart(n, 0, $sformatf("jump of %0d ns in cycle t + (%0d)", distance, offsets[i]));
    if (offsets[i] >= 1) begin
      gate_check(gate_pin_at(t + 3) == after, $sformatf(
                 "event with t = j - %0d took effect in cycle t + 3", offsets[i]));
      gate_check(gate_pin_at(n + 3) == gate_model.admin_states, "ADMIN_GATE_STATES in cycle j + 3");
    end else
      gate_check(gate_pin_at(n + 2) == earlier, $sformatf(
                 "event with t = j + %0d did not take effect", -offsets[i]));
  end

  // Two events in one sample (an entry cut to 2 ns): with the jump in cycle
  // t + 1 the second one, due in cycle j + 3, never takes effect
  gate_write_entry(0, 2'd1, 8'h10, 998);
  gate_write_entry(1, 2'd2, 8'h20, 64);
  jump_run_list(gate_now() + 3_000, 1_000, 2, start);
  for (int gap = 1; gap <= 2; gap++) begin
    longint unsigned cut_time;
    longint unsigned t;
    longint unsigned n;
    int tries = 0;
    gate_wait(gate_range(1_000, 2_000));
    do begin
      cut_time = gate_model.list_cycle_start + 64'(tries) * 1_000 + 998;
      t = gate_edge_of(cut_time, gate_edges);
      tries++;
    end while ((t < gate_edges + 40 || gate_edge_of(
        cut_time + 2, gate_edges
    ) != t) && tries < 50);
    gate_check(tries < 50, "two events fall in one sample");
    n = t + 64'(gap);
    jump_by(n, 3_000);
    jump_expect_restart(n, 0, $sformatf("jump in cycle t + %0d of two events", gap));
    gate_check(gate_pin_at(t + 3) == 8'h20, "the first event took effect in cycle t + 3");
    if (gap == 1)
      gate_check(gate_pin_at(t + 4) == gate_model.admin_states,
                 "the second event, due in cycle j + 3, did not take effect");
    else gate_check(gate_pin_at(t + 4) == 8'h10, "the second event took effect in cycle t + 4");
  end
  // A switch 1 ns after an old event, both in one sample, and the jump in
  // cycle t + 1: the switch would appear in cycle j + 3, so it does not take
  // effect and the commit stays pending with a new switch time
  begin
    longint unsigned event_time;
    longint unsigned t;
    longint unsigned n;
    bit bank = gate_model.oper_bank;
    bit [31:0] value;
    int tries = 0;
    gate_wait(gate_range(1_000, 2_000));
    do begin
      event_time = gate_model.list_cycle_start + 64'(tries) * 1_000 + 998;
      t = gate_edge_of(event_time, gate_edges);
      tries++;
    end while ((event_time < gate_now() + 4_000 || gate_edge_of(
        event_time + 1, gate_edges
    ) != t) && tries < 50);
    gate_check(tries < 50, "an event and the switch fall in one sample");
    jump_write_list(3, 1_500);
    gate_write_config(event_time + 1, 5_000, 3);
    gate_commit(start);
    n = t + 1;
    jump_by(n, 3_000);
    jump_expect_recompute(n, gate_time_at(n), 0, "switch due in cycle j + 3");
    gate_check(gate_model.jumps[$].switch_undone, "the model held the switch back");
    gate_check(gate_pin_at(t + 3) == 8'h20, "the old event took effect in cycle t + 3");
    gate_check(gate_pin_at(t + 4) == gate_model.admin_states,
               "the switch, due in cycle j + 3, did not take effect");
    gate_status(value);
    gate_check(value[TX_STATUS_PENDING] && value[TX_STATUS_OPER_BANK] == bank,
               "PENDING set and OPER_BANK unchanged after the held-back switch");
    jump_follow(n, 1, "switch due in cycle j + 3");
  end
  $display("events dropped at the jumps: %0d", gate_model.events_dropped);
  gate_check(gate_model.events_dropped == 1,
             "the model dropped exactly the event due in cycle j + 3");
  gate_wait(3_000);
  jump_finish();
endtask

// Random lists under random time steps: small ones, with catch-up, and
// jumps; with +commits also commits of new base times between the steps
task automatic gate_test_jump_random();
  longint unsigned start;
  bit commits = $test$plusargs("commits");
  int commits_made = 0;
  gate_set_time(gate_range(10, 4_000_000_000) * JUMP_SEC + gate_range(0, 999_999_999));
  gate_enable_settled(8'(gate_rnd()));
  for (int round = 0; round < 6; round++) begin
    int length = int'(gate_range(1, 8));
    int unsigned cycle_time = 32'(gate_range(1_000, 20_000));
    gate_write_random_list(length, 300, 3_000);
    gate_write_config(gate_now() - gate_range(0, 2_000_000_000), cycle_time, length);
    gate_commit(start);
    gate_wait_switch(start);
    for (int step = 0; step < 8; step++) begin
      longint distance;
      case (gate_range(
          0, 4
      ))
        0: distance = -gate_range(13, 1_000);
        1: distance = gate_range(13, 1_000);
        2: distance = -gate_range(1_001, 3_000_000_000);
        3: distance = gate_range(1_001, 3_000_000_000);
        default: distance = gate_range(1_001, 30_000);
      endcase
      gate_wait(gate_range(200, 8_000));
      if (commits && chance_gate(40) && gate_model.commit_allowed()) begin
        longint unsigned base = chance_gate(
            50
        ) ? gate_now() - gate_range(
            0, 1_000_000
        ) : gate_now() + gate_range(
            2_500, 60_000
        );
        gate_write_base(base);
        gate_commit(start);
        commits_made++;
        gate_wait(gate_range(0, 300));
      end
      jump_by(gate_edges + 4, distance);
      $display("round %0d: step of %0d ns at edge %0d", round, distance, gate_edges + 4);
    end
    gate_wait(gate_range(7_000, 12_000));

    // A commit still pending switches first, or is dropped with GATE_EN when it lies far ahead
    if (gate_model.pending) begin
      if (gate_model.pend_start < gate_now() + 300_000) gate_wait_switch(gate_model.pend_start);
      else begin
        gate_write(TX_REG_GATE_CTRL, {16'd0, gate_model.admin_states, 8'd0});
        gate_wait(20);
        gate_write(TX_REG_GATE_CTRL, {16'd0, gate_model.admin_states, 8'd1});
      end
    end
    gate_wait(80);
  end
  jump_finish();
  $display("time jumps %0d, events dropped by them %0d, events applied %0d, commits %0d",
           gate_model.time_jumps, gate_model.events_dropped, gate_model.applied.size(),
           commits_made);
  if (commits) gate_check(commits_made > 0, "commits made between the steps");
endtask

// Random lists under traffic with jumps. ADMIN_GATE_STATES stands for a
// release, so that the bench model sees hold fall when a jump stops the list.
task automatic gate_test_jump_traffic();
  longint unsigned start;
  for (int states = 0; states < 192; states++) set_state_op(8'(states), states >> 6);
  gate_set_time(64'd1_000_000_000 * 64'd432 + gate_range(0, 999_000_000));
  gate_write(TX_REG_CTRL, 32'h0000_0007 | 32'(gate_range(0, 1)) << 4);
  gate_enable_settled(8'h95);
  send_random(PRE, 120, 1, 1500);
  send_random(EXP, 60, 1, 300);
  u_exp_src.gap_percent = 60;
  u_exp_src.gap_max = 300;
  for (int round = 0; round < 4; round++) begin
    int length = int'(gate_range(2, 6));
    int unsigned cycle_time = 32'(gate_range(2_000, 9_000));
    for (int i = 0; i < mms_txgate_model::DEPTH; i++) begin
      bit [1:0] op = 2'(gate_range(0, 2));
      gate_write_entry(i, op, {op, 6'(gate_rnd())}, 32'(gate_range(200, 3_000)));
    end
    gate_write_config(gate_now() - gate_range(0, 1_000_000), cycle_time, length);
    gate_commit(start);
    gate_wait_switch(start);
    for (int step = 0; step < 2; step++) begin
      gate_wait(gate_range(1_000, 4_000));
      jump_by(gate_edges + 4, chance_gate(50) ? -gate_range(1_001, 50_000) : gate_range(
              1_001, 1_000_000));
    end
    gate_wait(gate_range(4_000, 9_000));
  end
  jump_finish();
  wait_sent();
endtask

// A jump while entry 1 holds, on a list whose entry 0 is SetGateStates. Hold
// is low from j + 3 and stays low at the restart, so a preemptable frame
// offered after the restart goes out as on a quiet line. ADMIN_GATE_STATES
// stands for a release, as in the traffic test above.
task automatic gate_test_jump_restart_hold();
  longint unsigned start;
  longint unsigned n;
  longint unsigned restart;
  longint unsigned t;
  longint rule_edge;
  txtb_frame frame;
  bit [31:0] value;
  set_state_op(8'h95, 2);
  set_state_op(8'h21, 0);
  set_state_op(8'h22, 1);
  gate_set_time(64'd1_000_000_000 * 64'd6_300 + gate_range(0, 999_000_000));
  gate_write(TX_REG_CTRL, 32'h0000_0007);
  gate_enable_settled(8'h95);
  gate_write_entry(0, 2'd0, 8'h21, 4_000);
  gate_write_entry(1, 2'd1, 8'h22, 6_000);
  jump_run_list(gate_now() + 3_000, 10_000, 2, start);

  // Into entry 1 of the second list cycle, hold high
  gate_wait_until_edge(gate_edge_of(start + 15_000, gate_edges));
  gate_status(value);
  switch_expect_hold(value, 1, "restart, entry 1 before the jump");

  // Back by 5,000 ns: stopped with hold low, restart at the next list cycle
  n = gate_edges + 4;
  jump_by(n, -5_000);
  gate_wait_until_edge(n + 3 + 10);
  gate_status(value);
  switch_expect_hold(value, 0, "restart, stopped by the jump");
  gate_check(value[TX_STATUS_RESTART], "restart: STATUS.RESTART after the jump");
  restart = gate_model.restart_time;
  jump_check_time(restart, jump_hand_restart(
                  gate_model.oper_base, 10_000, gate_model.jumps[$].now_ns),
                  "restart: model restart time");
  t = gate_edge_of(restart, n);
  frame = new_frame(PRE, 200);
  frame.not_before = t + 3 + 30;
  send(frame);

  // Entry 0 again, SetGateStates, with hold low
  gate_wait_until_edge(t + 3 + 10);
  gate_status(value);
  switch_expect_hold(value, 0, "restart, entry 0 after the restart");
  gate_check(!value[TX_STATUS_RESTART] && value[13:9] == 0, $sformatf(
             "restart: STATUS 0x%08x after the restart, RESTART 0 and ENTRY 0 expected", value));
  gate_check(gate_pin_at(t + 3) == 8'h21, $sformatf(
             "restart: gate_states 0x%02x in cycle t + 3, 0x21 expected", gate_pin_at(t + 3)));
  gate_wait_until_edge(t + 3 + 400);
  wait_cycles(LAG + 60);
  rule_edge = frame.taken(frame.beats() < 8 ? frame.beats() - 1 : 7);
  gate_check(rule_edge > 0 && frame.w0_taken == rule_edge + 6, $sformatf(
             "restart: W0 taken at edge %0d, start rule met at edge %0d, e + 6 expected",
             frame.w0_taken,
             rule_edge
             ));
  jump_finish();
  wait_sent();
endtask

// A restart or switch time passed through small steps forward before it is
// known takes effect once both are known: the restart alone by cycle j + 99,
// with a commit pending the earlier of the two by j + 190
task automatic gate_test_jump_late();
  longint unsigned start;
  gate_set_time(64'd1_000_000_000 * 64'd2_900 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(2, 400);
  jump_run_list(gate_now() + 3_000, 1_000, 2, start);
  for (int round = 0; round < 3; round++) begin
    longint unsigned n;
    longint unsigned pin_cycle = 0;
    longint unsigned due;
    longint unsigned earliest;
    int limit = round == 1 ? 190 : 99;
    bit [31:0] value;
    bit bank;
    string what;
    case (round)
      0: what = "restart, four steps of 1,000 ns";
      1: what = "restart and a switch 1 ns after it";
      default: what = "restart, 100 steps of 1,000 ns";
    endcase
    gate_wait(gate_range(1_000, 3_000));
    if (round == 1) begin
      gate_write_config(gate_model.oper_base + 1, 1_000, 2);
      gate_commit(start);
    end
    bank = gate_model.oper_bank;
    n = gate_edges + 4;
    jump_by(n, -5_000);
    for (int k = 1; k <= (round == 2 ? 100 : 4); k++)
    jump_by(n + (round == 2 ? 64'(k) : 10 * 64'(k)), 1_000);
    gate_wait_until_edge(n + 3);
    due = gate_model.restart_time;
    earliest = gate_edge_of(due, n) + 3;
    gate_check(
        earliest < n + 90, $sformatf(
        "%s: time passed %s in cycle j + %0d", what, mms_txgate_model::show(due), earliest - 3 - n
        ));
    if (round == 1)
      jump_check_time(gate_model.pend_start, due + 1, $sformatf("%s: switch time", what));
    gate_wait_until_edge(n + 260);
    foreach (gate_pin_changes[i])
    if (pin_cycle == 0 && gate_pin_changes[i].cycle > n + 3) pin_cycle = gate_pin_changes[i].cycle;
    gate_check(gate_pin_at(n + 3) == 8'hC3, $sformatf("%s: ADMIN_GATE_STATES from j + 3", what));
    gate_check(pin_cycle >= earliest && pin_cycle <= n + limit, $sformatf(
               "%s: restart in cycle j + %0d, j + %0d to j + %0d expected",
               what,
               pin_cycle - n,
               earliest - n,
               limit
               ));
    $display("%s: due at %s, took effect in cycle j + %0d", what, mms_txgate_model::show(due),
             pin_cycle - n);
    gate_status(value);
    gate_check(!value[TX_STATUS_RESTART] && !value[TX_STATUS_PENDING], $sformatf(
               "%s: RESTART and PENDING clear", what));
    gate_check(value[TX_STATUS_OPER_BANK] == (bank ^ (round == 1)), $sformatf("%s: OPER_BANK", what
               ));
    jump_expect_oper_base(round == 1 ? due + 1 : due, what);
    jump_expect_count(what);
    gate_wait(2_000);
  end
  jump_finish();
endtask

// A reset during the wait for a restart drops it along with the list and the count
task automatic gate_test_jump_reset();
  longint unsigned r;
  bit [31:0] value;
  bit error;
  longint unsigned start;
  longint unsigned n;
  longint unsigned restart;
  gate_set_time(64'd1_000_000_000 * 64'd6_100 + gate_range(0, 999_000_000));
  gate_enable_settled(8'hC3);
  jump_write_list(4, 3_000);
  jump_run_list(gate_now() + 3_000, 12_000, 4, start);
  gate_wait(2_000);
  n = gate_edges + 4;
  jump_by(n, -6_000);
  gate_wait_until_edge(n + 100);
  restart = gate_model.restart_time;
  jump_expect_status(1, 0, "after the jump");
  jump_expect_count("after the jump");

  apply_reset(int'(gate_range(2, 6)));
  gate_wait(20);
  jump_expect_status(0, 0, "after the reset");
  gate_expect_counter(TX_CNT_TIME_JUMPS, 0, "TIME_JUMPS after the reset");
  gate_expect(TX_REG_OPER_LIST_LEN, 0, "OPER_LIST_LEN after the reset");
  gate_wait_until_edge(gate_edge_of(restart, gate_edges) + 200);
  gate_check(gate_states === 8'hFF, "no restart after the reset");

  // With GATE_EN at its reset value a jump is not counted
  n = gate_edges + 4;
  jump_by(n, 2_000_000);
  gate_wait(100);
  jump_expect_count("jump with GATE_EN at its reset value");

  // Time near {1,700,000,000 s}, and GATE_EN set by the first access after a reset
  gate_set_time(64'd1_700_000_000 * JUMP_SEC + gate_range(0, 999_000_000));
  gate_wait(20);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  r = gate_edges + 1;
  @(negedge clk);
  gate_access(1, TX_REG_GATE_CTRL, 32'h0000_C301, value, error);
  gate_check(
      !error && gate_access_edge == r + 3, $sformatf(
      "GATE_EN written in the first access after the reset, at edge r + %0d", gate_access_edge - r
      ));
  gate_wait(100);
  jump_expect_status(0, 0, "GATE_EN set in the first access after the reset");
  gate_expect_counter(TX_CNT_TIME_JUMPS, 0, "TIME_JUMPS after GATE_EN was set at r + 3");
  jump_finish();
endtask

// Seconds wrap from {4,294,967,295 s, 999,999,999 ns} to {0 s, 0 ns} with a list running
task automatic gate_test_jump_wrap();
  longint unsigned start;
  longint unsigned wrap = 64'd4_294_967_296 * JUMP_SEC;
  gate_set_time(wrap - 40_000);
  gate_enable_settled(8'hC3);
  jump_write_list(3, 2_000);
  jump_run_list(gate_now() + 3_000, 7_000, 3, start);
  gate_wait(30_000);
  gate_check(gate_now() > wrap + 20_000, "time ran across the wrap");
  gate_check(gate_model.time_jumps == 0, "the model saw no jump at the wrap");
  jump_finish();
endtask
