// Tests of the transmit testbench: frames, rates, preemption, hold, errors and verify

bit feeder_on;

// Preemption active at once, with verification disabled
task automatic preempt_on(int add_frag = 0);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS | (32'(add_frag) << 4));
  wait_cycles(8);
endtask

task automatic set_start_words(int express, int preemptable);
  reg_write(R_START_WORDS, {19'd0, 5'(preemptable), 3'd0, 5'(express)});
  wait_cycles(4);
endtask

// Beats of the start rule for a frame, and the first cycle it may start so
// that it is offered in cycle offer (its beats back to back from not_before + 1)
function automatic int rule_beats(txtb_frame f, int words);
  int closing = (f.lerr_beat >= 0) ? f.lerr_beat + 1 : f.beats();
  return (words < closing) ? words : closing;
endfunction

function automatic void offer_at(txtb_frame f, longint offer, int words);
  f.not_before = offer - 2 - rule_beats(f, words);
endfunction

// First edge whose sampled ptp_time is at or past total_ns; call at a falling edge
function automatic longint edge_of_time(longint unsigned total_ns);
  longint unsigned value = ptp_total_ns;
  int fraction = ptp_fraction;
  longint n = cycle;
  while (value < total_ns) begin
    fraction++;
    if (fraction == 5) begin
      fraction = 0;
      value += 4;
    end else value += 3;
    n++;
  end
  return n;
endfunction

task automatic wait_until(longint target);
  while (cycle < target) @(posedge clk);
endtask

task automatic test_smoke();
  send(new_frame(EXP, 64));
  send(new_frame(PRE, 200));
  send(new_frame(EXP, 30));
  send(new_frame(PRE, 61));
  wait_sent();
  preempt_on();
  send(new_frame(PRE, 600));
  wait_cycles(40);
  send(new_frame(EXP, 80));
  send_random(EXP, 4, 1, 300);
  send_random(PRE, 4, 1, 1518);
endtask

// Verification restarted with a short wait, so that a lost respond is retried
task automatic random_setup();
  set_ctrl(CTRL_TX_EN);
  reg_write(R_VERIFY_TIME, 6000);
  reg_write(R_VERIFY_LIMIT, 20);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | (32'(rnd_range(0, 3)) << 4));
  set_start_words(rnd_range(1, 6), rnd_range(4, 20));
endtask

// Random frames on both classes with gaps between and inside frames, and
// resets under traffic with +resets=N
task automatic test_random();
  int frames = 300;
  int resets = 0;
  int reset_every;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("resets=%d", resets));
  reset_every = frames / (resets + 1);
  partner_verify_mean = 3000;
  partner_delay_max = 2000;
  partner_respond_percent = 90;
  random_setup();
  u_exp_src.gap_percent = 60;
  u_exp_src.gap_max = 600;
  u_pre_src.gap_percent = 30;
  u_pre_src.gap_max = 100;
  u_exp_src.inside_percent = 2;
  u_exp_src.inside_max = 2;
  u_pre_src.inside_percent = 2;
  u_pre_src.inside_max = 2;
  if ($test$plusargs("hold")) random_schedule();
  for (int i = 0; i < frames; i++) begin
    if (chance(35)) send(new_frame(EXP, random_length(1, 1518)));
    else send(new_frame(PRE, random_length(1, 1518)));
    if (chance(3)) send_bad_frame(chance(50) ? EXP : PRE);
    while (u_pre_src.pending.size() > 6 || u_exp_src.pending.size() > 6) wait_cycles(50);
    if (resets > 0 && i % reset_every == reset_every - 1 && i < frames - 10) begin
      wait_cycles(rnd_range(0, 2000));
      apply_reset(rnd_range(1, 6));
      random_setup();
    end
  end
  if ($test$plusargs("hold")) begin
    wait_sent();
    reg_write(R_GATE_CTRL, 32'h0000_FF00);
  end
  wait_sent();
  check(model.breaks > 0, "random traffic broke no frame");
endtask

// A running gate list with hold, a gate change, release and another change
task automatic random_schedule();
  longint unsigned base;
  int unsigned intervals[4];
  int unsigned total = 0;
  foreach (intervals[i]) begin
    intervals[i] = rnd_range(200, 4000);
    total += intervals[i];
  end
  list_entry(0, 1, 8'h01, intervals[0]);
  list_entry(1, 0, 8'h02, intervals[1]);
  list_entry(2, 2, 8'h04, intervals[2]);
  list_entry(3, 0, 8'h08, intervals[3]);
  @(negedge clk);
  base = ptp_total_ns + 20_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), total, 4);
endtask

// A frame with a client abort, a length error or a client pause
task automatic send_bad_frame(int cls);
  txtb_frame f = new_frame(cls, random_length(1, 600));
  case (rnd_range(
      0, 4
  ))
    0: f.set_abort(1);
    1: begin
      f.data.delete();
      repeat (f.len_field + rnd_range(1, 40)) f.data.push_back(8'(rnd()));
      rebuild_keep_length(f);
    end
    2: begin
      void'(f.data.pop_back());
      if (f.data.size() == 0) f.data.push_back(8'h11);
      if (f.len_field == 1) f.len_field = 2;
      rebuild_keep_length(f);
    end
    3: begin
      f.pause_beat   = rnd_range(1, f.beats());
      f.pause_cycles = rnd_range(10, 80);
    end
    default: begin
      if (f.beats() > 1) f.beat_keep[rnd_range(0, f.beats()-2)] = 4'h7;
      f.find_length_error();
    end
  endcase
  send(f);
endtask

// Beats again from f.data, with the length field kept
function automatic void rebuild_keep_length(txtb_frame f);
  int length = f.len_field;
  bit abort = f.abort;
  f.build(length);
  f.set_abort(abort);
  f.find_length_error();
endfunction

// Back-to-back minimum frames at the minimum average gap. A phase that is not
// measured checks its rate against the gap rule instead of the 60-octet figure.
task automatic line_rate_phase(string what, int express_count, int pre_count, int lo, int hi,
                               bit measured = 1);
  txtb_frame frames[$];
  longint first_taken = -1;
  longint last_taken = -1;
  int count = express_count + pre_count;
  real words;
  u_exp_src.stopped = 1;
  u_pre_src.stopped = 1;
  for (int i = 0; i < count; i++) begin
    txtb_frame f = new_frame((i < express_count) ? EXP : PRE, rnd_range(lo, hi));
    frames.push_back(f);
  end
  // interleave the classes in the model order of each client
  foreach (frames[i]) send(frames[i]);
  // let both buffers fill before the line starts
  wait_cycles(2);
  u_exp_src.stopped = 0;
  u_pre_src.stopped = 0;
  wait_sent();
  wait_cycles(LAG + 40 * period);
  foreach (frames[i]) begin
    if (frames[i].w0_taken < 0) continue;
    if (first_taken < 0 || frames[i].w0_taken < first_taken) first_taken = frames[i].w0_taken;
    if (frames[i].w0_taken > last_taken) last_taken = frames[i].w0_taken;
  end
  words = real'(model.steps_between(first_taken, last_taken)) / real'(count - 1);
  if (measured)
    figure($sformatf("line-rate-%s-P%0d", what, period), $sformatf("%0.3f words per frame", words),
           "21.000 for 60-octet frames", words <= 21.0 + 1e-9);
  else begin
    // Every frame but the last on the line takes its 12 octets of overhead and a
    // 12-octet gap on average, and the deficit idle count moves the sum by 3 at most.
    real ideal = 0.0;
    longint last_w0 = -1;
    int last_octets = 0;
    foreach (frames[i]) begin
      ideal += real'(frames[i].padded_length() + 24) / 4.0;
      if (frames[i].w0_taken > last_w0) begin
        last_w0 = frames[i].w0_taken;
        last_octets = frames[i].padded_length();
      end
    end
    ideal = (ideal - real'(last_octets + 24) / 4.0) / real'(count - 1);
    $display("line rate %s-P%0d: %0.3f words per frame, %0.3f by the gap rule", what, period,
             words, ideal);
    check(
        words <= ideal + 0.75 / real'(count - 1) + 1e-9 &&
          words >= ideal - 0.75 / real'(count - 1) - 1e-9,
        $sformatf("line rate %s: %0.3f words per frame, %0.3f by the gap rule", what, words, ideal
        ));
  end
endtask

task automatic test_line_rate();
  preempt_on();
  set_start_words(2, 8);
  line_rate_phase("express", 200, 0, 60, 60);
  line_rate_phase("preemptable", 0, 200, 60, 60);
  line_rate_phase("mixed", 150, 150, 60, 60);
  line_rate_phase("mixed-padded", 150, 150, 1, 60);

  // terminates in lanes 1 to 3, so that the deficit idle count moves
  line_rate_phase("express-lanes", 100, 0, 61, 63, 0);
  line_rate_phase("mixed-lanes", 80, 80, 61, 63, 0);
endtask

// Express start on a quiet line, whatever has gone before
task automatic test_latency();
  int lat_min = 1 << 30;
  int lat_max = -1;
  int target_min = 4 * period + 2;
  int target_max = 5 * period + 1;
  int runs = 60;
  partner_delay_max = 200;
  for (int i = 0; i < runs; i++) begin
    txtb_frame f;
    int latency;
    case (rnd_range(
        0, 3
    ))
      0: preempt_on(rnd_range(0, 3));
      1: set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
      2: set_ctrl(CTRL_TX_EN);
      default: ;
    endcase
    set_start_words(rnd_range(1, 8), rnd_range(1, 31));
    if (chance(50)) begin
      send_random(PRE, rnd_range(1, 3), 1, 400);
      send_random(EXP, rnd_range(0, 2), 1, 200);
    end
    wait_sent();
    wait_cycles(rnd_range(0, 30));
    f = new_frame(EXP, random_length(1, 300));
    @(negedge clk);
    f.not_before = cycle + 2;
    send(f);
    wait_sent();
    wait_cycles(LAG + 40 * period);
    latency = int'(f.w0_taken - f.offer_edge);
    check(f.w0_taken >= 0 && f.offer_edge >= 0, "latency frame measured");
    if (latency < lat_min) lat_min = latency;
    if (latency > lat_max) lat_max = latency;
  end
  figure($sformatf("express-quiet-start-P%0d-min", period), $sformatf("%0d cycles", lat_min),
         $sformatf("%0d to %0d", target_min, target_max), lat_min >= target_min);
  figure($sformatf("express-quiet-start-P%0d-max", period), $sformatf("%0d cycles", lat_max),
         $sformatf("%0d to %0d", target_min, target_max), lat_max <= target_max);
  if (period == 1)
    figure("express-quiet-start-10g-spread", $sformatf("%0d cycles", lat_max - lat_min), "0",
           lat_max == lat_min);
endtask

// Worst case of the express delay bound: an unbreakable remainder started
// one step before the express offer
task automatic worst_case_express(int add, output int delay);
  txtb_frame pre_frame;
  txtb_frame exp_frame;
  longint offer;
  wait_sent();
  wait_cycles(20);
  pre_frame = new_frame(PRE, 119 + 64 * add);
  exp_frame = new_frame(EXP, rnd_range(60, 200));
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  offer_at(exp_frame, offer + 1, 2);
  send(pre_frame);
  send(exp_frame);
  wait_sent();
  wait_cycles(LAG + 40);
  check(pre_frame.w0_cycle == offer, $sformatf(
        "worst-case fragment chosen in cycle %0d, planned %0d", pre_frame.w0_cycle, offer));
  delay = int'(exp_frame.w0_taken - exp_frame.offer_edge);
endtask

// Express delay at 10 Gb/s with preemption active: random traffic, then the directed worst case
task automatic test_express_delay();
  string suffix = "";
  int add = 0;
  int frames = 400;
  int worst;
  int bound;
  void'($value$plusargs("add_frag=%d", add));
  bound = 41 + 16 * add;
  preempt_on(add);
  set_start_words(2, 8);
  if ($test$plusargs("gaps")) begin
    u_exp_src.inside_percent = 5;
    u_exp_src.inside_max = 2;
    u_pre_src.inside_percent = 5;
    u_pre_src.inside_max = 3;
    set_start_words(4, 24);
  end
  u_exp_src.gap_percent = 100;
  u_exp_src.gap_max = 300;
  for (int i = 0; i < frames; i++) begin
    if (chance(30)) send(new_frame(EXP, random_length(1, 300)));
    else send(new_frame(PRE, chance(50) ? rnd_range(60, 130 + 64 * add) : random_length(1, 1518)));
    while (u_pre_src.pending.size() > 4 || u_exp_src.pending.size() > 4) wait_cycles(20);
  end
  wait_sent();
  wait_cycles(LAG + 40);
  check(model.exp_delay_count > 50, $sformatf(
        "only %0d express waits measured", model.exp_delay_count));
  if ($test$plusargs("gaps")) suffix = "-client-gaps";
  figure($sformatf("express-delay-random%s-a%0d", suffix, add), $sformatf(
         "%0d cycles over %0d frames", model.exp_delay_max_any, model.exp_delay_count), $sformatf(
         "at most %0d", bound), model.exp_delay_max_any <= bound);
  // the directed worst case runs once, in the test without client gaps
  if ($test$plusargs("gaps")) return;
  u_exp_src.gap_percent = 0;
  set_start_words(2, 8);
  worst = 0;
  for (int i = 0; i < 4; i++) begin
    int delay;
    worst_case_express(add, delay);
    if (delay > worst) worst = delay;
  end
  figure($sformatf("express-delay-worst-case-a%0d", add), $sformatf("%0d cycles", worst), $sformatf(
         "at most %0d", bound), worst <= bound);
endtask

// Breaks at every word around 60 octets before the end: MT1 and the break-rule review
task automatic test_break_rule();
  int add = 0;
  int lo;
  int hi;
  void'($value$plusargs("add_frag=%d", add));
  lo = 116 + 64 * add;
  hi = 136 + 64 * add;
  preempt_on(add);
  set_start_words(2, 8);
  for (int length = lo; length <= hi; length++) begin
    for (int step = 0; step <= (length + 3) / 4 + 2; step++) begin
      txtb_frame pre_frame = new_frame(PRE, length);
      txtb_frame exp_frame = new_frame(EXP, 60);
      longint offer;
      wait_sent(8);
      @(negedge clk);
      offer = cycle + 30;
      offer_at(pre_frame, offer, 8);
      offer_at(exp_frame, offer + step, 2);
      send(pre_frame);
      send(exp_frame);
    end
  end
  wait_sent();
  check(model.breaks > 0, "no break in the sweep");
endtask

// Hold from the gate list: quiet line at the window start, release figure
task automatic test_hold();
  int add = 0;
  int cycles = 12;
  int hold_ns;
  int window_ns = 2_000;
  int release_ns = 6_000;
  longint unsigned base;
  int worst_window = -1;
  int worst_release = -1;
  void'($value$plusargs("add_frag=%d", add));
  hold_ns = ((38 + 16 * add) * 16 + 4) / 5 + 8;
  preempt_on(add);
  set_start_words(2, 8);
  list_entry(0, 1, 8'h01, hold_ns);
  list_entry(1, 0, 8'h02, window_ns);
  list_entry(2, 2, 8'h04, release_ns);
  @(negedge clk);
  base = ptp_total_ns + 40_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000),
              hold_ns + window_ns + release_ns, 3);
  u_pre_src.inside_percent = 0;
  feeder_on = 1;
  fork
    while (feeder_on) begin
      if (u_pre_src.pending.size() < 3) send(new_frame(PRE, random_length(100, 1518)));
      wait_cycles(16);
    end
  join_none
  for (int k = 0; k < cycles; k++) begin
    longint unsigned start = base + 64'(k) * 64'(hold_ns + window_ns + release_ns);
    longint t_hold;
    longint t_window;
    longint t_release;
    txtb_frame exp_frame;
    int window_delay;
    int release_delay = -1;
    @(negedge clk);
    t_hold = edge_of_time(start);
    t_window = edge_of_time(start + 64'(hold_ns));
    t_release = edge_of_time(start + 64'(hold_ns + window_ns));
    exp_frame = new_frame(EXP, rnd_range(60, 300));
    offer_at(exp_frame, t_window, 2);
    check(exp_frame.not_before > cycle, "window frame scheduled in time");
    send(exp_frame);
    wait_until(t_release + 400);
    wait_cycles(LAG + 60);
    window_delay = int'(exp_frame.w0_taken - t_window);
    if (window_delay > worst_window) worst_window = window_delay;
    foreach (u_monitor.start_taken[i])
    if (u_monitor.start_taken[i] > t_release + 3 && release_delay < 0 &&
            (u_monitor.start_kind[i] == K_S || u_monitor.start_kind[i] == K_C))
      release_delay = int'(u_monitor.start_taken[i] - (t_release + 3));
    if (release_delay > worst_release) worst_release = release_delay;
  end
  feeder_on = 0;
  figure($sformatf("hold-to-last-preemptable-octet-random-a%0d", add), $sformatf(
         "%0d steps", model.hold_octet_max), $sformatf("at most %0d", 35 + 16 * add),
         model.hold_octet_max <= 35 + 16 * add && model.hold_checked_words > 0);

  // Worst case: an unbreakable remainder whose W0 is chosen one cycle before hold rises
  wait_sent();
  for (int k = cycles + 2; k < cycles + 5; k++) begin
    longint unsigned start = base + 64'(k) * 64'(hold_ns + window_ns + release_ns);
    longint t_hold;
    txtb_frame pre_frame = new_frame(PRE, 119 + 64 * add);
    @(negedge clk);
    t_hold = edge_of_time(start);
    offer_at(pre_frame, t_hold + 3 - 1, 8);
    check(pre_frame.not_before > cycle, "worst-case hold frame scheduled in time");
    send(pre_frame);
    wait_until(t_hold + 200);
    wait_cycles(LAG + 40);
    check(pre_frame.w0_cycle == t_hold + 2, $sformatf(
          "worst-case hold frame chosen in cycle %0d, planned %0d", pre_frame.w0_cycle, t_hold + 2
          ));
  end
  begin
    bit [31:0] value;
    reg_read(R_HOLD_ADVANCE, value);
    check(value == 35 + 16 * add, $sformatf("HOLD_ADVANCE reads %0d", value));
    reg_read(R_RELEASE_ADVANCE, value);
    check(value == 4, $sformatf("RELEASE_ADVANCE reads %0d", value));
  end
  wait_cycles(20);
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
  figure($sformatf("hold-to-last-preemptable-octet-worst-case-a%0d", add), $sformatf(
         "%0d steps", model.hold_octet_max), $sformatf("at most %0d", 35 + 16 * add),
         model.hold_octet_max <= 35 + 16 * add && model.hold_checked_words > 0);
  figure($sformatf("express-at-window-start-a%0d", add), $sformatf(
         "W0 on the pins %0d cycles after the offer", worst_window), "4", worst_window == 4);
  figure($sformatf("release-to-preemptable-w0-a%0d", add), $sformatf("%0d cycles", worst_release),
         "4", worst_release == 4);
endtask

// Hold asserted and released inside one fragment: early in a fragment with
// addFragSize 3, where no break is allowed yet, near a frame's end, and in the
// middle, where it breaks and the continuation follows the release
task automatic test_hold_inside();
  longint unsigned base;
  for (int k = 0; k < 12; k++) begin
    int add = (k % 3 == 0) ? 3 : 0;
    int length = (k % 3 == 1) ? 200 : 1000;
    int lead = (k % 3 == 1) ? 40 : 4 + 6 * k;
    txtb_frame pre_frame = new_frame(PRE, length);
    longint t_hold;
    wait_sent();
    reg_write(R_GATE_CTRL, 32'h0000_FF00);
    preempt_on(add);
    set_start_words(2, 8);
    list_entry(0, 1, 8'h11, 64);
    list_entry(1, 2, 8'h22, 20_000);
    wait_cycles(10);
    @(negedge clk);
    base   = ptp_total_ns + 5_000;
    t_hold = edge_of_time(base);
    list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), 30_000, 2);
    offer_at(pre_frame, t_hold + 3 - lead, 8);
    send(pre_frame);
    wait_sent();
    wait_cycles(LAG + 40);
    if (add == 3 && lead < 40)
      check(!pre_frame.broken, "no break under a short hold before addFragSize 3 allows one");
  end
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
endtask

// Respond and verify requests made during hold wait for the release
task automatic test_verify_hold();
  longint unsigned base;
  longint t_hold;
  longint t_window;
  longint t_release;
  txtb_frame exp_frame;
  int hold_ns = 130;
  int window_ns = 8_000;
  partner_respond_percent = 0;
  reg_write(R_VERIFY_TIME, 1500);
  reg_write(R_VERIFY_LIMIT, 50);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  set_start_words(2, 8);
  list_entry(0, 1, 8'h0F, hold_ns);
  list_entry(1, 0, 8'hF0, window_ns);
  list_entry(2, 2, 8'h3C, 100_000);
  wait_cycles(300);
  @(negedge clk);
  base = ptp_total_ns + 30_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000),
              hold_ns + window_ns + 100_000, 3);
  @(negedge clk);
  t_hold = edge_of_time(base);
  t_window = edge_of_time(base + 64'(hold_ns));
  t_release = edge_of_time(base + 64'(hold_ns + window_ns));
  exp_frame = new_frame(EXP, 100);
  offer_at(exp_frame, t_window, 2);
  send(exp_frame);
  wait_until(t_hold + 10);
  pulse_verify();
  wait_until(t_window + 200);
  pulse_verify();
  wait_until(t_release + 600);
  wait_cycles(LAG);
  figure("express-at-window-start-with-requests", $sformatf(
         "%0d cycles after the offer", exp_frame.w0_taken - t_window), "4",
         exp_frame.w0_taken - t_window == 4);
  check(model.respond_starts >= 1, "the respond goes out after the release");
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
  partner_respond_percent = 100;
  wait_cycles(6000);
endtask

// Underruns on each class and inside a continuation
task automatic test_underrun();
  txtb_frame f;
  set_start_words(2, 8);
  f = new_frame(EXP, 400);
  f.pause_beat = 10;
  f.pause_cycles = 40;
  send(f);
  send(new_frame(EXP, 100));
  wait_sent();
  f = new_frame(PRE, 400);
  f.pause_beat = 20;
  f.pause_cycles = 60;
  send(f);
  send(new_frame(PRE, 100));
  wait_sent();
  preempt_on();
  f = new_frame(PRE, 400);
  f.pause_beat = 20;
  f.pause_cycles = 60;
  send(f);
  send(new_frame(PRE, 100));
  wait_sent();
  begin
    txtb_frame pre_frame = new_frame(PRE, 800);
    txtb_frame exp_frame = new_frame(EXP, 64);
    longint offer;
    @(negedge clk);
    offer = cycle + 30;
    offer_at(pre_frame, offer, 8);
    offer_at(exp_frame, offer + 12, 2);
    pre_frame.pause_beat   = 60;
    pre_frame.pause_cycles = 100;
    send(pre_frame);
    send(exp_frame);
    send(new_frame(PRE, 300));
    wait_sent();
    wait_cycles(LAG + 40);
    check(pre_frame.broken, "the frame underrun in its continuation was broken first");
  end
  check_underruns(3, 1);
endtask

task automatic check_underruns(int pre_count, int exp_count);
  wait_cycles(LAG + 40);
  check(model.counters[C_PRE_UNDERRUN] == pre_count, $sformatf(
        "%0d preemptable underruns, %0d planned", model.counters[C_PRE_UNDERRUN], pre_count));
  check(model.counters[C_EXP_UNDERRUN] == exp_count, $sformatf(
        "%0d express underruns, %0d planned", model.counters[C_EXP_UNDERRUN], exp_count));
endtask

// Length errors: last beat early and late, bad keep, zero length, in a continuation
task automatic test_length_error();
  for (int cls = 0; cls < 2; cls++) begin
    txtb_frame f;
    f = new_frame(cls, 200);
    void'(f.data.pop_back());
    repeat (60) void'(f.data.pop_back());
    rebuild_keep_length(f);
    send(f);
    f = new_frame(cls, 100);
    repeat (100) f.data.push_back(8'(rnd()));
    rebuild_keep_length(f);
    send(f);
    f = new_frame(cls, 30);
    repeat (50) f.data.push_back(8'(rnd()));
    rebuild_keep_length(f);
    send(f);
    f = new_frame(cls, 300);
    f.beat_keep[20] = 4'h3;
    f.find_length_error();
    send(f);
    f = new_frame(cls, 300);
    f.beat_user[0][13:0] = 0;
    f.len_field = 0;
    f.find_length_error();
    send(f);
    f = new_frame(cls, 3);
    f.data.push_back(8'h44);
    f.data.push_back(8'h45);
    rebuild_keep_length(f);
    send(f);
    send(new_frame(cls, 90));
    wait_sent();
  end
  preempt_on();
  begin
    txtb_frame pre_frame = new_frame(PRE, 700);
    txtb_frame exp_frame = new_frame(EXP, 64);
    longint offer;
    repeat (200) pre_frame.data.push_back(8'(rnd()));
    rebuild_keep_length(pre_frame);
    @(negedge clk);
    offer = cycle + 30;
    offer_at(pre_frame, offer, 8);
    offer_at(exp_frame, offer + 12, 2);
    send(pre_frame);
    send(exp_frame);
    send(new_frame(PRE, 100));
    wait_sent();
  end
endtask

// Client aborts on each class and on a preempted frame's final fragment
task automatic test_abort();
  txtb_frame f;
  f = new_frame(EXP, 61);
  f.set_abort(1);
  send(f);
  f = new_frame(EXP, 20);
  f.set_abort(1);
  send(f);
  f = new_frame(PRE, 64);
  f.set_abort(1);
  send(f);

  // trailers that end two and three octets into the terminate word
  for (int length = 62; length <= 63; length++) begin
    for (int cls = 0; cls < 2; cls++) begin
      f = new_frame(cls, length);
      f.set_abort(1);
      send(f);
    end
  end
  wait_sent();
  preempt_on();
  f = new_frame(PRE, 333);
  f.set_abort(1);
  send(f);
  wait_sent();
  begin
    txtb_frame pre_frame = new_frame(PRE, 500);
    txtb_frame exp_frame = new_frame(EXP, 64);
    longint offer;
    pre_frame.set_abort(1);
    @(negedge clk);
    offer = cycle + 30;
    offer_at(pre_frame, offer, 8);
    offer_at(exp_frame, offer + 10, 2);
    send(pre_frame);
    send(exp_frame);
    wait_sent();
    wait_cycles(LAG + 40);
    check(pre_frame.broken, "the aborted frame was preempted");
  end
  check(model.counters[C_PRE_ABORT] == 5 && model.counters[C_EXP_ABORT] == 4,
        "aborts counted by the model as sent");
endtask

// PRE_EN cleared while a frame is preempted, and set again
task automatic test_pre_en();
  txtb_frame pre_frame = new_frame(PRE, 900);
  txtb_frame exp_frame = new_frame(EXP, 64);
  txtb_frame late_exp;
  longint offer;
  preempt_on();
  set_start_words(2, 8);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  offer_at(exp_frame, offer + 8, 2);
  pre_frame.pause_beat   = 15;
  pre_frame.pause_cycles = 300;
  send(pre_frame);
  send(exp_frame);
  wait_until(offer + 120);
  set_ctrl(CTRL_TX_EN | CTRL_VERIFY_DIS);
  late_exp = new_frame(EXP, 64);
  late_exp.not_before = offer + 420 + 60;
  send(late_exp);
  send(new_frame(PRE, 400));
  wait_sent();
  wait_cycles(LAG + 40);
  check(
      pre_frame.broken && pre_frame.fragments == 1, $sformatf(
      "preempted frame completed in one unbreakable continuation (%0d breaks)", pre_frame.fragments
      ));
  preempt_on();
  send(new_frame(PRE, 400));
  wait_cycles(20);
  send(new_frame(EXP, 64));
  wait_sent();

  // Cleared and set again while the frame waits: the continuation is breakable
  pre_frame = new_frame(PRE, 900);
  exp_frame = new_frame(EXP, 64);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  offer_at(exp_frame, offer + 8, 2);
  pre_frame.pause_beat   = 15;
  pre_frame.pause_cycles = 300;
  send(pre_frame);
  send(exp_frame);
  wait_until(offer + 120);
  set_ctrl(CTRL_TX_EN | CTRL_VERIFY_DIS);
  wait_until(offer + 200);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS);
  late_exp = new_frame(EXP, 64);
  late_exp.not_before = offer + 480;
  send(late_exp);
  wait_sent();
  wait_cycles(LAG + 40);
  check(pre_frame.fragments == 2, $sformatf(
        "continuation after PRE_EN set again broken for the express frame (%0d breaks)",
        pre_frame.fragments
        ));
endtask

// TX_EN cleared inside a breakable fragment: it still breaks, and nothing starts until TX_EN is set
task automatic test_tx_en();
  txtb_frame pre_frame = new_frame(PRE, 800);
  txtb_frame exp_frame = new_frame(EXP, 64);
  longint offer;
  longint enable_edge;
  preempt_on();
  set_start_words(2, 8);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  offer_at(exp_frame, offer + 10, 2);
  send(pre_frame);
  send(exp_frame);
  wait_until(offer + 2);
  set_ctrl(CTRL_PRE_EN | CTRL_VERIFY_DIS);
  wait_until(offer + 300);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS);
  enable_edge = cycle;
  wait_sent();
  wait_cycles(LAG + 40);
  check(pre_frame.broken, "the fragment broke with TX_EN cleared");
  check(exp_frame.w0_cycle > enable_edge - 4, $sformatf(
        "express frame chosen in cycle %0d, TX_EN set at about %0d", exp_frame.w0_cycle, enable_edge
        ));
endtask

// A frame broken often enough for its frag count to wrap past 3, and a length
// error in data word 1 of a continuation
task automatic test_fragments();
  txtb_frame pre_frame = new_frame(PRE, 1500);
  longint offer;
  preempt_on();
  set_start_words(2, 8);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  send(pre_frame);
  for (int i = 0; i < 7; i++) begin
    txtb_frame exp_frame = new_frame(EXP, 64);
    offer_at(exp_frame, offer + 10 + 45 * i, 2);
    send(exp_frame);
  end
  wait_sent();
  wait_cycles(LAG + 40);
  check(pre_frame.fragments >= 5, $sformatf("%0d breaks, 5 or more planned", pre_frame.fragments));

  pre_frame = new_frame(PRE, 700);
  pre_frame.beat_keep[15] = 4'h3;
  pre_frame.find_length_error();
  begin
    txtb_frame exp_frame = new_frame(EXP, 64);
    @(negedge clk);
    offer = cycle + 30;
    offer_at(pre_frame, offer, 8);
    offer_at(exp_frame, offer + 10, 2);
    send(pre_frame);
    send(exp_frame);
    send(new_frame(PRE, 200));
  end
  wait_sent();
  wait_cycles(LAG + 40);
  check(
      pre_frame.broken && pre_frame.sent_octets == 60, $sformatf(
      "length error in the first word of the continuation (%0d octets sent)", pre_frame.sent_octets
      ));
endtask

// Verify wait and limit of 0 count as 1
task automatic test_verify_zero();
  partner_respond_percent = 0;
  set_ctrl(CTRL_TX_EN);
  reg_write(R_VERIFY_TIME, 0);
  reg_write(R_VERIFY_LIMIT, 0);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(400);
  check(model.vstat == VSTAT_FAILED && model.verify_starts == 2, $sformatf(
        "status %0d after %0d verify mPackets (one before the writes, one after)",
        model.vstat,
        model.verify_starts
        ));
endtask

// A respond request set before link_up fell and PRE_EN was cleared is still answered
task automatic test_respond_kept();
  set_ctrl(CTRL_PRE_EN | CTRL_VERIFY_DIS);
  wait_cycles(10);
  pulse_verify();
  wait_cycles(10);
  set_link(0);
  wait_cycles(10);
  set_ctrl(CTRL_VERIFY_DIS);
  wait_cycles(10);
  set_ctrl(CTRL_TX_EN | CTRL_VERIFY_DIS);
  wait_cycles(LAG + 100);
  check(model.respond_starts == 1, $sformatf("%0d respond mPackets", model.respond_starts));
  set_link(1);
  preempt_on();
  send_random(PRE, 2, 200, 400);
endtask

// vr_respond_rcvd at the edge at which the verify wait expires: succeeded
task automatic test_verify_expiry_edge();
  int seen;
  longint verify_cycle;
  partner_respond_percent = 0;
  set_ctrl(CTRL_TX_EN);
  reg_write(R_VERIFY_TIME, 500);
  reg_write(R_VERIFY_LIMIT, 1);
  seen = u_monitor.verify_headers;
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  while (u_monitor.verify_headers == seen) @(posedge clk);
  verify_cycle = u_monitor.start_taken[u_monitor.start_taken.size()-1] - 4;
  wait_until(verify_cycle + 498);
  @(negedge clk);
  force_respond = 1;
  wait_cycles(LAG + 600);
  check(respond_pulse_cycles.size() != 0 && respond_pulse_cycles[$] == verify_cycle + 500,
        "respond pulse sampled at the expiry edge");
  check(model.vstat == VSTAT_SUCCEEDED, $sformatf(
        "status %0d after a respond at the expiry edge", model.vstat));
endtask

// Verification that fails for want of a respond
task automatic test_verify_fail();
  partner_respond_percent = 0;
  reg_write(R_VERIFY_TIME, 1000);
  reg_write(R_VERIFY_LIMIT, 3);
  set_ctrl(CTRL_TX_EN);
  wait_cycles(20);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(5000);
  check(model.vstat == VSTAT_FAILED, $sformatf("model status %0d after three verifies", model.vstat
        ));
  send_random(PRE, 4, 100, 600);
  send_random(EXP, 3, 60, 200);
endtask

// link_up falling inside a fragment, between fragments and inside a verify
task automatic test_link();
  txtb_frame pre_frame;
  txtb_frame exp_frame;
  longint offer;
  preempt_on();
  set_start_words(2, 8);
  pre_frame = new_frame(PRE, 1000);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  send(pre_frame);
  send(new_frame(PRE, 200));
  wait_until(offer + 60);
  set_link(0);
  wait_cycles(40);
  set_link(1);
  wait_sent();
  // between fragments
  pre_frame = new_frame(PRE, 900);
  exp_frame = new_frame(EXP, 64);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  offer_at(exp_frame, offer + 8, 2);
  pre_frame.pause_beat   = 15;
  pre_frame.pause_cycles = 300;
  send(pre_frame);
  send(exp_frame);
  send(new_frame(PRE, 150));
  wait_until(offer + 150);
  set_link(0);
  wait_cycles(10);
  set_link(1);
  wait_sent();
  // inside a verify mPacket
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  partner_delay_min = 3000;
  partner_delay_max = 3000;
  begin
    int seen = u_monitor.verify_headers;
    set_link(0);
    wait_cycles(20);
    set_link(1);
    while (u_monitor.verify_headers == seen) @(posedge clk);
    wait_cycles(4);
    set_link(0);
    wait_cycles(5);
    set_link(1);
  end
  partner_delay_min = 20;
  partner_delay_max = 200;
  wait_cycles(8000);
  check(model.vstat == VSTAT_SUCCEEDED, "verification succeeds after the link came back");
  send_random(PRE, 3, 100, 800);
endtask

// Link loss while a short preemptable frame is stored whole. Its W0 is chosen in
// cycle offer and link_up is low from edge offer + fall for down cycles. The
// second frame is stored behind it, or offered late with late > 0, and a third
// frame comes in late so that an early offer after the flush shows.
task automatic abandon_case(int first_length, int second_length, int express_step, int fall,
                            int down, int late);
  txtb_frame first = new_frame(PRE, first_length);
  txtb_frame second = new_frame(PRE, second_length);
  txtb_frame third = new_frame(PRE, 300);
  txtb_frame exp_frame = null;
  txtb_frame behind[$];
  longint offer;
  int sent;
  string what;
  behind = '{second, third};
  what   = $sformatf("L %0d abandoned at step %0d for %0d cycles", first_length, fall, down);
  wait_sent();
  wait_cycles(20);
  @(negedge clk);
  offer = cycle + 60;
  offer_at(first, offer, 31);
  send(first);
  if (express_step >= 0) begin
    exp_frame = new_frame(EXP, 64);
    offer_at(exp_frame, offer + express_step, 2);
    send(exp_frame);
  end
  if (late > 0) second.not_before = offer + fall + late;
  third.not_before = offer + fall + down + late + 300;
  send(second);
  send(third);

  // link_up sampled low from edge offer + fall on
  while (cycle < offer + fall) @(negedge clk);
  link_up = 1'b0;
  repeat (down) @(negedge clk);
  link_up = 1'b1;
  wait_sent();
  wait_cycles(LAG + 40);

  check(first.w0_cycle == offer, $sformatf(
        "%s: first frame chosen in cycle %0d, planned %0d", what, first.w0_cycle, offer));
  // past the last data word of an unbroken frame the frame ends normally
  if (express_step < 0 && fall > (first.padded_length() + 3) / 4 + 1)
    check(first.started && !first.abandoned, $sformatf("%s: first frame ends normally", what));
  else check(first.started && first.abandoned, $sformatf("%s: first frame abandoned", what));
  // data word j is chosen in cycle offer + 1 + j
  sent = (fall < 2) ? 0 : 4 * (fall - 2);
  if (sent > first.padded_length()) sent = first.padded_length();
  if (express_step < 0)
    check(first.sent_octets == sent, $sformatf(
          "%s: first frame sent %0d octets before the abandon, %0d planned",
          what,
          first.sent_octets,
          sent
          ));
  else
    check(first.fragments == 1 && first.sent_octets < first.padded_length(), $sformatf(
          "%s: first frame broken %0d times and cut after %0d octets, one break planned",
          what,
          first.fragments,
          first.sent_octets
          ));
  foreach (behind[i]) begin
    txtb_frame f = behind[i];
    check(f.finished && !f.abandoned && f.sent_octets == f.padded_length(), $sformatf(
          "%s: %s sent whole (%0d octets)", what, f.name(), f.sent_octets));
  end
  check(second.w0_cycle > offer + fall && third.w0_cycle > second.last_word_cycle, $sformatf(
        "%s: frames behind the abandoned one in order", what));
endtask

// Abandons inside a fragment, at its last data word, just after it, between
// fragments and inside the continuation, with the rest of the frame stored
task automatic test_abandon_flush();
  preempt_on();
  set_start_words(2, 31);

  // inside the only fragment: data word 8 and 20, the last data word and the trailer
  abandon_case(61, 100, -1, 9, 4, 0);
  abandon_case(124, 64, -1, 21, 4, 0);
  abandon_case(124, 300, -1, 21, 4, 12);
  abandon_case(124, 64, -1, 32, 4, 0);
  abandon_case(124, 64, -1, 33, 4, 0);
  abandon_case(60, 300, -1, 10, 150, 6);

  // broken after data word 15 for an express frame offered in cycle offer + 10
  abandon_case(124, 64, 10, 30, 4, 0);
  abandon_case(121, 64, 10, 25, 150, 0);
  abandon_case(124, 300, 10, 35, 4, 20);
  abandon_case(124, 64, 10, 50, 4, 0);
  abandon_case(128, 100, 10, 58, 4, 0);
  check(model.counters[C_PRE_ABANDONED] >= 10, $sformatf(
        "%0d abandoned frames counted by the model", model.counters[C_PRE_ABANDONED]));
endtask

// Abandons in the decision step of W1, so that the SMD-S header never reaches the line
task automatic test_abandon_header();
  preempt_on();
  set_start_words(2, 31);
  abandon_case(100, 64, -1, 1, 4, 0);
  abandon_case(124, 300, -1, 1, 4, 10);
  abandon_case(64, 64, -1, 1, 150, 0);
  check(model.counters[C_PRE_ABANDONED] == 3, $sformatf(
        "%0d abandoned frames counted by the model", model.counters[C_PRE_ABANDONED]));
endtask

// Link loss at the continuation of a frame broken once by a 64-octet express
// frame. That frame ends with its terminate in lane 0 and two idle words, so the
// continuation's W0 is chosen 22 steps after the express W0 and its W1 one step
// later. With link_up low in the W1 step the SMD-C header becomes the error end,
// and in the W0 step no continuation starts at all.
task automatic abandon_continuation(int step_offset);
  txtb_frame first = new_frame(PRE, 124);
  txtb_frame exp_frame = new_frame(EXP, 64);
  txtb_frame second = new_frame(PRE, 100);
  longint offer;
  longint express_w0;
  longint fall;
  int starts;
  int headless;
  int continuations;
  string what = (step_offset == 0) ? "link_up low at the SMD-C W0" : "link_up low at the SMD-C W1";

  wait_sent();
  wait_cycles(20);
  @(negedge clk);
  offer = cycle + 60;
  offer_at(first, offer, 31);
  offer_at(exp_frame, offer + 10 * period, 2);
  second.not_before = offer + 100 * period;
  starts = u_monitor.start_kind.size();
  headless = u_monitor.headless_taken.size();
  send(first);
  send(exp_frame);
  send(second);

  // The monitor takes the express W0 four steps after its decision
  while (u_monitor.start_kind.size() < starts + 2) @(posedge clk);
  check(u_monitor.start_kind[starts] == K_S && u_monitor.start_kind[starts+1] == K_E, $sformatf(
        "%s: the frame starts with SMD-S and is broken for the express frame", what));
  express_w0 = u_monitor.start_taken[starts+1] - 4 * period;
  fall = express_w0 + (22 + step_offset) * period;
  while (cycle < fall) @(negedge clk);
  link_up = 1'b0;
  repeat (3) @(negedge clk);
  link_up = 1'b1;
  wait_sent();
  wait_cycles(LAG + 40 * period);

  continuations = 0;
  for (int i = starts; i < u_monitor.start_kind.size(); i++)
    if (u_monitor.start_kind[i] == K_C) continuations++;
  check(first.started && first.broken && first.abandoned && first.fragments == 1, $sformatf(
        "%s: %s broken once and abandoned (broken %0d, abandoned %0d, %0d breaks)",
        what,
        first.name(),
        first.broken,
        first.abandoned,
        first.fragments
        ));
  check(continuations == 0, $sformatf("%s: %0d SMD-C headers on the line", what, continuations));
  if (step_offset == 0)
    check(u_monitor.headless_taken.size() == headless, $sformatf(
          "%s: no continuation starts while link_up is low", what));
  else
    check(
        u_monitor.headless_taken.size() == headless + 1 &&
              u_monitor.headless_taken[headless] == express_w0 + 26 * period,
        $sformatf(
        "%s: W0 then the error end in place of W1, %0d steps after the express W0",
        what,
        (u_monitor.headless_taken.size() > headless) ?
              (u_monitor.headless_taken[headless] - 4 * period - express_w0) / period : -1
        ));
  check(exp_frame.finished && exp_frame.sent_octets == 64, $sformatf(
        "%s: express frame sent whole", what));
  check(
      second.finished && !second.abandoned && second.sent_octets == second.padded_length() &&
            second.w0_cycle > fall,
      $sformatf("%s: the next preemptable frame sent whole after the abandon", what));
endtask

task automatic test_abandon_continuation_header();
  int abandoned;
  int preempted;
  preempt_on();
  set_start_words(2, 31);
  abandoned = int'(model.counters[C_PRE_ABANDONED]);
  preempted = int'(model.counters[C_PRE_PREEMPTED]);
  abandon_continuation(1);
  abandon_continuation(0);
  abandon_continuation(1);
  check(
      model.counters[C_PRE_ABANDONED] == abandoned + 3 &&
            model.counters[C_PRE_PREEMPTED] == preempted + 3,
      $sformatf(
      "%0d abandoned and %0d preempted frames counted by the model",
      model.counters[C_PRE_ABANDONED] - abandoned,
      model.counters[C_PRE_PREEMPTED] - preempted
      ));
endtask

// Client aborts on frames that padding takes to 60 octets, with the last beat
// before data word 15 or inside it (57 to 59 octets), on both classes. The
// passes send SMD-E and then SMD-S, each with the frame stored whole and with
// its beats arriving just in time for their words.
task automatic test_abort_padded();
  int lengths[$] = '{1, 20, 56, 57, 58, 59, 60, 61};
  txtb_frame frames[$];
  longint aborts[2];
  aborts[EXP] = model.counters[C_EXP_ABORT];
  aborts[PRE] = model.counters[C_PRE_ABORT];
  for (int pass = 0; pass < 4; pass++) begin
    if (pass == 2) preempt_on();
    set_start_words(pass[0] ? 31 : 1, pass[0] ? 31 : 1);
    foreach (lengths[i])
    for (int cls = 0; cls < 2; cls++) begin
      txtb_frame f = new_frame(cls, lengths[i]);
      f.set_abort(1);
      send(f);
      frames.push_back(f);
      if (lengths[i] == 58) send(new_frame(cls, 58));
    end
    wait_sent();
  end
  wait_cycles(LAG + 40);
  foreach (frames[i])
    check(
        frames[i].finished && frames[i].sent_octets == frames[i].padded_length() &&
            !frames[i].abandoned,
        $sformatf("%s aborted after %0d octets", frames[i].name(), frames[i].sent_octets));
  check(
      model.counters[C_EXP_ABORT] == aborts[EXP] + 4 * lengths.size() &&
            model.counters[C_PRE_ABORT] == aborts[PRE] + 4 * lengths.size(),
      $sformatf(
      "%0d express and %0d preemptable abort ends, %0d of each sent",
      model.counters[C_EXP_ABORT] - aborts[EXP],
      model.counters[C_PRE_ABORT] - aborts[PRE],
      4 * lengths.size()
      ));
endtask

// MT2: the continuation goes before a second preemptable frame already offered
task automatic test_mt2();
  txtb_frame first = new_frame(PRE, 1200);
  txtb_frame second = new_frame(PRE, 300);
  txtb_frame exp_frame = new_frame(EXP, 64);
  longint offer;
  preempt_on();
  set_start_words(2, 8);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(first, offer, 8);
  offer_at(exp_frame, offer + 20, 2);
  send(first);
  send(second);
  send(exp_frame);
  wait_sent();
  wait_cycles(LAG + 40);
  check(first.broken && second.w0_cycle > first.last_word_cycle,
        "continuation of the first frame before SMD-S of the second");
endtask

// MT3: hold right after a long frame starts, released later
task automatic test_mt3();
  txtb_frame f = new_frame(PRE, 1500);
  longint unsigned base;
  longint t_hold;
  longint t_release;
  preempt_on();
  set_start_words(2, 8);
  list_entry(0, 1, 8'h81, 3_000);
  list_entry(1, 2, 8'h18, 50_000);
  @(negedge clk);
  base = ptp_total_ns + 10_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), 53_000, 2);
  @(negedge clk);
  t_hold = edge_of_time(base);
  t_release = edge_of_time(base + 3_000);
  offer_at(f, t_hold - 2, 8);
  send(f);
  wait_until(t_release + 1000);
  wait_cycles(LAG + 40);
  check(f.broken && f.fragments == 1, $sformatf("one break under hold (%0d)", f.fragments));
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
endtask

// MT4: p_active low while a 300-octet frame starts; it goes whole with SMD-E
task automatic test_mt4();
  txtb_frame pre_frame = new_frame(PRE, 300);
  txtb_frame exp_frame = new_frame(EXP, 64);
  longint offer;
  partner_respond_percent = 0;
  reg_write(R_VERIFY_TIME, 3_000_000);
  set_ctrl(CTRL_TX_EN);
  wait_cycles(10);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  set_start_words(2, 8);
  wait_cycles(200);
  @(negedge clk);
  offer = cycle + 30;
  offer_at(pre_frame, offer, 8);
  offer_at(exp_frame, offer + 20, 2);
  send(pre_frame);
  send(exp_frame);
  wait_sent();
  wait_cycles(LAG + 40);
  check(pre_frame.whole_e && !pre_frame.broken, "the frame went whole with SMD-E");
  check(exp_frame.w0_cycle > pre_frame.last_word_cycle, "the express frame waited for its end");
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS);
endtask

// MT5: addFragSize lowered from 1 to 0 during a fragment, express offered at once
task automatic test_mt5();
  txtb_frame pre_frame = new_frame(PRE, 600);
  txtb_frame exp_frame = new_frame(EXP, 64);
  longint offer;
  preempt_on(1);
  set_start_words(2, 8);
  @(negedge clk);
  offer = cycle + 40;
  offer_at(pre_frame, offer, 8);
  send(pre_frame);
  wait_until(offer + 3);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS);
  @(negedge clk);
  exp_frame.not_before = cycle;
  send(exp_frame);
  wait_sent();
  wait_cycles(LAG + 40);
  check(pre_frame.broken, "the fragment was broken");
endtask

// MT6: verify pulses in the decision step of a respond W0 and during the respond
task automatic test_mt6();
  int respond_before;
  wait_sent();
  wait_cycles(200);
  respond_before = model.respond_starts;
  @(negedge clk);
  force_verify = 1;
  @(negedge clk);
  force_verify = 1;
  wait_cycles(8);
  pulse_verify();
  wait_cycles(400);
  wait_cycles(LAG);
  check(model.respond_starts - respond_before == 2, $sformatf(
        "%0d respond mPackets for pulses at the start and during the respond",
        model.respond_starts - respond_before
        ));
  // the second pulse must have fallen in the decision step of the first respond
  begin
    longint second = verify_pulse_cycles[verify_pulse_cycles.size()-2];
    bit found = 0;
    foreach (model.start_log[i])
    if (model.start_log[i].kind == K_R && model.start_log[i].cycle == second) found = 1;
    check(found, $sformatf("no respond W0 chosen in cycle %0d of the second pulse", second));
  end
endtask

// MT7: link_up falls and rises, then a respond arrives before the first new verify
task automatic test_mt7();
  partner_respond_percent = 0;
  reg_write(R_VERIFY_TIME, 2000);
  reg_write(R_VERIFY_LIMIT, 10);
  set_ctrl(CTRL_TX_EN);
  wait_cycles(10);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(300);
  set_ctrl(CTRL_PRE_EN);
  set_link(0);
  wait_cycles(20);
  set_link(1);
  wait_cycles(20);
  pulse_respond();
  wait_cycles(20);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(LAG + 50);
  check(model.vstat == VSTAT_SUCCEEDED, "a respond before the new verify completes verification");
  send_random(PRE, 3, 200, 600);
  send(new_frame(EXP, 64));
endtask

// Time sampled at edge target, the inverse of edge_of_time; call at a falling edge
function automatic longint unsigned time_of_edge(longint target);
  longint unsigned value = ptp_total_ns;
  int fraction = ptp_fraction;
  for (longint n = cycle; n < target; n++) begin
    fraction++;
    if (fraction == 5) begin
      fraction = 0;
      value += 4;
    end else value += 3;
  end
  return value;
endfunction

// Waits out the model's lag first, so call it only where the status is settled
// Hold rising at each phase of an express frame at 2.5 Gb/s, so that the rise
// falls in its header, data, trailer and terminate steps and on an idle line
task automatic test_hold_sweep();
  longint unsigned base;
  int hold_ns = 1000;
  int cycle_ns = 4000;
  preempt_on();
  set_start_words(2, 8);
  list_entry(0, 1, 8'h01, hold_ns);
  list_entry(1, 2, 8'h02, cycle_ns - hold_ns);
  @(negedge clk);
  base = ptp_total_ns + 20_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), cycle_ns, 2);
  for (int k = 0; k < 36; k++) begin
    longint unsigned start = base + 64'(k) * 64'(cycle_ns);
    int lead = 3 * k - 8;
    longint t_hold;
    longint t_release;
    longint offer;
    txtb_frame exp_frame = new_frame(EXP, 64);
    txtb_frame pre_frame = new_frame(PRE, 200);
    bit [31:0] value;
    @(negedge clk);
    t_hold = edge_of_time(start) + 3;
    t_release = edge_of_time(start + 64'(hold_ns)) + 3;
    offer = t_hold - lead;
    offer_at(exp_frame, offer, 2);
    pre_frame.not_before = t_hold + 20;
    send(exp_frame);
    send(pre_frame);
    wait_until(t_hold + 200);
    reg_read(R_STATUS, value);
    check(value[4], $sformatf("sweep %0d: STATUS.HOLD reads 1 under hold", k));
    wait_until(t_release + 400);
    wait_cycles(LAG + 40);
    check(exp_frame.w0_taken >= 0 && exp_frame.w0_taken <= offer + 5 * period, $sformatf(
          "sweep %0d: express W0 taken at %0d for an offer at %0d on a quiet line",
          k,
          exp_frame.w0_taken,
          offer
          ));
    check(pre_frame.w0_taken > t_release, $sformatf(
          "sweep %0d: preemptable W0 at %0d after the release at %0d",
          k,
          pre_frame.w0_taken,
          t_release
          ));
  end
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
endtask

// PRE_EN set, and VERIFY_DIS cleared, while link_up is low: disabled, then
// initial, then verifying once the link is up
task automatic test_verify_disabled_link();
  partner_respond_percent = 100;
  partner_delay_min = 20;
  partner_delay_max = 200;
  set_ctrl(CTRL_TX_EN);
  read_vstat(VSTAT_DISABLED, "PRE_EN clear");
  set_link(0);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  read_vstat(VSTAT_INITIAL, "PRE_EN set with link_up low");
  set_link(1);
  wait_cycles(3000);
  read_vstat(VSTAT_SUCCEEDED, "link_up high again");
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS);
  read_vstat(VSTAT_DISABLED, "VERIFY_DIS set");
  set_link(0);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  read_vstat(VSTAT_INITIAL, "VERIFY_DIS cleared with link_up low");
  set_link(1);
  wait_cycles(3000);
  read_vstat(VSTAT_SUCCEEDED, "verified again");
  send_random(PRE, 3, 100, 600);
endtask

task automatic read_vstat(int expected, string what);
  bit [31:0] value;
  wait_cycles(LAG);
  reg_read(R_STATUS, value);
  check(
      value[2:0] == 3'(expected) && model.vstat == expected, $sformatf(
      "%s: STATUS.VSTAT reads %0d, model %0d, expected %0d", what, value[2:0], model.vstat, expected
      ));
endtask

// Hold released while an express frame is on the line, at 2.5 Gb/s. Each list
// cycle holds for 1000 ns and the express frame is offered lead cycles before the
// release, so the release sweeps from after its terminate back to before its start.
task automatic test_release_sweep();
  longint unsigned base;
  int hold_ns = 1000;
  int cycle_ns = 4000;
  preempt_on();
  set_start_words(2, 8);
  list_entry(0, 1, 8'h01, hold_ns);
  list_entry(1, 2, 8'h02, cycle_ns - hold_ns);
  @(negedge clk);
  base = ptp_total_ns + 20_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), cycle_ns, 2);
  for (int k = 0; k < 36; k++) begin
    longint unsigned start = base + 64'(k) * 64'(cycle_ns);
    int lead = 3 * k - 8;
    longint t_hold;
    longint t_release;
    txtb_frame exp_frame = new_frame(EXP, 64);
    txtb_frame pre_frame = new_frame(PRE, 200);
    int first_start;
    bit [31:0] value;
    @(negedge clk);
    t_hold = edge_of_time(start) + 3;
    t_release = edge_of_time(start + 64'(hold_ns)) + 3;
    pre_frame.not_before = t_hold + 20;
    offer_at(exp_frame, t_release - lead, 2);
    send(pre_frame);
    send(exp_frame);
    first_start = u_monitor.start_taken.size();
    wait_until(t_hold + 200);
    reg_read(R_STATUS, value);
    check(value[4], $sformatf("sweep %0d: STATUS.HOLD reads 1 under hold", k));
    wait_until(t_release + 400);
    wait_cycles(LAG + 40);
    reg_read(R_STATUS, value);
    check(!value[4], $sformatf("sweep %0d: STATUS.HOLD reads 0 after the release", k));
    check(pre_frame.w0_taken > t_release, $sformatf(
          "sweep %0d: preemptable W0 at %0d after the release at %0d",
          k,
          pre_frame.w0_taken,
          t_release
          ));
    if (lead >= 0)
      check(exp_frame.w0_taken >= 0 && exp_frame.w0_taken < pre_frame.w0_taken && !pre_frame.broken,
            $sformatf("sweep %0d: express frame ahead of the waiting preemptable frame", k));
    for (int i = first_start; i < u_monitor.start_taken.size(); i++)
    if (u_monitor.start_kind[i] != K_E)
      check(u_monitor.start_taken[i] > t_release, $sformatf(
            "sweep %0d: preemptable mPacket at %0d before the release", k, u_monitor.start_taken[i]
            ));
  end
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
endtask

// Hold asserted 6 cycles after a verify W0 and released 64 ns later, inside its
// body at 5 Gb/s. The verify repeats every VERIFY_TIME cycles without a respond,
// so the list is committed against the second verify.
task automatic test_release_in_verify();
  int wait_time = 16_000;
  int seen;
  int verifies;
  longint first_w0;
  longint t_hold;
  longint t_release;
  longint unsigned base;
  txtb_frame pre_frame = new_frame(PRE, 300);
  bit [31:0] value;
  partner_respond_percent = 0;
  set_ctrl(CTRL_TX_EN);
  reg_write(R_VERIFY_TIME, wait_time);
  reg_write(R_VERIFY_LIMIT, 10);
  set_start_words(2, 8);
  list_entry(0, 1, 8'h01, 64);
  list_entry(1, 2, 8'h02, 200_000);
  seen = u_monitor.verify_headers;
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  while (u_monitor.verify_headers == seen) @(posedge clk);
  verifies = u_monitor.verify_headers;
  first_w0 = u_monitor.start_taken[u_monitor.start_taken.size()-1];
  @(negedge clk);
  base = time_of_edge(first_w0 + wait_time + 3);
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), 200_064, 2);
  @(negedge clk);
  t_hold = edge_of_time(base) + 3;
  t_release = edge_of_time(base + 64) + 3;
  pre_frame.not_before = t_hold + 2;
  send(pre_frame);
  seen = u_monitor.verify_headers;
  while (u_monitor.verify_headers == seen) @(posedge clk);
  begin
    longint w0 = u_monitor.start_taken[u_monitor.start_taken.size()-1];
    check(t_hold > w0 && t_release < w0 + 2 * 17, $sformatf(
          "hold from %0d to %0d inside the verify with W0 at %0d", t_hold, t_release, w0));
  end
  wait_until(t_release + 200);
  wait_cycles(LAG);
  read_vstat(VSTAT_VERIFYING, "after the held verify");
  reg_read(R_STATUS, value);
  check(!value[4] && !value[3], $sformatf("STATUS reads 0x%0h after the release", value));
  check(u_monitor.verify_headers == verifies + 1, $sformatf(
        "%0d verify mPackets after the first", u_monitor.verify_headers - verifies));
  partner_respond_percent = 100;
  wait_until(first_w0 + 2 * wait_time + 400);
  read_vstat(VSTAT_SUCCEEDED, "after the third verify is answered");
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
endtask

// Own verify and a partner's verify both wait under hold; the respond goes first
task automatic test_respond_before_verify();
  longint unsigned base;
  longint t_hold;
  longint t_release;
  int first_start;
  int respond_index = -1;
  int verify_index = -1;
  bit [31:0] value;
  partner_respond_percent = 0;
  set_ctrl(CTRL_TX_EN);
  reg_write(R_VERIFY_TIME, 20_000);
  reg_write(R_VERIFY_LIMIT, 3);
  list_entry(0, 1, 8'h01, 20_000);
  list_entry(1, 2, 8'h02, 200_000);
  @(negedge clk);
  base = ptp_total_ns + 20_000;
  list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), 220_000, 2);
  @(negedge clk);
  t_hold = edge_of_time(base) + 3;
  t_release = edge_of_time(base + 20_000) + 3;
  wait_until(t_hold + 100);
  reg_read(R_STATUS, value);
  check(value[4], "STATUS.HOLD reads 1");
  first_start = u_monitor.start_taken.size();
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(100);
  pulse_verify();
  read_vstat(VSTAT_VERIFYING, "own verify under hold");
  wait_until(t_release + 300);
  wait_cycles(LAG);
  for (int i = first_start; i < u_monitor.start_taken.size(); i++) begin
    if (u_monitor.start_kind[i] == K_R && respond_index < 0) respond_index = i;
    if (u_monitor.start_kind[i] == K_V && verify_index < 0) verify_index = i;
  end
  check(respond_index == first_start && verify_index == first_start + 1, $sformatf(
        "respond then verify after the release (respond %0d, verify %0d, from %0d)",
        respond_index,
        verify_index,
        first_start
        ));
  if (respond_index >= 0)
    check(u_monitor.start_taken[respond_index] > t_release, "respond after the release");
  partner_respond_percent = 100;
  wait_cycles(21_000);
  read_vstat(VSTAT_SUCCEEDED, "second verify answered");
  reg_write(R_GATE_CTRL, 32'h0000_FF00);
endtask

// Verification brought to succeeded or failed, on a short wait
task automatic verify_to(bit succeed);
  partner_respond_percent = succeed ? 100 : 0;
  partner_delay_min = 20;
  partner_delay_max = 200;
  set_ctrl(CTRL_TX_EN);
  reg_write(R_VERIFY_TIME, 1000);
  reg_write(R_VERIFY_LIMIT, 2);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(3000);
  read_vstat(succeed ? VSTAT_SUCCEEDED : VSTAT_FAILED, succeed ? "verified" : "verify failed");
endtask

// link_up falls after verification has succeeded or failed: initial, then again
task automatic test_verify_link(bit succeed);
  int starts;
  verify_to(succeed);
  send_random(PRE, 2, 100, 300);
  wait_sent();
  set_link(0);
  wait_cycles(20);
  read_vstat(VSTAT_INITIAL, "link down");
  starts = model.verify_starts;
  wait_cycles(200);
  check(model.verify_starts == starts, "no verify while the link is down");
  partner_respond_percent = 100;
  set_link(1);
  wait_cycles(3000);
  check(model.verify_starts > starts, "verify again once the link is up");
  read_vstat(VSTAT_SUCCEEDED, "link up again");
  send_random(PRE, 3, 100, 600);
  send(new_frame(EXP, 64));
endtask

// PRE_EN cleared after verification has failed: disabled, then verified again
task automatic test_verify_failed_off();
  verify_to(0);
  set_ctrl(CTRL_TX_EN);
  wait_cycles(20);
  read_vstat(VSTAT_DISABLED, "PRE_EN cleared");
  send(new_frame(PRE, 400));
  wait_sent();
  partner_respond_percent = 100;
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  wait_cycles(3000);
  read_vstat(VSTAT_SUCCEEDED, "PRE_EN set again");
  send_random(PRE, 3, 100, 600);
endtask

`include "mms_txtb_link_tests.svh"

task automatic run_test(input string name);
  bit known;
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "line_rate": test_line_rate();
    "latency": test_latency();
    "express_delay": test_express_delay();
    "break_rule": test_break_rule();
    "hold": test_hold();
    "hold_inside": test_hold_inside();
    "verify_hold": test_verify_hold();
    "underrun": test_underrun();
    "length_error": test_length_error();
    "abort": test_abort();
    "pre_en": test_pre_en();
    "verify_fail": test_verify_fail();
    "tx_en": test_tx_en();
    "fragments": test_fragments();
    "verify_zero": test_verify_zero();
    "respond_kept": test_respond_kept();
    "verify_expiry_edge": test_verify_expiry_edge();
    "link": test_link();
    "abandon_flush": test_abandon_flush();
    "abandon_header": test_abandon_header();
    "abandon_continuation_header": test_abandon_continuation_header();
    "abort_padded": test_abort_padded();
    "hold_sweep": test_hold_sweep();
    "verify_disabled_link": test_verify_disabled_link();
    "mt2": test_mt2();
    "mt3": test_mt3();
    "mt4": test_mt4();
    "mt5": test_mt5();
    "mt6": test_mt6();
    "mt7": test_mt7();
    "release_sweep": test_release_sweep();
    "release_in_verify": test_release_in_verify();
    "respond_before_verify": test_respond_before_verify();
    "verify_succeeded_link": test_verify_link(1);
    "verify_failed_link": test_verify_link(0);
    "verify_failed_off": test_verify_failed_off();
    default: begin
      run_link_test(name, known);
      if (!known) run_gate_test(name);
    end
  endcase
endtask
