// Top-level testbench of mms_rx; the test is chosen with +test=NAME
`timescale 1ns / 1ps

module mms_tb;
  import mms_tb_pkg::*;

  // Clock, reset and line time
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned edge_no;
  always #1.6 clk = ~clk;
  always @(posedge clk) edge_no <= edge_no + 1;

  // DUT ports
  logic [31:0] xgmii_rxd;
  logic [3:0] xgmii_rxc;
  logic xgmii_rx_dv;
  logic [63:0] ptp_time;
  logic m_exp_tvalid, m_exp_tready, m_exp_tlast;
  logic [31:0] m_exp_tdata;
  logic [3:0] m_exp_tkeep;
  logic [71:0] m_exp_tuser;
  logic m_pre_tvalid, m_pre_tready, m_pre_tlast;
  logic [31:0] m_pre_tdata;
  logic [3:0] m_pre_tkeep;
  logic [71:0] m_pre_tuser;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic pready, pslverr;
  logic vr_verify_rcvd, vr_respond_rcvd;

  mms_rx u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .xgmii_rxd      (xgmii_rxd),
      .xgmii_rxc      (xgmii_rxc),
      .xgmii_rx_dv    (xgmii_rx_dv),
      .ptp_time       (ptp_time),
      .m_exp_tvalid   (m_exp_tvalid),
      .m_exp_tready   (m_exp_tready),
      .m_exp_tdata    (m_exp_tdata),
      .m_exp_tkeep    (m_exp_tkeep),
      .m_exp_tlast    (m_exp_tlast),
      .m_exp_tuser    (m_exp_tuser),
      .m_pre_tvalid   (m_pre_tvalid),
      .m_pre_tready   (m_pre_tready),
      .m_pre_tdata    (m_pre_tdata),
      .m_pre_tkeep    (m_pre_tkeep),
      .m_pre_tlast    (m_pre_tlast),
      .m_pre_tuser    (m_pre_tuser),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .vr_verify_rcvd (vr_verify_rcvd),
      .vr_respond_rcvd(vr_respond_rcvd)
  );

  mms_tb_checker u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .xgmii_rxd      (xgmii_rxd),
      .xgmii_rxc      (xgmii_rxc),
      .xgmii_rx_dv    (xgmii_rx_dv),
      .ptp_time       (ptp_time),
      .m_exp_tvalid   (m_exp_tvalid),
      .m_exp_tready   (m_exp_tready),
      .m_exp_tdata    (m_exp_tdata),
      .m_exp_tkeep    (m_exp_tkeep),
      .m_exp_tlast    (m_exp_tlast),
      .m_exp_tuser    (m_exp_tuser),
      .m_pre_tvalid   (m_pre_tvalid),
      .m_pre_tready   (m_pre_tready),
      .m_pre_tdata    (m_pre_tdata),
      .m_pre_tkeep    (m_pre_tkeep),
      .m_pre_tlast    (m_pre_tlast),
      .m_pre_tuser    (m_pre_tuser),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .vr_verify_rcvd (vr_verify_rcvd),
      .vr_respond_rcvd(vr_respond_rcvd)
  );

  mms_tb_phy u_phy (
      .clk        (clk),
      .edge_no    (edge_no),
      .xgmii_rxd  (xgmii_rxd),
      .xgmii_rxc  (xgmii_rxc),
      .xgmii_rx_dv(xgmii_rx_dv)
  );

  mms_tb_axis_sink u_exp_sink (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (m_exp_tvalid),
      .tready (m_exp_tready),
      .tdata  (m_exp_tdata),
      .tkeep  (m_exp_tkeep),
      .tlast  (m_exp_tlast),
      .tuser  (m_exp_tuser)
  );

  mms_tb_axis_sink u_pre_sink (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (m_pre_tvalid),
      .tready (m_pre_tready),
      .tdata  (m_pre_tdata),
      .tkeep  (m_pre_tkeep),
      .tlast  (m_pre_tlast),
      .tuser  (m_pre_tuser)
  );

  mms_tb_apb u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ptp_time: 3.2 ns a cycle, {seconds, nanoseconds}
  longint unsigned ptp_base_seconds;
  longint unsigned ptp_base_ns;

  function automatic bit [63:0] ptp_at(longint unsigned edge_index);
    longint unsigned total_ns = ptp_base_ns + (edge_index * 16) / 5;
    longint unsigned seconds = ptp_base_seconds + total_ns / 1_000_000_000;
    return {seconds[31:0], 32'(total_ns % 1_000_000_000)};
  endfunction

  always @(posedge clk) ptp_time <= ptp_at(edge_no + 1);

  int passed, failed;

  // Register map, taken from the software header
  bit [11:0] A_ID, A_CTRL, A_CMD, A_MAX_LEN, A_TS_OFFSET, A_CONFIRM_WAIT, A_RESUME_TIMEOUT;
  bit [11:0] A_STATUS, A_CNT_BASE;

  function automatic bit [11:0] header_offset(string name);
    int unsigned value = mms_hdr_value(name);
    if (value > 12'hFFF) begin
      $display("register header has no %s", name);
      failed++;
    end
    return value[11:0];
  endfunction

  // Test bookkeeping
  string test_name = "mms_tb";
  string run_name;
  int unsigned seed = 1;
  int period = 1;
  longint unsigned watchdog_cycles = 2_000_000;
  bit [31:0] counters[NUM_COUNTERS];
  longint expected_counters[NUM_COUNTERS];
  mms_frame expected_exp[$];
  mms_frame expected_pre[$];
  int signed ts_offset;
  int unsigned resume_timeout = 32'hFFFF;
  int unsigned confirm_wait = 32'hFF_FFFF;
  bit [31:0] ctrl_value = 32'h7;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("%0t FAIL %s: %s", $time, test_name, what);
    end
  endfunction

  // Line output
  task automatic put_syms(syms_t syms, int mark_start = 0, int mark_term = 0);
    for (int i = 0; i < syms.size(); i += 4) begin
      bit [37:0] word;
      word = '0;
      for (int lane = 0; lane < 4; lane++) begin
        sym_t s = (i + lane < syms.size()) ? syms[i+lane] : {1'b1, CH_IDLE};
        word[8*lane+:8] = s[7:0];
        word[32+lane] = s[8];
        if (mark_term != 0 && i + lane == syms.size() - 1) word[37:36] = 2'(mark_term);
      end
      if (i == 0 && mark_start) word[37:36] = 2'd1;
      u_phy.line_q.push_back(word);
    end
  endtask

  task automatic idle_words(int count);
    repeat (count) u_phy.line_q.push_back(u_phy.idle_word());
  endtask

  task automatic put_word(bit [31:0] data, bit [3:0] control);
    u_phy.line_q.push_back({2'b00, control, data});
  endtask

  // A good verify or respond has its terminate word marked, so that its pulse is expected
  function automatic bit good_verify_respond(mms_mpacket p);
    return (p.kind == "V" || p.kind == "R") && p.data.size() == 60 && p.burst_bits == 0
        && p.syms[p.syms.size()-1] == {1'b1, CH_TERM} && p.trailer == (crc32(p.data) ^ MCRC_MASK)
        && ctrl_value[0] && ctrl_value[2];
  endfunction

  task automatic send(mms_mpacket p, int gap = 0, bit mark = 0);
    int term_mark = 0;
    if (good_verify_respond(p)) term_mark = (p.kind == "V") ? 2 : 3;
    put_syms(p.syms, (mark && p.kind != "V" && p.kind != "R") ? 1 : 0, term_mark);
    idle_words(gap);
  endtask

  task automatic set_ctrl(bit [31:0] value);
    reg_write(A_CTRL, value);
    ctrl_value = value;
  endtask

  // Sequence ordered set: 1 local fault, 2 remote fault
  task automatic fault_words(int kind, int count);
    repeat (count) put_word({8'(kind), 8'h00, 8'h00, CH_SEQ}, 4'b0001);
  endtask

  task automatic wait_words(longint unsigned count);
    longint unsigned target = u_phy.words_taken + count;
    while (u_phy.words_taken < target) @(posedge clk);
  endtask

  task automatic wait_line_empty();
    while (u_phy.line_q.size() != 0) @(posedge clk);
    repeat (4 * period + 8) @(posedge clk);
  endtask

  // Registers
  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    u_apb.access(1, addr, data, rdata, error);
    check(!error, $sformatf("write 0x%03x without pslverr", addr));
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    u_apb.access(0, addr, 0, data, error);
    check(!error, $sformatf("read 0x%03x without pslverr", addr));
  endtask

  task automatic configure(bit [31:0] ctrl, int max_len, int signed offset, int unsigned confirm,
                           int unsigned resume);
    reg_write(A_CTRL, ctrl);
    reg_write(A_MAX_LEN, max_len);
    reg_write(A_TS_OFFSET, offset);
    reg_write(A_CONFIRM_WAIT, confirm);
    reg_write(A_RESUME_TIMEOUT, resume);
    ctrl_value = ctrl;
    ts_offset = offset;
    confirm_wait = confirm;
    resume_timeout = resume;
    repeat (8) @(posedge clk);
  endtask

  task automatic clear_counters();
    reg_write(A_CMD, 1);
    foreach (expected_counters[i]) expected_counters[i] = 0;
  endtask

  task automatic read_counters();
    for (int i = 0; i < NUM_COUNTERS; i++) reg_read(A_CNT_BASE + 12'(4 * i), counters[i]);
  endtask

  function automatic void bump(counter_e which, int count = 1);
    expected_counters[which] += count;
  endfunction

  task automatic check_counters();
    read_counters();
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      counter_e which = counter_e'(i);
      if (expected_counters[i] >= 0)
        check(counters[i] == expected_counters[i],
              $sformatf("counter %s reads %0d, expected %0d", which.name(), counters[i],
                        expected_counters[i]));
    end
  endtask

  // Expected frames
  function automatic void expect_frame(bit pre, octets_t data, byte unsigned status,
                                       bit check_data = 1);
    mms_frame f = new();
    f.data = data;
    f.status = status;
    f.check_data = check_data;
    if (pre) expected_pre.push_back(f);
    else expected_exp.push_back(f);
  endfunction

  function automatic octets_t head(octets_t data, int count);
    octets_t q;
    for (int i = 0; i < count && i < data.size(); i++) q.push_back(data[i]);
    return q;
  endfunction

  function automatic octets_t concat(octets_t a, octets_t b);
    octets_t q = a;
    foreach (b[i]) q.push_back(b[i]);
    return q;
  endfunction

  function automatic void compare_frames(string stream, ref mms_frame expected[$],
                                         ref mms_frame seen[$]);
    check(seen.size() == expected.size(),
          $sformatf("%s stream delivered %0d frames, expected %0d", stream, seen.size(),
                    expected.size()));
    for (int i = 0; i < expected.size() && i < seen.size(); i++) begin
      check(seen[i].status == expected[i].status,
            $sformatf("%s frame %0d status %s, expected %s", stream, i,
                      hex_status(seen[i].status), hex_status(expected[i].status)));
      if (expected[i].check_data)
        check(seen[i].data == expected[i].data,
              $sformatf("%s frame %0d data differs (%0d octets seen, %0d expected)", stream, i,
                        seen[i].data.size(), expected[i].data.size()));
    end
  endfunction

  // Frame timestamp as the specification defines it
  function automatic bit [63:0] timestamp_at(longint unsigned edge_index);
    bit [63:0] ptp = ptp_at(edge_index);
    longint signed ns = longint'(ptp[31:0]) + ts_offset;
    bit [31:0] seconds = ptp[63:32];
    if (ns >= 1_000_000_000) begin
      ns -= 1_000_000_000;
      seconds++;
    end else if (ns < 0) begin
      ns += 1_000_000_000;
      seconds--;
    end
    return {seconds, 32'(ns)};
  endfunction

  // Express latency, measured on every frame whose start word is marked
  bit measure_latency;
  bit exp_frame_open;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int latency_count;
  int latency_target;

  always @(posedge clk) begin : latency_monitor
    int latency;
    if (!rst_n) exp_frame_open <= 1'b0;
    else if (m_exp_tvalid === 1'b1) begin
      if (!exp_frame_open && measure_latency) begin
        if (u_phy.start_edges.size() == 0) check(0, "express beat with no marked start word");
        else begin
          latency = int'(edge_no - u_phy.start_edges.pop_front());
          latency_count++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency != latency_target)
            check(0, $sformatf("express latency %0d cycles, expected %0d", latency,
                               latency_target));
        end
      end
      exp_frame_open <= !(m_exp_tready && m_exp_tlast);
    end
  end

  // Verify and respond pulses against the marked terminate words
  bit verify_high, respond_high;
  int verify_pulses, respond_pulses;
  bit vr_marks_exact = 1;  // cleared where CTRL changes while mPackets wait on the line

  always @(posedge clk) begin
    if (rst_n) begin
      if (vr_verify_rcvd === 1'b1) begin
        verify_pulses++;
        check(!verify_high, "vr_verify_rcvd high for more than one cycle");
        if (!vr_marks_exact) ;
        else if (u_phy.verify_edges.size() == 0) check(0, "vr_verify_rcvd with no good verify sent");
        else
          check(edge_no - u_phy.verify_edges.pop_front() <= 2 * period + 6,
                "vr_verify_rcvd later than 2P + 6 cycles");
      end
      if (vr_respond_rcvd === 1'b1) begin
        respond_pulses++;
        check(!respond_high, "vr_respond_rcvd high for more than one cycle");
        if (!vr_marks_exact) ;
        else if (u_phy.respond_edges.size() == 0)
          check(0, "vr_respond_rcvd with no good respond sent");
        else
          check(edge_no - u_phy.respond_edges.pop_front() <= 2 * period + 6,
                "vr_respond_rcvd later than 2P + 6 cycles");
      end
    end
    verify_high = vr_verify_rcvd === 1'b1;
    respond_high = vr_respond_rcvd === 1'b1;
  end

  // Outputs held low in reset and up to edge r + 1, pready high after it
  longint unsigned reset_release_edge;
  bit reset_seen_high;
  bit reset_checks;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_high = 0;
    else if (!reset_seen_high) begin
      reset_seen_high = 1;
      reset_release_edge = edge_no;
    end
    // Edge 0 is left out: a reset net that starts out asserted in the random initial
    // state gives the flops no falling edge, so they only reset at the first clock edge.
    if (reset_checks && edge_no != 0) begin
      if (!rst_n || edge_no <= reset_release_edge + 1) begin
        if ({m_exp_tvalid, m_exp_tlast, m_pre_tvalid, m_pre_tlast, pready, pslverr, vr_verify_rcvd,
             vr_respond_rcvd} !== 8'b0)
          check(0, $sformatf("outputs not low in reset at edge %0d: %b", edge_no,
                             {m_exp_tvalid, m_exp_tlast, m_pre_tvalid, m_pre_tlast, pready,
                              pslverr, vr_verify_rcvd, vr_respond_rcvd}));
      end else begin
        if (pready !== 1'b1) check(0, $sformatf("pready low at edge %0d", edge_no));
        if ($isunknown({m_exp_tvalid, m_pre_tvalid, pslverr, vr_verify_rcvd, vr_respond_rcvd}))
          check(0, $sformatf("control output unknown at edge %0d", edge_no));
      end
    end
  end

  // Register writes and control words on the line, with +trace
  bit trace;
  always @(posedge clk)
    if (trace && psel && penable && pready && pwrite)
      $display("apb %0d: write 0x%03x = 0x%08x", edge_no, paddr, pwdata);

  // Edge at which the last register write completed, numbered as the PHY numbers start words
  longint unsigned write_edge;
  always @(posedge clk) if (psel && penable && pready === 1'b1 && pwrite) write_edge <= edge_no;

  // Cycle watchdog
  always @(posedge clk) begin
    if (edge_no > watchdog_cycles) begin
      check(0, $sformatf("watchdog fired after %0d cycles", edge_no));
      close_test();
    end
  end

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // Random line state: data, errors, idles and a misaligned start, never a start in lane 0
  task automatic line_noise();
    repeat (rnd_range(2, 12)) begin
      bit [31:0] data = rnd();
      bit [3:0] control = chance(50) ? 4'(rnd()) : 4'h0;
      for (int lane = 0; lane < 4; lane++)
        if (control[lane] && data[8*lane+:8] == CH_START) data[8*lane+:8] = CH_IDLE;
      put_word(data, control);
    end
    if (chance(50)) put_word({8'h55, CH_START, 8'h55, 8'h55}, 4'b0100);
    idle_words(2);
    wait_line_empty();
  endtask

  task automatic drain(longint unsigned extra_words = 0);
    wait_line_empty();
    wait_words(extra_words);
    u_exp_sink.force_stall = 0;
    u_pre_sink.force_stall = 0;
    u_exp_sink.ready_percent = 100;
    u_pre_sink.ready_percent = 100;
    repeat (60) @(posedge clk);
    while (!(u_exp_sink.idle() && u_pre_sink.idle())) @(posedge clk);
    repeat (40 * period + 40) @(posedge clk);
  endtask

  // Every wait has expired after the resume timeout and the expiry margin
  function automatic longint unsigned release_words();
    return resume_timeout + 40;
  endfunction

  task automatic close_test();
    int checker_errors;
    u_checker.final_report();
    checker_errors = u_checker.errors();
    check(checker_errors == 0, $sformatf("checker reports %0d errors", checker_errors));
    check(u_apb.unknown_reads == 0,
          $sformatf("%0d APB transfers with unknown prdata or pslverr", u_apb.unknown_reads));
    check(u_exp_sink.violations == 0,
          $sformatf("express sink saw %0d AXI4-Stream violations", u_exp_sink.violations));
    check(u_pre_sink.violations == 0,
          $sformatf("preemptable sink saw %0d AXI4-Stream violations", u_pre_sink.violations));
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $error("%s failed", test_name);
    $finish;
  endtask

  task automatic check_frames();
    compare_frames("express", expected_exp, u_exp_sink.frames);
    compare_frames("preemptable", expected_pre, u_pre_sink.frames);
  endtask

  `include "mms_tb_tests.svh"

  initial begin
    string plus_test;
    if ($value$plusargs("test=%s", plus_test)) test_name = plus_test;
    if ($value$plusargs("name=%s", plus_test)) run_name = plus_test;
    else run_name = test_name;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    trace = $test$plusargs("trace");
    u_phy.trace = trace;
    rng_seed(seed);
    u_exp_sink.name = "express sink";
    u_pre_sink.name = "preemptable sink";

    A_ID = header_offset("ID");
    A_CTRL = header_offset("CTRL");
    A_CMD = header_offset("CMD");
    A_MAX_LEN = header_offset("MAX_LEN");
    A_TS_OFFSET = header_offset("TS_OFFSET");
    A_CONFIRM_WAIT = header_offset("CONFIRM_WAIT");
    A_RESUME_TIMEOUT = header_offset("RESUME_TIMEOUT");
    A_STATUS = header_offset("STATUS");
    A_CNT_BASE = header_offset("CNT_BASE");
    foreach (expected_counters[i]) expected_counters[i] = -1;

    // ptp_time starts a few microseconds before a second boundary
    ptp_base_seconds = chance(25) ? 32'hFFFF_FFFF : rnd();
    ptp_base_ns = 1_000_000_000 - rnd_range(1_000, 30_000);
    ptp_time = ptp_at(0);

    u_phy.period = period;
    u_phy.phase = rnd_range(0, period - 1);
    u_exp_sink.ready_percent = 100;
    u_pre_sink.ready_percent = 100;
    latency_target = 4 * period + 2;

    // a real falling edge before the first clock edge, so that the reset acts at once
    #0.5 rst_n = 1'b0;
    reset_checks = 1;
    apply_reset(rnd_range(3, 10));
    run_test();
    close_test();
  end

endmodule
