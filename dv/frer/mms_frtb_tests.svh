// Tests of the replication and elimination testbench: traffic, resets and measured targets

// Tick period while traffic runs, long enough that no reset timer runs out
localparam int unsigned QUIET_TICK = 1_000_000;

// Install receive streams 0..count-1 and generation streams 0..count-1
task automatic install_streams(int count);
  for (int s = 0; s < count; s++) begin
    install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s]);
    install_gen(s, gen_da[s], gen_vlan[s], gen_vid[s], gen_mask_of[s]);
  end
endtask

// Both copies of a tagged frame with the same contents; the second copy
// carries its own timestamp
function automatic void send_pair(int s, int length);
  frtb_frame f = talk_frame(s, length);
  send_both(f);
endfunction

task automatic test_smoke();
  test_model_examples();
  reg_check(FR_REG_ID);
  reg_check(FR_REG_CTRL);
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(4);
  wait_cycles(4);

  // Receive: each frame on both ports, one unmatched, one short
  for (int i = 0; i < 6; i++) begin
    send_pair(i % 4, random_length(64, 400));
    wait_cycles(rnd_range(0, 60));
  end
  send_a(new_frame({8'h02, 40'(rnd())}, 0, 0, 0, 0, 80));
  send_b(new_raw(10));
  send_a(talk_frame(1, 120));

  // Send: matched streams on both egresses, one unmatched
  for (int i = 0; i < 6; i++) send_gen(host_frame(i % 4, random_length(20, 500)));
  send_gen(new_frame({8'h02, 40'(rnd())}, 1, 12'h123, 0, 0, 100));
  wait_idle();
  check(rcv_frames_seen == 9, $sformatf("m_rcv carried %0d frames, expected 9", rcv_frames_seen));
  check(a_frames_seen == 7 && b_frames_seen == 6, $sformatf(
        "m_a and m_b carried %0d and %0d frames, expected 7 and 6", a_frames_seen, b_frames_seen));
endtask

// Receive stream settings drawn for a random phase
task automatic random_settings(int streams);
  for (int s = 0; s < streams; s++) begin
    int hist_len = chance(30) ? rnd_range(2, 6) : chance(50) ? 32 : rnd_range(2, 32);
    set_stream(s, hist_len, chance(30), rnd_range(2, 40));
  end
endtask

// One random frame on the receive side: mostly the talker's tagged frames
// through the paths, sometimes something the streams do not expect
function automatic void random_receive(int streams);
  int pick = rnd_range(0, 99);
  int s = rnd_range(0, streams - 1);
  if (pick < 80) talk(s, random_length(22, 600));
  else if (pick < 85) begin
    frtb_frame f = new_frame(rcv_da[s], rcv_vlan[s], rcv_vid[s], 0, 0, random_length(14, 300));
    path_a.offer(f, cycle);
    path_b.offer(f, cycle);
  end else if (pick < 89) begin
    frtb_frame f;
    if (chance(50))
      f = new_frame(
          {8'h04, 40'(rnd())}, chance(50), 12'(rnd()), chance(50), 16'(rnd()), random_length(1, 300)
      );
    else if (rcv_vlan[s])
      f = new_frame(
          rcv_da[s],
          chance(
              50
          ),
          rcv_vid[s] ^ 12'(rnd_range(
              1, 4095
          )),
          1,
          16'(rnd()),
          random_length(
              22, 300)
      );
    else f = new_frame(rcv_da[s], 1, 12'(rnd()), 1, 16'(rnd()), random_length(22, 300));
    if (chance(50)) send_a(f);
    else send_b(f);
  end else if (pick < 92) begin
    // ends inside its R-TAG
    frtb_frame f = talk_frame(s, 64);
    int p = rcv_vlan[s] ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
    while (f.data.size() > p + rnd_range(2, 5)) void'(f.data.pop_back());
    if (chance(50)) send_a(f);
    else send_b(f);
  end else if (pick < 94) begin
    frtb_frame f = talk_frame(s, rnd_range(2001, 2100));
    send_both(f);
  end else if (pick < 97) send_both(new_raw(rnd_range(1, 13)));
  else begin
    frtb_frame f = talk_frame(s, random_length(22, 300));
    f.seq = f.seq + rnd_range(1000, 60000);
    f.data[(rcv_vlan[s]?FR_RTAG_POS_VLAN : FR_RTAG_POS)+4] = f.seq[15:8];
    f.data[(rcv_vlan[s]?FR_RTAG_POS_VLAN : FR_RTAG_POS)+5] = f.seq[7:0];
    send_both(f);
  end
endfunction

function automatic void random_send(int streams);
  int pick = rnd_range(0, 99);
  int s = rnd_range(0, streams - 1);
  frtb_frame f;
  if (pick < 75) f = host_frame(s, random_length(14, 900));
  else if (pick < 85)
    f = new_frame({8'h06, 40'(rnd())}, chance(50), 12'(rnd()), 0, 0, random_length(1, 900));
  else if (pick < 90) begin
    f = host_frame(s, random_length(20, 400));
    f.abort = 1;
  end else if (pick < 94) begin
    f = host_frame(s, random_length(20, 400));
    if (chance(50)) begin
      f.len_field = f.data.size() + rnd_range(-3, 3);
      if (f.len_field == f.data.size()) f.len_field = 0;
    end else begin
      // a tkeep that breaks the format, inside the frame or on its last beat
      f.bad_keep_beat = rnd_range(0, f.beats() - 1);
      do
      f.bad_keep = 4'(rnd());
      while (f.bad_keep == (f.bad_keep_beat == f.beats() - 1 ? f.beat_keep(
          f.bad_keep_beat
      ) : 4'hF) ||
          (f.bad_keep_beat == f.beats() - 1 && f.bad_keep inside {4'h1, 4'h3, 4'h7, 4'hF}));
    end
  end else if (pick < 97) f = host_frame(s, rnd_range(1990, 2000));
  else f = new_frame({8'h06, 40'(rnd())}, 0, 0, 0, 0, rnd_range(1995, 2010));
  send_gen(f);
endfunction

// A counter read under traffic. Port counters, GEN_SEQ and GEN_SENT are
// checked against the edge at which the read is sampled. A recovery counter
// must lie between the model's value 20 cycles before the access, which the
// block has had time to show, and its value when the access completes.
task automatic read_under_traffic(int streams);
  bit [31:0] value;
  longint low, high, ignore;
  int pick = rnd_range(0, 99);
  if (pick < 50) begin
    bit [11:0] addr = FR_REG_CNT_BASE + 12'(4 * rnd_range(0, FR_CNT_NUM - 1));
    if (pick < 10) addr = FR_REG_STREAM + 12'(16 * rnd_range(0, streams - 1) + 8 + 4 * (pick % 2));
    wait_cycles(rnd_range(0, 20));
    reg_check(addr);
  end else begin
    int index = FR_CNT_NUM + 8 * rnd_range(0, streams - 1) + rnd_range(0, FR_RC_RESETS);
    counter_range(index, low, ignore);
    wait_cycles(20);
    read_rcvy((index - FR_CNT_NUM) / 8, (index - FR_CNT_NUM) % 8, value);
    counter_range(index, ignore, high);
    check(value >= low && value <= high, $sformatf(
          "counter %0d read under traffic is %0d, model %0d to %0d", index, value, low, high));
  end
endtask

// Path impairments; at most one copy of a frame is harmed, so that every
// sequence number stays recoverable
task automatic random_paths();
  frtb_path paths[2] = '{path_a, path_b};
  foreach (paths[i]) begin
    paths[i].delay_min = 0;
    paths[i].delay_max = rnd_range(0, 400);
    paths[i].loss_percent = rnd_range(0, 2);
    paths[i].dup_percent = rnd_range(0, 5);
    paths[i].reorder_percent = rnd_range(0, 8);
    paths[i].far_percent = rnd_range(0, 2);
    paths[i].bad_percent = rnd_range(0, 2);
  end
  talker_loss_percent = rnd_range(2, 15);
  talker_bad_percent  = rnd_range(0, 5);
endtask

// Random traffic in phases: both sides at once, random tready on every
// output, and between phases timer resets, stream commands and installs
task automatic test_random();
  int phases = 4;
  int frames = 250;
  int streams = FR_STREAMS;
  int gap_max = 200;
  int rcv_ready_min = 60;
  int rcv_stall_max = 0;
  bit discard = $test$plusargs("discard");
  void'($value$plusargs("phases=%d", phases));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("gap_max=%d", gap_max));
  void'($value$plusargs("rcv_ready_min=%d", rcv_ready_min));
  void'($value$plusargs("rcv_stall_max=%d", rcv_stall_max));
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(streams);
  for (int s = 0; s < FR_STREAMS; s++)
    if (chance(15)) install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s], 0);
  for (int s = 0; s < FR_STREAMS; s++) begin
    gen_mask_of[s] = 2'(rnd_range(0, 3));
    install_gen(s, gen_da[s], gen_vlan[s], gen_vid[s], gen_mask_of[s], !chance(10));
  end
  random_settings(streams);
  for (int phase = 0; phase < phases; phase++) begin
    set_ctrl(1, 1, chance(70), 2'(rnd_range(0, 3)));
    random_paths();
    u_sink_rcv.ready_percent = rnd_range(rcv_ready_min, 100);
    u_sink_rcv.stall_percent = rcv_stall_max > 0 ? 3 : 0;
    u_sink_rcv.stall_max = rcv_stall_max;
    u_sink_a.ready_percent = rnd_range(40, 100);
    u_sink_b.ready_percent = rnd_range(40, 100);
    u_sink_a.stall_percent = rnd_range(0, 5);
    u_sink_a.stall_max = 300;
    u_sink_b.stall_percent = rnd_range(0, 5);
    u_sink_b.stall_max = 300;

    // with +discard, line ports that stop for longer than STALL_CYCLES
    if (discard && chance(70)) begin
      reg_write(FR_REG_STALL_CYCLES, rnd_range(40, 400));
      u_sink_a.stall_percent = rnd_range(0, 20);
      u_sink_a.stall_max = 1500;
      u_sink_b.stall_percent = rnd_range(0, 20);
      u_sink_b.stall_max = 1500;
    end else reg_write(FR_REG_STALL_CYCLES, FR_STALL_CYCLES_RESET);
    u_src_a.inside_percent = rnd_range(0, 3);
    u_src_a.inside_max = 3;
    u_src_b.inside_percent = rnd_range(0, 3);
    u_src_b.inside_max = 3;
    u_src_gen.inside_percent = rnd_range(0, 10);
    u_src_gen.inside_max = 4;
    u_src_gen.gap_percent = rnd_range(0, 50);
    u_src_gen.gap_max = 40;
    for (int i = 0; i < frames; i++) begin
      random_receive(streams);
      if (chance(60)) random_send(streams);
      if (chance(5)) read_under_traffic(streams);
      wait_cycles(rnd_range(gap_max / 20, gap_max));
      while (u_src_a.pending.size() > 8 || u_src_b.pending.size() > 8 ||
             u_src_gen.pending.size() > 8)
      wait_cycles(20);
    end
    wait_idle();
    check_counters();

    // Timers run out under a short tick, then the settings change
    reg_write(FR_REG_TICK_CYCLES, rnd_range(4, 40));
    wait_cycles(41 * 41 + 400);
    reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
    for (int s = 0; s < streams; s++) talk_seq[s] += 16'(rnd_range(0, 3) == 0 ? rnd() : 0);
    repeat (rnd_range(0, 4)) stream_reset(rnd_range(0, streams - 1));
    repeat (rnd_range(0, 2)) stream_clear(rnd_range(0, streams - 1));
    for (int n = rnd_range(0, 3); n > 0; n--) begin
      int s = rnd_range(0, streams - 1);
      int t = rnd_range(0, streams - 1);
      // now and then an entry takes another stream's key, so the lower of
      // the two wins and the other stream's frames go unmatched
      if (chance(15)) install_rcv(s, rcv_da[t], rcv_vlan[t], rcv_vid[t]);
      else if (chance(15)) install_gen(s, gen_da[t], gen_vlan[t], gen_vid[t], gen_mask_of[s]);
      else if (chance(50)) install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s], !chance(10));
      else install_gen(s, gen_da[s], gen_vlan[s], gen_vid[s], gen_mask_of[s], !chance(10));
    end
    random_settings(streams);
    check_counters();
  end
endtask

// Resets in the middle of traffic, each followed by traffic on fresh tables
task automatic test_reset();
  int resets = 3;
  void'($value$plusargs("resets=%d", resets));
  for (int r = 0; r < resets; r++) begin
    reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
    install_streams(4);
    random_paths();
    u_sink_rcv.ready_percent = 80;
    u_sink_a.ready_percent   = 80;
    u_sink_b.ready_percent   = 80;
    for (int n = rnd_range(20, 60); n > 0; n--) begin
      random_receive(4);
      if (chance(60)) random_send(4);
      wait_cycles(rnd_range(5, 60));
    end
    reset_under_traffic();
  end
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(4);
  repeat (30) begin
    random_receive(4);
    random_send(4);
    wait_cycles(rnd_range(20, 80));
  end
endtask

// Reset in the middle of traffic. rst_n rises so that edge r is the first to
// sample it high. A frame waits on s_a, s_b and s_gen from then on, and an APB
// read has its setup phase in cycle r + 2, the first after the logic leaves
// reset. The frames must be taken from edge r + 3 and the read complete there.
task automatic reset_under_traffic();
  longint r;
  bit [31:0] value;
  bit error;
  frtb_frame fa, fb, fg;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (rnd_range(1, 5)) @(negedge clk);
  fa = talk_frame(0, 64);
  fb = fa.copy();
  fb.ts = {rnd(), rnd()};
  fg = host_frame(0, 64);
  first_take = '{-1, -1, -1};
  first_apb_done = -1;
  rst_n = 1'b1;
  r = cycle + 1;
  send_a(fa);
  send_b(fb);
  send_gen(fg);
  @(negedge clk);
  reg_read_status(FR_REG_ID, value, error);
  check(value == FR_ID_VALUE && !error, $sformatf(
        "ID read from the first cycle out of reset returns 0x%08x, pslverr %0d", value, error));
  check(first_apb_done == r + 3, $sformatf(
        "first APB access completes at edge r + %0d, expected r + 3", first_apb_done - r));
  wait_cycles(4);
  check(first_take[0] == r + 3 && first_take[1] == r + 3 && first_take[2] == r + 3, $sformatf(
        "first beats after reset taken at edges r + %0d, r + %0d, r + %0d (s_a, s_b, s_gen), expected r + 3",
        first_take[0] - r,
        first_take[1] - r,
        first_take[2] - r
        ));
  wait_idle();
endtask

// NO_ROOM of both ports as the block counts them
task automatic no_room_figure(string name);
  bit [31:0] a, b;
  reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_A_NO_ROOM), a);
  reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_B_NO_ROOM), b);
  figure(name, $sformatf("%0d on A, %0d on B", a, b), "0", a == 0 && b == 0);
endtask

// Receive throughput: both ports carry the same tagged streams at 10 Gb/s
// line rate with back-to-back minimum frames
task automatic test_rcv_throughput();
  int frames = 1500;
  int streams = 4;
  longint idle_waiting = 0;
  longint busy_cycles = 0;
  longint ready_low = 0;
  longint start_cycle, end_cycle;
  void'($value$plusargs("frames=%d", frames));
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(streams);
  u_src_a.line_rate = 1;
  u_src_b.line_rate = 1;
  for (int i = 0; i < frames; i++) begin
    frtb_frame f = talk_frame(i % streams, 60);
    send_both(f);
  end
  // B starts a little later than A
  u_src_b.stopped = 1;
  wait_cycles(rnd_range(1, 30));
  u_src_b.stopped = 0;
  start_cycle = cycle;
  while (!(u_src_a.idle() && u_src_b.idle() && model.expect_rcv.size() == 0) &&
         cycle - start_cycle < 60 * frames) begin
    @(posedge clk);
    if (s_a_tready !== 1'b1 || s_b_tready !== 1'b1) ready_low++;
    if (model.expect_rcv.size() != 0 && model.expect_rcv[0].close_edge + rcv_latency_bound < cycle
        && m_rcv_tvalid !== 1'b1)
      idle_waiting++;
    if (m_rcv_tvalid === 1'b1) busy_cycles++;
  end
  end_cycle = cycle;
  wait_idle();
  figure("receive idle cycles while a frame waited", $sformatf("%0d", idle_waiting), "0",
         idle_waiting == 0);
  figure("receive input cycles with tready low", $sformatf("%0d", ready_low), "0", ready_low == 0);
  figure("receive frames passed", $sformatf("%0d of %0d", rcv_frames_seen, frames), $sformatf(
         "%0d", frames), rcv_frames_seen == frames);
  no_room_figure("receive drops for lack of room");
  $display("figure: m_rcv busy = %0d of %0d cycles (%0d%%)", busy_cycles, end_cycle - start_cycle,
           100 * busy_cycles / (end_cycle - start_cycle));
endtask

// Send throughput: untagged frames of every length modulo 8 beats at full
// speed, then matched minimum frames against both egresses at line pace
task automatic test_gen_throughput();
  int frames = 400;
  longint start_cycle;
  longint gen_low = 0, a_idle = 0, b_idle = 0;
  longint first_low = -1;
  longint ready_low_after = 0;
  void'($value$plusargs("frames=%d", frames));
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(4);
  set_ctrl(1, 1, 1, 2'b11);

  // Full speed: every egress one beat per cycle, s_gen never held
  for (int i = 0; i < frames; i++) begin
    int beats = 8 * rnd_range(0, 6) + (i % 8) + 1;
    frtb_frame f = new_frame(
        {8'h06, 40'(rnd())}, chance(50), 12'(rnd()), 0, 0, 4 * beats - rnd_range(0, 3)
    );
    if (f.data.size() < 1) f.data.push_back(8'h00);
    send_gen(f);
  end
  start_cycle = cycle;
  while (!(u_src_gen.idle() && model.expect_a.size() == 0 && model.expect_b.size() == 0) &&
         cycle - start_cycle < 100 * frames) begin
    @(posedge clk);
    if (!u_src_gen.idle() && s_gen_tready !== 1'b1 && cycle - start_cycle > 2) gen_low++;
    if (model.expect_a.size() != 0 && model.expect_a[0].close_edge + gen_latency_bound < cycle &&
        m_a_tvalid !== 1'b1)
      a_idle++;
    if (model.expect_b.size() != 0 && model.expect_b[0].close_edge + gen_latency_bound < cycle &&
        m_b_tvalid !== 1'b1)
      b_idle++;
  end
  wait_idle();
  figure("send s_gen cycles with tready low at full speed", $sformatf("%0d", gen_low), "0",
         gen_low == 0);
  figure("send m_a idle cycles while a frame waited", $sformatf("%0d", a_idle), "0", a_idle == 0);
  figure("send m_b idle cycles while a frame waited", $sformatf("%0d", b_idle), "0", b_idle == 0);

  // Line pace: back-to-back matched frames, a third of them minimum size,
  // fill the queue
  u_sink_a.line_rate = 1;
  u_sink_b.line_rate = 1;
  a_idle = 0;
  b_idle = 0;
  for (int i = 0; i < frames; i++)
    send_gen(host_frame(i % 4, (i % 3 == 0) ? 60 : random_length(14, 200)));
  start_cycle = cycle;
  while (!(u_src_gen.idle() && model.expect_a.size() == 0 && model.expect_b.size() == 0) &&
         cycle - start_cycle < 200 * frames) begin
    @(posedge clk);
    if (first_low < 0 && !u_src_gen.idle() && s_gen_tready !== 1'b1 && cycle - start_cycle > 2)
      first_low = cycle - start_cycle;
  end
  wait_idle();
  figure("send tready falls when the queue fills", first_low < 0 ? "never" : $sformatf(
         "after %0d cycles", first_low), "falls", first_low >= 0);
  begin
    bit [31:0] taken, sent_a, sent_b;
    reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_GEN_FRAMES), taken);
    reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_A_SENT), sent_a);
    reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_B_SENT), sent_b);
    figure("send frames taken and sent on m_a and m_b", $sformatf(
           "%0d, %0d, %0d", taken, sent_a, sent_b), $sformatf("%0d each", 2 * frames),
           taken == 2 * frames && sent_a == 2 * frames && sent_b == 2 * frames);
  end
endtask

// Latencies over random traffic with the outputs always ready
task automatic test_latency();
  int frames = 600;
  void'($value$plusargs("frames=%d", frames));
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(8);
  for (int i = 0; i < frames; i++) begin
    if (chance(70)) send_pair(rnd_range(0, 7), random_length(14, 400));
    else if (chance(50)) send_a(talk_frame(rnd_range(0, 7), random_length(14, 400)));
    else send_b(talk_frame(rnd_range(0, 7), random_length(14, 400)));
    if (chance(70)) send_gen(host_frame(rnd_range(0, 7), random_length(14, 400)));
    wait_cycles(rnd_range(0, 300));
  end
  wait_idle();
  print_latency("m_rcv", rcv_latency_hist);
  print_latency("m_a and m_b", gen_latency_hist);
  figure("receive latency maximum", $sformatf(
         "%0d cycles over %0d frames", rcv_latency_max, rcv_latency_count), $sformatf(
         "at most %0d", rcv_latency_bound),
         rcv_latency_count > 0 && rcv_latency_max <= rcv_latency_bound);
  $display("figure: receive latency minimum = %0d cycles", rcv_latency_min);
  $display(
      "figure: receive latency with an s_b frame closed at the same edge, maximum = %0d cycles over %0d frames",
      same_edge_latency_max, same_edge_count);
  figure("send latency maximum", $sformatf(
         "%0d cycles over %0d frames", gen_latency_max, gen_latency_count), $sformatf(
         "at most %0d", gen_latency_bound),
         gen_latency_count > 0 && gen_latency_max <= gen_latency_bound);
  $display("figure: send latency minimum = %0d cycles", gen_latency_min);
endtask

// Send a frame on s_a (port 0) or s_b so that its last beat is taken at
// edge close; the source must be idle
task automatic send_closing(int port, frtb_frame f, longint close);
  f.not_before = close - f.beats() - 1;
  check(f.not_before >= cycle, "frame scheduled in the future");
  if (port) send_b(f);
  else send_a(f);
endtask

// Recovery reset at every prescaler phase. A frame passes at edge k. A
// duplicate closed at t1 - 8 must be discarded and one closed at t2 + 8 must
// pass, where t1 and t2 are the (R + 1)-th ticks after k and k + 8. Then the
// state word is polled after another pass to see when TakeAny returns.
task automatic test_recovery_reset();
  int ticks = 64;
  int reset_ticks = 3;
  int step = 1;
  int set_min = 1_000_000, set_max = -1;
  int window_ok = 0;
  void'($value$plusargs("tick=%d", ticks));
  void'($value$plusargs("step=%d", step));
  install_streams(1);
  set_stream(0, 32, 0, reset_ticks);
  for (int phase = 0; phase < ticks; phase += step) begin
    frtb_frame f, early, late;
    longint b, k, t1, t2, first_set;
    bit [31:0] value;
    int discarded_before;
    reg_write(FR_REG_TICK_CYCLES, ticks);
    b = cycle + 1;
    k = b + 2 * ticks + phase;
    t1 = b + ((k - b) / ticks + reset_ticks + 1) * ticks;
    t2 = b + ((k + 8 - b) / ticks + reset_ticks + 1) * ticks;
    f = talk_frame(0, 64);
    early = f.copy();
    early.ts = {rnd(), rnd()};
    late = f.copy();
    late.ts = {rnd(), rnd()};
    send_closing(0, f, k);
    send_closing(1, early, t1 - 8);
    send_closing(0, late, t2 + 8);
    discarded_before = model.rec[0].counters[FR_RC_DISCARDED];
    wait_until(t1);
    check(last_close_b == t1 - 8, $sformatf(
          "phase %0d: duplicate closed at edge %0d, planned %0d", phase, last_close_b, t1 - 8));
    wait_until(t2 + 40);
    check(model.rec[0].counters[FR_RC_DISCARDED] == discarded_before + 1 && last_close_a == t2 + 8,
          $sformatf("phase %0d: copy at t1 - 8 discarded, copy at t2 + 8 closed", phase));
    if (model.ambiguous == 0) window_ok++;

    // Poll the state after a pass at the same phase
    stream_reset(0);
    reg_write(FR_REG_TICK_CYCLES, ticks);
    b  = cycle + 1;
    k  = b + 2 * ticks + phase;
    t2 = b + ((k + 8 - b) / ticks + reset_ticks + 1) * ticks;
    send_closing(0, talk_frame(0, 64), k);
    wait_until(k + 12);
    first_set = -1;
    while (first_set < 0 && cycle < t2 + 200) begin
      read_rcvy(0, FR_RC_STATE, value);
      if (value[16]) first_set = cycle;
    end
    check(first_set > 0 && first_set <= t2 + 8 + 16, $sformatf(
          "phase %0d: TakeAny read set at edge k + %0d, t2 = k + %0d", phase, first_set - k, t2 - k
          ));
    if (first_set > 0) begin
      if (first_set - k < set_min) set_min = int'(first_set - k);
      if (first_set - k > set_max) set_max = int'(first_set - k);
    end
    wait_until(t2 + 40);
    stream_reset(0);
  end
  figure("recovery reset window at every prescaler phase", $sformatf(
         "%0d of %0d phases", window_ok, (ticks + step - 1) / step), "all",
         window_ok == (ticks + step - 1) / step);
  $display(
      "figure: recovery reset first read as TakeAny %0d to %0d cycles after the pass (R = %0d ticks of %0d cycles, reset due from %0d to %0d)",
      set_min, set_max, reset_ticks, ticks, reset_ticks * ticks - 8,
      (reset_ticks + 1) * ticks + 16);
endtask

// The model against the worked examples of the specification (Sequence
// recovery, examples with H = 4 and across the wrap)
task automatic test_model_examples();
  frtb_model m = new();
  int n[8] = '{10, 10, 12, 11, 11, 16, 15, 13};
  bit pass[8] = '{1, 0, 1, 1, 0, 0, 1, 1};
  bit [3:0] history[8] = '{4'b0001, 4'b0001, 4'b0101, 4'b0111, 4'b0111, 4'b0111, 4'b1001, 4'b1101};
  int unsigned counters[8][5] = '{
      '{1, 0, 0, 0, 0},
      '{1, 1, 0, 0, 0},
      '{2, 1, 1, 0, 2},
      '{3, 1, 2, 0, 2},
      '{3, 2, 2, 0, 2},
      '{3, 2, 2, 1, 2},
      '{4, 2, 3, 1, 3},
      '{5, 2, 4, 1, 3}
  };
  m.hist_len[0] = 4;
  m.tick_cycles = 1000;
  for (int i = 0; i < 8; i++) begin
    bit result = m.recover(0, 16'(n[i]), 100 * i);
    check(result == pass[i] && m.rec[0].history[3:0] == history[i], $sformatf(
          "model example H = 4, row %0d: %s, history %b",
          i,
          result ? "pass" : "discard",
          m.rec[0].history[3:0]
          ));
    for (int c = 0; c < 5; c++)
    check(m.rec[0].counters[c] == counters[i][c], $sformatf(
          "model example H = 4, row %0d: counter %0d is %0d, expected %0d",
          i,
          c,
          m.rec[0].counters[c],
          counters[i][c]
          ));
  end
  m.rec[1].take_any  = 0;
  m.rec[1].recov_seq = 65534;
  m.rec[1].history   = 32'h3;
  check(m.recover(1, 1, 0
        ) && m.rec[1].counters[FR_RC_LOST] == 3 && m.rec[1].counters[FR_RC_OUT_OF_ORDER] == 1 &&
            m.rec[1].history == 32'h19 && m.rec[1].recov_seq == 1,
        "model wrap example, n = 1");
  check(m.recover(1, 65535, 0) && m.rec[1].history == 32'h1D, "model wrap example, n = 65,535");
endtask

// Long frames at full load, path B behind path A, single losses on each
// path. A loss on A makes the frames behind it wait for B's copy, and that
// backlog drains by 21 cycles a frame, so losses are spaced 40 frames apart.
task automatic test_long_frames();
  int frames = 100;
  int skew = 300;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("skew=%d", skew));
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(2);
  u_src_a.line_rate = 1;
  u_src_b.line_rate = 1;
  for (int i = 0; i < frames; i++) begin
    frtb_frame f = talk_frame(i % 2, 2000);
    if (i % 40 != 5) send_a(f);
    if (i % 40 != 25) begin
      frtb_frame twin = f.copy();
      twin.ts = {rnd(), rnd()};
      send_b(twin);
    end
  end
  u_src_b.stopped = 1;
  wait_cycles(skew);
  u_src_b.stopped = 0;
  wait_idle();
  figure("long frames passed", $sformatf("%0d of %0d", rcv_frames_seen, frames), $sformatf(
         "%0d", frames), rcv_frames_seen == frames);
  no_room_figure("long frames dropped for lack of room");
endtask

// Timestamps of the passed copy, with the copies in either order and the
// host slow to take frames
task automatic test_timestamp();
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(4);
  u_sink_rcv.ready_percent = 50;
  for (int i = 0; i < 200; i++) begin
    frtb_frame f = talk_frame(rnd_range(0, 3), random_length(20, 300));
    frtb_frame twin = f.copy();
    twin.ts = {rnd(), rnd()};
    if (i == 100) set_ctrl(1, 1, 0, 2'b01);
    if (chance(50)) begin
      send_a(f);
      wait_cycles(rnd_range(0, 40));
      send_b(twin);
    end else begin
      send_b(twin);
      wait_cycles(rnd_range(0, 40));
      send_a(f);
    end
    wait_cycles(rnd_range(0, 100));
    if (i == 99) wait_idle();
  end
endtask

// The descriptor limit on one port: with m_rcv stopped, unmatched frames of
// 20 beats arrive on the port. The 32nd kept frame finds 31 and is kept, the
// next finds 32 and is dropped for no room. With +drop=1 an oversize and a
// bad frame come first, and neither may take a descriptor.
task automatic test_descriptors();
  int port = 0;
  int drop = 0;
  int kept = 0;
  void'($value$plusargs("port=%d", port));
  void'($value$plusargs("drop=%d", drop));
  u_sink_rcv.hold_low = 1;
  if (drop) begin
    frtb_frame big = new_frame({8'h04, 40'(99)}, 0, 0, 0, 0, 2045);
    frtb_frame bad = new_frame({8'h04, 40'(98)}, 0, 0, 0, 0, 80);
    bad.status = 8'h00;
    if (port) begin
      send_b(big);
      send_b(bad);
    end else begin
      send_a(big);
      send_a(bad);
    end
  end
  // with +drop=2 the buffer is nearly full of beats when an oversize frame
  // comes, so that it runs out of room before it is known to be oversize
  for (int i = 0; i < 33; i++) begin
    frtb_frame f = new_frame({8'h04, 40'(i)}, 0, 0, 0, 0, (drop == 2 && i < 17) ? 400 : 80);
    if (port) send_b(f);
    else send_a(f);
    if (drop == 2 && i == 16) begin
      frtb_frame big = new_frame({8'h04, 40'(97)}, 0, 0, 0, 0, 2045);
      if (port) send_b(big);
      else send_a(big);
    end
  end
  wait_cycles(33 * 100 + 700);
  check(model.port_cnt[port?FR_CNT_B_NO_ROOM : FR_CNT_A_NO_ROOM] == 1, $sformatf(
        "the model drops exactly the 33rd frame (%0d drops)",
        model.port_cnt[port?FR_CNT_B_NO_ROOM : FR_CNT_A_NO_ROOM]
        ));
  u_sink_rcv.hold_low = 0;
  wait_idle();
  check(rcv_frames_seen == 32, $sformatf("m_rcv carried %0d frames, expected 32", rcv_frames_seen));
endtask

// A descriptor returned by a passed frame: 32 frames of 20 beats wait on the
// port with m_rcv stopped, m_rcv then takes +taken beats (all 20 of the first
// frame by default) and stops again, and a new frame closes. With all 20 taken
// it must find a free descriptor. With fewer than 10 taken, more than 10 beats
// of the first frame are still to leave, so it holds its descriptor and the
// new frame is dropped for no room. With 10 or 11 taken either may happen.
task automatic test_descriptor_return();
  int port = 0;
  int taken = 20;
  void'($value$plusargs("port=%d", port));
  void'($value$plusargs("taken=%d", taken));
  u_sink_rcv.hold_low = 1;
  for (int i = 0; i < 32; i++) begin
    frtb_frame f = new_frame({8'h04, 40'(i)}, 0, 0, 0, 0, 80);
    if (port) send_b(f);
    else send_a(f);
  end
  wait_cycles(32 * 20 + 100);
  u_sink_rcv.hold_low = 0;
  while (rcv_beats_seen < taken - 1) @(negedge clk);
  u_sink_rcv.hold_low = 1;
  wait_cycles(40);
  check(rcv_beats_seen == taken, $sformatf(
        "m_rcv took %0d beats, planned %0d", rcv_beats_seen, taken));
  begin
    frtb_frame f = new_frame({8'h04, 40'(77)}, 0, 0, 0, 0, 80);
    if (port) send_b(f);
    else send_a(f);
  end
  wait_cycles(100);
  u_sink_rcv.hold_low = 0;
  wait_idle();
endtask

// A frame committed while m_a holds its stalled beat: m_a stops inside a
// frame until discard mode is entered, a second frame commits, and m_a takes
// beats again +after cycles later. The second frame must be skipped on m_a
// and sent on m_b.
task automatic test_discard_commit();
  int after = 2;
  frtb_frame first, second;
  void'($value$plusargs("after=%d", after));
  reg_write(FR_REG_STALL_CYCLES, 100);
  set_ctrl(1, 1, 1, 2'b11);
  u_sink_a.hold_low = 1;
  first = new_frame({8'h06, 40'(1)}, 0, 0, 0, 0, 400);
  send_gen(first);
  wait_cycles(300);
  check(egress_state[1] == 1, "m_a is in discard mode, holding its beat");
  second = new_frame({8'h06, 40'(2)}, 0, 0, 0, 0, 64);
  send_gen(second);
  while (!u_src_gen.idle()) @(negedge clk);
  repeat (after) @(negedge clk);
  u_sink_a.hold_low = 0;
  wait_idle();
  check(skipped_seen[1] == 2, $sformatf(
        "m_a skipped the cut frame and the frame committed during the stall (%0d skipped)",
        skipped_seen[1]
        ));
endtask

task automatic run_test(input string name);
  bit found = 1;
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "reset": test_reset();
    "rcv_throughput": test_rcv_throughput();
    "gen_throughput": test_gen_throughput();
    "latency": test_latency();
    "recovery_reset": test_recovery_reset();
    "long_frames": test_long_frames();
    "timestamp": test_timestamp();
    "descriptors": test_descriptors();
    "descriptor_return": test_descriptor_return();
    "discard_commit": test_discard_commit();
    default: begin
      found = 0;
`ifdef FRTB_DIRECTED
      run_directed(name, found);
`endif
`ifdef FRTB_REGISTERS
      if (!found) run_registers(name, found);
`endif
`ifdef FRTB_EDGES
      if (!found) run_edges(name, found);
`endif
`ifdef FRTB_COVERAGE
      if (!found) run_coverage(name, found);
`endif
`ifdef FRTB_REVIEW
      if (!found) run_review(name, found);
`endif
`ifdef FRTB_COUNTERS
      if (!found) run_counters(name, found);
`endif
    end
  endcase
  check(found, $sformatf("test %s exists", name));
endtask
