// Link-loss tests of the transmit testbench, at every rate

// One planned link loss. The frame under test has its W0 chosen in step s0,
// and link_up is low over the steps s0 + fall to s0 + fall + down - 1. An
// express frame of 64 octets offered in step s0 + express_step breaks a
// preemptable frame after data word 15, so its continuation W0 is chosen in
// step s0 + 43 (two terminates in lane 0, each with two idle words).
typedef struct {
  string what;
  int cls;
  int length;
  int express_step;
  int fall;
  int down;
  kind_e kind;
  end_e ending;
  int octets;
  kind_e cont_kind;
  end_e cont_end;
  int cont_octets;
  bit abandoned;
  int hold_lead;
  int hold_op;
  int express_step2;
} link_plan_t;

localparam int LINK_NO_HOLD = -1000;
localparam int LINK_CONT_STEP = 43;

function automatic string rate_name();
  case (period)
    1: return "10g";
    2: return "5g";
    4: return "2g5";
    10: return "1g";
    default: return $sformatf("period %0d", period);
  endcase
endfunction

function automatic longint step_at_or_after(longint c);
  while (!is_step(c)) c++;
  return c;
endfunction

task automatic read_counters(output bit [31:0] values[C_NUM]);
  for (int i = 0; i < C_NUM; i++) reg_read(R_CNT_BASE + 12'(4 * i), values[i]);
endtask

task automatic check_counter_steps(string what, bit [31:0] earlier[C_NUM], int expected[C_NUM]);
  bit [31:0] after[C_NUM];
  read_counters(after);
  for (int i = 0; i < C_NUM; i++) begin
    counter_e which = counter_e'(i);
    int rise = int'(after[i] - earlier[i]);
    check(rise == expected[i], $sformatf(
          "%s: %s rose by %0d, %0d expected", what, which.name(), rise, expected[i]));
  end
endtask

// Poll STATUS until verification has succeeded, with the link up
task automatic wait_verified(string what);
  bit [31:0] value;
  int polls = 0;
  do begin
    wait_cycles(50);
    reg_read(R_STATUS, value);
    polls++;
  end while (value[2:0] != 3'(VSTAT_SUCCEEDED) && polls < 400);
  check(value[2:0] == 3'(VSTAT_SUCCEEDED) && value[3] && value[5], $sformatf(
        "%s: STATUS 0x%04x, succeeded with P_ACTIVE and LINK_UP expected", what, value[15:0]));
endtask

// Verification on, answered by the partner, and preemptable frames stored whole up to 124 octets
task automatic link_setup();
  partner_respond_percent = 100;
  partner_delay_min = 20;
  partner_delay_max = 400;
  partner_verify_mean = 0;
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN);
  set_start_words(2, 31);
  wait_verified("verification after reset");
endtask

function automatic link_plan_t plan_of(string what, int cls, int length, int express_step, int fall,
                                       int down, kind_e kind, end_e ending, int octets,
                                       bit abandoned);
  link_plan_t plan;
  plan.what = what;
  plan.cls = cls;
  plan.length = length;
  plan.express_step = express_step;
  plan.fall = fall;
  plan.down = down;
  plan.kind = kind;
  plan.ending = ending;
  plan.octets = octets;
  plan.cont_kind = K_NONE;
  plan.cont_end = END_FCS;
  plan.cont_octets = -1;
  plan.abandoned = abandoned;
  plan.hold_lead = LINK_NO_HOLD;
  plan.hold_op = 1;
  plan.express_step2 = -1;
  return plan;
endfunction

// A frame broken after data word 15 by an express frame, with its continuation as given
function automatic link_plan_t broken_plan(string what, int length, int fall, int down,
                                           kind_e cont_kind, end_e cont_end, int cont_octets,
                                           bit abandoned);
  link_plan_t plan = plan_of(what, PRE, length, 10, fall, down, K_S, END_MCRC, 60, abandoned);
  plan.cont_kind = cont_kind;
  plan.cont_end = cont_end;
  plan.cont_octets = cont_octets;
  return plan;
endfunction

// mPackets taken since index from whose W0 was chosen in cycle w0
function automatic txtb_mpacket packet_at(int from, longint w0);
  for (int i = from; i < model.line_log.size(); i++)
  if (model.line_log[i].w0_decision() == w0) return model.line_log[i];
  return null;
endfunction

function automatic int packets_of(int from, kind_e kind);
  int n = 0;
  for (int i = from; i < model.line_log.size(); i++) if (model.line_log[i].kind == kind) n++;
  return n;
endfunction

function automatic void check_packet_plan(string what, txtb_mpacket p, kind_e kind, end_e ending,
                                          int octets, longint fall_cycle);
  if (p == null) begin
    check(0, $sformatf("%s: no mPacket started where planned", what));
    return;
  end
  check(p.kind == kind && p.end_kind == ending && p.data.size() == octets, $sformatf(
        "%s: %s ends %s, %s with %0d octets planned",
        what,
        p.name(),
        p.end_kind.name(),
        ending.name(),
        octets
        ));
  // an error end takes the place of the word chosen in the first step with link_up low
  if (ending == END_ERROR)
    check(p.last_decision() == fall_cycle, $sformatf(
          "%s: error end chosen in cycle %0d, link_up low from step %0d",
          what,
          p.last_decision(),
          fall_cycle
          ));
endfunction

// One link loss as planned, then verification again and a frame with SMD-S
task automatic link_case(link_plan_t plan);
  txtb_frame first = new_frame(plan.cls, plan.length);
  txtb_frame second = new_frame(PRE, 100);
  txtb_frame third = new_frame(PRE, 200);
  txtb_frame exp_frame = null;
  txtb_frame exp_frame2 = null;
  bit [31:0] earlier[C_NUM];
  int expected[C_NUM];
  longint s0;
  longint fall_cycle;
  longint rise_cycle;
  longint t_hold = -1;
  longint t_release = -1;
  longint unsigned base;
  int log_start;
  int lead;
  bit hold_case = plan.hold_lead != LINK_NO_HOLD;
  bit broken = plan.ending == END_MCRC;
  txtb_mpacket p;
  string what = $sformatf("%s at %s", plan.what, rate_name());

  wait_sent();
  wait_verified(what);
  wait_sent();
  read_counters(earlier);
  log_start = model.line_log.size();

  // Hold from a Set-And-Hold-MAC entry long enough for the whole loss, released by
  // a Set-And-Release-MAC entry that runs to the end of a long cycle. With
  // SetGateStates in place of the first entry every gate closes and hold stays low.
  if (hold_case) begin
    int hold_ns = ((plan.fall + plan.down + 120) * period * 16) / 5;
    list_entry(0, plan.hold_op, (plan.hold_op == 1) ? 8'h0F : 8'h00, hold_ns);
    list_entry(1, 2, 8'hF0, 500_000);
    @(negedge clk);
    base = ptp_total_ns + 40_000;
    t_hold = edge_of_time(base) + 3;
    t_release = edge_of_time(base + 64'(hold_ns)) + 3;
    list_commit(32'(base / 64'd1_000_000_000), 32'(base % 64'd1_000_000_000), hold_ns + 500_000, 2);
    s0 = step_at_or_after(t_hold - plan.hold_lead * period);
  end else begin
    @(negedge clk);
    s0 = step_at_or_after(cycle + 80 * period + 40);
  end

  offer_at(first, s0, (plan.cls == EXP) ? 2 : 31);
  check(first.not_before > cycle, $sformatf("%s: frame scheduled in time", what));
  send(first);
  if (plan.express_step >= 0) begin
    exp_frame = new_frame(EXP, 64);
    offer_at(exp_frame, s0 + plan.express_step * period, 2);
    send(exp_frame);
  end
  if (plan.express_step2 >= 0) begin
    exp_frame2 = new_frame(EXP, 64);
    offer_at(exp_frame2, s0 + plan.express_step2 * period, 2);
    send(exp_frame2);
  end
  // behind an express frame under test, the preemptable frame comes in with it
  if (plan.cls == EXP) second.not_before = s0;
  send(second);

  // link_up falls in a random cycle after the step before s0 + fall
  fall_cycle = s0 + plan.fall * period;
  lead = rnd_range(0, period - 1);
  while (cycle < fall_cycle - lead) @(negedge clk);
  link_up = 1'b0;
  fork
    if (plan.down * period >= 60) begin
      bit [31:0] value;
      wait_cycles(8);
      reg_read(R_STATUS, value);
      check(!value[5] && value[2:0] == 3'(VSTAT_INITIAL) && !value[3], $sformatf(
            "%s: STATUS 0x%04x while the link is down, initial without LINK_UP and P_ACTIVE",
            what,
            value[15:0]
            ));
    end
    while (cycle < fall_cycle + (plan.down - 1) * period + 1) @(negedge clk);
  join
  link_up = 1'b1;
  rise_cycle = cycle;

  if (hold_case) begin
    wait_until(t_release + 40 * period);
    reg_write(R_GATE_CTRL, 32'h0000_FF00);
  end
  wait_sent();
  wait_verified(what);
  send(third);
  wait_sent();
  wait_cycles(LAG + 40 * period + 40);

  // The frame under test on the line
  p = packet_at(log_start, s0);
  check(first.w0_cycle == s0, $sformatf(
        "%s: %s chosen in cycle %0d, planned %0d", what, first.name(), first.w0_cycle, s0));
  check_packet_plan(what, p, plan.kind, plan.ending, plan.octets, fall_cycle);
  if (plan.cont_octets >= 0) begin
    longint cont_w0 = s0 + LINK_CONT_STEP * period;
    check(exp_frame != null && exp_frame.w0_cycle == s0 + 21 * period, $sformatf(
          "%s: express W0 chosen 5 steps after data word 15", what));
    check_packet_plan({what, ", continuation"}, packet_at(log_start, cont_w0), plan.cont_kind,
                      plan.cont_end, plan.cont_octets, fall_cycle);
  end
  check(packets_of(log_start, K_C) == ((plan.cont_octets >= 0 && plan.cont_kind == K_C) ? 1 : 0),
        $sformatf("%s: %0d SMD-C mPackets", what, packets_of(log_start, K_C)));
  check(packets_of(log_start, K_NONE
        ) == int'(plan.kind == K_NONE) + int'(plan.cont_octets >= 0 && plan.cont_kind == K_NONE),
        $sformatf("%s: %0d mPackets cut after W0", what, packets_of(log_start, K_NONE)));
  check(
      first.finished && (plan.cls == EXP || first.sent_octets == plan.octets + ((
        plan.cont_octets > 0) ? plan.cont_octets : 0)),
      $sformatf("%s: %s finished after %0d octets", what, first.name(), first.sent_octets));
  if (exp_frame != null)
    check(exp_frame.finished && exp_frame.sent_octets == 64, $sformatf(
          "%s: express frame sent whole", what));
  if (exp_frame2 != null)
    check(exp_frame2.finished && exp_frame2.sent_octets == 64, $sformatf(
          "%s: second express frame sent whole", what));

  // The frames behind it, and verification again after the loss
  check(
      second.finished && !second.abandoned && second.sent_octets == second.padded_length() &&
            second.w0_cycle > fall_cycle,
      $sformatf(
      "%s: %s sent whole after the loss (W0 in cycle %0d)", what, second.name(), second.w0_cycle));
  check(packets_of(log_start, K_V) == 1, $sformatf(
        "%s: %0d verify mPackets after the link came back", what, packets_of(log_start, K_V)));
  p = packet_at(log_start, third.w0_cycle);
  check(p != null && p.kind == K_S && p.end_kind == END_FCS && third.finished, $sformatf(
        "%s: %s sent with SMD-S once verification succeeded", what, third.name()));
  if (hold_case && plan.hold_op == 1) begin
    check(second.w0_cycle >= t_release, $sformatf(
          "%s: %s waits for the release in cycle %0d, W0 in cycle %0d",
          what,
          second.name(),
          t_release,
          second.w0_cycle
          ));
  end

  // Counters, by the specification's rules for this case
  foreach (expected[i]) expected[i] = 0;
  expected[C_EXP_FRAMES] = int'(plan.cls == EXP) + int'(exp_frame != null) + int'(
      exp_frame2 != null);
  expected[C_PRE_WHOLE] = int'(plan.cls == PRE && !broken) + 2;
  expected[C_PRE_PREEMPTED] = int'(broken);
  expected[C_FRAG] = int'(plan.cont_octets >= 0);
  expected[C_HOLD] = int'(hold_case && plan.hold_op == 1);
  expected[C_VERIFY] = 1;
  expected[C_PRE_ABANDONED] = int'(plan.abandoned);
  check_counter_steps(what, earlier, expected);
  $display("%0d %s: W0 in cycle %0d, link_up low in cycles %0d to %0d", cycle, what, s0,
           fall_cycle - lead, rise_cycle - 1);
endtask

// Link loss in the W0 step of a preemptable frame: SMD-E, sent whole
function automatic void plans_start(ref link_plan_t plans[$]);
  plans.push_back(plan_of("link_up low at the SMD-S W0", PRE, 124, -1, 0, 1, K_E, END_FCS, 124, 0));
  plans.push_back(
      plan_of(
      "link_up low at W0 and for the whole frame", PRE, 300, -1, 0, 120, K_E, END_FCS, 300, 0));
  plans.push_back(
      plan_of("link_up low at the W0 of a padded frame", PRE, 20, -1, 0, 3, K_E, END_FCS, 60, 0));
endfunction

// Link loss in the W1 step: W0 and the error end
function automatic void plans_header(ref link_plan_t plans[$]);
  plans.push_back(plan_of("link_up low at the SMD-S W1", PRE, 100, -1, 1, 1, K_NONE, END_ERROR, 0, 1
                  ));
  plans.push_back(plan_of(
                  "link_up low at the SMD-S W1, rest of the frame still arriving",
                  PRE,
                  1000,
                  -1,
                  1,
                  150,
                  K_NONE,
                  END_ERROR,
                  0,
                  1
                  ));
  plans.push_back(
      plan_of(
      "link_up low at the SMD-S W1 of a padded frame", PRE, 30, -1, 1, 4, K_NONE, END_ERROR, 0, 1));
endfunction

// Link loss in the data words of an unbroken first fragment
function automatic void plans_data(ref link_plan_t plans[$]);
  plans.push_back(plan_of("link_up low at data word 1", PRE, 300, -1, 2, 1, K_S, END_ERROR, 0, 1));
  plans.push_back(plan_of("link_up low at data word 8", PRE, 124, -1, 9, 2, K_S, END_ERROR, 28, 1));
  plans.push_back(plan_of(
                  "link_up low at data word 20, rest of the frame still arriving",
                  PRE,
                  1000,
                  -1,
                  21,
                  100,
                  K_S,
                  END_ERROR,
                  76,
                  1
                  ));
  plans.push_back(
      plan_of("link_up low at the last data word", PRE, 124, -1, 32, 1, K_S, END_ERROR, 120, 1));
  plans.push_back(
      plan_of(
      "link_up low at data word 15 of a padded frame", PRE, 40, -1, 16, 1, K_S, END_ERROR, 56, 1));
endfunction

// Link loss after the last data word of a non-final fragment: the mCRC end goes out
function automatic void plans_mcrc(ref link_plan_t plans[$]);
  link_plan_t plan;
  plans.push_back(plan_of("link_up low at the mCRC word", PRE, 124, 10, 17, 1, K_S, END_MCRC, 60, 1
                  ));
  plans.push_back(
      plan_of(
      "link_up low at the terminate after the mCRC", PRE, 124, 10, 18, 3, K_S, END_MCRC, 60, 1));
  plans.push_back(plan_of(
                  "link_up low at the mCRC word, rest of the frame still arriving",
                  PRE,
                  1000,
                  10,
                  17,
                  60,
                  K_S,
                  END_MCRC,
                  60,
                  1
                  ));
  // a continuation broken in turn for a second express frame, after its data word 15
  plan = broken_plan("link_up low at the mCRC word of a continuation", 1000, 60, 2, K_C, END_MCRC,
                     60, 1);
  plan.express_step2 = 50;
  plans.push_back(plan);
endfunction

// Link loss while the continuation waits behind the express frame
function automatic void plans_between(ref link_plan_t plans[$]);
  plans.push_back(
      plan_of(
      "link_up low in the gap after the first fragment", PRE, 124, 10, 19, 1, K_S, END_MCRC, 60, 1
      ));
  plans.push_back(plan_of("link_up low at the express W0", PRE, 124, 10, 21, 2, K_S, END_MCRC, 60, 1
                  ));
  plans.push_back(plan_of(
                  "link_up low in express data, rest of the frame still arriving",
                  PRE,
                  1000,
                  10,
                  30,
                  100,
                  K_S,
                  END_MCRC,
                  60,
                  1
                  ));
  plans.push_back(plan_of(
                  "link_up low in the last idle word before the continuation",
                  PRE,
                  124,
                  10,
                  42,
                  1,
                  K_S,
                  END_MCRC,
                  60,
                  1
                  ));
endfunction

// Link loss at the continuation W0 (no continuation) and W1 (W0 and the error end)
function automatic void plans_continuation_header(ref link_plan_t plans[$]);
  plans.push_back(broken_plan("link_up low at the SMD-C W0", 124, 43, 1, K_NONE, END_FCS, -1, 1));
  plans.push_back(broken_plan("link_up low at the SMD-C W1", 124, 44, 1, K_NONE, END_ERROR, 0, 1));
  plans.push_back(broken_plan(
                  "link_up low at the SMD-C W0, rest of the frame still arriving",
                  1000,
                  43,
                  150,
                  K_NONE,
                  END_FCS,
                  -1,
                  1
                  ));
  plans.push_back(broken_plan(
                  "link_up low at the SMD-C W1, rest of the frame still arriving",
                  1000,
                  44,
                  40,
                  K_NONE,
                  END_ERROR,
                  0,
                  1
                  ));
endfunction

// Link loss in the data words of a continuation
function automatic void plans_continuation_data(ref link_plan_t plans[$]);
  plans.push_back(broken_plan(
                  "link_up low at continuation data word 1", 124, 45, 1, K_C, END_ERROR, 0, 1));
  plans.push_back(broken_plan(
                  "link_up low at continuation data word 8", 124, 52, 2, K_C, END_ERROR, 28, 1));
  plans.push_back(
      broken_plan(
      "link_up low at the last data word of the continuation", 124, 60, 1, K_C, END_ERROR, 60, 1));
  plans.push_back(broken_plan(
                  "link_up low at continuation data word 56, rest still arriving",
                  1000,
                  100,
                  30,
                  K_C,
                  END_ERROR,
                  220,
                  1
                  ));
endfunction

// Link loss after the last data word of a final fragment: the frame ends normally
function automatic void plans_fcs(ref link_plan_t plans[$]);
  plans.push_back(plan_of("link_up low at the FCS word", PRE, 124, -1, 33, 1, K_S, END_FCS, 124, 0
                  ));
  plans.push_back(
      plan_of(
      "link_up low at the terminate after the FCS", PRE, 124, -1, 34, 1, K_S, END_FCS, 124, 0));
  plans.push_back(
      plan_of(
      "link_up low at the word with T3 and the terminate", PRE, 61, -1, 18, 2, K_S, END_FCS, 61, 0
      ));
  plans.push_back(broken_plan(
                  "link_up low at the FCS word of the continuation", 124, 61, 1, K_C, END_FCS, 64, 0
                  ));
  plans.push_back(
      broken_plan(
      "link_up low at the terminate of the continuation", 124, 62, 3, K_C, END_FCS, 64, 0));
endfunction

// Link loss inside express frames, which it does not affect
function automatic void plans_express(ref link_plan_t plans[$]);
  plans.push_back(plan_of("link_up low in express data", EXP, 200, -1, 10, 5, K_E, END_FCS, 200, 0
                  ));
  plans.push_back(
      plan_of("link_up low over a whole express frame", EXP, 1000, -1, 1, 300, K_E, END_FCS, 1000, 0
      ));
  plans.push_back(
      plan_of("link_up low at the express FCS word", EXP, 100, -1, 27, 1, K_E, END_FCS, 100, 0));
endfunction

// Link loss under hold: while the broken frame waits, inside a fragment that hold
// cannot break yet, and on a line with only an express frame. Then in a window
// whose gates are all closed, which does not concern the block.
function automatic void plans_hold(ref link_plan_t plans[$]);
  link_plan_t plan;
  plan = plan_of(
      "link_up low under hold while the broken frame waits",
      PRE,
      1000,
      -1,
      40,
      40,
      K_S,
      END_MCRC,
      60,
      1
  );
  plan.hold_lead = 5;
  plans.push_back(plan);
  plan =
      plan_of("link_up low under hold in data word 7", PRE, 1000, -1, 8, 20, K_S, END_ERROR, 24, 1);
  plan.hold_lead = 2;
  plans.push_back(plan);
  plan =
      plan_of("link_up low under hold in express data", EXP, 200, -1, 5, 30, K_E, END_FCS, 200, 0);
  plan.hold_lead = -10;
  plans.push_back(plan);
  plan = plan_of(
      "link_up low at data word 20 with every gate closed and hold low",
      PRE,
      1000,
      -1,
      21,
      10,
      K_S,
      END_ERROR,
      76,
      1
  );
  plan.hold_lead = 5;
  plan.hold_op = 0;
  plans.push_back(plan);
endfunction

// Link loss in the idle words after a frame
function automatic void plans_ipg(ref link_plan_t plans[$]);
  plans.push_back(plan_of(
                  "link_up low at the first idle word", PRE, 100, -1, 29, 1, K_S, END_FCS, 100, 0));
  plans.push_back(
      plan_of("link_up low at the second idle word", PRE, 100, -1, 30, 1, K_S, END_FCS, 100, 0));
  plans.push_back(plan_of(
                  "link_up low over both idle words", PRE, 100, -1, 29, 2, K_S, END_FCS, 100, 0));
  plans.push_back(
      plan_of(
      "link_up low in the gap after an express frame", EXP, 100, -1, 29, 2, K_E, END_FCS, 100, 0));
endfunction

// Random link flaps under random traffic on both classes, against the model
task automatic test_link_flap();
  int frames = 200;
  int flaps = 0;
  bit traffic_done = 0;
  void'($value$plusargs("frames=%d", frames));
  link_setup();
  reg_write(R_VERIFY_TIME, 4000 * period);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | (32'(rnd_range(0, 1)) << 4));
  set_start_words(rnd_range(1, 4), rnd_range(4, 16));
  u_exp_src.gap_percent = 60;
  u_exp_src.gap_max = 300 * period;
  u_pre_src.gap_percent = 20;
  u_pre_src.gap_max = 60 * period;
  fork
    begin
      for (int i = 0; i < frames; i++) begin
        if (chance(35)) send(new_frame(EXP, random_length(1, 600)));
        else send(new_frame(PRE, random_length(1, 1518)));
        while (u_pre_src.pending.size() > 4 || u_exp_src.pending.size() > 4) wait_cycles(20);
      end
      wait_sent();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      int up = chance(40) ? rnd_range(20, 200) : rnd_range(200, 1500);
      int down = chance(40) ? rnd_range(1, 3) : rnd_range(4, 400);
      for (int i = 0; i < up * period && !traffic_done; i++) @(negedge clk);
      if (traffic_done) break;
      link_up = 1'b0;
      repeat (down * period - rnd_range(0, period - 1)) @(negedge clk);
      link_up = 1'b1;
      flaps++;
    end
  join
  wait_verified($sformatf("link flaps at %s", rate_name()));
  $display("link flaps at %s: %0d flaps, %0d frames abandoned by the model", rate_name(), flaps,
           model.counters[C_PRE_ABANDONED]);
  check(flaps >= 5 && model.counters[C_PRE_ABANDONED] > 0, $sformatf(
        "%0d flaps, %0d abandoned frames", flaps, model.counters[C_PRE_ABANDONED]));
endtask

// Link loss inside a verify and a respond mPacket: both complete, and a new
// verify follows once the link is up
task automatic test_link_verify();
  bit [31:0] earlier[C_NUM];
  int expected[C_NUM];
  int log_start;
  int seen;
  longint pulse_edge;
  longint respond_w0;
  txtb_mpacket p;
  string what = $sformatf("link_up low inside verify and respond mPackets at %s", rate_name());
  link_setup();
  partner_delay_min = 20;
  partner_delay_max = 100;
  wait_sent();
  wait_cycles(200);
  read_counters(earlier);
  log_start = model.line_log.size();

  // verify: unanswered until the one after the second loss, so that no respond
  // meets a pending request. The monitor decodes W1 four steps after its step.
  partner_respond_percent = 0;
  seen = u_monitor.verify_headers;
  set_link(0);
  wait_cycles(20 * period);
  set_link(1);
  while (u_monitor.verify_headers == seen) @(posedge clk);
  wait_steps(3);
  set_link(0);
  wait_cycles(4 * period);
  set_link(1);
  partner_respond_percent = 100;
  wait_sent();
  wait_verified(what);
  wait_cycles(200);

  // respond: the pulse is sampled at edge pulse_edge + 2 and the respond chosen
  // in the first step from pulse_edge + 3 on
  @(negedge clk);
  pulse_edge = cycle;
  respond_w0 = step_at_or_after(pulse_edge + 3);
  pulse_verify();
  while (cycle < respond_w0 + 6 * period) @(negedge clk);
  link_up = 1'b0;
  wait_cycles(4 * period);
  set_link(1);
  wait_sent();
  wait_verified(what);
  wait_sent();
  wait_cycles(LAG + 40 * period + 40);

  p = packet_at(log_start, respond_w0);
  check(p != null && p.kind == K_R && p.end_kind == END_MCRC && p.data.size() == 60, $sformatf(
        "%s: respond chosen in cycle %0d completes", what, respond_w0));
  check(packets_of(log_start, K_V) == 3 && packets_of(log_start, K_R) == 1, $sformatf(
        "%s: %0d verify and %0d respond mPackets, 3 and 1 expected",
        what,
        packets_of(
            log_start, K_V
        ),
        packets_of(
            log_start, K_R
        )
        ));
  for (int i = log_start; i < model.line_log.size(); i++) begin
    p = model.line_log[i];
    if (p.kind == K_V)
      check(p.end_kind == END_MCRC && p.data.size() == 60, $sformatf(
            "%s: %s completes", what, p.name()));
  end
  foreach (expected[i]) expected[i] = 0;
  expected[C_VERIFY]  = 3;
  expected[C_RESPOND] = 1;
  check_counter_steps(what, earlier, expected);
endtask

task automatic run_link_test(input string name, output bit known);
  link_plan_t plans[$];
  known = 1;
  case (name)
    "link_start": plans_start(plans);
    "link_header": plans_header(plans);
    "link_data": plans_data(plans);
    "link_mcrc": plans_mcrc(plans);
    "link_between": plans_between(plans);
    "link_continuation_header": plans_continuation_header(plans);
    "link_continuation_data": plans_continuation_data(plans);
    "link_fcs": plans_fcs(plans);
    "link_express": plans_express(plans);
    "link_hold": plans_hold(plans);
    "link_ipg": plans_ipg(plans);
    "link_flap": test_link_flap();
    "link_verify": test_link_verify();
    default: known = 0;
  endcase

  // one call of link_case, so that the compiled bench stays small
  if (plans.size() != 0) begin
    link_setup();
    foreach (plans[i]) link_case(plans[i]);
  end
endtask
