// Directed tests for cover points that the other tests leave open
`define FRTB_COVERAGE

// Frames that start while RCV_EN or GEN_EN is clear are dropped and only
// counted in FRAMES, and traffic passes again once the bit is set
task automatic cov_enables();
  bit [31:0] value;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  reg_write(FR_REG_CMD, 32'(1) << FR_CMD_CNT_CLEAR);
  wait_cycles(4);

  // Receive side off
  set_ctrl(0, 1, 1, 2'b11);
  wait_cycles(4);
  send_a(dir_tagged(0, 10, 64));
  send_b(dir_tagged(0, 10, 64));
  send_a(dir_unmatched(40));
  send_b(dir_unmatched(41));
  send_gen(dir_host(0, 100));
  dir_drain();
  dir_wait_out();
  check(rcv_frames_seen == 0, $sformatf(
        "m_rcv carried %0d frames with RCV_EN clear, expected none", rcv_frames_seen));
  dir_expect_port(FR_CNT_A_FRAMES, 2, "s_a frames with RCV_EN clear");
  dir_expect_port(FR_CNT_B_FRAMES, 2, "s_b frames with RCV_EN clear");
  dir_expect_port(FR_CNT_A_UNMATCHED, 0, "s_a unmatched with RCV_EN clear");
  dir_expect_port(FR_CNT_B_UNMATCHED, 0, "s_b unmatched with RCV_EN clear");
  dir_expect_rcvy(0, FR_RC_PASSED, 0, "no frame event with RCV_EN clear");
  dir_expect_rcvy(0, FR_RC_STATE, 32'h0001_0000, "stream untouched with RCV_EN clear");

  // Send side off
  set_ctrl(1, 0, 1, 2'b11);
  wait_cycles(4);
  send_gen(dir_host(0, 100));
  send_gen(dir_unmatched(60));
  send_a(dir_tagged(0, 11, 64));
  dir_drain();
  dir_wait_out();
  dir_expect_port(FR_CNT_GEN_FRAMES, 3, "s_gen frames, two with GEN_EN clear");
  dir_expect_port(FR_CNT_GEN_UNMATCHED, 0, "no unmatched commit with GEN_EN clear");
  dir_expect_reg(FR_REG_STREAM + 8, 1, "a frame with GEN_EN clear takes no number");
  check(a_frames_seen == 1 && b_frames_seen == 1, $sformatf(
        "m_a and m_b carried %0d and %0d frames, expected 1 each", a_frames_seen, b_frames_seen));
  dir_expect_rcvy(0, FR_RC_STATE, 32'd11, "the first frame after RCV_EN is set passes");

  // Both on again
  set_ctrl(1, 1, 1, 2'b11);
  wait_cycles(4);
  send_both(dir_tagged(0, 12, 70));
  send_gen(dir_host(0, 90));
  dir_drain();
  dir_wait_out();
  reg_read(FR_REG_CNT_BASE + 4 * FR_CNT_GEN_FRAMES, value);
  check(value == 4, $sformatf("GEN_FRAMES reads %0d, expected 4", value));
endtask

// Every delta class against history lengths 2, 5 and 32. Each probe follows
// a RESET command and a first frame that the stream takes at once.
task automatic cov_delta_sweep();
  int lengths[ 3] = '{2, 5, 32};
  int deltas [10];
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);
  foreach (lengths[i]) begin
    int h = lengths[i];
    set_stream(0, h, 0, 2000);
    deltas = '{-32768, -h, -(h - 1), -1, 0, 1, 2, h - 1, h, h + 100};
    foreach (deltas[j]) begin
      bit [15:0] base = 16'(rnd());
      bit [15:0] probe = base + 16'(deltas[j]);
      bit [15:0] want = (deltas[j] > 0 && deltas[j] < h) ? probe : base;
      stream_reset(0);
      dir_send(j % 2, dir_tagged(0, base, 60));
      dir_drain(20);
      dir_send((j + 1) % 2, dir_tagged(0, probe, 61 + j));
      dir_drain(20);
      dir_expect_rcvy(0, FR_RC_STATE, 32'(want), $sformatf(
                      "H %0d, seq %0d after %0d (delta %0d)", h, probe, base, deltas[j]));
    end
  end
endtask

// Both egresses stall inside frames and enter discard mode on their own
// counts, s_gen keeps taking frames, and both leave once tready is high
task automatic cov_discard_both();
  bit [31:0] status;
  dir_quiet_setup();
  reg_write(FR_REG_STALL_CYCLES, 100);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  for (int i = 0; i < 6; i++) send_gen(dir_host(0, 400));
  while (a_frames_seen < 2 || b_frames_seen < 2) @(posedge clk);
  wait_cycles(30);
  u_sink_a.hold_low = 1;
  wait_cycles(20);
  u_sink_b.hold_low = 1;
  wait_cycles(150);
  reg_read(FR_REG_STATUS, status);
  check(status[1:0] == 2'b11, $sformatf("STATUS reads 0x%0x with both egresses stalled", status));
  for (int i = 0; i < 10; i++) send_gen(dir_host(0, rnd_range(40, 400)));
  dir_drain(300);
  check(u_src_gen.idle(), "s_gen took every frame while both egresses stalled");
  u_sink_b.hold_low = 0;
  wait_cycles(30);
  u_sink_a.hold_low = 0;
  wait_cycles(50);
  reg_read(FR_REG_STATUS, status);
  check(status[1:0] == 2'b00, $sformatf("STATUS reads 0x%0x once both run again", status));
  for (int i = 0; i < 4; i++) send_gen(dir_host(0, rnd_range(40, 400)));
  dir_drain(300);
  dir_wait_out();
endtask

// Untagged 14-octet frames of one stream back to back on both ports, while
// counter reads of the same stream take engine slots. The stream's events wait
// in close order up to the 64 that the two ports' descriptors allow, and the
// rest are dropped for no room. The drops are counted from the ports, not
// predicted.
task automatic cov_order_full();
  int frames = 400;
  bit [31:0] frames_a, frames_b, drops_a, drops_b, tagless, passed;
  int rcv_before = rcv_frames_seen;
  model.room_model = 0;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], 0, 0);
  set_stream(0, 32, 0, 2000);
  reg_write(FR_REG_CMD, 32'(1) << FR_CMD_CNT_CLEAR);
  wait_cycles(4);
  for (int i = 0; i < frames; i++) begin
    frtb_frame fa = new_frame(rcv_da[0], 0, 0, 0, 0, 14);
    frtb_frame fb = new_frame(rcv_da[0], 0, 0, 0, 0, 14);
    fa.data[12] = 8'h08;
    fa.data[13] = 8'h00;
    fb.data[12] = 8'h08;
    fb.data[13] = 8'h00;
    send_a(fa);
    send_b(fb);
  end
  while (!(u_src_a.idle() && u_src_b.idle())) begin
    read_rcvy(0, FR_RC_PASSED, passed);
    check(passed == 0, $sformatf("PASSED of the tagless stream reads %0d", passed));
  end
  dir_drain(200);

  reg_read(FR_REG_CNT_BASE + 4 * FR_CNT_A_FRAMES, frames_a);
  reg_read(FR_REG_CNT_BASE + 4 * FR_CNT_B_FRAMES, frames_b);
  reg_read(FR_REG_CNT_BASE + 4 * FR_CNT_A_NO_ROOM, drops_a);
  reg_read(FR_REG_CNT_BASE + 4 * FR_CNT_B_NO_ROOM, drops_b);
  read_rcvy(0, FR_RC_TAGLESS, tagless);
  check(frames_a == frames && frames_b == frames, $sformatf(
        "A_FRAMES %0d and B_FRAMES %0d, expected %0d each", frames_a, frames_b, frames));
  check(drops_a + drops_b > 0, "the stream's events overran the descriptors");
  check(tagless + drops_a + drops_b == 2 * frames, $sformatf(
        "TAGLESS %0d and NO_ROOM %0d + %0d account for %0d frames",
        tagless,
        drops_a,
        drops_b,
        2 * frames
        ));
  check(rcv_frames_seen == rcv_before, "no tagless frame reached m_rcv");

  model.port_cnt[FR_CNT_A_NO_ROOM] += drops_a;
  model.port_cnt[FR_CNT_B_NO_ROOM] += drops_b;
  model.rec[0].counters[FR_RC_TAGLESS] -= drops_a + drops_b;
  model.room_model = 1;
endtask

// A burst of one-beat host frames while m_a is in discard mode, with m_a
// running again in the middle of the burst. The frames committed up to the
// exit are still being skipped after the status bit falls, and the later ones
// are sent on m_a.
task automatic cov_skip_walk();
  bit [31:0] status;
  dir_quiet_setup();
  reg_write(FR_REG_STALL_CYCLES, 100);
  set_ctrl(1, 1, 1, 2'b11);
  wait_cycles(4);
  for (int i = 0; i < 3; i++) send_gen(dir_unmatched(400));
  while (a_frames_seen < 1) @(posedge clk);
  wait_cycles(20);
  u_sink_a.hold_low = 1;
  wait_cycles(150);
  reg_read(FR_REG_STATUS, status);
  check(status[0] == 1, "discard mode 150 cycles into a stall of STALL_CYCLES 100");
  while (b_frames_seen < 3) @(posedge clk);
  for (int i = 0; i < 80; i++) send_gen(new_raw(rnd_range(1, 4)));
  wait_cycles(40);
  u_sink_a.hold_low = 0;
  dir_drain(300);
  dir_wait_out();
  reg_read(FR_REG_STATUS, status);
  check(status[0] == 0, "discard mode left once m_a runs again");
  check(b_frames_seen == 83, $sformatf("m_b carried %0d frames, expected 83", b_frames_seen));
endtask

task automatic run_coverage(input string name, output bit found);
  found = 1;
  case (name)
    "cov_enables": cov_enables();
    "cov_delta_sweep": cov_delta_sweep();
    "cov_discard_both": cov_discard_both();
    "cov_order_full": cov_order_full();
    "cov_skip_walk": cov_skip_walk();
    default: found = 0;
  endcase
endtask
