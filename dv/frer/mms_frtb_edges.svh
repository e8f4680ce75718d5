// Edge cases of the send buffer, of stream identification and of configuration writes
`define FRTB_EDGES

// Send buffer figures, in beats and cycles
localparam int EDGES_GEN_BEATS = 2 * FR_GEN_ROWS;
localparam int EDGES_READ_AHEAD = 12;
localparam int EDGES_RELEASE_LATE = 4;

// An s_gen frame of the given beats that no generation entry matches
function automatic frtb_frame edges_gen_frame(int beats);
  int length = 4 * beats - rnd_range(0, 3);
  return new_frame({8'h06, 8'hED, 32'(frame_id)}, 0, 0, 0, 0, length);
endfunction

// One round of the full send buffer. With m_a stopped, a first frame of
// first_beats beats and then frames of 64 beats fill the buffer to 1,024
// beats, and s_gen_tready is checked in every cycle against the room that the
// release rules leave. Where the buffer places a frame in its rows is not
// seen at the ports, so each length runs twice, alone and after a one-beat
// frame, and in one of the two rounds the second frame starts on an odd
// beat, wherever the writes began.
task automatic edges_gen_round(int first_beats, bit filler, output bit full_ok);
  int beats[$];
  int prefix[$];
  longint out_last[$];
  int taken = 0;
  int closed = 0;
  int left = 0;
  int sent = 0;
  int low_run = 0;
  int ready_errors = 0;
  int ready_checked = 0;
  int frames_before;
  int failed_before = failed;
  bit holding = 1;
  bit full_seen = 0;
  longint start;
  full_ok = 0;

  if (filler) begin
    send_gen(edges_gen_frame(1));
    wait_idle();
  end

  // m_a stopped, then more frames than the buffer holds
  u_sink_a.hold_low = 1;
  wait_cycles(2);
  beats.push_back(first_beats);
  for (int i = 0; i < 17; i++) beats.push_back(64);
  foreach (beats[i]) send_gen(edges_gen_frame(beats[i]));
  frames_before = a_frames_seen;
  start = cycle;

  while (sent < beats.size() && cycle - start < 20_000) begin
    int free_min = 0;
    int free_max = 0;
    int frames_free = 0;
    int want;
    @(negedge clk);

    // Beats released surely (4 cycles after the last m_a beat) and possibly
    // (the egress reads up to 12 beats ahead of m_a), in frame order
    for (int j = 0; j < closed; j++) begin
      if (j < sent && out_last[j] + EDGES_RELEASE_LATE <= cycle) begin
        free_min = prefix[j];
        frames_free = j + 1;
      end
      if (prefix[j] <= left + EDGES_READ_AHEAD) free_max = prefix[j];
    end
    want = 2;
    if (taken - free_min < EDGES_GEN_BEATS && closed - frames_free < FR_DESC_DEPTH) want = 1;
    else if (taken - free_max >= EDGES_GEN_BEATS) want = 0;
    if (want != 2) ready_checked++;
    if (want != 2 && s_gen_tready !== want[0]) begin
      ready_errors++;
      check(0, $sformatf(
            "%0d beats: s_gen_tready is %b in cycle %0d with %0d to %0d beats held, expected %0d",
            first_beats,
            s_gen_tready,
            cycle + 1,
            taken - free_max,
            taken - free_min,
            want
            ));
    end

    // Beats taken at the coming edge
    if (s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1) begin
      taken++;
      if (s_gen_tlast === 1'b1) begin
        closed++;
        prefix.push_back(taken);
      end
    end
    if (m_a_tvalid === 1'b1 && m_a_tready === 1'b1) begin
      left++;
      if (m_a_tlast === 1'b1) begin
        out_last.push_back(cycle + 1);
        sent++;
      end
    end

    // Full: tready low for 300 cycles with a beat waiting
    if (holding) begin
      if (s_gen_tready !== 1'b1 && s_gen_tvalid === 1'b1) low_run++;
      else low_run = 0;
      if (low_run == 300 || cycle - start > 6_000) begin
        int early = -1;
        for (int j = -1; j < closed; j++) begin
          int freed = j < 0 ? 0 : prefix[j];
          if (taken - freed == EDGES_GEN_BEATS && freed <= left + EDGES_READ_AHEAD) early = j + 1;
        end
        full_seen = low_run == 300 && early >= 0 && closed - early < FR_DESC_DEPTH;
        check(full_seen, $sformatf(
              "%0d beats: s_gen_tready low for good with %0d beats taken, %0d frames closed and %0d beats out on m_a, which is not 1,024 beats held (low for %0d cycles)",
              first_beats,
              taken,
              closed,
              left,
              low_run
              ));
        $display(
            "%0d edges: first frame of %0d beats%s, buffer full after %0d beats taken, %0d frames released before m_a moved",
            cycle, first_beats, filler ? " after a one-beat frame" : "", taken, early);
        holding = 0;
        u_sink_a.hold_low = 0;
      end
    end
  end
  u_sink_a.hold_low = 0;
  check(
      sent == beats.size(), $sformatf(
      "%0d beats: %0d of %0d frames left m_a within 20,000 cycles", first_beats, sent, beats.size()
      ));
  wait_idle();
  check(a_frames_seen - frames_before == beats.size(), $sformatf(
        "%0d beats: m_a carried %0d frames, expected %0d",
        first_beats,
        a_frames_seen - frames_before,
        beats.size()
        ));
  $display("%0d edges: s_gen_tready decided by the buffer rules in %0d cycles, %0d wrong", cycle,
           ready_checked, ready_errors);
  full_ok = full_seen && failed == failed_before;
endtask

task automatic edges_gen_full();
  int rounds_ok = 0;
  bit round_ok;
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  reg_write(FR_REG_STALL_CYCLES, 0);
  set_ctrl(1, 1, 1, 2'b01);
  for (int first_beats = 1; first_beats <= 16; first_beats++)
    for (int filler = 0; filler < 2; filler++) begin
      edges_gen_round(first_beats, filler, round_ok);
      if (round_ok) rounds_ok++;
    end
  figure(
      "send buffer full, first frames of 1 to 16 beats, with and without a one-beat frame before",
      $sformatf("%0d of 32 rounds", rounds_ok), "32", rounds_ok == 32);
endtask

// Frames under 14 octets have no key. Entry 15 is installed three times, so
// that its epoch is 3 and a lookup result of all ones would pass as a hit.
// Entries 0 and 1 hold the DA of the short frames and a DA of zeros.

// Every frame of a batch is out well within this many cycles
localparam int EDGES_SHORT_DRAIN = 20_000;

// A receive frame whose first octets are the given DA
function automatic frtb_frame edges_short_frame(int length, bit [47:0] da);
  frtb_frame f = new_raw(length);
  for (int i = 0; i < 6 && i < length; i++) f.data[i] = da[47-8*i-:8];
  if (length == 13) f.data[12] = chance(50) ? 8'hF1 : 8'h81;
  f.status = 8'(rnd()) | 8'h01;
  return f;
endfunction

// Every word of a record: counters 0 apart from TAGLESS, and TakeAny set
task automatic edges_check_record(int s, int tagless, string what);
  bit [31:0] value;
  for (int j = 0; j <= FR_RC_STATE; j++) begin
    bit [31:0] want = j == FR_RC_STATE ? 32'h0001_0000 : j == FR_RC_TAGLESS ? 32'(tagless) : 0;
    read_rcvy(s, j, value);
    check(value === want, $sformatf(
          "%s: stream %0d recovery word %0d reads 0x%08x, expected 0x%08x", what, s, j, value, want
          ));
  end
endtask

task automatic edges_check_port(int index, int want, string what);
  bit [31:0] value;
  reg_read(FR_REG_CNT_BASE + 12'(4 * index), value);
  check(value === want, $sformatf(
        "%s: port counter %0d reads %0d, expected %0d", what, index, value, want));
endtask

task automatic edges_short_unmatched();
  bit [47:0] da_short = {8'h02, 8'h5E, 8'h10, 8'h0E, 8'hD6, 8'h01};
  bit [47:0] da_zero = 48'h0;
  bit [47:0] da_other = {8'h02, 8'h5E, 8'h10, 8'h0E, 8'hD6, 8'h0F};
  int good[2] = '{0, 0};
  int bad[2] = '{0, 0};
  int boundary = 0;
  bit [31:0] value;
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);

  // Tables
  repeat (3) install_rcv(15, da_other, 0, 0);
  install_rcv(0, da_short, 0, 0);
  install_rcv(1, da_zero, 0, 0);
  reg_read(FR_REG_RCV_TABLE + 12'(16 * 15), value);
  check(value[FR_TABLE_VALID] === 1'b1 && value[FR_TABLE_EPOCH_LSB+:FR_EPOCH_W] === 2'd3, $sformatf(
        "recovery entry 15 reads 0x%08x after three installs, valid with epoch 3", value));
  edges_check_record(0, 0, "after the installs");
  edges_check_record(1, 0, "after the installs");
  edges_check_record(15, 0, "after the installs");

  // 1 to 13 octets on each port, with either DA, and a few with bad status
  for (int length = 1; length <= 13; length++)
    for (int port = 0; port < 2; port++) begin
      frtb_frame f = edges_short_frame(length, da_short);
      frtb_frame z = edges_short_frame(length, da_zero);
      if (port) begin
        send_b(f);
        send_b(z);
      end else begin
        send_a(f);
        send_a(z);
      end
      good[port] += 2;
      if (length % 4 == 1) begin
        frtb_frame b = edges_short_frame(length, da_short);
        b.status = 8'(rnd()) & 8'hFE;
        if (port) send_b(b);
        else send_a(b);
        bad[port]++;
      end
    end
  wait_idle(200, EDGES_SHORT_DRAIN);
  edges_check_port(FR_CNT_A_UNMATCHED, good[0], "short frames");
  edges_check_port(FR_CNT_B_UNMATCHED, good[1], "short frames");
  edges_check_port(FR_CNT_A_BAD, bad[0], "short frames");
  edges_check_port(FR_CNT_B_BAD, bad[1], "short frames");
  edges_check_port(FR_CNT_A_ENC_ERR, 0, "short frames");
  edges_check_port(FR_CNT_B_ENC_ERR, 0, "short frames");
  check(rcv_frames_seen == good[0] + good[1], $sformatf(
        "m_rcv carried %0d short frames, expected %0d", rcv_frames_seen, good[0] + good[1]));
  edges_check_record(0, 0, "after the short frames");
  edges_check_record(1, 0, "after the short frames");
  edges_check_record(15, 0, "after the short frames");

  // 14 and 15 octets are looked up, have no VLAN tag and are untagged frames
  // of stream 0, discarded with TakeNoSequence clear. Two of them carry
  // 0x8100 at octets 12 and 13, which is no VLAN tag below 16 octets.
  for (int length = 14; length <= 15; length++)
    for (int port = 0; port < 2; port++) begin
      frtb_frame f = new_frame(da_short, 0, 0, 0, 0, length);
      if (port) send_b(f);
      else send_a(f);
      boundary++;
    end
  begin
    frtb_frame f = new_frame(da_short, 0, 0, 0, 0, 15);
    frtb_frame g = new_frame(da_short, 0, 0, 0, 0, 14);
    f.data[12] = 8'h81;
    f.data[13] = 8'h00;
    g.data[12] = 8'h81;
    g.data[13] = 8'h00;
    send_a(f);
    send_b(g);
    boundary += 2;
  end
  wait_idle(200, EDGES_SHORT_DRAIN);
  check(rcv_frames_seen == good[0] + good[1], $sformatf(
        "m_rcv carried %0d frames after the 14- and 15-octet ones, expected %0d",
        rcv_frames_seen,
        good[0] + good[1]
        ));
  edges_check_port(FR_CNT_A_UNMATCHED, good[0], "14 and 15 octets");
  edges_check_port(FR_CNT_B_UNMATCHED, good[1], "14 and 15 octets");
  edges_check_record(0, boundary, "after the 14- and 15-octet frames");
  edges_check_record(1, 0, "after the 14- and 15-octet frames");
  edges_check_record(15, 0, "after the 14- and 15-octet frames");
endtask

// Descriptors of the send buffer run out before its beats. With m_a stopped
// for less than STALL_CYCLES, 40 one-beat frames follow each other on s_gen.
// Only 32 descriptors exist, and a frame is committed two edges after its
// last beat, so s_gen_tready must fall while the last frames still wait to
// commit. The bench checks s_gen_tready in every cycle against the
// descriptors and beats that the release rules leave, and the scoreboard
// checks that all 40 frames leave m_a in order once it takes beats again.
task automatic edges_gen_descriptors();
  int low_cycles = 0;
  longint start;
  u_sink_a.hold_low = 1;
  wait_cycles(4);
  for (int i = 0; i < 40; i++) send_gen(edges_gen_frame(1));
  start = cycle;
  while (cycle - start < 400) begin
    @(negedge clk);
    if (s_gen_tready !== 1'b1) low_cycles++;
  end
  check(low_cycles > 0, "s_gen_tready fell with 32 one-beat frames stored");
  check(!u_src_gen.idle(), "s_gen still holds frames while the descriptors are in use");
  u_sink_a.hold_low = 0;
  wait_idle();
  check(u_src_gen.idle(), "s_gen took all 40 frames once m_a took beats again");
endtask

// HIST_LEN lowered with history bits set above the new length. The bits stay
// until the stream's next record write and count again if the length is
// raised first. After a duplicate (or a CLEAR) under the low length, the
// number nine behind RecovSeqNum passes once more, and its second copy and a
// number still inside the short window are discarded.

task automatic edges_one_frame(int s, bit [15:0] seq);
  send_a(dir_tagged(s, seq, 64));
  wait_idle();
endtask

task automatic edges_hist_lowered(bit clear);
  int s = 2;
  bit [15:0] q = 16'(rnd());
  int passed_frames;
  int discarded;
  int frames_before;
  bit [11:0] hist_addr = FR_REG_STREAM + 12'(16 * s);
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_rcv(s, rcv_da[s], rcv_vlan[s], rcv_vid[s]);
  set_stream(s, 32, 0, 2000);
  stream_reset(s);
  wait_cycles(4);
  frames_before = rcv_frames_seen;

  // q to q + 19 in order
  for (int i = 0; i < 20; i++) send_a(dir_tagged(s, q + 16'(i), 64));
  wait_idle();
  passed_frames = 20;
  dir_expect_rcvy(s, FR_RC_PASSED, 20, "20 frames in order");
  dir_expect_rcvy(s, FR_RC_STATE, 32'(q + 16'd19), "20 frames in order");

  // Lowered and raised with no write between: bit 10 is consulted again
  reg_write(hist_addr, 4);
  reg_write(hist_addr, 32);
  edges_one_frame(s, q + 16'd9);
  discarded = 1;
  dir_expect_rcvy(s, FR_RC_DISCARDED, discarded, "q + 9 after HIST_LEN 4 and 32 with no write");

  // A record write under HIST_LEN 4 clears bits 4 to 31
  reg_write(hist_addr, 4);
  if (clear) begin
    stream_clear(s);
    passed_frames = 0;
    discarded = 0;
  end else begin
    edges_one_frame(s, q + 16'd19);
    discarded++;
  end
  dir_expect_rcvy(s, FR_RC_DISCARDED, discarded, clear ? "after the CLEAR" : "duplicate of q + 19");
  reg_write(hist_addr, 32);

  // q + 9 passes once, q + 17 kept its bit
  edges_one_frame(s, q + 16'd9);
  passed_frames++;
  dir_expect_rcvy(s, FR_RC_PASSED, passed_frames, "q + 9 after the write under HIST_LEN 4");
  edges_one_frame(s, q + 16'd9);
  edges_one_frame(s, q + 16'd17);
  discarded += 2;
  dir_expect_rcvy(s, FR_RC_PASSED, passed_frames, "second q + 9 and q + 17");
  dir_expect_rcvy(s, FR_RC_DISCARDED, discarded, "second q + 9 and q + 17");
  dir_expect_rcvy(s, FR_RC_STATE, 32'(q + 16'd19), "RecovSeqNum at the end");
  check(rcv_frames_seen - frames_before == 21, $sformatf(
        "m_rcv carried %0d frames of stream %0d, expected 21", rcv_frames_seen - frames_before, s));
endtask

// STALL_CYCLES written while m_a stalls, the write completing one edge before,
// at, or one edge after the edge at which the stall count reaches the old
// value of 40. A decision at the write's own edge may use either value.
localparam int EDGES_STALL_OLD = 40;
localparam int EDGES_STALL_HOLD = 60;

longint edges_stall_write_edge = -1;
longint edges_stall_reach_edge = -1;
int edges_stall_run;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    edges_stall_run = 0;
  end else begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
        {paddr[11:2], 2'b00} == FR_REG_STALL_CYCLES)
      edges_stall_write_edge = cycle + 1;
    if (m_a_tvalid === 1'b1 && m_a_tready !== 1'b1) edges_stall_run++;
    else edges_stall_run = 0;
    if (edges_stall_run == EDGES_STALL_OLD) edges_stall_reach_edge = cycle + 1;
  end
end

// Edges from a reg_write called at a falling edge to its completion
task automatic edges_stall_latency(output int latency);
  longint start;
  @(negedge clk);
  start = cycle;
  reg_write(FR_REG_STALL_CYCLES, EDGES_STALL_OLD);
  latency = int'(edges_stall_write_edge - start);
endtask

task automatic edges_stall_round(int unsigned value, int offset, int latency);
  frtb_outbound seen[$];
  frtb_expect wanted;
  bit [31:0] status;
  bit entered;
  longint reach;
  longint hold_edge;
  int frames_before = a_frames_seen;
  longint beats_before = a_beats_seen;
  longint start;
  bit [31:0] sent_before, skipped_before, sent_after, skipped_after;
  string what = $sformatf("STALL_CYCLES %0d written at the entry edge %s %0d", value,
                          offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);

  reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_A_SENT), sent_before);
  reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_A_SKIPPED), skipped_before);
  compare_out[1] = 0;
  seen_out[1].delete();
  send_gen(host_frame(0, 1600));
  while (a_beats_seen - beats_before < 20) @(negedge clk);

  // Stalls from the edge after next, so the count reaches 40 at hold + 41
  @(negedge clk);
  hold_edge = cycle;
  u_sink_a.hold_low = 1;
  reach = hold_edge + 1 + EDGES_STALL_OLD;
  wait_until(reach + offset - latency);
  reg_write(FR_REG_STALL_CYCLES, value);
  wait_until(reach + 2);
  check(edges_stall_reach_edge == reach && edges_stall_write_edge == reach + offset, $sformatf(
        "%s: count reached %0d at edge %0d and the write completed at edge %0d, planned %0d and %0d",
        what, EDGES_STALL_OLD, edges_stall_reach_edge, edges_stall_write_edge, reach, reach + offset));

  // The decision at the entry edge used 40 (+1) or the new value (-1)
  wait_until(reach + 20);
  reg_read(FR_REG_STATUS, status);
  entered = status[0];
  if (offset > 0) check(entered, $sformatf("%s: discard mode entered", what));
  if (offset < 0) check(!entered, $sformatf("%s: no discard mode", what));
  $display("%0d edges: %s, discard mode %s", cycle, what, entered ? "entered" : "not entered");
  if (entered && value == 0) begin
    wait_until(reach + EDGES_STALL_HOLD);
    reg_read(FR_REG_STATUS, status);
    check(status[0], $sformatf("%s: discard mode kept while m_a stalls", what));
  end
  wait_until(reach + EDGES_STALL_HOLD);
  u_sink_a.hold_low = 0;
  start = cycle;
  while (a_frames_seen == frames_before && cycle - start < 5_000) @(negedge clk);
  wait_cycles(50);
  reg_read(FR_REG_STATUS, status);
  check(!status[0], $sformatf("%s: discard mode left", what));

  // The frame on m_a: whole, or cut with the closing beat
  seen = seen_out[1];
  wanted = model.expect_a.size() != 0 ? model.expect_a[0] : null;
  check(seen.size() == 1 && wanted != null && a_frames_seen - frames_before == 1, $sformatf(
        "%s: one frame on m_a, %0d seen", what, seen.size()));
  if (seen.size() == 1 && wanted != null) begin
    frtb_outbound o = seen[0];
    int last = o.data.size() - 1;
    if (entered)
      check(
          last >= 20 && prefix_match(o, wanted, last) && o.keep[last] === 4'h1 &&
            o.data[last] === 32'd0 && o.user[last][15:0] === 16'h8000, $sformatf(
          "%s: %0d beats of the frame, then the closing beat with the abort bit", what, last));
    else check(frame_diff(1, o, wanted) == "", $sformatf("%s: frame whole: %s", what, frame_diff(
               1, o, wanted)));
  end
  reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_A_SENT), sent_after);
  reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_A_SKIPPED), skipped_after);
  check(sent_after - sent_before == (entered ? 0 : 1) &&
          skipped_after - skipped_before == (entered ? 1 : 0), $sformatf(
        "%s: SENT up by %0d and SKIPPED by %0d", what, sent_after - sent_before,
        skipped_after - skipped_before));

  // The model has no choice at the write edge, so this egress's outcome
  // replaces its own, checked above
  model.port_cnt[FR_CNT_A_SENT] = sent_after;
  model.port_cnt[FR_CNT_A_SKIPPED] = skipped_after;
  model.expect_a.delete();
  seen_out[1].delete();
  compare_out[1] = 1;
  reg_write(FR_REG_STALL_CYCLES, EDGES_STALL_OLD);
  wait_cycles(40);
endtask

task automatic edges_stall_write(int unsigned value);
  int latency;
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b01);
  wait_cycles(4);
  edges_stall_latency(latency);
  for (int offset = -1; offset <= 1; offset++) edges_stall_round(value, offset, latency);

  // Every egress frame is compared again
  send_gen(host_frame(0, 200));
  wait_idle();
endtask

task automatic run_edges(input string name, output bit found);
  found = 1;
  case (name)
    "gen_full": edges_gen_full();
    "short_unmatched": edges_short_unmatched();
    "gen_descriptors": edges_gen_descriptors();
    "hist_lowered": edges_hist_lowered(0);
    "hist_lowered_clear": edges_hist_lowered(1);
    "stall_write_larger": edges_stall_write(400);
    "stall_write_zero": edges_stall_write(0);
    default: found = 0;
  endcase
endtask
