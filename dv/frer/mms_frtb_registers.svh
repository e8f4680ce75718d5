// Register test of mms_frer
`define FRTB_REGISTERS

localparam int unsigned MAP_QUIET_TICK = 1_000_000;

// Longest access phase of a waiting access, in cycles with penable high,
// from pready high in cycle a + 96 at the latest
localparam int MAP_WAIT_BOUND = 97;

typedef enum int {
  MAP_NONE,
  MAP_RO,
  MAP_RW,
  MAP_WO
} map_access_e;

// Expected contents of every word below the recovery counter window, and of
// the recovery counters and state words
bit [31:0] map_shadow[256];
bit [31:0] map_counters[FR_STREAMS][8];
bit [1:0] map_rcv_epoch[FR_STREAMS];
bit [1:0] map_gen_epoch[FR_STREAMS];

// APB watch
bit map_watch;
int map_phase_cycles;
int map_last_cycles;
longint map_last_edge = -1;
int map_prdata_errors;
int map_pready_errors;
int map_wait_max;
longint map_gen_last_edge = -1;
longint map_a_last_edge = -1;

always @(posedge clk) begin
  if (rst_n === 1'b1 && psel === 1'b1 && penable === 1'b1) begin
    if (pready === 1'b1) begin
      map_last_cycles = map_phase_cycles + 1;
      if (map_phase_cycles > map_wait_max) map_wait_max = map_phase_cycles;
      map_last_edge = cycle + 1;
      map_phase_cycles = 0;
    end else map_phase_cycles++;
  end
  if (map_watch) begin
    if (!(psel === 1'b1 && pwrite === 1'b0) && prdata !== 32'd0) map_prdata_errors++;
    if (!(psel === 1'b1 && penable === 1'b1) && pready !== 1'b1) map_pready_errors++;
  end
  if (rst_n === 1'b1 && s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1 && s_gen_tlast === 1'b1)
    map_gen_last_edge = cycle + 1;
  if (rst_n === 1'b1 && s_a_tvalid === 1'b1 && s_a_tready === 1'b1 && s_a_tlast === 1'b1)
    map_a_last_edge = cycle + 1;
end

// Register map as the specification gives it. Addresses are written out
// here rather than taken from the regmap include, so that a wrong include
// shows up as a failure.
function automatic map_access_e map_access(bit [11:0] addr);
  bit [11:0] a = {addr[11:2], 2'b00};
  if (a >= 12'h400 && a < 12'h600) return MAP_RO;
  if (a >= 12'h600) return MAP_NONE;
  if (a >= 12'h300) return a[3:2] < 2 ? MAP_RW : MAP_RO;
  if (a >= 12'h100) return a[3:2] == 3 ? MAP_NONE : MAP_RO;
  if (a >= 12'h080) return a < 12'h0D0 ? MAP_RO : MAP_NONE;
  case (a)
    12'h000, 12'h014: return MAP_RO;
    12'h004, 12'h00C, 12'h010: return MAP_RW;
    12'h020, 12'h024, 12'h028, 12'h030, 12'h034, 12'h038: return MAP_RW;
    12'h008, 12'h018, 12'h02C, 12'h03C: return MAP_WO;
    default: return MAP_NONE;
  endcase
endfunction

function automatic bit [31:0] map_mask(bit [11:0] addr);
  bit [11:0] a = {addr[11:2], 2'b00};
  if (a >= 12'h300 && a < 12'h400) return a[3:2] == 0 ? 32'h0000_013F : 32'h0000_FFFF;
  case (a)
    12'h004: return 32'h0000_0037;
    12'h00C, 12'h010: return 32'h000F_FFFF;
    12'h020, 12'h030: return 32'h0000_FFFF;
    12'h024, 12'h034: return 32'hFFFF_FFFF;
    12'h028: return 32'h0000_1FFF;
    12'h038: return 32'h0003_1FFF;
    default: return 0;
  endcase
endfunction

function automatic bit map_refused(bit [11:0] addr, bit [31:0] data);
  bit [11:0] a = {addr[11:2], 2'b00};
  map_access_e kind = map_access(addr);
  if (kind == MAP_NONE || kind == MAP_RO) return 1;
  if (a == 12'h00C) return data[19:0] == 0;
  if (a == 12'h018) return data[8] == data[9];
  if (a >= 12'h300 && a < 12'h400 && a[3:2] == 0) return data[5:0] < 2 || data[5:0] > 32;
  return 0;
endfunction

function automatic bit map_waits(bit write, bit [11:0] addr, bit [31:0] data);
  bit [11:0] a = {addr[11:2], 2'b00};
  if (write) return a == 12'h018 && !map_refused(addr, data);
  return a >= 12'h400 && a < 12'h600;
endfunction

function automatic void map_reset();
  foreach (map_shadow[w]) map_shadow[w] = 0;
  map_shadow['h000>>2] = 32'h4D4D_4610;
  map_shadow['h004>>2] = 32'h0000_0017;
  map_shadow['h00C>>2] = 312_500;
  map_shadow['h010>>2] = 31_250;
  for (int s = 0; s < FR_STREAMS; s++) begin
    map_shadow[('h300>>2)+4*s] = 32'h0000_0020;
    map_shadow[('h304>>2)+4*s] = 2_000;
    foreach (map_counters[s][j]) map_counters[s][j] = 0;
    map_counters[s][7] = 32'h0001_0000;
    map_rcv_epoch[s]   = 0;
    map_gen_epoch[s]   = 0;
  end
endfunction

// Expected effect of an accepted write
function automatic void map_accept(bit [11:0] addr, bit [31:0] data);
  bit [11:0] a = {addr[11:2], 2'b00};
  int w = a >> 2;
  if (map_access(a) == MAP_RW) begin
    map_shadow[w] = data & map_mask(a);
    return;
  end
  case (a)
    12'h008:
    if (data[0]) begin
      for (int i = 0; i < FR_CNT_NUM; i++) map_shadow[('h080>>2)+i] = 0;
      for (int s = 0; s < FR_STREAMS; s++) map_shadow[('h30C>>2)+4*s] = 0;
    end
    12'h018: begin
      int s = data[3:0];
      if (data[8]) begin
        map_counters[s][6]++;
        map_counters[s][7][16] = 1;
      end else for (int j = 0; j < 7; j++) map_counters[s][j] = 0;
    end
    12'h02C, 12'h03C: begin
      bit gen = a == 12'h03C;
      int s = data[3:0];
      int table_word = ((gen ? 'h200 : 'h100) >> 2) + 4 * s;
      bit [31:0] vlan = map_shadow[gen?'h038>>2 : 'h028>>2];
      bit [1:0] epoch;
      if (gen) epoch = ++map_gen_epoch[s];
      else epoch = ++map_rcv_epoch[s];
      map_shadow[table_word] = 32'(data[8]) << 31 | 32'(epoch) << 24 |
          map_shadow[gen ? 'h030 >> 2 : 'h020 >> 2];
      map_shadow[table_word+1] = map_shadow[gen?'h034>>2 : 'h024>>2];
      map_shadow[table_word+2] = (vlan[12] ? vlan[11:0] : 0) | vlan & 32'h0003_1000;
      if (gen) begin
        map_shadow[('h308>>2)+4*s] = 0;
        map_shadow[('h30C>>2)+4*s] = 0;
      end else begin
        for (int j = 0; j < 7; j++) map_counters[s][j] = 0;
        map_counters[s][7] = 32'h0001_0000;
      end
    end
    default: ;
  endcase
endfunction

// Accesses
task automatic map_read(bit [11:0] addr, output bit [31:0] data);
  bit error;
  reg_read_status(addr, data, error);
  check(!error, $sformatf("read 0x%03x without pslverr", addr));
  if (map_waits(0, addr, 0))
    check(map_last_cycles <= MAP_WAIT_BOUND, $sformatf(
          "read 0x%03x took %0d access cycles, bound %0d", addr, map_last_cycles, MAP_WAIT_BOUND));
  else
    check(map_last_cycles == 1, $sformatf(
          "read 0x%03x took %0d access cycles, expected 1", addr, map_last_cycles));
endtask

task automatic map_expect(bit [11:0] addr, bit [31:0] want, string what);
  bit [31:0] value;
  map_read(addr, value);
  check(value === want, $sformatf(
        "%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, value, want));
endtask

task automatic map_write(bit [11:0] addr, bit [31:0] data, string what);
  bit error;
  bit want_error = map_refused(addr, data);
  reg_write_status(addr, data, error);
  check(error == want_error, $sformatf(
        "%s: write 0x%03x = 0x%08x, pslverr %0d, expected %0d", what, addr, data, error, want_error
        ));
  if (map_waits(1, addr, data))
    check(map_last_cycles <= MAP_WAIT_BOUND, $sformatf(
          "%s: write 0x%03x took %0d access cycles, bound %0d",
          what,
          addr,
          map_last_cycles,
          MAP_WAIT_BOUND
          ));
  else
    check(map_last_cycles == 1, $sformatf(
          "%s: write 0x%03x took %0d access cycles, expected 1", what, addr, map_last_cycles));
  if (!want_error) map_accept(addr, data);
endtask

// A write that must complete at edge target; the master samples its setup
// phase two edges after the call
task automatic map_write_at(bit [11:0] addr, bit [31:0] data, longint target, string what);
  check(cycle < target - 3, $sformatf("%s: write scheduled in the future", what));
  wait_until(target - 3);
  map_write(addr, data, what);
  check(map_last_edge == target, $sformatf(
        "%s: write completed at edge %0d, wanted %0d", what, map_last_edge, target));
endtask

task automatic map_sweep(string what);
  for (int w = 0; w < 256; w++) map_expect(12'(4 * w), map_shadow[w], what);
endtask

task automatic map_sweep_recovery(string what);
  for (int s = 0; s < FR_STREAMS; s++)
    for (int j = 0; j < 8; j++) map_expect(12'('h400 + 32 * s + 4 * j), map_counters[s][j], what);
endtask

task automatic map_install(bit gen, int index, bit [47:0] da, bit vlan, bit [11:0] vid,
                           bit [1:0] mask, bit valid, string what);
  bit [11:0] base = gen ? 12'h030 : 12'h020;
  map_write(base, {16'(rnd()), da[47:32]}, what);
  map_write(base + 4, da[31:0], what);
  map_write(base + 8, 32'(vid) | 32'(vlan) << 12 | 32'(mask) << 16, what);
  map_write(base + 12, 32'(index) | 32'(valid) << 8, what);
endtask

// Port counter index i, as a word of the shadow
function automatic int map_port(int i);
  return ('h080 >> 2) + i;
endfunction

// Make the model agree with the counts checked here, after a clear whose
// outcome the model does not decide
function automatic void map_model_counts();
  for (int i = 0; i < FR_CNT_NUM; i++) begin
    model.port_cnt[i]   = map_shadow[map_port(i)];
    model.port_slack[i] = 0;
  end
  for (int s = 0; s < FR_STREAMS; s++) model.gen_sent[s] = map_shadow[('h30C>>2)+4*s];
endfunction

function automatic frtb_frame map_unmatched(int length);
  return new_frame({8'h0E, 40'(rnd())}, 0, 0, 0, 0, length);
endfunction

// s_gen frame whose last beat is taken at edge close
task automatic map_gen_closing(frtb_frame f, longint close);
  f.not_before = close - f.beats() - 1;
  check(f.not_before >= cycle, "s_gen frame scheduled in the future");
  send_gen(f);
endtask

// Reset values and the access rules
task automatic map_access_rules();
  bit [11:0] rw[$];

  // reset values, paddr[1:0] ignored
  map_sweep("reset value");
  map_sweep_recovery("reset value");
  for (int a = 'h600; a < 'h1000; a += 4) map_expect(12'(a), 0, "unmapped read");
  for (int low = 1; low < 4; low++) map_expect(12'(low), 32'h4D4D_4610, "ID with paddr[1:0] set");

  // read-write fields
  rw = {12'h004, 12'h00C, 12'h010, 12'h020, 12'h024, 12'h028, 12'h030, 12'h034, 12'h038};
  for (int s = 0; s < FR_STREAMS; s++) begin
    rw.push_back(12'(12'h300 + 16 * s));
    rw.push_back(12'(12'h304 + 16 * s));
  end
  foreach (rw[i]) begin
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, rnd(), rnd()};
    foreach (patterns[k]) begin
      bit [31:0] data = patterns[k];
      if (rw[i] == 12'h00C && data[19:0] == 0) data[0] = 1;
      if (rw[i] >= 12'h300) if (rw[i][3:2] == 0) data[5:0] = 6'(rnd_range(2, 32));
      map_write(rw[i] | 12'(rnd_range(0, 3)), data, "read-write field");
      map_expect(rw[i] | 12'(rnd_range(0, 3)), data & map_mask(rw[i]), "read-write field");
    end
  end
  map_sweep("after read-write writes");

  // HIST_LEN at both ends of its range, reserved bits set
  map_write(12'h300, 32'hFFFF_FFC2, "HIST_LEN 2");
  map_expect(12'h300, 32'h0000_0102, "HIST_LEN 2");
  map_write(12'h3F0, 32'hFFFF_FFE0, "HIST_LEN 32");
  map_expect(12'h3F0, 32'h0000_0120, "HIST_LEN 32");

  // refused values change nothing
  foreach (rw[i])
    if (rw[i] >= 12'h300 && rw[i][3:2] == 0) begin
      int unsigned lengths[4] = '{0, 1, 33, 63};
      foreach (lengths[k])
      map_write(rw[i], (rnd() & 32'hFFFF_FFC0) | lengths[k], "refused HIST_LEN");
    end
  map_write(12'h00C, 32'h0000_0000, "refused TICK_CYCLES");
  map_write(12'h00C, 32'hFFF0_0000, "refused TICK_CYCLES");
  for (int s = 0; s < FR_STREAMS; s++) begin
    map_write(12'h018, (rnd() & 32'hFFFF_FCF0) | 32'h300 | s, "STREAM_CMD with RESET and CLEAR");
    map_write(12'h018, (rnd() & 32'hFFFF_FCF0) | s, "STREAM_CMD with neither");
  end

  // writes to read-only words and unmapped addresses
  for (int w = 0; w < 256; w++) begin
    map_access_e kind = map_access(12'(4 * w));
    if (kind == MAP_RO || kind == MAP_NONE) map_write(12'(4 * w), rnd(), "read-only or unmapped");
  end
  for (int a = 'h400; a < 'h600; a += 4) map_write(12'(a), rnd(), "recovery counter window");
  for (int i = 0; i < 64; i++) map_write(12'(rnd_range('h600, 'hFFF)), rnd(), "unmapped high");
  map_sweep("after refused writes");
  map_sweep_recovery("after refused writes");
  for (int a = 'h600; a < 'h1000; a += 4) map_expect(12'(a), 0, "unmapped read after writes");
endtask

// Table staging, install and read-back, epochs
task automatic map_tables();
  for (int gen = 0; gen < 2; gen++) begin
    int entry = gen ? 9 : 7;
    bit [11:0] table_base = 12'(gen ? 12'h200 + 16 * entry : 12'h100 + 16 * entry);
    for (int k = 0; k < 6; k++) begin
      bit [31:0] value;
      bit [47:0] da = {8'h02, 40'(rnd())};
      bit vlan = k % 3 != 1;
      bit valid = k != 2;
      bit [11:0] vid = 12'(rnd_range(1, 4095));
      map_install(gen, entry, da, vlan, vid, 2'(rnd()), valid, "install");

      // reserved bits of the install word are ignored
      if (k == 5) begin
        map_write(gen ? 12'h03C : 12'h02C, (rnd() & 32'hFFFF_FEF0) | 32'h100 | entry,
                  "install word with reserved bits");
      end
      map_read(table_base, value);
      check(value[25:24] == 2'(k + 1 + (k == 5)), $sformatf(
            "epoch %0d after %0d installs", value[25:24], k + 1 + (k == 5)));
      check(value[31] == (k == 5 ? 1 : valid), "VALID as installed");
      for (int i = 0; i < 3; i++)
      map_expect(table_base + 12'(4 * i), map_shadow[(table_base>>2)+i], "table read-back");
    end
  end
  map_sweep("after installs");
endtask

// Frames through both sides, then counters, recovery reads and commands
task automatic map_traffic();
  int last_seq;
  frtb_frame f;
  map_write(12'h00C, MAP_QUIET_TICK, "quiet tick");
  map_write(12'h004, 32'h0000_0017, "control");
  map_write(12'h010, 31_250, "stall cycles");
  for (int s = 0; s < FR_STREAMS; s++) begin
    map_write(12'(12'h300 + 16 * s), 32, "stream settings");
    map_write(12'(12'h304 + 16 * s), 2_000, "stream settings");
  end
  map_install(0, 0, rcv_da[0], rcv_vlan[0], rcv_vid[0], 0, 1, "receive entry 0");
  map_install(1, 0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11, 1, "generation entry 0");
  map_install(1, 1, gen_da[1], gen_vlan[1], gen_vid[1], 2'b01, 1, "generation entry 1");
  wait_cycles(4);

  // receive side
  for (int i = 0; i < 4; i++) begin
    f = talk_frame(0, rnd_range(64, 200));
    last_seq = f.seq;
    send_both(f);
  end
  for (int i = 0; i < 3; i++)
    send_a(new_frame(rcv_da[0], rcv_vlan[0], rcv_vid[0], 0, 0, rnd_range(64, 200)));
  for (int i = 0; i < 3; i++) send_b(map_unmatched(rnd_range(64, 200)));

  // send side, DEFAULT_PORTS is A only
  for (int i = 0; i < 3; i++) send_gen(host_frame(0, rnd_range(64, 200)));
  for (int i = 0; i < 2; i++) send_gen(host_frame(1, rnd_range(64, 200)));
  send_gen(host_frame(5, rnd_range(64, 200)));
  wait_idle();

  // a jump by four, a late frame inside the window and a rogue one
  send_a(new_frame(rcv_da[0], rcv_vlan[0], rcv_vid[0], 1, 16'(last_seq + 4), 100));
  send_a(new_frame(rcv_da[0], rcv_vlan[0], rcv_vid[0], 1, 16'(last_seq + 2), 100));
  send_a(new_frame(rcv_da[0], rcv_vlan[0], rcv_vid[0], 1, 16'(last_seq + 104), 100));
  wait_idle();

  map_shadow[map_port(FR_CNT_A_FRAMES)] = 10;
  map_shadow[map_port(FR_CNT_B_FRAMES)] = 7;
  map_shadow[map_port(FR_CNT_B_UNMATCHED)] = 3;
  map_shadow[map_port(FR_CNT_GEN_FRAMES)] = 6;
  map_shadow[map_port(FR_CNT_GEN_UNMATCHED)] = 1;
  map_shadow[map_port(FR_CNT_A_SENT)] = 6;
  map_shadow[map_port(FR_CNT_B_SENT)] = 3;
  map_shadow['h308>>2] = 3;
  map_shadow['h30C>>2] = 3;
  map_shadow['h318>>2] = 2;
  map_shadow['h31C>>2] = 2;
  map_counters[0][FR_RC_PASSED] = 6;
  map_counters[0][FR_RC_DISCARDED] = 4;
  map_counters[0][FR_RC_OUT_OF_ORDER] = 2;
  map_counters[0][FR_RC_ROGUE] = 1;
  map_counters[0][FR_RC_TAGLESS] = 3;

  // Three advances by one push out empty positions behind the first frame,
  // and the jump by four pushes out four more
  map_counters[0][FR_RC_LOST] = 7;
  map_counters[0][7] = 32'(16'(last_seq + 4));
  map_sweep("after frames");
  map_sweep_recovery("after frames");

  // stream commands
  map_write(12'h018, 32'h0000_0300, "STREAM_CMD with RESET and CLEAR");
  map_write(12'h018, 32'h0000_0000, "STREAM_CMD with neither");
  map_sweep_recovery("after refused stream commands");
  map_write(12'h018, (rnd() & 32'hFFFF_FCF0) | 32'h100, "RESET of stream 0");
  map_expect(12'h418, 1, "RESETS after a RESET");
  map_expect(12'h41C, 32'h0001_0000 | 16'(last_seq + 4), "state after a RESET keeps RecovSeqNum");
  map_write(12'h018, (rnd() & 32'hFFFF_FCF0) | 32'h200, "CLEAR of stream 0");
  map_write(12'h018, (rnd() & 32'hFFFF_FCF0) | 32'h105, "RESET of stream 5");
  map_sweep_recovery("after stream commands");

  // installs over used streams
  map_install(1, 0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11, 1, "generation entry 0 again");
  map_install(0, 5, {8'h02, 40'(rnd())}, 0, 0, 0, 0, "receive entry 5");
  map_sweep("after installs over used streams");
  map_sweep_recovery("after installs over used streams");

  // CNT_CLEAR
  map_write(12'h008, rnd() & 32'hFFFF_FFFE, "CMD without CNT_CLEAR");
  map_sweep("after CMD without CNT_CLEAR");
  map_write(12'h008, rnd() | 32'h1, "CNT_CLEAR");
  map_sweep("after CNT_CLEAR");
  map_sweep_recovery("after CNT_CLEAR");
endtask

// CNT_CLEAR against counter events at and near its edge. GEN_SENT counts at
// edge e + 4, two edges after the commit, where e takes the last s_gen beat. A port counter event can
// come up to 16 cycles after its frame closes, so only the ends are checked.
task automatic map_clear_meets();
  longint e;
  frtb_frame f;
  bit [31:0] value;

  // s_a frame, clear at its close and 17 edges later
  for (int late = 0; late < 2; late++) begin
    string what = late ? "CNT_CLEAR 17 edges after an s_a close" : "CNT_CLEAR at an s_a close";
    f = map_unmatched(64);
    e = cycle + 40;
    send_closing(0, f, e);
    map_write_at(12'h008, 1, e + (late ? 17 : 0), what);
    wait_idle();
    check(map_a_last_edge == e, $sformatf(
          "%s: frame closed at edge %0d, wanted %0d", what, map_a_last_edge, e));
    map_shadow[map_port(FR_CNT_A_FRAMES)] = late ? 0 : 1;
    map_shadow[map_port(FR_CNT_A_UNMATCHED)] = late ? 0 : 1;
    map_sweep(what);
    map_model_counts();
  end

  // unmatched s_gen frame, the same
  for (int late = 0; late < 2; late++) begin
    string what = late ? "CNT_CLEAR 17 edges after an s_gen close" : "CNT_CLEAR at an s_gen close";
    f = host_frame(5, 64);
    e = cycle + 40;
    map_gen_closing(f, e);
    map_write_at(12'h008, 1, e + (late ? 17 : 0), what);
    wait_idle();
    check(map_gen_last_edge == e, $sformatf(
          "%s: frame closed at edge %0d, wanted %0d", what, map_gen_last_edge, e));
    map_shadow[map_port(FR_CNT_GEN_FRAMES)] = late ? 0 : 1;
    map_shadow[map_port(FR_CNT_GEN_UNMATCHED)] = late ? 0 : 1;
    map_shadow[map_port(FR_CNT_A_SENT)] = 1;
    map_sweep(what);
    map_model_counts();
  end

  // matched s_gen frame, clear at edges e + 1 to e + 5, around its count at e + 4
  for (int offset = 1; offset <= 5; offset++) begin
    string what = $sformatf("CNT_CLEAR at edge e + %0d of a matched s_gen frame", offset);
    f = host_frame(0, 64);
    e = cycle + 40;
    map_gen_closing(f, e);
    map_write_at(12'h008, 1, e + offset, what);
    wait_idle();
    check(map_gen_last_edge == e, $sformatf(
          "%s: frame closed at edge %0d, wanted %0d", what, map_gen_last_edge, e));
    map_read(12'h30C, value);
    check(value == (offset <= 4 ? 1 : 0), $sformatf(
          "%s: GEN_SENT reads %0d, expected %0d", what, value, offset <= 4 ? 1 : 0));

    // follow the design from here, so that a fault fails once
    map_shadow['h30C>>2] = value;
    map_shadow['h308>>2]++;
    map_shadow[map_port(FR_CNT_A_SENT)] = 1;
    map_shadow[map_port(FR_CNT_B_SENT)] = 1;

    // GEN_FRAMES may count on either side of these clears
    map_read(12'(12'h080 + 4 * FR_CNT_GEN_FRAMES), value);
    check(value <= 1, $sformatf("%s: GEN_FRAMES %0d", what, value));
    $display("%s: %s, GEN_FRAMES %0d", run_name, what, value);
    map_shadow[map_port(FR_CNT_GEN_FRAMES)] = value <= 1 ? value : 0;
    map_sweep(what);
    map_model_counts();
  end
endtask

// Install of generation entry 0 at and after the commit of a frame of the old
// stream. The frame takes the old number and counts before the install resets
// GEN_SENT and GenSeqNum.
task automatic map_install_meets();
  longint e;
  frtb_frame f;
  bit [31:0] value;
  for (int offset = 2; offset <= 4; offset++) begin
    string what = $sformatf("install at edge e + %0d of a matched s_gen frame", offset);
    map_write(12'h030, 32'(gen_da[0][47:32]), what);
    map_write(12'h034, gen_da[0][31:0], what);
    map_write(12'h038, 32'(gen_vid[0]) | 32'(gen_vlan[0]) << 12 | 32'h3 << 16, what);
    f = host_frame(0, 64);
    e = cycle + 40;
    map_gen_closing(f, e);
    map_write_at(12'h03C, 32'h100, e + offset, what);
    wait_idle();
    check(map_gen_last_edge == e, $sformatf(
          "%s: frame closed at edge %0d, wanted %0d", what, map_gen_last_edge, e));
    map_read(12'h30C, value);
    check(value == 0, $sformatf("%s: GEN_SENT reads %0d, expected 0", what, value));
    map_shadow['h30C>>2] = value;
    map_expect(12'h308, 0, $sformatf("%s: GEN_SEQ", what));
    map_shadow[map_port(FR_CNT_GEN_FRAMES)]++;
    map_shadow[map_port(FR_CNT_A_SENT)]++;
    map_shadow[map_port(FR_CNT_B_SENT)]++;
    map_sweep(what);
    map_model_counts();
  end
endtask

// STATUS follows discard mode of m_b
task automatic map_status();
  map_write(12'h010, 40, "short STALL_CYCLES");
  u_sink_b.hold_low = 1;
  send_gen(host_frame(0, 200));
  while (!u_src_gen.idle()) @(negedge clk);
  wait_cycles(150);
  map_expect(12'h014, 32'h0000_0002, "STATUS with m_b stalled past STALL_CYCLES");
  map_write(12'h014, 32'h0000_0000, "STATUS write");
  u_sink_b.hold_low = 0;
  wait_idle();
  map_expect(12'h014, 32'h0000_0000, "STATUS after m_b is taken again");
  map_write(12'h010, 31_250, "stall cycles");
  map_shadow[map_port(FR_CNT_GEN_FRAMES)]++;
  map_shadow[map_port(FR_CNT_A_SENT)]++;
  map_shadow[map_port(FR_CNT_B_SKIPPED)]++;
  map_shadow['h308>>2]++;
  map_shadow['h30C>>2]++;
  map_sweep("after discard mode");
endtask

task automatic test_registers();
  map_reset();
  map_watch = 1;
  map_access_rules();
  map_tables();
  map_traffic();
  map_clear_meets();
  map_install_meets();
  map_status();
  map_sweep_recovery("at the end");
  map_watch = 0;

  // everything returns to its reset value
  check_counters();
  apply_reset(rnd_range(3, 10));
  map_reset();
  map_watch = 1;
  map_sweep("after a second reset");
  map_sweep_recovery("after a second reset");
  for (int a = 'h600; a < 'h1000; a += 4) map_expect(12'(a), 0, "unmapped read after reset");
  map_watch = 0;
  check(map_prdata_errors == 0, $sformatf(
        "prdata 0 outside reads (%0d cycles not)", map_prdata_errors));
  figure("register_wait_max_quiet", $sformatf("%0d", map_wait_max), "<= 96",
         map_wait_max <= MAP_WAIT_BOUND - 1);
  check(map_pready_errors == 0, $sformatf(
        "pready high outside waits (%0d cycles low)", map_pready_errors));
endtask

task automatic run_registers(input string name, output bit found);
  found = 1;
  case (name)
    "registers": test_registers();
    default: found = 0;
  endcase
endtask
