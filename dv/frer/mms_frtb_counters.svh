// Counter clears and counter reads under traffic
`define FRTB_COUNTERS

// Closes on s_a, s_b and s_gen and last beats on m_a and m_b, by edge
longint counters_closes[$];
bit counters_watch;
bit counters_feeding;
int counters_clears;
int counters_clears_near;
int counters_reads;

task automatic counters_monitor();
  forever begin
    @(posedge clk);
    if (counters_watch && rst_n === 1'b1) begin
      if (s_a_tvalid === 1'b1 && s_a_tready === 1'b1 && s_a_tlast === 1'b1)
        counters_closes.push_back(cycle + 1);
      if (s_b_tvalid === 1'b1 && s_b_tready === 1'b1 && s_b_tlast === 1'b1)
        counters_closes.push_back(cycle + 1);
      if (s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1 && s_gen_tlast === 1'b1)
        counters_closes.push_back(cycle + 1);
      if (m_a_tvalid === 1'b1 && m_a_tready === 1'b1 && m_a_tlast === 1'b1)
        counters_closes.push_back(cycle + 1);
      if (m_b_tvalid === 1'b1 && m_b_tready === 1'b1 && m_b_tlast === 1'b1)
        counters_closes.push_back(cycle + 1);
      while (counters_closes.size() != 0 && counters_closes[0] < cycle - 100)
      void'(counters_closes.pop_front());
    end
  end
endtask

// Edge at which the frame now on an input will close, or -1. Called after a
// falling edge, with the beat on the port taken at the next edge. The
// sources leave no gaps inside frames in this test, and s_a and s_b are
// always ready, so only s_gen can come late.
function automatic longint counters_close_of(int port, output int stream);
  stream = -1;
  case (port)
    0:
    if (s_a_tvalid === 1'b1 && u_src_a.current != null)
      return cycle + u_src_a.current.beats() - u_src_a.beat;
    1:
    if (s_b_tvalid === 1'b1 && u_src_b.current != null)
      return cycle + u_src_b.current.beats() - u_src_b.beat;
    default:
    if (s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1 && u_src_gen.current != null) begin
      stream = u_src_gen.current.stream;
      return cycle + u_src_gen.current.beats() - u_src_gen.beat;
    end
  endcase
  return -1;
endfunction

// One access completing at edge target, which must be at least 4 edges ahead
task automatic counters_access_at(bit write, bit [11:0] addr, longint target);
  wait_until(target - 3);
  if (write) begin
    reg_write(addr, 32'h1);
    counters_clears++;
    foreach (counters_closes[i])
    if (counters_closes[i] <= cycle && counters_closes[i] >= cycle - 16) begin
      counters_clears_near++;
      break;
    end
  end else begin
    reg_check(addr);
    counters_reads++;
  end
endtask

// A clear or a read aimed at an edge near the close of the frame now on
// one of the inputs. A read takes a counter of that input, or GEN_SEQ or
// GEN_SENT of the s_gen frame's stream around its commit.
task automatic counters_aimed(bit write);
  int port = rnd_range(0, 2);
  int stream;
  longint close, target;
  bit [11:0] addr;
  @(negedge clk);
  close = counters_close_of(port, stream);
  if (close < 0) begin
    wait_cycles(rnd_range(1, 8));
    return;
  end
  target = close + rnd_range(-4, 18);
  case (port)
    0: addr = FR_REG_CNT_BASE + 12'(4 * rnd_range(FR_CNT_A_FRAMES, FR_CNT_A_UNMATCHED));
    1: addr = FR_REG_CNT_BASE + 12'(4 * rnd_range(FR_CNT_B_FRAMES, FR_CNT_B_UNMATCHED));
    default:
    if (stream >= 0 && chance(70)) begin
      addr   = FR_REG_STREAM + 12'(16 * stream + (chance(50) ? 8 : 12));
      target = close + rnd_range(0, 7);
    end else addr = FR_REG_CNT_BASE + 12'(4 * rnd_range(FR_CNT_GEN_FRAMES, FR_CNT_B_SKIPPED));
  endcase
  if (target < cycle + 4) target = cycle + 4;
  counters_access_at(write, write ? FR_REG_CMD : addr, target);
endtask

// Traffic on both sides until the given number of receive frames is offered
task automatic counters_feed(int frames, int gap_max);
  for (int i = 0; i < frames; i++) begin
    random_receive(FR_STREAMS);
    if (chance(60)) random_send(FR_STREAMS);
    wait_cycles(rnd_range(gap_max / 20, gap_max));
    while (u_src_a.pending.size() > 8 || u_src_b.pending.size() > 8 || u_src_gen.pending.size() > 8)
    wait_cycles(20);
  end
  counters_feeding = 0;
endtask

// CNT_CLEAR at random edges under traffic on every port, many of them within
// 16 cycles of a close or a last beat, and reads of the port counters,
// GEN_SEQ and GEN_SENT aimed at the same edges. Every read is checked
// against the counts that the model gives for the edge at which it is
// sampled, and once the traffic has drained every counter is read again.
// With +discard the line ports stall past STALL_CYCLES now and then.
task automatic counters_clear_test();
  int frames = 500;
  int gap_max = 120;
  bit discard = $test$plusargs("discard");
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("gap_max=%d", gap_max));
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(FR_STREAMS);
  for (int s = 0; s < FR_STREAMS; s++) begin
    gen_mask_of[s] = 2'(rnd_range(0, 3));
    install_gen(s, gen_da[s], gen_vlan[s], gen_vid[s], gen_mask_of[s]);
  end
  random_settings(FR_STREAMS);
  set_ctrl(1, 1, chance(70), 2'(rnd_range(1, 3)));
  random_paths();
  u_sink_rcv.ready_percent = rnd_range(70, 100);
  u_sink_a.ready_percent   = rnd_range(50, 100);
  u_sink_b.ready_percent   = rnd_range(50, 100);
  if (discard) begin
    reg_write(FR_REG_STALL_CYCLES, rnd_range(40, 200));
    u_sink_a.stall_percent = 10;
    u_sink_a.stall_max = 600;
    u_sink_b.stall_percent = 10;
    u_sink_b.stall_max = 600;
  end
  u_src_gen.gap_percent = 30;
  u_src_gen.gap_max = 20;

  fork
    counters_monitor();
  join_none
  counters_watch   = 1;
  counters_feeding = 1;
  fork
    counters_feed(frames, gap_max);
  join_none
  while (counters_feeding) begin
    int pick = rnd_range(0, 99);
    if (pick < 35) counters_aimed(1);
    else if (pick < 75) counters_aimed(0);
    else if (pick < 85) begin
      @(negedge clk);
      counters_access_at(1, FR_REG_CMD, cycle + rnd_range(4, 60));
    end else if (pick < 95) begin
      @(negedge clk);
      counters_access_at(0, FR_REG_CNT_BASE + 12'(4 * rnd_range(0, FR_CNT_NUM - 1)),
                         cycle + rnd_range(4, 60));
    end else read_under_traffic(FR_STREAMS);
  end
  wait_idle();
  counters_watch = 0;
  check(counters_clears_near > 0, $sformatf(
        "%0d of %0d clears fell within 16 cycles after a close or a last beat",
        counters_clears_near,
        counters_clears
        ));
  if (discard)
    check(skipped_seen[1] + skipped_seen[2] > 0, $sformatf(
          "discard mode skipped %0d frames on m_a and %0d on m_b", skipped_seen[1], skipped_seen[2]
          ));
  $display(
      "%s: %0d clears, %0d of them within 16 cycles after a close or a last beat; %0d aimed reads checked; %0d and %0d frames skipped on m_a and m_b",
      run_name, counters_clears, counters_clears_near, counters_reads, skipped_seen[1],
      skipped_seen[2]);
endtask

// GEN_SEQ and GEN_SENT read at every edge around a lone matched s_gen frame.
// GenSeqNum steps at edge e + 3, one edge after the commit, and GEN_SENT
// counts at edge e + 4, where edge e takes the last beat. A read shows the
// state after the edge before the one that completes it, so the first reads
// that show the step and the count complete at e + 4 and e + 5. Each read is
// also checked by the model.
task automatic counters_gen_read_edges();
  int first_seq = -1;
  int first_sent = -1;
  reg_write(FR_REG_TICK_CYCLES, QUIET_TICK);
  install_streams(1);
  for (int sent = 0; sent < 2; sent++)
    for (int offset = 0; offset <= 8; offset++) begin
      bit [11:0] addr = FR_REG_STREAM + 12'(sent ? 12 : 8);
      bit [31:0] previous, value;
      string want;
      frtb_frame f = host_frame(0, 64);
      longint e;
      reg_read(addr, previous);
      e = cycle + 40;
      f.not_before = e - f.beats() - 1;
      send_gen(f);
      wait_until(e + offset - 3);
      reg_read(addr, value);
      check(cycle == e + offset, $sformatf(
            "read of 0x%03x completed at edge e + %0d, planned e + %0d", addr, cycle - e, offset));
      check(read_allowed(addr, cycle, value, want), $sformatf(
            "read 0x%03x = 0x%08x at edge e + %0d, model %s", addr, value, offset, want));
      if (sent && first_sent < 0 && value != previous) first_sent = offset;
      if (!sent && first_seq < 0 && value != previous) first_seq = offset;
      wait_idle();
    end
  $display(
      "%s: the first read that shows the step of GEN_SEQ completes at edge e + %0d, of GEN_SENT at e + %0d",
      run_name, first_seq, first_sent);
  check(first_seq == 4 && first_sent == 5, $sformatf(
        "first reads showing GEN_SEQ's step and GEN_SENT's count complete at e + %0d and e + %0d, expected e + 4 and e + 5",
        first_seq, first_sent));
endtask

task automatic run_counters(input string name, output bit found);
  found = 1;
  case (name)
    "counter_clear": counters_clear_test();
    "gen_read_edges": counters_gen_read_edges();
    default: found = 0;
  endcase
endtask
