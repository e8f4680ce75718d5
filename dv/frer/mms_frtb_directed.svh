// Directed tests: error cases, buffer limits, installs, commands and discard mode
`define FRTB_DIRECTED

// Tick period long enough that no reset timer runs out during a test
localparam int unsigned DIR_QUIET_TICK = 1_000_000;
localparam int DIR_READ_BOUND = 96;

// Frames
function automatic frtb_frame dir_tagged(int s, int seq, int length);
  frtb_frame f = new_frame(rcv_da[s], rcv_vlan[s], rcv_vid[s], 1, 16'(seq), length);
  f.stream = s;
  return f;
endfunction

function automatic frtb_frame dir_untagged(int s, int length);
  frtb_frame f = new_frame(rcv_da[s], rcv_vlan[s], rcv_vid[s], 0, 0, length);
  f.stream = s;
  return f;
endfunction

// A key that no table holds
function automatic frtb_frame dir_unmatched(int length);
  return new_frame({8'h0E, 40'(rnd())}, 0, 0, 0, 0, length);
endfunction

function automatic frtb_frame dir_host(int s, int length);
  return host_frame(s, length);
endfunction

function automatic void dir_send(int port, frtb_frame f);
  if (port) send_b(f);
  else send_a(f);
endfunction

function automatic int dir_tag_pos(int s);
  return rcv_vlan[s] ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
endfunction

// Waiting
task automatic dir_drain(int extra = 40);
  while (!(u_src_a.idle() && u_src_b.idle() && u_src_gen.idle())) @(posedge clk);
  wait_cycles(extra);
endtask

// m_rcv, m_a and m_b have sent every frame the model expects
task automatic dir_wait_out(int limit = 100_000);
  longint start = cycle;
  while (model.outstanding() != 0 && cycle - start < limit) @(posedge clk);
  check(model.outstanding() == 0, $sformatf("outputs drained within %0d cycles", limit));
  wait_cycles(20);
endtask

// Counters read against a value the test works out itself
task automatic dir_expect_port(int index, int unsigned want, string what);
  bit [31:0] value;
  reg_read(FR_REG_CNT_BASE + 12'(4 * index), value);
  check(value == want, $sformatf(
        "%s: port counter %0d reads %0d, expected %0d", what, index, value, want));
endtask

task automatic dir_expect_rcvy(int s, int index, int unsigned want, string what);
  bit [31:0] value;
  read_rcvy(s, index, value);
  check(
      value == want, $sformatf(
      "%s: stream %0d recovery word %0d reads 0x%08x, expected 0x%08x", what, s, index, value, want
      ));
endtask

task automatic dir_expect_reg(bit [11:0] addr, bit [31:0] want, string what);
  bit [31:0] value;
  reg_read(addr, value);
  check(value == want, $sformatf("%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, value, want
        ));
endtask

function automatic int port_index(int port, int a_index);
  return port ? a_index + FR_CNT_B_FRAMES - FR_CNT_A_FRAMES : a_index;
endfunction

task automatic dir_quiet_setup();
  reg_write(FR_REG_TICK_CYCLES, DIR_QUIET_TICK);
endtask

// Wait states of recovery reads and stream commands, from the first cycle of
// the access phase to the cycle in which pready is high
longint dir_access_start = -1;
bit dir_measure;
int dir_wait_max = -1;
int dir_wait_count;
always @(posedge clk) begin
  if (rst_n !== 1'b1) dir_access_start = -1;
  else begin
    if (psel === 1'b1 && penable === 1'b1 && dir_access_start < 0) dir_access_start = cycle;
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
      bit waits;
      waits = (!pwrite && paddr >= FR_REG_RCVY_CNT) || (pwrite && {paddr[11:2], 2'b00} == FR_REG_STREAM_CMD);
      if (dir_measure && waits) begin
        int waited;
        waited = int'(cycle - dir_access_start);
        dir_wait_count++;
        if (waited > dir_wait_max) dir_wait_max = waited;
        check(waited <= DIR_READ_BOUND, $sformatf(
              "access to 0x%03x waited %0d cycles, bound %0d", paddr, waited, DIR_READ_BOUND));
      end
      dir_access_start = -1;
    end
  end
end

// Idle cycles of one egress while a frame of its mask has waited 10 cycles
int dir_rate_port = -1;
int dir_idle_cycles;
int dir_busy_cycles;
always @(posedge clk) begin
  if (rst_n === 1'b1 && dir_rate_port >= 0) begin
    bit valid;
    bit waiting;
    valid = dir_rate_port ? m_b_tvalid === 1'b1 : m_a_tvalid === 1'b1;
    if (dir_rate_port)
      waiting = model.expect_b.size() >= 2 && model.expect_b[1].close_edge + 10 <= cycle;
    else waiting = model.expect_a.size() >= 2 && model.expect_a[1].close_edge + 10 <= cycle;
    if (waiting) dir_busy_cycles++;
    if (!valid && waiting) dir_idle_cycles++;
  end
end

// m_rcv latency of the last frame closed on s_a: edges from its close to the
// first edge that samples m_rcv_tvalid high
longint dir_close_edge = -1;
int dir_latency = -1;
always @(posedge clk) begin
  longint e;
  e = cycle + 1;
  if (rst_n === 1'b1) begin
    if (dir_close_edge >= 0 && dir_latency < 0 && m_rcv_tvalid === 1'b1)
      dir_latency = int'(e - dir_close_edge);
    if (s_a_tvalid === 1'b1 && s_a_tready === 1'b1 && s_a_tlast === 1'b1) begin
      dir_close_edge = e;
      dir_latency = -1;
    end
  end
end

// Bad status on each port: the copy on the other port passes, a bad frame takes
// no sequence number, and bad status outranks everything but oversize
task automatic dir_bad_status();
  byte unsigned codes[9] = '{8'h00, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80, 8'hFE};
  int bad[2] = '{0, 0};
  int over[2] = '{0, 0};
  frtb_frame f, g;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_rcv(1, rcv_da[1], rcv_vlan[1], rcv_vid[1]);
  wait_cycles(4);

  // Bad copy on one port, good copy on the other
  for (int i = 0; i < 10; i++) begin
    int port = i % 2;
    f = dir_tagged(0, i, rnd_range(22, 200));
    g = f.copy();
    g.ts = {rnd(), rnd()};
    if (port) g.status = codes[i%9];
    else f.status = codes[i%9];
    bad[port]++;
    send_a(f);
    send_b(g);
    dir_drain();
  end

  // The same sequence number, bad and then good on one port
  for (int port = 0; port < 2; port++) begin
    f = dir_tagged(1, 100 + port, 60);
    f.status = 8'h02;
    dir_send(port, f);
    dir_send(port, dir_tagged(1, 100 + port, 60));
    bad[port]++;
    dir_drain();
  end

  // Bad beats encoding error, lookup and length; oversize beats bad
  for (int port = 0; port < 2; port++) begin
    f = dir_tagged(0, 50, dir_tag_pos(0) + 3);
    f.status = 8'h10;
    dir_send(port, f);
    f = dir_unmatched(100);
    f.status = 8'h00;
    dir_send(port, f);
    f = new_raw(3);
    f.status = 8'h80;
    dir_send(port, f);
    f = dir_tagged(0, 51, 2001);
    f.status = 8'h02;
    dir_send(port, f);
    bad[port] += 3;
    over[port]++;
    dir_drain();
  end

  // Status bit 0 alone decides
  f = dir_tagged(0, 10, 80);
  f.status = 8'hFF;
  send_a(f);
  f = dir_tagged(0, 11, 80);
  f.status = 8'h03;
  send_b(f);
  dir_drain(100);

  dir_expect_port(FR_CNT_A_BAD, bad[0], "bad status");
  dir_expect_port(FR_CNT_B_BAD, bad[1], "bad status");
  dir_expect_port(FR_CNT_A_OVERSIZE, over[0], "oversize beats bad");
  dir_expect_port(FR_CNT_B_OVERSIZE, over[1], "oversize beats bad");
  dir_expect_port(FR_CNT_A_ENC_ERR, 0, "bad beats encoding error");
  dir_expect_port(FR_CNT_B_ENC_ERR, 0, "bad beats encoding error");
  dir_expect_rcvy(0, FR_RC_PASSED, 12, "one copy of each number passed");
  dir_expect_rcvy(1, FR_RC_PASSED, 2, "a bad frame takes no number");
endtask

// m_rcv held low: the 33rd kept frame finds no descriptor, and a frame that
// would take the 2,049th beat finds no room. Nothing leaves m_rcv, so no kept
// frame is released and the limits are exact.
task automatic dir_no_room(int port);
  frtb_frame f;
  int dropped = 0;
  int seen_before;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);
  u_sink_rcv.hold_low = 1;
  wait_cycles(4);

  // Descriptors: forty frames of 40 beats
  for (int i = 0; i < 40; i++) begin
    f = dir_tagged(0, i, 160);
    if (i >= 32) begin
      model.no_room_ts[f.ts] = 1;
      dropped++;
    end
    dir_send(port, f);
  end
  dir_drain(60);
  check(rcv_frames_seen == 0, "no frame left m_rcv while its tready was low");
  dir_expect_port(port_index(port, FR_CNT_A_NO_ROOM), dropped, "no free descriptor");
  u_sink_rcv.hold_low = 0;
  dir_wait_out();

  // Room: four 2,000-octet frames hold 2,000 beats
  u_sink_rcv.hold_low = 1;
  seen_before = rcv_frames_seen;
  wait_cycles(4);
  for (int i = 40; i < 44; i++) dir_send(port, dir_tagged(0, i, 2000));
  f = dir_tagged(0, 44, 2000);
  model.no_room_ts[f.ts] = 1;
  dir_send(port, f);
  dir_send(port, dir_tagged(0, 45, 192));
  f = new_raw(4);
  model.no_room_ts[f.ts] = 1;
  dir_send(port, f);
  f = dir_tagged(0, 46, 20);
  model.no_room_ts[f.ts] = 1;
  dir_send(port, f);
  dropped += 3;
  dir_drain(60);
  check(rcv_frames_seen == seen_before, "no frame left m_rcv while its tready was low");
  dir_expect_port(port_index(port, FR_CNT_A_NO_ROOM), dropped, "no room at 2,048 beats");
  u_sink_rcv.hold_low = 0;
  dir_wait_out();

  // Room again
  for (int i = 47; i < 52; i++) dir_send(port, dir_tagged(0, i, 300));
  dir_drain(100);
endtask

// Both ports fill: A keeps the first 32 copies while B's duplicates are
// released at once; A then drops, B's copies pass and fill B
task automatic dir_no_room_both();
  frtb_frame f, g;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);
  u_sink_rcv.hold_low = 1;
  wait_cycles(4);
  for (int i = 0; i < 70; i++) begin
    f = dir_tagged(0, i, 160);
    g = f.copy();
    g.ts = {rnd(), rnd()};
    if (i >= 32) model.no_room_ts[f.ts] = 1;
    if (i >= 64) model.no_room_ts[g.ts] = 1;
    send_a(f);
    send_b(g);
  end
  dir_drain(60);
  dir_expect_port(FR_CNT_A_NO_ROOM, 38, "port A full after 32 kept frames");
  dir_expect_port(FR_CNT_B_NO_ROOM, 6, "port B full after 32 kept frames");
  dir_expect_rcvy(0, FR_RC_DISCARDED, 32, "B's first 32 copies discarded");
  u_sink_rcv.hold_low = 0;
  dir_wait_out();
endtask

// More than 2,000 octets on each port, with and without a stream, and an
// oversize frame that must not keep its beats
task automatic dir_oversize();
  frtb_frame f;
  int over[2] = '{0, 0};
  int seq = 0;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);
  for (int port = 0; port < 2; port++) begin
    dir_send(port, dir_tagged(0, seq++, 2000));
    dir_send(port, dir_tagged(0, seq++, 2001));
    dir_send(port, dir_unmatched(2004));
    dir_send(port, new_raw(6000));
    f = dir_tagged(0, seq++, 2400);
    f.status = 8'h00;
    dir_send(port, f);
    dir_send(port, dir_unmatched(2000));
    dir_send(port, dir_tagged(0, seq++, 1999));
    over[port] += 4;
    dir_drain();
  end

  // With m_rcv held low, three kept frames, a long oversize frame, then a
  // fourth kept frame that needs the room the oversize frame left
  u_sink_rcv.hold_low = 1;
  wait_cycles(4);
  for (int i = 0; i < 3; i++) send_a(dir_tagged(0, seq++, 2000));
  send_a(new_raw(8000));
  send_a(dir_tagged(0, seq++, 2000));
  over[0]++;
  dir_drain();
  dir_expect_port(FR_CNT_A_NO_ROOM, 0, "an oversize frame holds no more than 501 beats");
  u_sink_rcv.hold_low = 0;
  dir_wait_out();

  dir_expect_port(FR_CNT_A_OVERSIZE, over[0], "oversize");
  dir_expect_port(FR_CNT_B_OVERSIZE, over[1], "oversize");
endtask

// Tagged frames ending at every octet from the EtherType to the sequence
// number, with and without a VLAN tag, on both ports
task automatic dir_enc_error();
  bit [47:0] da[2];
  int enc[2] = '{0, 0};
  int seq[2] = '{0, 0};
  frtb_frame f;
  dir_quiet_setup();
  da[0] = {8'h02, 8'hE0, 32'(rnd())};
  da[1] = {8'h02, 8'hE1, 32'(rnd())};
  rcv_da[2] = da[0];
  rcv_vlan[2] = 0;
  rcv_vid[2] = 0;
  rcv_da[3] = da[1];
  rcv_vlan[3] = 1;
  rcv_vid[3] = 12'h5A5;
  install_rcv(2, rcv_da[2], 0, 0);
  install_rcv(3, rcv_da[3], 1, 12'h5A5);
  wait_cycles(4);

  for (int port = 0; port < 2; port++) begin
    for (int k = 0; k < 2; k++) begin
      int s = 2 + k;
      int p = dir_tag_pos(s);
      dir_send(port, dir_tagged(s, seq[k]++, 60));
      for (int length = p + 1; length <= p + 6; length++) begin
        // p + 1 carries 0xF1 alone and is untagged; p + 6 is complete
        f = dir_tagged(s, seq[k], length);
        if (length == p + 6) seq[k]++;
        if (length >= p + 2 && length <= p + 5) enc[port]++;
        dir_send(port, f);
      end
      dir_send(port, dir_tagged(s, seq[k]++, 60));
      dir_drain();
    end

    // A VLAN stream's frame of 14 or 15 octets has no VLAN tag, so no key of stream 3
    f = new_frame(rcv_da[3], 1, rcv_vid[3], 0, 0, 14);
    dir_send(port, f);
    f = new_frame(rcv_da[3], 1, rcv_vid[3], 0, 0, 15);
    dir_send(port, f);
    // An encoding error on an unmatched frame passes
    f = new_frame({8'h0E, 40'(rnd())}, 0, 0, 1, 16'h1234, 16);
    dir_send(port, f);
    dir_drain();
  end
  dir_expect_port(FR_CNT_A_ENC_ERR, enc[0], "encoding errors");
  dir_expect_port(FR_CNT_B_ENC_ERR, enc[1], "encoding errors");
  dir_expect_rcvy(3, FR_RC_TAGLESS, 2, "0xF1 alone is untagged");
  dir_expect_rcvy(2, FR_RC_TAGLESS, 0, "a 13-octet frame has no key");
endtask

// Untagged frames with TakeNoSequence on and off, then swapped; STRIP off
task automatic dir_untagged_frames();
  frtb_frame f;
  int seq[2] = '{0, 0};
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_rcv(1, rcv_da[1], rcv_vlan[1], rcv_vid[1]);
  set_stream(0, 32, 0, 2000);
  set_stream(1, 32, 1, 2000);
  wait_cycles(4);

  // Untagged under TakeAny: stream 1 passes it and stays TakeAny
  send_a(dir_untagged(1, 64));
  dir_drain();
  dir_expect_rcvy(1, FR_RC_STATE, 32'h0001_0000, "untagged pass leaves TakeAny");
  seq[1] = 1000;

  for (int phase = 0; phase < 2; phase++) begin
    for (int port = 0; port < 2; port++)
    for (int s = 0; s < 2; s++) begin
      dir_send(port, dir_tagged(s, seq[s]++, 80));
      dir_send(port, dir_untagged(s, rnd_range(14, 120)));
      dir_send(port, dir_untagged(s, rnd_range(14, 120)));
      dir_send(port, dir_tagged(s, seq[s]++, 80));
      dir_drain();
    end
    // One history step per tagged frame: no frame was out of order
    dir_expect_rcvy(0, FR_RC_OUT_OF_ORDER, 0, "untagged frames leave the history alone");
    dir_expect_rcvy(1, FR_RC_OUT_OF_ORDER, 0, "untagged frames leave the history alone");
    set_stream(0, 32, phase == 0, 2000);
    set_stream(1, 32, phase != 0, 2000);
    wait_cycles(4);
  end
  dir_expect_rcvy(0, FR_RC_TAGLESS, 4, "TakeNoSequence clear in the first phase");
  dir_expect_rcvy(1, FR_RC_TAGLESS, 4, "TakeNoSequence clear in the second phase");
  dir_expect_rcvy(0, FR_RC_PASSED, 12, "tagged and accepted untagged frames");
  dir_expect_rcvy(1, FR_RC_PASSED, 13, "tagged and accepted untagged frames");

  // STRIP off: tagged frames leave whole
  dir_wait_out();
  set_ctrl(1, 1, 0, 2'b01);
  wait_cycles(4);
  talk_seq[0] = 16'(seq[0] + 10);
  for (int i = 0; i < 4; i++) send_pair(0, rnd_range(22, 200));
  dir_drain();
  dir_wait_out();
  set_ctrl(1, 1, 1, 2'b01);
  wait_cycles(4);
  send_pair(0, 100);
endtask

// Frame n through port A, its state read back
task automatic dir_step(int s, int n, bit [31:0] state);
  send_a(dir_tagged(s, n, 40));
  dir_drain(20);
  dir_expect_rcvy(s, FR_RC_STATE, state, $sformatf("after seq %0d", n));
endtask

// The H = 4 and wrap examples of the recovery rules, then rogue and duplicate frames at the
// window's edges and half the sequence space away
task automatic dir_rogue_dup();
  int n;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_rcv(1, rcv_da[1], rcv_vlan[1], rcv_vid[1]);
  install_rcv(2, rcv_da[2], rcv_vlan[2], rcv_vid[2]);
  set_stream(0, 4, 0, 2000);
  wait_cycles(4);

  // Example, H = 4
  dir_step(0, 10, 10);
  dir_step(0, 10, 10);
  dir_step(0, 12, 12);
  dir_step(0, 11, 12);
  dir_step(0, 11, 12);
  dir_step(0, 16, 12);
  dir_step(0, 15, 15);
  dir_step(0, 13, 15);
  dir_expect_rcvy(0, FR_RC_PASSED, 5, "H = 4 example");
  dir_expect_rcvy(0, FR_RC_DISCARDED, 2, "H = 4 example");
  dir_expect_rcvy(0, FR_RC_OUT_OF_ORDER, 4, "H = 4 example");
  dir_expect_rcvy(0, FR_RC_ROGUE, 1, "H = 4 example");
  dir_expect_rcvy(0, FR_RC_LOST, 3, "H = 4 example");

  // Example, wrap: RecovSeqNum 65,534 with history 0x3, then 1, 65,535, 0
  // and 65,535 again
  dir_step(1, 65533, 65533);
  dir_step(1, 65534, 65534);
  dir_step(1, 1, 1);
  dir_step(1, 65535, 1);
  dir_step(1, 0, 1);
  dir_step(1, 65535, 1);
  dir_expect_rcvy(1, FR_RC_PASSED, 5, "wrap example");
  dir_expect_rcvy(1, FR_RC_DISCARDED, 1, "wrap example");
  dir_expect_rcvy(1, FR_RC_OUT_OF_ORDER, 3, "wrap example");
  dir_expect_rcvy(1, FR_RC_LOST, 4, "wrap example");

  // H = 32 edges: delta 32 and -32 are rogue, 31 passes, -31 is the oldest bit
  n = 40000;
  dir_step(2, n, n);
  dir_step(2, n + 32, n);
  dir_step(2, n + 31, n + 31);
  dir_step(2, n - 1, n + 31);
  dir_step(2, n, n + 31);
  dir_step(2, n + 1, n + 31);
  dir_step(2, n + 31 + 32768, n + 31);
  dir_step(2, n + 31 + 32767, n + 31);
  dir_step(2, n + 31 - 32767, n + 31);
  dir_expect_rcvy(2, FR_RC_ROGUE, 5, "window edges");
  dir_expect_rcvy(2, FR_RC_DISCARDED, 1, "window edges");
  dir_expect_rcvy(2, FR_RC_PASSED, 3, "window edges");

  // Copies on both ports at the same edge: B's is the duplicate
  talk_seq[2] = 16'(n + 32);
  for (int i = 1; i <= 8; i++) send_pair(2, rnd_range(22, 300));
  dir_drain();
endtask

// Sequence numbers through 65,535 on both paths with loss, duplicates and
// reordering
task automatic dir_seq_wrap();
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_rcv(1, rcv_da[1], rcv_vlan[1], rcv_vid[1]);
  set_stream(1, 8, 0, 2000);
  wait_cycles(4);
  talk_seq[0] = 16'd65500;
  talk_seq[1] = 16'd65520;
  path_a.delay_min = 0;
  path_a.delay_max = 60;
  path_b.delay_min = 0;
  path_b.delay_max = 60;
  path_a.reorder_percent = 10;
  path_b.reorder_percent = 10;
  path_a.reorder_max = 2;
  path_b.reorder_max = 2;
  path_a.dup_percent = 10;
  path_a.loss_percent = 10;
  path_b.bad_percent = 10;
  for (int i = 0; i < 80; i++) begin
    talk(0, rnd_range(22, 200));
    talk(1, rnd_range(22, 200));
    wait_cycles(rnd_range(30, 120));
  end
  dir_drain();
endtask

// GenSeqNum wraps after 65,535 frames of one stream
task automatic dir_gen_wrap();
  int total = 65536 + 20;
  bit [47:0] da = {8'h02, 8'h6E, 32'(rnd())};
  dir_quiet_setup();
  gen_da[0]   = da;
  gen_vlan[0] = 0;
  install_gen(0, da, 0, 0, 2'b11);
  wait_cycles(4);
  for (int i = 0; i < total; i++) begin
    frtb_frame f = new_frame(da, 0, 0, 0, 0, 14 + (i % 3));
    send_gen(f);
    if (i % 512 == 511) begin
      while (u_src_gen.pending.size() > 64) @(posedge clk);
    end
  end
  dir_drain();
  dir_wait_out(400_000);
  dir_expect_reg(FR_REG_STREAM + 8, 20, "GEN_SEQ after 65,556 frames");
  dir_expect_reg(FR_REG_STREAM + 12, total, "GEN_SENT after 65,556 frames");
endtask

// History lengths 2 and 32, refused writes, in-order and reordered traffic
task automatic dir_history();
  bit error;
  int values[5] = '{0, 1, 33, 63, 34};
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_rcv(1, rcv_da[1], rcv_vlan[1], rcv_vid[1]);
  set_stream(0, 2, 0, 2000);
  set_stream(1, 32, 0, 2000);
  foreach (values[i]) begin
    reg_write_status(FR_REG_STREAM, 32'(values[i]), error);
    check(error, $sformatf("HIST_LEN %0d refused", values[i]));
    reg_write_status(FR_REG_STREAM + 16, 32'(values[i]) | 32'(1) << FR_RCFG_TAKE_NO_SEQ, error);
    check(error, $sformatf("HIST_LEN %0d refused", values[i]));
  end
  dir_expect_reg(FR_REG_STREAM, 2, "HIST_LEN after refused writes");
  dir_expect_reg(FR_REG_STREAM + 16, 32, "HIST_LEN after refused writes");
  wait_cycles(4);

  // H = 2 by hand
  dir_step(0, 10, 10);
  dir_step(0, 11, 11);
  dir_step(0, 11, 11);
  dir_step(0, 10, 11);
  dir_step(0, 9, 11);
  dir_step(0, 13, 11);
  dir_step(0, 12, 12);
  dir_step(0, 11, 12);
  dir_expect_rcvy(0, FR_RC_ROGUE, 2, "H = 2");
  dir_expect_rcvy(0, FR_RC_DISCARDED, 3, "H = 2");
  dir_expect_rcvy(0, FR_RC_PASSED, 3, "H = 2");

  // In order on both paths
  talk_seq[0] = 16'd13;
  for (int i = 0; i < 60; i++) begin
    talk(0, rnd_range(22, 120));
    talk(1, rnd_range(22, 120));
    wait_cycles(rnd_range(40, 80));
  end
  dir_drain();

  // Reordered and lost on one path at a time
  path_a.reorder_percent = 15;
  path_b.reorder_percent = 15;
  path_a.reorder_max = 3;
  path_b.reorder_max = 3;
  path_a.loss_percent = 10;
  path_b.dup_percent = 10;
  path_a.delay_max = 40;
  path_b.delay_max = 40;
  for (int i = 0; i < 100; i++) begin
    talk(0, rnd_range(22, 120));
    talk(1, rnd_range(22, 120));
    wait_cycles(rnd_range(40, 80));
  end
  dir_drain();
endtask

// A stream resets after R ticks of silence, once, and then starts afresh
task automatic dir_restart();
  longint pass_edge;
  reg_write(FR_REG_TICK_CYCLES, 100);
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_rcv(1, rcv_da[1], rcv_vlan[1], rcv_vid[1]);
  install_rcv(2, rcv_da[2], rcv_vlan[2], rcv_vid[2]);
  set_stream(0, 32, 0, 3);
  set_stream(1, 32, 1, 3);
  set_stream(2, 32, 0, 0);
  wait_cycles(4);

  // A duplicate inside R ticks is discarded
  for (int i = 0; i < 5; i++) begin
    send_a(dir_tagged(0, i, 60));
    wait_cycles(20);
  end
  dir_drain(0);
  wait_cycles(200);
  send_b(dir_tagged(0, 4, 60));
  dir_drain(20);
  dir_expect_rcvy(0, FR_RC_DISCARDED, 1, "a copy inside R ticks");

  // Silence past R + 1 ticks: reset once, RecovSeqNum kept
  wait_cycles(700);
  dir_expect_rcvy(0, FR_RC_RESETS, 1, "reset after silence");
  dir_expect_rcvy(0, FR_RC_STATE, 32'h0001_0004, "TakeAny with RecovSeqNum kept");
  wait_cycles(1000);
  dir_expect_rcvy(0, FR_RC_RESETS, 1, "one reset per silence");

  // The old number passes again, then the timer runs from it
  send_b(dir_tagged(0, 4, 60));
  send_b(dir_tagged(0, 5, 60));
  dir_drain(0);
  wait_cycles(800);
  dir_expect_rcvy(0, FR_RC_RESETS, 2, "second silence");

  // Untagged frames under TakeNoSequence and discarded copies reload nothing:
  // the reset comes by k + 416 after the pass closed at k, where a reload by
  // the last of them at about k + 215 would have held it off past k + 515
  send_a(dir_tagged(1, 7, 60));
  dir_drain(0);
  pass_edge = cycle;
  for (int i = 1; i <= 2; i++) begin
    wait_until(pass_edge + 100 * i);
    send_a(dir_untagged(1, 40));
    send_b(dir_tagged(1, 7, 60));
  end
  wait_until(pass_edge + 440);
  dir_expect_rcvy(1, FR_RC_RESETS, 1, "untagged and discarded frames do not hold the reset off");

  // R = 0 resets at the first tick after the pass
  send_a(dir_tagged(2, 300, 60));
  dir_drain(0);
  wait_cycles(400);
  send_b(dir_tagged(2, 300, 60));
  dir_drain(0);
  wait_cycles(400);
  dir_expect_rcvy(2, FR_RC_RESETS, 2, "R = 0");
  dir_expect_rcvy(2, FR_RC_PASSED, 2, "R = 0");
endtask

// An install of the receive entry while a long frame of the old stream arrives
// on one port: the frame passes unmatched and the new stream starts clean
task automatic dir_install_rcv_mid(int port);
  frtb_frame f;
  longint start;
  bit [47:0] new_da = {8'h02, 8'h1A, 32'(rnd())};
  int unmatched = 0;
  dir_quiet_setup();
  install_rcv(5, rcv_da[5], rcv_vlan[5], rcv_vid[5]);
  wait_cycles(4);
  for (int i = 0; i < 4; i++) dir_send(port, dir_tagged(5, i, 80));
  dir_drain();

  // The same key installed again in the middle of a frame
  for (int round = 0; round < 2; round++) begin
    f = dir_tagged(5, 4 + round, 2000);
    start = port ? u_src_b.beats_taken : u_src_a.beats_taken;
    dir_send(port, f);
    while ((port ? u_src_b.beats_taken : u_src_a.beats_taken) < start + 20) @(posedge clk);
    if (round == 0) install_rcv(5, rcv_da[5], rcv_vlan[5], rcv_vid[5]);
    else begin
      // a new key: the old stream's frames no longer hit
      install_rcv(5, new_da, 0, 0);
    end
    unmatched++;
    dir_drain();
    if (round == 0) begin
      dir_expect_rcvy(5, FR_RC_STATE, 32'h0001_0000, "the old frame did not touch the new record");
      // the new stream takes any number first
      dir_send(port, dir_tagged(5, 2, 80));
      dir_send(port, dir_tagged(5, 3, 80));
      dir_drain();
      dir_expect_rcvy(5, FR_RC_PASSED, 2, "new stream");
    end
  end

  // Frames of the old key are unmatched, the new key is stream 5
  dir_send(port, dir_tagged(5, 9, 80));
  unmatched++;
  f = new_frame(new_da, 0, 0, 1, 16'd77, 80);
  dir_send(port, f);
  dir_drain();
  dir_expect_rcvy(5, FR_RC_STATE, 32'd77, "new key");
  dir_expect_port(port_index(port, FR_CNT_A_UNMATCHED), unmatched, "frames made unmatched");
endtask

// An install of the generation entry while a long host frame arrives: the
// frame goes out untagged on DEFAULT_PORTS and the new stream starts at 0
task automatic dir_install_gen_mid();
  frtb_frame f;
  longint start;
  int unmatched = 0;
  dir_quiet_setup();
  install_gen(6, gen_da[6], gen_vlan[6], gen_vid[6], 2'b11);
  wait_cycles(4);
  for (int i = 0; i < 3; i++) send_gen(dir_host(6, 100));
  dir_drain();

  for (int round = 0; round < 3; round++) begin
    f = dir_host(6, 1994);
    start = u_src_gen.beats_taken;
    send_gen(f);
    while (u_src_gen.beats_taken < start + 20) @(posedge clk);
    case (round)
      0: install_gen(6, gen_da[6], gen_vlan[6], gen_vid[6], 2'b11);
      1: install_gen(6, gen_da[6], gen_vlan[6], gen_vid[6], 2'b10);
      default: install_gen(6, gen_da[6], gen_vlan[6], gen_vid[6], 2'b11, 0);
    endcase
    unmatched++;
    dir_drain();
    dir_expect_reg(FR_REG_STREAM + 16 * 6 + 8, 0, "the old frame took no number of the new stream");
    if (round < 2) begin
      send_gen(dir_host(6, 200));
      send_gen(dir_host(6, 60));
      dir_drain();
      dir_expect_reg(FR_REG_STREAM + 16 * 6 + 8, 2, "the new stream starts at 0");
    end
  end
  send_gen(dir_host(6, 80));
  unmatched++;
  dir_drain();
  dir_expect_port(FR_CNT_GEN_UNMATCHED, unmatched, "frames made unmatched");
endtask

// Recovery record as the vector recovery algorithm changes it
typedef struct {
  bit take_any;
  bit [15:0] recov;
  bit [31:0] history;
  int unsigned counters[FR_RC_NUM];
} dir_record_t;

function automatic dir_record_t dir_snapshot(int s);
  dir_record_t r;
  r.take_any = model.rec[s].take_any;
  r.recov = model.rec[s].recov_seq;
  r.history = model.rec[s].history;
  foreach (r.counters[i]) r.counters[i] = model.rec[s].counters[i];
  return r;
endfunction

function automatic void dir_restore(int s, dir_record_t r);
  model.rec[s].take_any  = r.take_any;
  model.rec[s].recov_seq = r.recov;
  model.rec[s].history   = r.history;
  foreach (r.counters[i]) model.rec[s].counters[i] = r.counters[i];
endfunction

function automatic void dir_apply(ref dir_record_t r, input bit [15:0] n, input int hl);
  int delta;
  bit [31:0] shifted;
  if (r.take_any) begin
    r.take_any = 0;
    r.recov = n;
    r.history = 1;
    r.counters[FR_RC_PASSED]++;
    return;
  end
  delta = int'($signed(16'(n - r.recov)));
  if (delta >= hl || delta <= -hl) r.counters[FR_RC_ROGUE]++;
  else if (delta > 0) begin
    for (int i = hl - delta; i < hl; i++) if (!r.history[i]) r.counters[FR_RC_LOST]++;
    shifted = (r.history << delta) | 32'd1;
    for (int i = hl; i < 32; i++) shifted[i] = 0;
    r.history = shifted;
    r.recov   = n;
    r.counters[FR_RC_PASSED]++;
    if (delta != 1) r.counters[FR_RC_OUT_OF_ORDER]++;
  end else if (r.history[-delta]) r.counters[FR_RC_DISCARDED]++;
  else begin
    r.history[-delta] = 1;
    r.counters[FR_RC_PASSED]++;
    r.counters[FR_RC_OUT_OF_ORDER]++;
  end
endfunction

function automatic void dir_command(ref dir_record_t r, input bit reset);
  if (reset) begin
    r.take_any = 1;
    r.history  = 0;
    r.counters[FR_RC_RESETS]++;
  end else foreach (r.counters[i]) r.counters[i] = 0;
endfunction

int dir_latency_max = -1;

// A command whose access meets the close of one frame of its stream: the
// order is free, so the record read back must be one of the two orders
task automatic dir_command_meets_frame(int s, bit reset, int offset);
  dir_record_t prior, frame_first, command_first;
  bit [31:0] seen[FR_RC_NUM+1];
  bit match_frame_first, match_command_first;
  frtb_frame f;
  bit [15:0] n;
  int beats;
  longint issued, done, close;
  prior = dir_snapshot(s);
  n = prior.recov + 16'd1;
  f = dir_tagged(s, n, 40);
  beats = f.beats();
  frame_first = prior;
  dir_apply(frame_first, n, 32);
  dir_command(frame_first, reset);
  command_first = prior;
  dir_command(command_first, reset);
  dir_apply(command_first, n, 32);

  f.not_before = cycle + 4;
  send_a(f);
  wait_until(f.not_before + beats + offset);
  issued = cycle;
  if (reset) stream_reset(s);
  else stream_clear(s);
  done = cycle;
  wait_cycles(30);
  close = u_src_a.last_take;
  for (int i = 0; i <= FR_RC_NUM; i++) read_rcvy(s, i, seen[i]);
  match_frame_first   = seen[FR_RC_STATE] == {15'd0, frame_first.take_any, frame_first.recov};
  match_command_first = seen[FR_RC_STATE] == {15'd0, command_first.take_any, command_first.recov};
  for (int i = 0; i < FR_RC_NUM; i++) begin
    if (seen[i] != frame_first.counters[i]) match_frame_first = 0;
    if (seen[i] != command_first.counters[i]) match_command_first = 0;
  end
  check(match_frame_first || match_command_first, $sformatf(
        "%s of stream %0d meeting a frame: record matches neither order (state 0x%08x, passed %0d, lost %0d, resets %0d)",
        reset ? "RESET" : "CLEAR",
        s,
        seen[FR_RC_STATE],
        seen[FR_RC_PASSED],
        seen[FR_RC_LOST],
        seen[FR_RC_RESETS]
        ));
  // a command of the frame's own stream is in progress, so no bound applies
  check(dir_latency >= 0, "the frame left m_rcv");
  if (dir_latency > dir_latency_max) dir_latency_max = dir_latency;
  if (close > done + 1)
    check(match_command_first, "a frame closed after the command completed sees its result");
  if (close + 10 < issued)
    check(match_frame_first, "a frame applied before the access is not affected by the command");
  if (match_command_first && !match_frame_first) dir_restore(s, command_first);
  else if (match_frame_first) dir_restore(s, frame_first);
  model.rec[s].armed = 0;
  if (!model.rec[s].take_any) model.reload(s, cycle);
endtask

// Stream commands meeting frame events: one frame in the access window, then
// commands under a flood of frames of other streams and of the same stream
task automatic dir_cmd_meet();
  bit [31:0] value;
  dir_quiet_setup();
  for (int s = 0; s < 4; s++) install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s]);
  wait_cycles(4);
  for (int s = 0; s < 4; s++) send_pair(s, 60);
  dir_drain();

  // Both command bits, or neither, are refused at once
  begin
    bit error;
    longint issued = cycle;
    reg_write_status(FR_REG_STREAM_CMD, 32'h0000_0301, error);
    check(error, "STREAM_CMD with RESET and CLEAR refused");
    reg_write_status(FR_REG_STREAM_CMD, 32'h0000_0001, error);
    check(error, "STREAM_CMD with neither bit refused");
    check(cycle - issued <= 8, "refused commands wait for nothing");
  end
  dir_measure = 1;

  // One frame closing around the access
  for (int i = 0; i < 24; i++) begin
    dir_command_meets_frame(i % 2, i % 4 >= 2, rnd_range(-8, 2));
    wait_cycles(20);
  end

  // Frames of streams 0 and 1 on both ports every few cycles; RESET and CLEAR
  // of streams 2 and 3 are exact, CLEAR of stream 0 leaves decisions alone
  path_a.delay_max = 4;
  path_b.delay_max = 4;
  fork
    begin
      for (int i = 0; i < 300; i++) begin
        talk(i % 2, rnd_range(22, 40));
        wait_cycles(rnd_range(3, 12));
      end
    end
    begin
      for (int i = 0; i < 30; i++) begin
        wait_cycles(rnd_range(5, 40));
        case (i % 3)
          0: stream_reset(2 + i % 2);
          1: stream_clear(2 + i % 2);
          default: begin
            stream_clear(0);
            read_rcvy(0, FR_RC_PASSED, value);
            check(value <= 32, $sformatf("PASSED %0d soon after a CLEAR", value));
          end
        endcase
        read_rcvy(2 + i % 2, FR_RC_RESETS, value);
      end
    end
  join
  dir_drain(100);
  // The last CLEAR with no frame in flight brings the model back to exact counts
  stream_clear(0);
  model.rec[0].counters = '{default: 0};
  for (int i = 0; i < 10; i++) send_pair(0, 60);
  dir_drain();
  dir_measure = 0;
  $display("%s: %0d waiting accesses, longest wait %0d cycles, longest m_rcv latency %0d cycles",
           run_name, dir_wait_count, dir_wait_max, dir_latency_max);
endtask

// Aborted host frames take no number and are not sent
task automatic dir_gen_abort();
  frtb_frame f;
  dir_quiet_setup();
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  send_gen(dir_host(0, 100));
  f = dir_host(0, 300);
  f.abort = 1;
  send_gen(f);
  send_gen(dir_host(0, 64));
  f = new_raw(3);
  f.abort = 1;
  send_gen(f);
  f = dir_host(0, 200);
  f.abort = 1;
  f.len_field = 199;
  send_gen(f);
  f = dir_host(0, 1995);
  f.abort = 1;
  send_gen(f);
  f = dir_unmatched(50);
  f.abort = 1;
  send_gen(f);
  send_gen(dir_host(0, 18));
  dir_drain();
  dir_expect_port(FR_CNT_GEN_ABORT, 5, "aborted frames");
  dir_expect_port(FR_CNT_GEN_LEN_ERR, 0, "abort outranks a length error");
  dir_expect_reg(FR_REG_STREAM + 8, 3, "aborted frames take no number");
endtask

// Length field against the beats, both ways, and the 1,994 and 2,000 limits
task automatic dir_gen_length();
  frtb_frame f;
  int errors = 0;
  int fields[7] = '{1, -1, 4, -4, 3, -3, 2};
  dir_quiet_setup();
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  foreach (fields[i]) begin
    f = dir_host(0, 101);
    f.len_field = 101 + fields[i];
    send_gen(f);
    errors++;
    f = dir_unmatched(57);
    f.len_field = 57 + fields[i];
    send_gen(f);
    errors++;
  end
  f = dir_host(0, 40);
  f.len_field = 0;
  send_gen(f);
  f = new_raw(2);
  f.len_field = 0;
  send_gen(f);
  f = new_raw(3);
  f.len_field = 16383;
  send_gen(f);
  errors += 3;
  // tkeep other than 0xF before the last beat, or not 0x1, 0x3, 0x7, 0xF on it
  f = dir_host(0, 80);
  f.bad_keep_beat = 3;
  f.bad_keep = 4'h7;
  send_gen(f);
  f = dir_unmatched(41);
  f.bad_keep_beat = 10;
  f.bad_keep = 4'h2;
  send_gen(f);
  f = dir_host(0, 64);
  f.bad_keep_beat = 15;
  f.bad_keep = 4'h0;
  send_gen(f);
  f = new_raw(3);
  f.bad_keep_beat = 0;
  f.bad_keep = 4'h5;
  send_gen(f);
  errors += 4;
  send_gen(dir_host(0, 1994));
  send_gen(dir_host(0, 1995));
  send_gen(dir_unmatched(2000));
  send_gen(dir_unmatched(2001));
  f = dir_unmatched(3000);
  send_gen(f);
  errors += 3;
  // longer than the whole send buffer, so it must stop being stored
  send_gen(dir_unmatched(6000));
  errors += 1;
  for (int length = 1; length <= 4; length++) send_gen(new_raw(length));
  send_gen(dir_host(0, 64));
  dir_drain();
  dir_expect_port(FR_CNT_GEN_LEN_ERR, errors, "length errors");
  dir_expect_reg(FR_REG_STREAM + 8, 2, "only good matched frames take numbers");
endtask

// Short frames back to back on s_gen, between long ones that keep the send
// buffer close to full
task automatic dir_gen_short();
  dir_quiet_setup();
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  install_gen(1, gen_da[1], gen_vlan[1], gen_vid[1], 2'b01);
  wait_cycles(4);
  for (int i = 0; i < 400; i++) begin
    int pick = rnd_range(0, 9);
    if (pick < 3) send_gen(new_raw(rnd_range(1, 4)));
    else if (pick < 5) send_gen(dir_host(rnd_range(0, 1), rnd_range(14, 40)));
    else if (pick < 8) send_gen(dir_host(rnd_range(0, 1), rnd_range(1500, 1994)));
    else send_gen(dir_unmatched(rnd_range(5, 2000)));
  end
  for (int length = 1; length <= 8; length++) begin
    send_gen(dir_host(0, 136));
    send_gen(new_raw(length));
    send_gen(dir_host(0, 1994));
  end
  dir_drain();
endtask

// One egress stalls: it enters discard mode, closes the cut frame with an
// abort beat, skips frames and comes back; the other egress and s_gen go on
task automatic dir_discard(int port);
  frtb_outbound seen[$];
  frtb_expect wanted[$];
  bit [31:0] status;
  longint stall_start;
  int skipped;
  int sent;
  int total;
  int cut = -1;
  int next;
  dir_quiet_setup();
  reg_write(FR_REG_STALL_CYCLES, 100);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  compare_out[1+port] = 0;

  // Frames of 100 beats; the stall starts inside the third
  for (int i = 0; i < 6; i++) send_gen(dir_host(0, 400));
  while ((port ? b_frames_seen : a_frames_seen) < 2) @(posedge clk);
  wait_cycles(30);
  if (port) u_sink_b.hold_low = 1;
  else u_sink_a.hold_low = 1;
  stall_start = cycle;
  wait_cycles(60);
  reg_read(FR_REG_STATUS, status);
  check(status[port] == 0, "no discard mode 60 cycles into the stall");
  wait_cycles(80);
  reg_read(FR_REG_STATUS, status);
  check(status[port] == 1, "discard mode 140 cycles into a stall of STALL_CYCLES 100");

  // s_gen and the other egress keep going, the other at one beat per cycle
  dir_idle_cycles = 0;
  dir_busy_cycles = 0;
  dir_rate_port   = 1 - port;
  for (int i = 0; i < 12; i++) send_gen(dir_host(0, rnd_range(40, 400)));
  dir_drain(300);
  dir_rate_port = -1;
  check(dir_idle_cycles == 0 && dir_busy_cycles > 200, $sformatf(
        "%0d idle cycles on the other egress in %0d cycles with frames waiting",
        dir_idle_cycles,
        dir_busy_cycles
        ));
  check(u_src_gen.idle(), "s_gen took every frame while one egress stalled");
  reg_read(FR_REG_STATUS, status);
  check(status[port] == 1, "discard mode while tready stays low");

  // Release: held beat, closing beat, then back at a frame boundary
  if (port) u_sink_b.hold_low = 0;
  else u_sink_a.hold_low = 0;
  wait_cycles(50);
  reg_read(FR_REG_STATUS, status);
  check(status[port] == 0, "discard mode left once tready is high");
  for (int i = 0; i < 5; i++) send_gen(dir_host(0, rnd_range(40, 400)));
  dir_drain(300);

  // Against the model's copies for this egress: sent whole, one cut, the rest
  // skipped, and the last five sent
  seen   = seen_out[1+port];
  wanted = port ? model.expect_b : model.expect_a;
  total  = wanted.size();
  next   = 0;
  foreach (seen[k]) begin
    frtb_outbound o = seen[k];
    bit abort_end = o.user[o.user.size()-1][FR_TUSER_ABORT];
    int match = -1;
    for (int j = next; j < total; j++) begin
      if (beats_of(wanted[j].data.size()) < o.data.size() - (abort_end ? 1 : 0)) continue;
      match = j;
      for (int b = 0; b < o.data.size() - (abort_end ? 1 : 0); b++) begin
        for (int lane = 0; lane < 4; lane++)
        if (4 * b + lane < wanted[j].data.size() &&
              o.data[b][8*lane+:8] !== wanted[j].data[4*b+lane])
          match = -1;
      end
      if (match >= 0) break;
    end
    check(match >= 0, $sformatf("frame %0d on the stalled egress is a copy in order", k));
    if (match < 0) continue;
    if (abort_end) begin
      check(cut < 0, "one cut frame");
      cut = match;
      check(
          o.data[o.data.size()-1] == 0 && o.keep[o.keep.size()-1] == 4'h1 &&
            o.user[o.user.size()-1][15:0] == 16'h8000,
          "closing beat: tdata 0, tkeep 0x1, tuser 0x8000");
    end else begin
      check(o.data.size() == beats_of(wanted[match].data.size()), $sformatf(
            "frame %0d on the stalled egress is whole", k));
      sent++;
    end
    next = match + 1;
  end
  check(cut >= 0, "the stalled frame was closed by an abort beat");
  check(seen.size() >= 5 && next == total, "the frames after the exit were sent");
  skipped = total - sent;
  $display(
      "%s: egress %s: %0d frames of its mask, %0d sent whole, frame %0d cut, %0d skipped with the cut one",
      run_name, port ? "B" : "A", total, sent, cut, skipped);
  dir_expect_port(port ? FR_CNT_B_SENT : FR_CNT_A_SENT, sent, "SENT of the stalled egress");
  dir_expect_port(port ? FR_CNT_B_SKIPPED : FR_CNT_A_SKIPPED, skipped,
                  "SKIPPED of the stalled egress, the cut frame included");

  // The model has no discard mode: take this egress's outcome over
  model.port_cnt[port?FR_CNT_B_SENT : FR_CNT_A_SENT] = sent;
  model.port_cnt[port?FR_CNT_B_SKIPPED : FR_CNT_A_SKIPPED] = skipped;
  if (port) model.expect_b.delete();
  else model.expect_a.delete();
  seen_out[1+port].delete();
  compare_out[1+port] = 1;
  send_gen(dir_host(0, 64));
  dir_drain();
endtask

// The stalled beat is the last of its frame: no closing beat, the frame counts
// in SENT, and the frames reached in discard mode are skipped
task automatic dir_discard_last(int port);
  frtb_outbound seen[$];
  frtb_expect wanted[$];
  bit [31:0] status;
  int sent = 0;
  int total;
  int next = 0;
  bit caught = 0;
  longint start;
  dir_quiet_setup();
  reg_write(FR_REG_STALL_CYCLES, 64);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  compare_out[1+port] = 0;
  if (port) u_sink_b.ready_percent = 50;
  else u_sink_a.ready_percent = 50;
  for (int i = 0; i < 30; i++) send_gen(dir_host(0, rnd_range(40, 120)));

  // Catch a last beat that is held, and hold it
  start = cycle;
  while (!caught && cycle - start < 20_000) begin
    @(negedge clk);
    if (port ? (m_b_tvalid === 1'b1 && m_b_tlast === 1'b1 && m_b_tready === 1'b0)
             : (m_a_tvalid === 1'b1 && m_a_tlast === 1'b1 && m_a_tready === 1'b0)) begin
      if (port) u_sink_b.hold_low = 1;
      else u_sink_a.hold_low = 1;
      caught = 1;
    end
  end
  check(caught, "a held last beat was caught");
  wait_cycles(120);
  reg_read(FR_REG_STATUS, status);
  check(status[port] == 1, "discard mode with the last beat held");
  for (int i = 0; i < 6; i++) send_gen(dir_host(0, rnd_range(40, 120)));
  dir_drain(200);
  if (port) begin
    u_sink_b.hold_low = 0;
    u_sink_b.ready_percent = 100;
  end else begin
    u_sink_a.hold_low = 0;
    u_sink_a.ready_percent = 100;
  end
  wait_cycles(40);
  reg_read(FR_REG_STATUS, status);
  check(status[port] == 0, "discard mode left");
  for (int i = 0; i < 4; i++) send_gen(dir_host(0, rnd_range(40, 120)));
  dir_drain(200);

  // Whole frames only, in order, the last four among them
  seen   = seen_out[1+port];
  wanted = port ? model.expect_b : model.expect_a;
  total  = wanted.size();
  foreach (seen[k]) begin
    frtb_outbound o = seen[k];
    int match = -1;
    check(o.user[o.user.size()-1][FR_TUSER_ABORT] == 0, "no abort beat when the held beat is last");
    for (int j = next; j < total && match < 0; j++) begin
      bit same = beats_of(wanted[j].data.size()) == o.data.size();
      for (int b = 0; same && b < o.data.size(); b++) begin
        for (int lane = 0; lane < 4; lane++)
        if (4 * b + lane < wanted[j].data.size() &&
              o.data[b][8*lane+:8] !== wanted[j].data[4*b+lane])
          same = 0;
      end
      if (same) match = j;
    end
    check(match >= 0, $sformatf("frame %0d on the stalled egress is a whole copy in order", k));
    if (match >= 0) begin
      sent++;
      next = match + 1;
    end
  end
  check(next == total, "the frames after the exit were sent");
  $display("%s: egress %s: %0d frames of its mask, %0d sent", run_name, port ? "B" : "A", total,
           sent);
  dir_expect_port(port ? FR_CNT_B_SENT : FR_CNT_A_SENT, sent, "SENT with the held last beat");
  dir_expect_port(port ? FR_CNT_B_SKIPPED : FR_CNT_A_SKIPPED, total - sent, "SKIPPED");
  model.port_cnt[port?FR_CNT_B_SENT : FR_CNT_A_SENT] = sent;
  model.port_cnt[port?FR_CNT_B_SKIPPED : FR_CNT_A_SKIPPED] = total - sent;
  if (port) model.expect_b.delete();
  else model.expect_a.delete();
  seen_out[1+port].delete();
  compare_out[1+port] = 1;
endtask

// Edges of the last INSTALL write and of beat 3 of the last frame on s_a,
// s_b and s_gen, numbered as the bench numbers them
longint dir_install_edge = -1;
longint dir_beat3_edge[3] = '{-1, -1, -1};
int dir_beat_index[3] = '{0, 0, 0};
always @(posedge clk) begin
  longint e;
  e = cycle + 1;
  if (rst_n !== 1'b1) dir_beat_index = '{0, 0, 0};
  else begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
        ({paddr[11:2], 2'b00} == FR_REG_RCV_INSTALL || {paddr[11:2], 2'b00} == FR_REG_GEN_INSTALL))
      dir_install_edge = e;
    if (s_a_tvalid === 1'b1 && s_a_tready === 1'b1) begin
      if (dir_beat_index[0] == 3) dir_beat3_edge[0] = e;
      dir_beat_index[0] = s_a_tlast ? 0 : dir_beat_index[0] + 1;
    end
    if (s_b_tvalid === 1'b1 && s_b_tready === 1'b1) begin
      if (dir_beat_index[1] == 3) dir_beat3_edge[1] = e;
      dir_beat_index[1] = s_b_tlast ? 0 : dir_beat_index[1] + 1;
    end
    if (s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1) begin
      if (dir_beat_index[2] == 3) dir_beat3_edge[2] = e;
      dir_beat_index[2] = s_gen_tlast ? 0 : dir_beat_index[2] + 1;
    end
  end
end

// One frame of 25 beats whose beat 3 is taken d edges after the edge w that
// completes an install of its own entry with the same key. Returns the d seen.
task automatic dir_install_trial(int which, int entry, int d, int lead, output int seen);
  frtb_frame f;
  longint start;
  if (which == 2) f = dir_host(entry, 100);
  else f = dir_tagged(entry, talk_seq[entry] - 1, 100);
  if (which == 2) begin
    reg_write(FR_REG_GEN_DA_HI, 32'(gen_da[entry][47:32]));
    reg_write(FR_REG_GEN_DA_LO, gen_da[entry][31:0]);
    reg_write(FR_REG_GEN_VLAN,
              32'(gen_vid[entry]) | 32'(gen_vlan[entry]) << FR_VLAN_PRESENT |
              32'(2'b11) << FR_VLAN_MASK_LSB);
  end else begin
    reg_write(FR_REG_RCV_DA_HI, 32'(rcv_da[entry][47:32]));
    reg_write(FR_REG_RCV_DA_LO, rcv_da[entry][31:0]);
    reg_write(FR_REG_RCV_VLAN, 32'(rcv_vid[entry]) | 32'(rcv_vlan[entry]) << FR_VLAN_PRESENT);
  end
  start = cycle + 80;
  f.not_before = start + d - lead;
  if (which == 2) send_gen(f);
  else dir_send(which, f);
  wait_until(start);
  reg_write(which == 2 ? FR_REG_GEN_INSTALL : FR_REG_RCV_INSTALL,
            32'(entry) | 32'(1) << FR_INSTALL_VALID);
  dir_drain(60);
  seen = int'(dir_beat3_edge[which] - dir_install_edge);
  if (trace)
    $display(
        "%0d install at edge %0d, beat 3 at edge %0d",
        cycle,
        dir_install_edge,
        dir_beat3_edge[which]
    );
endtask

// Frames around an install of their entry, beat 3 swept across the install
// edge w: the old stream (a duplicate, discarded; on s_gen the old number),
// unmatched (passes unstripped; on s_gen untagged), or the new entry (passes
// as the new stream's first frame). The cases the rules leave free are skipped.
task automatic dir_install_edges(int which);
  int lead;
  int seen;
  int entry = which == 2 ? 7 : 8;
  int offsets[$];
  // The offsets keep clear of the free cases, and each is checked as it is
  // met, so the outcome of every frame is fixed and the model's is compared
  allow_ambiguous = 1;
  dir_quiet_setup();
  if (which == 2) install_gen(entry, gen_da[entry], gen_vlan[entry], gen_vid[entry], 2'b11);
  else install_rcv(entry, rcv_da[entry], rcv_vlan[entry], rcv_vid[entry]);
  wait_cycles(4);

  // Calibration: beat 3 comes lead edges after w when the frame may start at the write
  if (which != 2) begin
    talk_seq[entry] = 16'd100;
    dir_send(which, talk_frame(entry, 60));
    dir_drain();
  end
  dir_install_trial(which, entry, 40, 0, seen);
  lead = seen - 40;
  $display("%s: beat 3 comes %0d edges after the install when the frame may start with the write",
           run_name, lead);

  // 25 beats put the close 21 edges after beat 3. Old stream: closed at w - 8
  // or earlier on s_a and s_b, at w - 2 or earlier on s_gen. Unmatched: beat 3
  // before w and the close at w or later. New entry: beat 3 at w or later.
  // On s_gen a close at w (offset -21) is left out: the bench commits the
  // frame before the install at that edge, where the block commits it later.
  if (which == 2) offsets = '{-40, -30, -24, -23, -19, -12, -5, -2, -1, 0, 1, 2, 5, 12};
  else offsets = '{-40, -35, -30, -29, -21, -19, -12, -5, -2, -1, 0, 1, 2, 5, 12};
  foreach (offsets[i]) begin
    if (which != 2) begin
      // a pass first, so that the swept frame is a duplicate of the old record
      talk_seq[entry] += 16'd10;
      dir_send(which, talk_frame(entry, 60));
      dir_drain();
    end else begin
      send_gen(dir_host(entry, 60));
      dir_drain();
    end
    dir_install_trial(which, entry, offsets[i], lead, seen);
    check(seen == offsets[i], $sformatf(
          "beat 3 taken %0d edges after the install, %0d wanted", seen, offsets[i]));
  end
endtask

// STRIP cleared while passed frames wait for m_rcv: the frame on m_rcv and
// the next one may take either value, every later one leaves whole
task automatic dir_strip_change();
  frtb_outbound seen[$];
  frtb_expect wanted[$];
  int tag_pos;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);
  tag_pos = dir_tag_pos(0);
  // the two frames the STRIP write may or may not reach are checked here
  allow_ambiguous = 1;
  u_sink_rcv.hold_low = 1;
  for (int i = 0; i < 8; i++) send_a(dir_tagged(0, i, rnd_range(30, 200)));
  dir_drain();
  compare_out[0] = 0;
  wanted = model.expect_rcv;
  set_ctrl(1, 1, 0, 2'b01);
  wait_cycles(10);
  u_sink_rcv.hold_low = 0;
  begin
    longint start = cycle;
    while (seen_out[0].size() < 8 && cycle - start < 5000) @(posedge clk);
  end
  wait_cycles(20);
  seen = seen_out[0];
  check(seen.size() == 8 && wanted.size() == 8, $sformatf("%0d of 8 frames left m_rcv", seen.size()
        ));
  foreach (seen[k]) begin
    frtb_outbound o = seen[k];
    bit stripped_ok = 1;
    bit whole_ok = 1;
    byte unsigned whole[$];
    if (k >= wanted.size()) break;
    // the model stripped every frame; put the tag back for the whole form
    whole = wanted[k].data;
    for (int i = 5; i >= 0; i--)
    whole.insert(tag_pos,
                 i == 0 ? 8'hF1 : i == 1 ? 8'hC1 : i < 4 ? 8'h00 : i == 4 ? 8'(k >> 8) : 8'(k));
    if (o.data.size() != beats_of(
            wanted[k].data.size()
        ) || o.user[0][13:0] != 14'(wanted[k].data.size()))
      stripped_ok = 0;
    if (o.data.size() != beats_of(whole.size()) || o.user[0][13:0] != 14'(whole.size()))
      whole_ok = 0;
    for (int b = 0; b < o.data.size(); b++) begin
      // lanes beyond the length are left to test-frer-output-lanes
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * b + lane < wanted[k].data.size() &&
            o.data[b][8*lane+:8] !== wanted[k].data[4*b+lane])
          stripped_ok = 0;
        if (4 * b + lane < whole.size() && o.data[b][8*lane+:8] !== whole[4*b+lane]) whole_ok = 0;
      end
    end
    if (k < 2)
      check(stripped_ok || whole_ok, $sformatf(
            "frame %0d stripped whole or left whole (%0d beats, length field %0d, %0d or %0d octets expected)",
            k,
            o.data.size(),
            o.user[0][13:0],
            wanted[k].data.size(),
            whole.size()
            ));
    else check(whole_ok, $sformatf("frame %0d after the STRIP write leaves whole", k));
  end
  model.expect_rcv.delete();
  seen_out[0].delete();
  compare_out[0] = 1;

  // Back on with nothing waiting: the next frame is stripped
  set_ctrl(1, 1, 1, 2'b01);
  wait_cycles(4);
  send_a(dir_tagged(0, 8, 80));
  dir_drain();
endtask

// A frame of stream 3 is still in the engine when entry 3 is installed: its
// pass must not arm the new stream's timer, so the new stream never resets.
// The frame itself closes in the window where it may pass as the old stream
// or unmatched, so it is checked here, stripped or whole, not by the model.
task automatic dir_install_reload();
  frtb_frame f;
  bit [31:0] value;
  int lead = 0;
  int seen;
  int offsets[$] = '{40, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
  reg_write(FR_REG_TICK_CYCLES, 64);
  set_stream(3, 32, 0, 1);
  allow_ambiguous = 1;
  foreach (offsets[i]) begin
    longint start;
    int after_close = offsets[i];
    install_rcv(3, rcv_da[3], rcv_vlan[3], rcv_vid[3]);
    send_a(dir_tagged(3, 0, 40));
    send_a(dir_tagged(3, 1, 40));
    dir_drain();
    dir_wait_out();
    reg_write(FR_REG_RCV_DA_HI, 32'(rcv_da[3][47:32]));
    reg_write(FR_REG_RCV_DA_LO, rcv_da[3][31:0]);
    reg_write(FR_REG_RCV_VLAN, 32'(rcv_vid[3]) | 32'(rcv_vlan[3]) << FR_VLAN_PRESENT);
    compare_out[0] = 0;
    f = dir_tagged(3, 2, 40);
    start = cycle + 80;
    // 10 beats: the close is 6 edges after beat 3
    f.not_before = start - (6 + after_close) + lead;
    send_a(f);
    wait_until(start);
    reg_write(FR_REG_RCV_INSTALL, 32'(3) | 32'(1) << FR_INSTALL_VALID);
    dir_drain(40);
    seen = int'(dir_install_edge - dir_close_edge);
    if (i == 0) begin
      lead = seen - after_close;
      $display("%s: the install comes %0d edges later than aimed", run_name, lead);
    end else
      check(seen == after_close, $sformatf(
            "install %0d edges after the close, %0d wanted", seen, after_close));

    // The frame passed, stripped as the old stream or whole as unmatched
    while (seen_out[0].size() == 0 && cycle < start + 200) @(posedge clk);
    check(seen_out[0].size() == 1, "the frame in flight passed");
    if (seen_out[0].size() == 1) begin
      frtb_outbound o = seen_out[0][0];
      int length = o.user[0][13:0];
      check(length == 40 || length == 34, $sformatf(
            "the frame in flight left with %0d octets", length));
    end

    // The timer of the new stream stays off: R + 1 ticks are 128 cycles
    wait_until(start + 700);
    dir_expect_rcvy(3, FR_RC_RESETS, 0, $sformatf("install %0d edges after a pass", seen));
    dir_expect_rcvy(3, FR_RC_STATE, 32'h0001_0000, "new stream untouched");
    dir_expect_rcvy(3, FR_RC_PASSED, 0, "new stream untouched");

    // The model took one of the two outcomes; take the block's
    model.clear_record(3);
    reg_read(FR_REG_CNT_BASE + 4 * FR_CNT_A_UNMATCHED, value);
    model.port_cnt[FR_CNT_A_UNMATCHED] = value;
    model.expect_rcv.delete();
    seen_out[0].delete();
    compare_out[0] = 1;
  end
endtask

// Four installs of one entry with no frame between bring the 2-bit epoch back
// to its old value; each install still starts the stream afresh
task automatic dir_epoch_wrap();
  dir_quiet_setup();
  for (int count = 4; count <= 8; count += 4) begin
    install_rcv(3, rcv_da[3], rcv_vlan[3], rcv_vid[3]);
    install_gen(3, gen_da[3], gen_vlan[3], gen_vid[3], 2'b11);
    for (int i = 0; i < 4; i++) send_a(dir_tagged(3, 100 + i, 60));
    for (int i = 0; i < 3; i++) send_gen(dir_host(3, 80));
    dir_drain();
    dir_expect_rcvy(3, FR_RC_PASSED, 4, "before the installs");
    dir_expect_reg(FR_REG_STREAM + 16 * 3 + 8, 3, "GEN_SEQ before the installs");
    for (int i = 0; i < count; i++) begin
      install_rcv(3, rcv_da[3], rcv_vlan[3], rcv_vid[3], i % 2);
      install_gen(3, gen_da[3], gen_vlan[3], gen_vid[3], 2'b11, i % 2);
    end
    for (int i = 0; i < FR_RC_NUM; i++)
    dir_expect_rcvy(3, i, 0, $sformatf("counter %0d after %0d installs", i, count));
    dir_expect_rcvy(3, FR_RC_STATE, 32'h0001_0000, $sformatf("state after %0d installs", count));
    dir_expect_reg(FR_REG_STREAM + 16 * 3 + 8, 0, $sformatf("GEN_SEQ after %0d installs", count));
    dir_expect_reg(FR_REG_STREAM + 16 * 3 + 12, 0, $sformatf("GEN_SENT after %0d installs", count));
    // a duplicate of the old stream is the new stream's first frame
    send_a(dir_tagged(3, 101, 60));
    send_gen(dir_host(3, 80));
    dir_drain();
    dir_expect_rcvy(3, FR_RC_PASSED, 1, "first frame of the new stream");
    dir_expect_rcvy(3, FR_RC_STATE, 32'd101, "first frame of the new stream");
  end
endtask

// Frames of stream 3 while RESET commands and counter reads of stream 3 or
// of stream 9 keep the engine busy, and stream 3's timer (R = 0) runs out
// after every pass. The 12-cycle bound holds for a frame when no command or
// read of its own stream is in progress from 8 edges before its close to 12
// after, and no tick falls there; commands, reads and expiries of other
// streams do not count. Frames outside those conditions are only reported.
longint dir_access_from[$];
longint dir_access_to[$];
int dir_access_stream[$];
bit dir_log_access;
longint dir_log_start = -1;
always @(posedge clk) begin
  if (rst_n === 1'b1 && dir_log_access) begin
    longint e;
    e = cycle + 1;
    if (psel === 1'b1 && penable === 1'b1 && dir_log_start < 0) dir_log_start = e;
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
      dir_access_from.push_back(dir_log_start);
      dir_access_to.push_back(e);
      if (pwrite) dir_access_stream.push_back(int'(pwdata[FR_SCMD_STREAM_LSB+:FR_STREAM_W]));
      else dir_access_stream.push_back(int'((paddr - FR_REG_RCVY_CNT) >> 5));
      dir_log_start = -1;
    end
  end
end

task automatic dir_pipeline_wait();
  bit [31:0] value;
  bit stop = 0;
  longint closes[$];
  int latencies[$];
  int bound_max = -1;
  int other_max = -1;
  int in_bound = 0;
  reg_write(FR_REG_TICK_CYCLES, 64);
  install_rcv(3, rcv_da[3], rcv_vlan[3], rcv_vid[3]);
  install_rcv(9, rcv_da[9], rcv_vlan[9], rcv_vid[9]);
  set_stream(3, 32, 0, 0);
  wait_cycles(4);
  allow_ambiguous = 1;
  dir_log_access  = 1;
  fork
    begin
      for (int i = 0; i < 300; i++) begin
        longint start = cycle;
        send_a(dir_tagged(3, i, 40));
        dir_drain(0);
        while (dir_latency < 0 && cycle - start < 200) @(posedge clk);
        closes.push_back(dir_close_edge);
        latencies.push_back(dir_latency);
        wait_cycles(rnd_range(10, 70));
      end
      stop = 1;
    end
    begin
      while (!stop) begin
        int s = chance(50) ? 3 : 9;
        if (chance(30)) wait_cycles(rnd_range(10, 60));
        if (chance(30)) stream_reset(s);
        else read_rcvy(s, rnd_range(0, 7), value);
      end
    end
  join
  dir_log_access = 0;
  dir_drain(200);
  stream_reset(3);
  stream_clear(3);
  stream_reset(9);
  stream_clear(9);

  foreach (closes[i]) begin
    longint k = closes[i];
    bit quiet = 1;
    foreach (dir_access_from[j])
    if (dir_access_stream[j] == 3 && dir_access_from[j] <= k + 12 && dir_access_to[j] >= k - 8)
      quiet = 0;
    for (longint t = k - 8; t <= k + 12; t++)
    if (t > model.tick_base && (t - model.tick_base) % model.tick_cycles == 0) quiet = 0;
    check(latencies[i] >= 0, $sformatf("frame %0d left m_rcv", i));
    if (quiet) begin
      in_bound++;
      if (latencies[i] > bound_max) bound_max = latencies[i];
      check(latencies[i] <= 12, $sformatf(
            "m_rcv first beat %0d cycles after the close of frame %0d, bound 12", latencies[i], i));
    end else if (latencies[i] > other_max) other_max = latencies[i];
  end
  check(in_bound >= 30, $sformatf("%0d frames closed inside the bound's conditions", in_bound));
  figure("frer-rcv-latency-other-streams-busy", $sformatf("%0d cycles", bound_max), "<= 12 cycles",
         bound_max >= 0 && bound_max <= 12);
  $display(
      "%s: %0d of %0d frames inside the bound's conditions; outside them (own stream's command, read or expiry near the close) the longest was %0d cycles, for which no bound is stated",
      run_name, in_bound, closes.size(), other_max);
endtask

// A frame of a stream whose count runs out: its event meets the expiry. In
// either order the late copy on s_b is a duplicate, and RESETS is 0 or 1. An
// expiry that acted after the frame reloaded the timer would let the copy
// through; two expiries would count RESETS 2.
task automatic dir_expiry_recheck();
  frtb_frame f;
  int lead = 0;
  longint tick_out;
  bit [31:0] value;
  int offsets[$];
  reg_write(FR_REG_TICK_CYCLES, 64);
  set_stream(4, 32, 0, 1);
  allow_ambiguous = 1;
  offsets.push_back(60);
  for (int d = -14; d <= 6; d++) offsets.push_back(d);
  foreach (offsets[i]) begin
    longint target;
    install_rcv(4, rcv_da[4], rcv_vlan[4], rcv_vid[4]);
    wait_cycles(4);
    compare_out[0] = 0;
    send_a(dir_tagged(4, 0, 40));
    dir_drain(0);
    wait_cycles(2);
    // R + 1 = 2 ticks after the reload, which comes by 8 edges after the close
    tick_out = model.tick_base + ((dir_close_edge + 5 - model.tick_base) / model.tick_cycles + 2) *
        model.tick_cycles;
    target = tick_out + offsets[i];
    f = dir_tagged(4, 1, 40);
    f.not_before = target - 10 + lead;
    send_a(f);
    dir_drain(0);
    if (i == 0) begin
      lead = int'(target - dir_close_edge);
      $display("%s: frames close %0d edges later than aimed", run_name, -lead);
    end else
      check(dir_close_edge == target, $sformatf(
            "seq 1 closed at %0d, %0d wanted", dir_close_edge, target));
    wait_cycles(30);
    send_b(dir_tagged(4, 1, 40));
    dir_drain(60);
    check(seen_out[0].size() == 2, $sformatf(
          "offset %0d from the tick: %0d frames left m_rcv, seq 0 and seq 1 once each",
          offsets[i],
          seen_out[0].size()
          ));
    read_rcvy(4, FR_RC_RESETS, value);
    check(value <= 1, $sformatf("offset %0d from the tick: RESETS %0d", offsets[i], value));
    model.expect_rcv.delete();
    seen_out[0].delete();
    compare_out[0] = 1;
    // the next install starts the stream afresh in the model and the block
    wait_cycles(300);
  end
  install_rcv(4, rcv_da[4], rcv_vlan[4], rcv_vid[4]);
endtask

// Frames of one stream on both ports as fast as the ports take them, so
// that the interlock holds a backlog, while RESET commands and reads of the
// same stream go through the engine. Every frame passes in any order; RESETS
// counts every command. Only LOST depends on the order, so a last CLEAR with
// nothing in flight ends the test.
task automatic dir_busy_stream_cmd();
  bit [31:0] value;
  bit stop = 0;
  int resets = 0;
  int length;
  dir_quiet_setup();
  install_rcv(5, rcv_da[5], rcv_vlan[5], rcv_vid[5]);
  wait_cycles(4);
  length = dir_tag_pos(5) + 6;
  // a gap of up to six cycles after each frame keeps m_rcv ahead of both ports
  u_src_a.gap_percent = 100;
  u_src_a.gap_max = 6;
  u_src_b.gap_percent = 100;
  u_src_b.gap_max = 6;
  for (int i = 0; i < 400; i++) begin
    send_a(dir_tagged(5, 2 * i, length));
    send_b(dir_tagged(5, 2 * i + 1, length));
  end
  dir_measure = 1;
  wait_cycles(100);
  while (!(u_src_a.idle() && u_src_b.idle())) begin
    stream_reset(5);
    resets++;
    read_rcvy(5, rnd_range(0, 7), value);
  end
  dir_measure = 0;
  dir_drain(100);
  u_src_a.gap_percent = 0;
  u_src_b.gap_percent = 0;
  dir_expect_port(FR_CNT_A_NO_ROOM, 0, "no drop for room");
  dir_expect_port(FR_CNT_B_NO_ROOM, 0, "no drop for room");
  dir_expect_rcvy(5, FR_RC_RESETS, resets, "every RESET counted");
  dir_expect_rcvy(5, FR_RC_PASSED, 800, "every frame passed");
  // whether the last frames came before or after the last RESET is free
  stream_reset(5);
  stream_clear(5);
  check(dir_wait_count >= 20, $sformatf("%0d accesses measured", dir_wait_count));
  $display("%s: %0d commands, longest wait %0d cycles", run_name, resets, dir_wait_max);
endtask

// s_a copies lose to earlier s_b copies and are released behind passed
// frames while m_rcv stalls now and then; port A's buffer wraps many times
task automatic dir_release_wrap();
  dir_quiet_setup();
  install_rcv(6, rcv_da[6], rcv_vlan[6], rcv_vid[6]);
  wait_cycles(4);
  fork
    begin
      for (int i = 0; i < 400; i++) begin
        frtb_frame f = dir_tagged(6, i, rnd_range(22, 140));
        frtb_frame g = f.copy();
        g.ts = {rnd(), rnd()};
        if (i % 7 == 3) send_a(f);
        else begin
          send_b(g);
          f.not_before = cycle + 30;
          send_a(f);
        end
        wait_cycles(rnd_range(20, 50));
      end
    end
    begin
      // short stalls, so that no port runs out of room
      repeat (30) begin
        wait_cycles(rnd_range(200, 400));
        u_sink_rcv.hold_low = 1;
        wait_cycles(rnd_range(30, 120));
        u_sink_rcv.hold_low = 0;
      end
    end
  join
  dir_drain(100);
  dir_expect_port(FR_CNT_A_NO_ROOM, 0, "no drop for room");
  dir_expect_port(FR_CNT_B_NO_ROOM, 0, "no drop for room");
endtask

// Port A's copies all lose, 2,000-octet frames at full rate on both ports
// with A 100 cycles behind: A never runs out of room. Then A alone passes.
task automatic dir_loser_port();
  dir_quiet_setup();
  install_rcv(6, rcv_da[6], rcv_vlan[6], rcv_vid[6]);
  wait_cycles(4);
  for (int i = 0; i < 40; i++) begin
    frtb_frame f = dir_tagged(6, i, 2000);
    frtb_frame g = f.copy();
    g.ts = {rnd(), rnd()};
    send_b(g);
    send_a(f);
  end
  u_src_a.pending[0].not_before = cycle + 100;
  dir_drain(100);
  dir_expect_port(FR_CNT_A_NO_ROOM, 0, "a port whose copies lose keeps its room");
  dir_expect_port(FR_CNT_B_NO_ROOM, 0, "no drop on the winning port");
  dir_expect_rcvy(6, FR_RC_DISCARDED, 40, "A's copies discarded");
  for (int i = 40; i < 60; i++) send_a(dir_tagged(6, i, rnd_range(100, 2000)));
  dir_drain(100);
endtask

// Back-to-back frames on s_a while m_rcv takes half the cycles: the buffer
// runs close to full and new frames land in space just released
task automatic dir_pop_reads();
  dir_quiet_setup();
  install_rcv(6, rcv_da[6], rcv_vlan[6], rcv_vid[6]);
  wait_cycles(4);
  u_sink_rcv.ready_percent = 50;
  for (int i = 0; i < 150; i++) send_a(dir_tagged(6, i, rnd_range(22, 2000)));
  dir_drain(100);
  u_sink_rcv.ready_percent = 100;
  dir_wait_out();
endtask

// m_b stalls for less than STALL_CYCLES while the host sends more than the
// send buffer holds: s_gen_tready falls, and when m_b runs again every frame
// leaves both egresses whole and in order
task automatic dir_gen_one_reader();
  bit [31:0] status;
  int low_cycles = 0;
  dir_quiet_setup();
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  u_sink_b.hold_low = 1;
  for (int i = 0; i < 30; i++) send_gen(dir_host(0, 400));
  repeat (3000) begin
    @(posedge clk);
    if (s_gen_tready !== 1'b1) low_cycles++;
  end
  check(low_cycles > 1000, $sformatf(
        "s_gen_tready low in %0d of 3,000 cycles while m_b held the buffer", low_cycles));
  reg_read(FR_REG_STATUS, status);
  check(status[FR_STATUS_DISCARD_B] == 0, "no discard mode below STALL_CYCLES");
  u_sink_b.hold_low = 0;
  dir_drain(100);
endtask

// Discard mode with frames for A only, B only and both: A stalls for good in
// the middle of an A-only frame, B and s_gen go on; then with STALL_CYCLES 0
// a stalled egress holds the host back until it runs again
task automatic dir_discard_mixed();
  frtb_outbound seen[$];
  frtb_expect wanted[$];
  bit [31:0] status;
  int sent = 0;
  int next = 0;
  int cut = 0;
  dir_quiet_setup();
  reg_write(FR_REG_STALL_CYCLES, 64);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b01);
  install_gen(1, gen_da[1], gen_vlan[1], gen_vid[1], 2'b10);
  install_gen(2, gen_da[2], gen_vlan[2], gen_vid[2], 2'b11);
  wait_cycles(4);
  compare_out[1] = 0;
  send_gen(dir_host(2, 200));
  send_gen(dir_host(0, 800));
  while (!(out_a != null && out_a.data.size() > 60)) @(posedge clk);
  u_sink_a.hold_low = 1;
  for (int i = 0; i < 40; i++) send_gen(dir_host(rnd_range(0, 2), rnd_range(40, 600)));
  dir_drain(300);
  check(u_src_gen.idle(), "s_gen took every frame while m_a stalled for good");
  reg_read(FR_REG_STATUS, status);
  check(status[FR_STATUS_DISCARD_A] == 1, "m_a in discard mode");
  check(status[FR_STATUS_DISCARD_B] == 0, "m_b not in discard mode");
  u_sink_a.hold_low = 0;
  wait_cycles(50);
  for (int i = 0; i < 3; i++) send_gen(dir_host(0, 100));
  dir_drain(300);

  // m_a: whole copies in order, one cut frame, the last three sent
  seen   = seen_out[1];
  wanted = model.expect_a;
  foreach (seen[k]) begin
    frtb_outbound o = seen[k];
    bit abort_end = o.user[o.user.size()-1][FR_TUSER_ABORT];
    int body = o.data.size() - (abort_end ? 1 : 0);
    int match = -1;
    for (int j = next; j < wanted.size() && match < 0; j++) begin
      bit same = abort_end ? beats_of(
          wanted[j].data.size()
      ) > body : beats_of(
          wanted[j].data.size()
      ) == body;
      for (int b = 0; same && b < body; b++) begin
        for (int lane = 0; lane < 4; lane++)
        if (4 * b + lane < wanted[j].data.size() &&
              o.data[b][8*lane+:8] !== wanted[j].data[4*b+lane])
          same = 0;
      end
      if (same) match = j;
    end
    check(match >= 0, $sformatf("frame %0d on m_a is a copy in order", k));
    if (match < 0) continue;
    if (abort_end) cut++;
    else sent++;
    next = match + 1;
  end
  check(cut == 1, $sformatf("%0d cut frames on m_a", cut));
  check(next == wanted.size(), "the frames after the exit left m_a");
  dir_expect_port(FR_CNT_A_SENT, sent, "SENT of m_a");
  dir_expect_port(FR_CNT_A_SKIPPED, wanted.size() - sent,
                  "SKIPPED of m_a, frames of its mask only");
  model.port_cnt[FR_CNT_A_SENT] = sent;
  model.port_cnt[FR_CNT_A_SKIPPED] = wanted.size() - sent;
  model.expect_a.delete();
  seen_out[1].delete();
  compare_out[1] = 1;

  // STALL_CYCLES 0: m_a waits for ever and the host stops
  reg_write(FR_REG_STALL_CYCLES, 0);
  u_sink_a.hold_low = 1;
  for (int i = 0; i < 40; i++) send_gen(dir_host(0, 400));
  wait_cycles(3000);
  check(!u_src_gen.idle() && s_gen_tready !== 1'b1, "the host is held back behind a stalled m_a");
  reg_read(FR_REG_STATUS, status);
  check(status[FR_STATUS_DISCARD_A] == 0, "no discard mode with STALL_CYCLES 0");
  u_sink_a.hold_low = 0;
  dir_drain(300);
endtask

// Lanes beyond tkeep of the last beat on m_rcv, m_a and m_b are zero, for
// frames of every length modulo 4, tagged and untagged, stripped and whole
task automatic dir_output_lanes();
  int faults[3] = '{0, 0, 0};
  int seen_frames = 0;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  wait_cycles(4);
  keep_seen   = 1;
  talk_seq[0] = 16'd0;
  for (int length = 40; length < 56; length++) begin
    send_pair(0, length);
    send_a(dir_unmatched(length));
    send_gen(dir_host(0, length));
    send_gen(dir_unmatched(length));
    dir_drain(20);
  end
  dir_wait_out();
  for (int k = 0; k < 3; k++)
    foreach (seen_out[k][i]) begin
      frtb_outbound o = seen_out[k][i];
      bit [3:0] keep = o.keep[o.keep.size()-1];
      bit [31:0] data = o.data[o.data.size()-1];
      seen_frames++;
      for (int lane = 0; lane < 4; lane++)
      if (!keep[lane] && data[8*lane+:8] != 0) begin
        faults[k]++;
        break;
      end
    end
  check(seen_frames >= 64, $sformatf("%0d output frames looked at", seen_frames));
  check(faults[0] == 0, $sformatf(
        "%0d last beats on m_rcv with a nonzero lane beyond tkeep", faults[0]));
  check(faults[1] == 0, $sformatf(
        "%0d last beats on m_a with a nonzero lane beyond tkeep", faults[1]));
  check(faults[2] == 0, $sformatf(
        "%0d last beats on m_b with a nonzero lane beyond tkeep", faults[2]));
  foreach (seen_out[k]) seen_out[k].delete();
  keep_seen = 0;
endtask

// Two copies of one number closing 0 to 4 edges apart, so that their events
// issue in consecutive cycles, alone and behind frames of other streams: the
// first copy passes and the second is a duplicate
task automatic dir_copies_apart();
  int pairs = 0;
  dir_quiet_setup();
  for (int s = 0; s < 4; s++) install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s]);
  wait_cycles(4);
  for (int round = 0; round < 2; round++)
    for (int apart = 0; apart <= 4; apart++)
      for (int i = 0; i < 10; i++) begin
        frtb_frame f = talk_frame(0, 40);
        frtb_frame g = f.copy();
        g.ts = {rnd(), rnd()};
        if (round == 1) begin
          // a backlog: frames of streams 1 to 3 close on both ports just before
          send_pair(1 + i % 3, 40);
          send_pair(1 + (i + 1) % 3, 40);
        end
        dir_drain(0);
        f.not_before = cycle + 2;
        g.not_before = cycle + 2 + apart;
        send_a(f);
        send_b(g);
        pairs++;
        dir_drain(30);
      end
  dir_expect_rcvy(0, FR_RC_PASSED, pairs, "one copy of each pair passed");
  dir_expect_rcvy(0, FR_RC_DISCARDED, pairs, "the other copy discarded");
endtask

// One-beat frames on both ports every cycle while counter reads and stream
// commands go through the engine, with all 16 timers expiring at one tick
// inside the flood. Ticks fall at w + 1 + 2,000 k after the TICK_CYCLES write
// at w. Every stream passes one frame between ticks 1 and 2, so with R = 1 all
// expire at tick 3. The model places each expiry anywhere from 2,000 to 4,200
// cycles after its pass, so commands, which could meet an expiry, are kept
// out of that stretch and only reads go there.
task automatic dir_onebeat_reads();
  bit [31:0] value;
  frtb_outbound seen[$];
  frtb_expect wanted[$];
  longint tick_base;
  longint quiet_from, quiet_to;
  int next = 0;
  int missing  [2] = '{0, 0};
  // the flood's no-room drops are accounted for below, frame by frame
  model.room_model = 0;
  for (int s = 0; s < FR_STREAMS; s++) begin
    install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s]);
    set_stream(s, 32, 0, 1);
  end
  reg_write(FR_REG_TICK_CYCLES, 2000);
  tick_base = cycle + 1;
  wait_until(tick_base + 2000 + 50);
  for (int s = 0; s < FR_STREAMS; s++) send_a(dir_tagged(s, 5, 40));
  dir_drain(0);
  check(cycle < tick_base + 4000 - 100, "all 16 streams passed between ticks 1 and 2");
  dir_wait_out();
  quiet_from = tick_base + 4000;
  quiet_to = tick_base + 6000 + 400;
  compare_out[0] = 0;

  // Frames from tick 2 - 500 to tick 3 + 2,500
  wait_until(tick_base + 4000 - 500);
  for (int i = 0; i < 5500; i++) begin
    send_a(new_raw(rnd_range(1, 4)));
    send_b(new_raw(rnd_range(1, 4)));
  end
  dir_measure = 1;
  while (!(u_src_a.idle() && u_src_b.idle())) begin
    int s = rnd_range(0, FR_STREAMS - 1);
    int pick = rnd_range(0, 3);
    if (pick == 0 && cycle <= quiet_to) pick = 1;
    if (cycle + 200 >= quiet_from && cycle <= quiet_to) pick = 3;
    case (pick)
      0: stream_reset(s);
      1: stream_clear(s);
      default: read_rcvy(s, rnd_range(0, 7), value);
    endcase
  end
  dir_measure = 0;
  dir_drain(200);
  figure("frer-recovery-access-wait", $sformatf("%0d cycles", dir_wait_max), "<= 96 cycles",
         dir_wait_max >= 0 && dir_wait_max <= DIR_READ_BOUND);
  check(dir_wait_count >= 100, $sformatf("%0d waiting accesses measured", dir_wait_count));

  // m_rcv carried a subsequence of the passed frames in close order
  seen   = seen_out[0];
  wanted = model.expect_rcv;
  foreach (seen[k]) begin
    int match = -1;
    for (int j = next; j < wanted.size(); j++) begin
      if (seen[k].data.size() == 1 && seen[k].user[0][FR_HOST_TS_LSB+:FR_TS_W] == wanted[j].ts) begin
        match = j;
        break;
      end
    end
    check(match >= 0, $sformatf("m_rcv frame %0d is a passed frame in close order", k));
    if (match < 0) continue;
    for (int j = next; j < match; j++) missing[wanted[j].port]++;
    next = match + 1;
  end
  for (int j = next; j < wanted.size(); j++) missing[wanted[j].port]++;
  check(missing[0] + missing[1] > 0, "the flood overran m_rcv, so frames were dropped for room");
  dir_expect_port(FR_CNT_A_NO_ROOM, missing[0], "frames missing from m_rcv were dropped for room");
  dir_expect_port(FR_CNT_B_NO_ROOM, missing[1], "frames missing from m_rcv were dropped for room");
  model.port_cnt[FR_CNT_A_NO_ROOM] += missing[0];
  model.port_cnt[FR_CNT_A_UNMATCHED] -= missing[0];
  model.port_cnt[FR_CNT_B_NO_ROOM] += missing[1];
  model.port_cnt[FR_CNT_B_UNMATCHED] -= missing[1];
  model.expect_rcv.delete();
  seen_out[0].delete();
  compare_out[0] = 1;
  model.expire_all(cycle);
  check(model.resets_by_timer == FR_STREAMS, $sformatf(
        "%0d of 16 timers ran out in the flood", model.resets_by_timer));
endtask

// Discard mode left soon after it is entered. Each trial stalls one egress on
// a 40-octet frame P at a chosen beat for a chosen number of cycles, with
// frames queued behind P and a frame F whose last beat on s_gen is placed so
// that F commits a chosen number of edges from the edge x at which the egress
// leaves discard mode. Every frame of each egress is then checked against x as
// the ports show it: skipped when it commits at x or earlier, sent otherwise.
localparam int EXIT_STALL_CYCLES = 12;
localparam int EXIT_P_LEN = 40;
localparam int EXIT_QUEUED_LEN = 16;
localparam int EXIT_STALLS[5] = '{12, 13, 14, 15, 16};
// -1 is the last beat of P
localparam int EXIT_POSITIONS[4] = '{0, 1, 5, -1};

int exit_trials;
int exit_failed_trials;
string exit_failed_list[$];
// F's commit against x on the egress that was held low, over the trials
int exit_other_offsets[int];

function automatic void exit_stall(int which, int skip, int cycles);
  if (which == 1) begin
    u_sink_a.hold_skip   = skip;
    u_sink_a.hold_cycles = cycles;
  end else begin
    u_sink_b.hold_skip   = skip;
    u_sink_b.hold_cycles = cycles;
  end
endfunction

// The stalled egress has reached its held beat, or finished its stall
function automatic bit exit_holding(int which);
  return which == 1 ? u_sink_a.hold_skip == 0 : u_sink_b.hold_skip == 0;
endfunction

function automatic bit exit_stall_over(int which);
  return which == 1 ? u_sink_a.hold_cycles == 0 : u_sink_b.hold_cycles == 0;
endfunction

function automatic void exit_other(int which, int ready_percent, bit hold_low);
  if (which == 1) begin
    u_sink_a.ready_percent = ready_percent;
    u_sink_a.hold_low = hold_low;
  end else begin
    u_sink_b.ready_percent = ready_percent;
    u_sink_b.hold_low = hold_low;
  end
endfunction

function automatic bit exit_valid(int which);
  return which == 1 ? m_a_tvalid === 1'b1 : m_b_tvalid === 1'b1;
endfunction

// One egress's frames of the trial, in commit order, against what it sent.
// held is the index of the beat of P that the egress held, -1 without a stall.
task automatic exit_check_egress(int which, frtb_expect wanted[$], int first_episode, int held,
                                bit [31:0] sent_before, bit [31:0] skipped_before, string trial,
                                output int errors);
  string port_name = which == 1 ? "m_a" : "m_b";
  frtb_outbound seen[$] = seen_out[which];
  int sent = 0;
  int skipped = 0;
  int next = 0;
  int p_beats;
  bit cut;
  longint x = -1;
  bit [31:0] value;
  errors = 0;

  if (episodes[which].size() > first_episode + 1) begin
    errors++;
    check(0, $sformatf("%s: %s entered discard mode %0d times", trial, port_name,
                       episodes[which].size() - first_episode));
    return;
  end
  if (episodes[which].size() == first_episode + 1) x = episodes[which][$].leave;
  if ((held >= 0) != (x >= 0)) begin
    errors++;
    check(0, $sformatf("%s: %s %s discard mode", trial, port_name,
                       held >= 0 ? "never left or never entered" : "entered"));
    return;
  end

  // P first: cut after its held beat, or whole when the held beat is its last
  p_beats = beats_of(wanted[0].data.size());
  cut = x >= 0 && held < p_beats - 1;
  if (seen.size() == 0) begin
    errors++;
    check(0, $sformatf("%s: %s sent nothing, P expected %s", trial, port_name,
                       cut ? "cut" : "whole"));
    return;
  end
  if (cut) begin
    frtb_outbound o = seen[0];
    int last = o.data.size() - 1;
    bit ok = last == held + 1 && prefix_match(o, wanted[0], last) && o.keep[last] === 4'h1 &&
        o.data[last] === 32'h0 && o.user[last][15:0] === 16'h8000;
    if (!ok) errors++;
    check(ok, $sformatf("%s: %s cuts P after beat %0d with a closing beat (%0d beats seen)",
                        trial, port_name, held, o.data.size()));
    skipped++;
  end else begin
    string why = frame_diff(which, seen[0], wanted[0]);
    if (why != "") errors++;
    check(why == "", $sformatf("%s: %s sends P whole: %s", trial, port_name, why));
    sent++;
  end
  next = 1;

  // Frames behind P, by their commit against x
  for (int i = 1; i < wanted.size(); i++) begin
    longint commit = wanted[i].close_edge + 2;
    bit skip = x >= 0 && commit <= x;
    string name = i == wanted.size() - 1 ? "F" : $sformatf("queued frame %0d", i);
    if (skip) begin
      skipped++;
      if (next < seen.size() && frame_diff(which, seen[next], wanted[i]) == "") begin
        errors++;
        check(0, $sformatf("%s: %s sent %s, committed at edge %0d, x = %0d", trial, port_name,
                           name, commit, x));
        next++;
      end
    end else begin
      sent++;
      if (next < seen.size() && frame_diff(which, seen[next], wanted[i]) == "") next++;
      else begin
        errors++;
        check(0, $sformatf(
              "%s: %s lost %s, committed at edge %0d, %s",
              trial,
              port_name,
              name,
              commit,
              x >= 0 ? $sformatf("x = %0d", x) : "no discard mode"
              ));
      end
    end
  end
  if (next != seen.size()) begin
    errors++;
    check(0, $sformatf("%s: %s sent %0d frames, the rule gives %0d", trial, port_name,
                       seen.size(), next));
  end

  // Counters, read well after the status bit fell, against their values
  // before the trial
  reg_read(FR_REG_CNT_BASE + 12'(4 * (which == 1 ? FR_CNT_A_SENT : FR_CNT_B_SENT)), value);
  if (value - sent_before != sent) errors++;
  check(value - sent_before == sent, $sformatf(
        "%s: %s SENT counted %0d, expected %0d", trial, port_name, value - sent_before, sent));
  reg_read(FR_REG_CNT_BASE + 12'(4 * (which == 1 ? FR_CNT_A_SKIPPED : FR_CNT_B_SKIPPED)), value);
  if (value - skipped_before != skipped) errors++;
  check(value - skipped_before == skipped, $sformatf(
        "%s: %s SKIPPED counted %0d, expected %0d", trial, port_name, value - skipped_before,
        skipped));

  // The model keeps the counts that the rule gives, not the ones read
  model.port_cnt[which == 1 ? FR_CNT_A_SENT : FR_CNT_B_SENT] += sent;
  model.port_cnt[which == 1 ? FR_CNT_A_SKIPPED : FR_CNT_B_SKIPPED] += skipped;
endtask

// route 0: unmatched, DEFAULT_PORTS the stalled egress alone; 1: unmatched,
// DEFAULT_PORTS both; 2: matched, mask the stalled egress alone; 3: matched,
// mask both. other 0: the other egress ready; 1: random tready; 2: tready low
// until after x.
task automatic dir_exit_trial(int port, int route, int other, int stall, int position,
                              int queued, int offset);
  int stalled = 1 + port;
  int free = 2 - port;
  bit matched = route >= 2;
  bit [1:0] ports = route == 0 || route == 2 ? 2'(1 << port) : 2'b11;
  int entry = route == 3 ? 1 : 0;
  int p_beats = beats_of(EXIT_P_LEN + (matched ? FR_RTAG_LEN : 0));
  int held = position < 0 ? p_beats - 1 : position;
  bit held_last = held == p_beats - 1;
  int first_episode[3];
  bit [31:0] sent_before[3];
  bit [31:0] skipped_before[3];
  frtb_frame p, f;
  frtb_expect wanted[3][$];
  longint start;
  longint held_start = -1;
  longint x_plan, x_seen, f_commit;
  longint let_go = -1;
  int errors = 0;
  string trial;
  bit [31:0] status;
  string failed_ports = "";

  trial = $sformatf("trial stall %0d, held beat %0d%s, %0d queued, F at x %s%0d, %s egress %s",
                    stall, held, held_last ? " (last)" : "", queued, offset < 0 ? "- " : "+ ",
                    offset < 0 ? -offset : offset, port ? "m_b" : "m_a",
                    other == 0 ? "ready" : other == 1 ? "random" : "low");
  exit_trials++;

  // Both egresses idle and out of discard mode
  start = cycle;
  while (!(u_src_gen.idle() && !exit_valid(1) && !exit_valid(2) && egress_state[1] == 0 &&
           egress_state[2] == 0) && cycle - start < 5000)
    @(negedge clk);
  wait_cycles(8);
  @(negedge clk);
  for (int which = 1; which < 3; which++) begin
    first_episode[which] = episodes[which].size();
    seen_out[which].delete();
    reg_read(FR_REG_CNT_BASE + 12'(4 * (which == 1 ? FR_CNT_A_SENT : FR_CNT_B_SENT)),
             sent_before[which]);
    reg_read(FR_REG_CNT_BASE + 12'(4 * (which == 1 ? FR_CNT_A_SKIPPED : FR_CNT_B_SKIPPED)),
             skipped_before[which]);
  end
  @(negedge clk);

  exit_other(stalled, 100, 0);
  exit_stall(stalled, held, stall);
  exit_other(free, other == 1 ? 75 : 100, other == 2);

  p = matched ? dir_host(entry, EXIT_P_LEN) : dir_unmatched(EXIT_P_LEN);
  send_gen(p);
  for (int i = 0; i < queued; i++)
    send_gen(matched ? dir_host(entry, EXIT_QUEUED_LEN) : dir_unmatched(EXIT_QUEUED_LEN));
  f = matched ? dir_host(entry, queued != 0 ? EXIT_QUEUED_LEN : 64) :
      dir_unmatched(queued != 0 ? EXIT_QUEUED_LEN : 64);
  f.last_not_before = 64'h7FFF_FFFF_FFFF_FFFF;
  send_gen(f);

  // The first cycle of the stall, then F's last beat at edge x + offset - 2
  start = cycle;
  while (!(exit_holding(stalled) && exit_valid(stalled)) && cycle - start < 2000) @(negedge clk);
  check(exit_holding(stalled) && exit_valid(stalled), $sformatf("%s: the held beat came", trial));
  held_start = cycle + 1;
  x_plan = held_start + stall + (held_last ? 1 : 2);
  f.last_not_before = x_plan + offset - 4;
  if (f.last_not_before <= cycle) errors++;
  check(f.last_not_before > cycle, $sformatf("%s: F's last beat can still be placed", trial));

  // The other egress, held low, is let go a few cycles after x
  if (other == 2) begin
    let_go = x_plan + rnd_range(0, 8);
    wait_until(let_go);
    exit_other(free, 100, 0);
  end

  // Everything out, and SKIPPED given the 33 cycles it may lag by
  start = cycle;
  while (!(u_src_gen.idle() && !exit_valid(1) && !exit_valid(2) && egress_state[1] == 0 &&
           egress_state[2] == 0 && exit_stall_over(stalled)) && cycle - start < 5000)
    @(negedge clk);
  wait_cycles(60);
  exit_other(free, 100, 0);

  // The stimulus landed where it was aimed
  wanted[1] = model.expect_a;
  wanted[2] = model.expect_b;
  x_seen = episodes[stalled].size() > first_episode[stalled] ?
      episodes[stalled][first_episode[stalled]].leave : -1;
  f_commit = wanted[stalled].size() != 0 ? wanted[stalled][$].close_edge + 2 : -1;
  if (x_seen != x_plan || f_commit - x_seen != offset ||
      wanted[stalled].size() != queued + 2) begin
    errors++;
    check(0, $sformatf(
          "%s: stimulus missed its aim: stall from cycle %0d, x %0d (planned %0d), F commits at %0d, %0d frames",
          trial,
          held_start,
          x_seen,
          x_plan,
          f_commit,
          wanted[stalled].size()
          ));
  end

  for (int which = 1; which < 3; which++) begin
    int held_here;
    int egress_errors;
    if (!ports[which-1]) begin
      if (seen_out[which].size() != 0) errors++;
      check(seen_out[which].size() == 0, $sformatf("%s: nothing on the egress outside the mask",
                                                   trial));
      continue;
    end
    if (wanted[which].size() != queued + 2) begin
      errors++;
      check(0, $sformatf("%s: the model holds %0d frames for egress %0d", trial,
                         wanted[which].size(), which));
      continue;
    end
    held_here = -1;
    if (which == stalled) held_here = held;
    else if (other == 2 && episodes[which].size() > first_episode[which]) held_here = 0;
    exit_check_egress(which, wanted[which], first_episode[which], held_here, sent_before[which],
                      skipped_before[which], trial, egress_errors);
    errors += egress_errors;
    if (egress_errors != 0) failed_ports = {failed_ports, which == 1 ? " m_a" : " m_b"};
  end

  if (other == 2 && episodes[free].size() > first_episode[free] && wanted[free].size() != 0)
    exit_other_offsets[int'(wanted[free][$].close_edge + 2 - episodes[free][$].leave)]++;

  reg_read(FR_REG_STATUS, status);
  if (status[1:0] != 0) errors++;
  check(status[1:0] == 0, $sformatf("%s: STATUS reads 0x%08x after the trial", trial, status));

  if (errors != 0) begin
    exit_failed_trials++;
    exit_failed_list.push_back($sformatf("S%0d h%0d q%0d x%s%0d%s", stall, held, queued,
                                         offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
                                         failed_ports));
  end
  model.expect_a.delete();
  model.expect_b.delete();
  seen_out[1].delete();
  seen_out[2].delete();
endtask

task automatic dir_discard_exit();
  int port = 0;
  int route = 0;
  int other = 0;
  string text;
  void'($value$plusargs("port=%d", port));
  void'($value$plusargs("route=%d", route));
  void'($value$plusargs("other=%d", other));
  dir_quiet_setup();
  reg_write(FR_REG_STALL_CYCLES, EXIT_STALL_CYCLES);
  set_ctrl(1, 1, 1, route == 1 || route == 3 ? 2'b11 : 2'(1 << port));
  if (route >= 2) begin
    install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'(1 << port));
    install_gen(1, gen_da[1], gen_vlan[1], gen_vid[1], 2'b11);
  end
  wait_cycles(4);
  compare_out[1] = 0;
  compare_out[2] = 0;

  foreach (EXIT_STALLS[s])
  foreach (EXIT_POSITIONS[h])
  for (int queued = 0; queued <= 2; queued += 2)
  for (int offset = -1; offset <= 6; offset++)
  dir_exit_trial(port, route, other, EXIT_STALLS[s], EXIT_POSITIONS[h], queued, offset);

  text = "";
  foreach (exit_failed_list[i]) text = {text, i == 0 ? " " : ", ", exit_failed_list[i]};
  $display("%s: %0d trials, %0d failed%s%s", run_name, exit_trials, exit_failed_trials,
           exit_failed_trials != 0 ? ":" : "", text);
  if (other == 2) begin
    text = "";
    foreach (exit_other_offsets[k]) text = {text, $sformatf(" %0d:%0d", k, exit_other_offsets[k])};
    $display("%s: F's commit minus x on the egress held low (offset:trials)%s", run_name, text);
  end
  compare_out[1] = 1;
  compare_out[2] = 1;
endtask

task automatic run_directed(input string name, output bit found);
  found = 1;
  case (name)
    "bad_status": dir_bad_status();
    "no_room_a": dir_no_room(0);
    "no_room_b": dir_no_room(1);
    "no_room_both": dir_no_room_both();
    "oversize": dir_oversize();
    "enc_error": dir_enc_error();
    "untagged": dir_untagged_frames();
    "rogue_dup": dir_rogue_dup();
    "seq_wrap": dir_seq_wrap();
    "gen_wrap": dir_gen_wrap();
    "history": dir_history();
    "restart": dir_restart();
    "install_mid_a": dir_install_rcv_mid(0);
    "install_mid_b": dir_install_rcv_mid(1);
    "install_mid_gen": dir_install_gen_mid();
    "cmd_meet": dir_cmd_meet();
    "gen_abort": dir_gen_abort();
    "gen_length": dir_gen_length();
    "gen_short": dir_gen_short();
    "discard_a": dir_discard(0);
    "discard_b": dir_discard(1);
    "discard_last_a": dir_discard_last(0);
    "discard_last_b": dir_discard_last(1);
    "onebeat_reads": dir_onebeat_reads();
    "strip_change": dir_strip_change();
    "output_lanes": dir_output_lanes();
    "install_reload": dir_install_reload();
    "epoch_wrap": dir_epoch_wrap();
    "pipeline_wait": dir_pipeline_wait();
    "copies_apart": dir_copies_apart();
    "expiry_recheck": dir_expiry_recheck();
    "busy_stream_cmd": dir_busy_stream_cmd();
    "release_wrap": dir_release_wrap();
    "loser_port": dir_loser_port();
    "pop_reads": dir_pop_reads();
    "gen_one_reader": dir_gen_one_reader();
    "discard_mixed": dir_discard_mixed();
    "discard_exit": dir_discard_exit();
    "install_edges_a": dir_install_edges(0);
    "install_edges_b": dir_install_edges(1);
    "install_edges_gen": dir_install_edges(2);
    default: found = 0;
  endcase
endtask
