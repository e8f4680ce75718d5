// Register access, stream set-up, host traffic and the closing checks shared by the loopback and the system test

`include "mms_frer_defs.vh"
`include "mms_frer_regmap.vh"

int unsigned seed = 1;
int host_frames = 200;
int long_percent = 5;
int unmatched_percent = 10;
int min_length = 18;
int unmatched_min_length = 1;
int max_length = 300;
int host_gap_max = 20;
int host_stream_count = 4;
longint unsigned watchdog_cycles = 2_000_000;
string run_name = "frer-loopback";
mms_frlb_pkg::frlb_board board;

function automatic void check(bit condition, string what);
  mms_frlb_pkg::check(condition, what);
endfunction

// Register access on either block
task automatic apb_access(bit far, bit write, bit [11:0] addr, bit [31:0] wdata,
                          output bit [31:0] rdata, output bit error);
  if (far) u_far_apb.access(write, addr, wdata, rdata, error);
  else u_near_apb.access(write, addr, wdata, rdata, error);
endtask

task automatic reg_write(bit far, bit [11:0] addr, bit [31:0] data);
  bit [31:0] unused;
  bit error;
  apb_access(far, 1, addr, data, unused, error);
  check(!error, $sformatf(
        "%s write 0x%03x = 0x%08x without pslverr", far ? "far" : "near", addr, data));
endtask

task automatic reg_read(bit far, bit [11:0] addr, output bit [31:0] data);
  bit error;
  apb_access(far, 0, addr, 0, data, error);
  check(!error, $sformatf("%s read 0x%03x without pslverr", far ? "far" : "near", addr));
endtask

task automatic expect_reg(bit far, bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] value;
  reg_read(far, addr, value);
  check(value == expected, $sformatf(
        "%s %s: 0x%08x (%0d), 0x%08x (%0d) expected",
        far ? "far" : "near",
        what,
        value,
        value,
        expected,
        expected
        ));
endtask

// Distinct stream keys, a third of them with a VLAN tag, every stream sent on both paths
function automatic void draw_streams(int count);
  mms_frlb_pkg::stream_count = count;
  for (int i = 0; i < count; i++) begin
    bit [47:0] da;
    bit unique_key;
    do begin
      da = {8'h02, 8'(i), 32'(mms_tb_pkg::rnd())};
      unique_key = 1;
      for (int j = 0; j < i; j++) if (mms_frlb_pkg::stream_da[j] == da) unique_key = 0;
    end while (!unique_key);
    mms_frlb_pkg::stream_da[i] = da;
    mms_frlb_pkg::stream_vlan[i] = (i % 3) == 1;
    mms_frlb_pkg::stream_vid[i] = mms_frlb_pkg::stream_vlan[i] ? 12'(mms_tb_pkg::rnd()) : 12'd0;
    mms_frlb_pkg::stream_mask[i] = 2'b11;
    mms_frlb_pkg::hist_len[i] = 32;
  end
endfunction

// Generation table of the near block, recovery table and settings of the far one
task automatic install_streams();
  for (int i = 0; i < mms_frlb_pkg::stream_count; i++) begin
    bit [47:0] da = mms_frlb_pkg::stream_da[i];
    bit [31:0] vlan = 0;
    vlan[FR_VLAN_VID_LSB+:12] = mms_frlb_pkg::stream_vid[i];
    vlan[FR_VLAN_PRESENT] = mms_frlb_pkg::stream_vlan[i];
    vlan[FR_VLAN_MASK_LSB+:2] = mms_frlb_pkg::stream_mask[i];
    reg_write(0, FR_REG_GEN_DA_HI, {16'd0, da[47:32]});
    reg_write(0, FR_REG_GEN_DA_LO, da[31:0]);
    reg_write(0, FR_REG_GEN_VLAN, vlan);
    reg_write(0, FR_REG_GEN_INSTALL, 32'(i) | (32'd1 << FR_INSTALL_VALID));
    vlan[FR_VLAN_MASK_LSB+:2] = 2'b00;
    reg_write(1, FR_REG_RCV_DA_HI, {16'd0, da[47:32]});
    reg_write(1, FR_REG_RCV_DA_LO, da[31:0]);
    reg_write(1, FR_REG_RCV_VLAN, vlan);
    reg_write(1, FR_REG_RCV_INSTALL, 32'(i) | (32'd1 << FR_INSTALL_VALID));
    reg_write(1, FR_REG_STREAM + 12'(16 * i), 32'(mms_frlb_pkg::hist_len[i]) << FR_RCFG_HIST_LSB);
    board.set_history(i, mms_frlb_pkg::hist_len[i]);
  end
endtask

function automatic int host_length(bit matched);
  int pick = mms_tb_pkg::rnd_range(0, 99);
  int low = matched ? min_length : unmatched_min_length;
  if (matched && pick < long_percent) return 1994;
  if (!matched && pick < long_percent) return 2000;
  if (pick < 70) return mms_tb_pkg::rnd_range(low, max_length);
  return mms_tb_pkg::rnd_range(low, 1994);
endfunction

// Host frames queued on s_gen, each recorded by the scoreboard
task automatic queue_host_traffic(int count);
  for (int i = 0; i < count; i++) begin
    mms_tb_pkg::octets_t data;
    if (mms_tb_pkg::chance(unmatched_percent)) data = mms_frlb_pkg::unmatched_frame(host_length(0));
    else
      data = mms_frlb_pkg::stream_frame(
          mms_tb_pkg::rnd_range(0, mms_frlb_pkg::stream_count - 1), host_length(1)
      );
    void'(board.host_frame(data));
    u_host.push(data, mms_tb_pkg::rnd_range(0, host_gap_max));
  end
endtask

// Counters of both blocks against the scoreboard
task automatic check_counters();
  int stream_frames [FR_STREAMS];
  int unmatched = 0;
  foreach (board.host_stream[i])
    if (board.host_stream[i] >= 0) stream_frames[board.host_stream[i]]++;
    else unmatched++;

  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_GEN_FRAMES, board.host_data.size(), "GEN_FRAMES");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_GEN_ABORT, 0, "GEN_ABORT");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_GEN_LEN_ERR, 0, "GEN_LEN_ERR");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_GEN_UNMATCHED, unmatched, "GEN_UNMATCHED");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_A_SENT, board.egress_seen[0], "A_SENT");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_B_SENT, board.egress_seen[1], "B_SENT");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_A_SKIPPED, 0, "A_SKIPPED");
  expect_reg(0, FR_REG_CNT_BASE + 4 * FR_CNT_B_SKIPPED, 0, "B_SKIPPED");
  for (int i = 0; i < mms_frlb_pkg::stream_count; i++) begin
    expect_reg(0, FR_REG_STREAM + 12'(16 * i + 8), stream_frames[i] % 65536, $sformatf(
               "GEN_SEQ of stream %0d", i));
    expect_reg(0, FR_REG_STREAM + 12'(16 * i + 12), stream_frames[i], $sformatf(
               "GEN_SENT of stream %0d", i));
  end

  for (int port = 0; port < 2; port++) begin
    int base = port ? FR_CNT_B_FRAMES : FR_CNT_A_FRAMES;
    string p = port ? "B" : "A";
    expect_reg(1, FR_REG_CNT_BASE + 12'(4 * base), board.far_frames[port], {p, "_FRAMES"});
    expect_reg(1, FR_REG_CNT_BASE + 12'(4 * (base + 1)), board.far_bad[port], {p, "_BAD"});
    expect_reg(1, FR_REG_CNT_BASE + 12'(4 * (base + 2)), 0, {p, "_NO_ROOM"});
    expect_reg(1, FR_REG_CNT_BASE + 12'(4 * (base + 3)), 0, {p, "_OVERSIZE"});
    expect_reg(1, FR_REG_CNT_BASE + 12'(4 * (base + 4)), 0, {p, "_ENC_ERR"});
    expect_reg(1, FR_REG_CNT_BASE + 12'(4 * (base + 5)), board.far_unmatched[port], {p, "_UNMATCHED"
               });
  end
  for (int i = 0; i < mms_frlb_pkg::stream_count; i++)
    for (int c = 0; c < FR_RC_NUM; c++)
      expect_reg(1, FR_REG_RCVY_CNT + 12'(32 * i + 4 * c), board.recovery[i].counter[c], $sformatf(
                 "recovery counter %0d of stream %0d", c, i));
endtask

task automatic close_test();
  mms_frlb_pkg::now_edge = edge_no;
  $display("%s: %0d checks passed, %0d failed", run_name, mms_frlb_pkg::passed_checks,
           mms_frlb_pkg::failed_checks);
  if (mms_frlb_pkg::failed_checks != 0) $error("%s failed", run_name);
  $finish;
endtask

// Cycle watchdog
always @(posedge clk)
  if (edge_no > watchdog_cycles) begin
    check(0, $sformatf("watchdog fired after %0d cycles", edge_no));
    close_test();
  end

// Until every host frame has left m_rcv, or nothing arrives for a while
task automatic wait_delivered(int quiet_cycles);
  int seen = -1;
  longint unsigned progress_edge = edge_no;
  while (!(u_host.done() && board.all_received() && board.rcv_expected.size() == 0)
         && edge_no - progress_edge < 64'(quiet_cycles)) begin
    if (board.frames_received != seen) progress_edge = edge_no;
    seen = board.frames_received;
    @(posedge clk);
  end
  repeat (200) @(posedge clk);
endtask

function automatic void common_plusargs();
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("frames=%d", host_frames));
  void'($value$plusargs("long=%d", long_percent));
  void'($value$plusargs("unmatched=%d", unmatched_percent));
  void'($value$plusargs("min_length=%d", min_length));
  void'($value$plusargs("max_length=%d", max_length));
  void'($value$plusargs("unmatched_min=%d", unmatched_min_length));
  void'($value$plusargs("host_gap=%d", host_gap_max));
  void'($value$plusargs("streams=%d", host_stream_count));
  void'($value$plusargs("watchdog=%d", watchdog_cycles));
  void'($value$plusargs("name=%s", run_name));
  void'($value$plusargs("loss=%d", mms_frlb_pkg::loss_percent));
  void'($value$plusargs("bad=%d", mms_frlb_pkg::bad_percent));
  void'($value$plusargs("double=%d", mms_frlb_pkg::double_percent));
  void'($value$plusargs("victim=%d", mms_frlb_pkg::fixed_victim));
  board.verbose = $test$plusargs("verbose");
  void'($value$plusargs("fail_limit=%d", mms_frlb_pkg::fail_display_limit));
  mms_tb_pkg::rng_seed(seed);
endfunction
