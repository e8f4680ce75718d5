// Two ports back to back, each transmitter driving the far receiver
`timescale 1ns / 1ps

module mms_txlb;
  import mms_tb_pkg::*;

  `include "mms_tx_regmap.vh"
  `include "mms_regmap.vh"

  localparam int VSTAT_SUCCEEDED = 3;
  localparam int RESUME_WORDS = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned edge_no;
  always #1.6 clk = ~clk;
  always @(posedge clk) edge_no <= edge_no + 1;

  // Line, time and pacing
  logic [31:0] txd_a, txd_b;
  logic [3:0] txc_a, txc_b;
  logic pace_ab = 1'b1;
  logic pace_ba = 1'b1;
  logic link_up = 1'b1;
  logic [63:0] ptp_time;

  int period = 1;
  int phase_ab;
  int phase_ba;
  int unsigned seed = 1;
  int frames_per_class = 40;
  longint unsigned watchdog_cycles = 3_000_000;
  longint unsigned ptp_start;
  string run_name = "tx-loopback";

  mms_txlb_port u_port_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .edge_no  (edge_no),
      .ptp_time (ptp_time),
      .link_up  (link_up),
      .tx_pace  (pace_ab),
      .rx_pace  (pace_ba),
      .xgmii_txd(txd_a),
      .xgmii_txc(txc_a),
      .xgmii_rxd(txd_b),
      .xgmii_rxc(txc_b)
  );

  mms_txlb_port u_port_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .edge_no  (edge_no),
      .ptp_time (ptp_time),
      .link_up  (link_up),
      .tx_pace  (pace_ba),
      .rx_pace  (pace_ab),
      .xgmii_txd(txd_b),
      .xgmii_txc(txc_b),
      .xgmii_rxd(txd_a),
      .xgmii_rxc(txc_a)
  );

  // One strobe per direction, each with its own phase; ptp_time runs at 3.2 ns a cycle
  always @(negedge clk) begin
    pace_ab  = ((edge_no + 1 + phase_ab) % period) == 0;
    pace_ba  = ((edge_no + 1 + phase_ba) % period) == 0;
    ptp_time = ptp_of((edge_no + 1) * 16 / 5 + ptp_start);
  end

  function automatic bit [63:0] ptp_of(longint unsigned ns);
    return {32'(ns / 1_000_000_000), 32'(ns % 1_000_000_000)};
  endfunction

  // Results
  int passed;
  int failed;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("%0d FAIL %s", edge_no, what);
    end
  endfunction

  // Frames sent, as the far client must receive them
  octets_t expected_exp_ab[$], expected_pre_ab[$];
  octets_t expected_exp_ba[$], expected_pre_ba[$];

  function automatic octets_t padded(octets_t data);
    octets_t result = data;
    while (result.size() < 60) result.push_back(8'h00);
    return result;
  endfunction

  function automatic int pre_length();
    int pick = rnd_range(0, 99);
    if (pick < 25) return rnd_range(1, 123);
    if (pick < 70) return rnd_range(124, 600);
    return rnd_range(601, 1500);
  endfunction

  function automatic int exp_length();
    return chance(70) ? rnd_range(1, 128) : rnd_range(129, 400);
  endfunction

  task automatic queue_traffic();
    for (int i = 0; i < frames_per_class; i++) begin
      octets_t data;
      data = random_octets(pre_length());
      u_port_a.u_pre_source.push(data, chance(80) ? 0 : rnd_range(1, 20) * period);
      expected_pre_ab.push_back(padded(data));
      data = random_octets(pre_length());
      u_port_b.u_pre_source.push(data, chance(80) ? 0 : rnd_range(1, 20) * period);
      expected_pre_ba.push_back(padded(data));
      data = random_octets(exp_length());
      u_port_a.u_exp_source.push(data, rnd_range(20, 500) * period);
      expected_exp_ab.push_back(padded(data));
      data = random_octets(exp_length());
      u_port_b.u_exp_source.push(data, rnd_range(20, 500) * period);
      expected_exp_ba.push_back(padded(data));
    end
  endtask

  function automatic void compare(string stream, octets_t expected[$], mms_frame seen[$]);
    int mismatches = 0;
    check(seen.size() == expected.size(), $sformatf(
          "%s: %0d frames received, %0d sent", stream, seen.size(), expected.size()));
    foreach (seen[i]) begin
      if (i >= expected.size()) break;
      if (seen[i].status != ST_GOOD || seen[i].data != expected[i]) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "%s frame %0d: status %s, %0d octets received, %0d expected%s",
              stream,
              i,
              hex_status(
                  seen[i].status
              ),
              seen[i].data.size(),
              expected[i].size(),
              seen[i].data == expected[i] ? "" : ", data differ"
          );
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d frames bad or out of order", stream, mismatches));
  endfunction

  // Register access on one port
  task automatic tx_read(bit port_b, bit [11:0] addr, output bit [31:0] data);
    bit error;
    if (port_b) u_port_b.u_tx_apb.access(0, addr, 0, data, error);
    else u_port_a.u_tx_apb.access(0, addr, 0, data, error);
    check(!error, $sformatf("port %s transmit read 0x%03x without pslverr", port_b ? "B" : "A", addr
          ));
  endtask

  task automatic rx_read(bit port_b, bit [11:0] addr, output bit [31:0] data);
    bit error;
    if (port_b) u_port_b.u_rx_apb.access(0, addr, 0, data, error);
    else u_port_a.u_rx_apb.access(0, addr, 0, data, error);
    check(!error, $sformatf("port %s receive read 0x%03x without pslverr", port_b ? "B" : "A", addr
          ));
  endtask

  task automatic rx_write(bit port_b, bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    if (port_b) u_port_b.u_rx_apb.access(1, addr, data, unused, error);
    else u_port_a.u_rx_apb.access(1, addr, data, unused, error);
    check(!error, $sformatf("port %s receive write 0x%03x without pslverr", port_b ? "B" : "A", addr
          ));
  endtask

  task automatic wait_succeeded(bit port_b);
    bit [31:0] status;
    int polls = 0;
    do begin
      repeat (50) @(posedge clk);
      tx_read(port_b, TX_REG_STATUS, status);
      polls++;
    end while (status[2:0] != 3'(VSTAT_SUCCEEDED) && polls < 400);
    $display("port %s: STATUS 0x%08x at edge %0d", port_b ? "B" : "A", status, edge_no);
    check(status[2:0] == 3'(VSTAT_SUCCEEDED), $sformatf(
          "port %s verify status %0d, succeeded expected", port_b ? "B" : "A", status[2:0]));
    check(status[TX_STATUS_P_ACTIVE], $sformatf("port %s P_ACTIVE set", port_b ? "B" : "A"));
  endtask

  // Counters of one direction: the near transmitter against the far receiver
  task automatic check_direction(bit from_b, int exp_frames, int pre_frames);
    bit [31:0] tx_count[TX_CNT_NUM];
    bit [31:0] rx_count[CNT_NUM];
    string name = from_b ? "B to A" : "A to B";
    for (int i = 0; i < TX_CNT_NUM; i++) tx_read(from_b, TX_REG_CNT_BASE + 12'(4 * i), tx_count[i]);
    for (int i = 0; i < CNT_NUM; i++) rx_read(!from_b, REG_CNT_BASE + 12'(4 * i), rx_count[i]);
    $display(
        "%s: %0d express, %0d whole and %0d preempted frames, %0d continuations, %0d verify, %0d respond sent",
        name, tx_count[TX_CNT_EXP_FRAMES], tx_count[TX_CNT_PRE_WHOLE],
        tx_count[TX_CNT_PRE_PREEMPTED], tx_count[TX_CNT_FRAG], tx_count[TX_CNT_VERIFY],
        tx_count[TX_CNT_RESPOND]);
    check(tx_count[TX_CNT_EXP_FRAMES] == exp_frames, $sformatf("%s: EXP_FRAMES", name));
    check(tx_count[TX_CNT_PRE_WHOLE] + tx_count[TX_CNT_PRE_PREEMPTED] == pre_frames, $sformatf(
          "%s: PRE_WHOLE + PRE_PREEMPTED", name));
    check(tx_count[TX_CNT_PRE_PREEMPTED] > 0, $sformatf("%s: no frame was preempted", name));
    check(tx_count[TX_CNT_FRAG] >= tx_count[TX_CNT_PRE_PREEMPTED], $sformatf(
          "%s: FRAG below PRE_PREEMPTED", name));
    check(tx_count[TX_CNT_VERIFY] >= 1, $sformatf("%s: VERIFY", name));
    check(tx_count[TX_CNT_RESPOND] >= 1, $sformatf("%s: RESPOND", name));
    for (int i = TX_CNT_EXP_UNDERRUN; i <= TX_CNT_PRE_ABANDONED; i++)
      check(tx_count[i] == 0, $sformatf("%s: transmit counter %0d is %0d", name, i, tx_count[i]));
    check(rx_count[CNT_EXP_GOOD] == exp_frames, $sformatf("%s: receive EXP_GOOD", name));
    check(rx_count[CNT_PRE_GOOD] == pre_frames, $sformatf("%s: receive PRE_GOOD", name));
    check(rx_count[CNT_FRAG_RX] == tx_count[TX_CNT_FRAG], $sformatf(
          "%s: receive FRAG_RX %0d, transmit FRAG %0d",
          name,
          rx_count[CNT_FRAG_RX],
          tx_count[TX_CNT_FRAG]
          ));
    check(rx_count[CNT_ASM_OK] == tx_count[TX_CNT_PRE_PREEMPTED], $sformatf(
          "%s: receive ASM_OK", name));
    check(rx_count[CNT_VERIFY_GOOD] == tx_count[TX_CNT_VERIFY], $sformatf(
          "%s: receive VERIFY_GOOD", name));
    check(rx_count[CNT_RESPOND_GOOD] == tx_count[TX_CNT_RESPOND], $sformatf(
          "%s: receive RESPOND_GOOD", name));
    foreach (rx_count[i])
      if (!(i inside {CNT_EXP_GOOD, CNT_PRE_GOOD, CNT_ASM_OK, CNT_FRAG_RX, CNT_VERIFY_GOOD,
                      CNT_RESPOND_GOOD}))
        check(rx_count[i] == 0, $sformatf("%s: receive counter %0d is %0d", name, i, rx_count[i]));
  endtask

  function automatic bit all_received();
    return u_port_a.u_exp_source.done() && u_port_a.u_pre_source.done()
        && u_port_b.u_exp_source.done() && u_port_b.u_pre_source.done()
        && u_port_b.u_exp_sink.frames.size() >= expected_exp_ab.size()
        && u_port_b.u_pre_sink.frames.size() >= expected_pre_ab.size()
        && u_port_a.u_exp_sink.frames.size() >= expected_exp_ba.size()
        && u_port_a.u_pre_sink.frames.size() >= expected_pre_ba.size();
  endfunction

  // Until every frame is in, or nothing arrives for a while
  task automatic wait_received();
    int received = 0;
    longint unsigned progress_edge = edge_no;
    while (!all_received() && edge_no - progress_edge < 64'(20_000 * period)) begin
      int now_received = u_port_a.u_exp_sink.frames.size() + u_port_a.u_pre_sink.frames.size()
          + u_port_b.u_exp_sink.frames.size() + u_port_b.u_pre_sink.frames.size();
      if (now_received != received) progress_edge = edge_no;
      received = now_received;
      @(posedge clk);
    end
  endtask

  task automatic close_test();
    check(
        u_port_a.u_exp_sink.violations + u_port_a.u_pre_sink.violations
          + u_port_b.u_exp_sink.violations + u_port_b.u_pre_sink.violations == 0,
        "AXI4-Stream rules at the receive clients");
    check(
        u_port_a.u_tx_apb.unknown_reads + u_port_a.u_rx_apb.unknown_reads
          + u_port_b.u_tx_apb.unknown_reads + u_port_b.u_rx_apb.unknown_reads == 0,
        "APB read data known");
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $error("%s failed", run_name);
    $finish;
  endtask

  // Cycle watchdog
  always @(posedge clk)
    if (edge_no > watchdog_cycles) begin
      check(0, $sformatf("watchdog fired after %0d cycles", edge_no));
      close_test();
    end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("frames=%d", frames_per_class));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("name=%s", run_name));
    rng_seed(seed);
    phase_ab = rnd_range(0, period - 1);
    phase_ba = rnd_range(0, period - 1);
    ptp_start = longint'(rnd()) * 1_000_000_000 + rnd_range(0, 999_999_999);
    u_port_a.u_exp_sink.name = "port A express sink";
    u_port_a.u_pre_sink.name = "port A preemptable sink";
    u_port_b.u_exp_sink.name = "port B express sink";
    u_port_b.u_pre_sink.name = "port B preemptable sink";

    #0.5 rst_n = 1'b0;
    repeat (rnd_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // The last preemptable frame of each direction is released by the resume timeout
    fork
      rx_write(0, REG_RESUME_TIMEOUT, RESUME_WORDS);
      rx_write(1, REG_RESUME_TIMEOUT, RESUME_WORDS);
    join

    fork
      wait_succeeded(0);
      wait_succeeded(1);
    join

    queue_traffic();
    wait_received();
    check(all_received(), "every frame sent and received before the line went quiet");
    repeat (2 * RESUME_WORDS * period + 200) @(posedge clk);

    compare("A to B express", expected_exp_ab, u_port_b.u_exp_sink.frames);
    compare("A to B preemptable", expected_pre_ab, u_port_b.u_pre_sink.frames);
    compare("B to A express", expected_exp_ba, u_port_a.u_exp_sink.frames);
    compare("B to A preemptable", expected_pre_ba, u_port_a.u_pre_sink.frames);
    fork
      check_direction(0, expected_exp_ab.size(), expected_pre_ab.size());
      check_direction(1, expected_exp_ba.size(), expected_pre_ba.size());
    join
    fork
      wait_succeeded(0);
      wait_succeeded(1);
    join
    close_test();
  end

endmodule
