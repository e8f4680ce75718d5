// Top-level testbench of mms_tx; the test is chosen with +test=NAME
//
// Plusargs: +test=NAME +name=RUN +seed=N +period=1|2|4|10 +watchdog=CYCLES +trace
//
// Tasks for tests:
//   reg_write(addr, data)            APB write, fails on pslverr
//   reg_write_status(addr, data, e)  APB write, returns pslverr in e
//   reg_read(addr, data)             APB read, fails on pslverr
//   reg_read_status(addr, data, e)   APB read, returns pslverr in e
//   set_ctrl(value)                  CTRL write
//   ptp_set(seconds, ns)             ptp_time from the next edge on
//   ptp_jump(delta_ns)               ptp_time moves by delta_ns (signed)
//   ptp_at_cycle(cycle)              ptp_time sampled in a past cycle
//   set_link(value)                  link_up, changed at the falling edge
//   new_frame(cls, length)           frame of random octets, cls EXP or PRE
//   send(frame)                      queue a frame on its client and in the model
//   send_random(cls, count, lo, hi)  random frames of lengths lo to hi
//   wait_cycles(n), wait_steps(n)
//   wait_sent()                      both clients idle and the line idle
//   set_state_op(states, op)         gate states of a list entry and its op, so
//                                    that the bench knows hold from gate_states
//   list_entry(i, op, states, ns)    admin list entry
//   list_commit(base_sec, base_ns, cycle_ns, length)  admin times, GATE_EN, commit
//   check(condition, what), figure(name, value, target, ok)
//   finish_test()                    drain, read the counters and STATUS against
//                                    the model, print the result and end
//
// Knobs: u_exp_src / u_pre_src .gap_percent .gap_max (between frames),
// .inside_percent .inside_max (inside frames), .stopped; frame fields
// not_before (first cycle its client may start it), pause_beat and
// pause_cycles (a client pause before that beat, to force an underrun);
// partner_respond_percent (verify mPackets answered), partner_delay_min/max,
// partner_verify_mean (cycles between random vr_verify_rcvd pulses, 0 = none).
// Cycle numbers are clock edges since time 0 (the variable cycle). A +test
// name that mms_txtb_tests.svh does not know goes to run_gate_test, whose
// gate_failed count adds to the failures, and ptp_time is left to the gate
// tests while their gate_drives_time is set.
`timescale 1ns / 1ps

module mms_txtb;
  import mms_txtb_pkg::*;
  import mms_txtb_model_pkg::*;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle;
  always #1.6 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_exp_tvalid, s_exp_tready, s_exp_tlast;
  logic [31:0] s_exp_tdata;
  logic [ 3:0] s_exp_tkeep;
  logic [15:0] s_exp_tuser;
  logic s_pre_tvalid, s_pre_tready, s_pre_tlast;
  logic [31:0] s_pre_tdata;
  logic [3:0] s_pre_tkeep;
  logic [15:0] s_pre_tuser;
  logic [31:0] xgmii_txd;
  logic [3:0] xgmii_txc;
  logic xgmii_tx_dv = 1'b1;
  logic [63:0] ptp_time;
  logic link_up = 1'b1;
  logic vr_verify_rcvd = 1'b0;
  logic vr_respond_rcvd = 1'b0;
  logic [7:0] gate_states;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic pready, pslverr;

  mms_tx u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_exp_tvalid   (s_exp_tvalid),
      .s_exp_tready   (s_exp_tready),
      .s_exp_tdata    (s_exp_tdata),
      .s_exp_tkeep    (s_exp_tkeep),
      .s_exp_tlast    (s_exp_tlast),
      .s_exp_tuser    (s_exp_tuser),
      .s_pre_tvalid   (s_pre_tvalid),
      .s_pre_tready   (s_pre_tready),
      .s_pre_tdata    (s_pre_tdata),
      .s_pre_tkeep    (s_pre_tkeep),
      .s_pre_tlast    (s_pre_tlast),
      .s_pre_tuser    (s_pre_tuser),
      .xgmii_txd      (xgmii_txd),
      .xgmii_txc      (xgmii_txc),
      .xgmii_tx_dv    (xgmii_tx_dv),
      .ptp_time       (ptp_time),
      .link_up        (link_up),
      .vr_verify_rcvd (vr_verify_rcvd),
      .vr_respond_rcvd(vr_respond_rcvd),
      .gate_states    (gate_states),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr)
  );

  mms_txtb_source u_exp_src (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_exp_tvalid),
      .tready(s_exp_tready),
      .tdata (s_exp_tdata),
      .tkeep (s_exp_tkeep),
      .tlast (s_exp_tlast),
      .tuser (s_exp_tuser)
  );

  mms_txtb_source u_pre_src (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_pre_tvalid),
      .tready(s_pre_tready),
      .tdata (s_pre_tdata),
      .tkeep (s_pre_tkeep),
      .tlast (s_pre_tlast),
      .tuser (s_pre_tuser)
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

  mms_txtb_monitor u_monitor (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle      (cycle),
      .xgmii_txd  (xgmii_txd),
      .xgmii_txc  (xgmii_txc),
      .xgmii_tx_dv(xgmii_tx_dv)
  );

  mms_txtb_model model;

  `include "mms_tx_regmap.vh"

  // Test bookkeeping
  string test_name = "smoke";
  string run_name;
  int unsigned seed = 1;
  int period = 1;
  int phase;
  longint watchdog_cycles = 3_000_000;
  int passed;
  int failed;
  int frame_id;
  bit trace;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("%0d FAIL %s: %s", cycle, test_name, what);
    end
  endfunction

  // One measured figure, printed for the results table and failed when missed
  function automatic void figure(string name, string value, string target, bit ok);
    // string conditionals are spelled out, because Verilator pads the shorter literal
    if (ok) $display("figure: %s = %s (target %s)", name, value, target);
    else $display("figure: %s = %s (target %s) MISSED", name, value, target);
    check(ok, $sformatf("figure %s = %s misses its target %s", name, value, target));
  endfunction

  // The gate tests declare the time override read below
  `include "mms_txtb_gate_tests.svh"

  // Rate pacing: one step every period cycles, with a random phase. Cycle c
  // is a step when the strobe is sampled high at edge c.
  function automatic bit is_step(longint c);
    return ((c + phase) % period) == 0;
  endfunction

  always @(posedge clk) xgmii_tx_dv <= is_step(cycle + 1);

  // PTP time: 3 or 4 ns a cycle, 3.2 ns on average
  longint unsigned ptp_total_ns;
  int ptp_fraction;
  longint unsigned ptp_ring[4096];

  function automatic bit [63:0] ptp_value(longint unsigned total_ns);
    longint unsigned seconds = total_ns / 64'd1_000_000_000;
    return {seconds[31:0], 32'(total_ns % 64'd1_000_000_000)};
  endfunction

  always @(posedge clk) begin
    ptp_ring[cycle%4096] = ptp_total_ns;
    ptp_fraction = ptp_fraction + 1;
    if (ptp_fraction == 5) begin
      ptp_fraction = 0;
      ptp_total_ns = ptp_total_ns + 4;
    end else ptp_total_ns = ptp_total_ns + 3;
    // the gate tests may drive ptp_time themselves
    if (!gate_drives_time) ptp_time <= ptp_value(ptp_total_ns);
  end

  // ptp_time value sampled in a cycle of the last 4,096
  function automatic longint unsigned ptp_at_cycle(longint c);
    return ptp_ring[c%4096];
  endfunction

  task automatic ptp_set(longint unsigned seconds, longint unsigned ns);
    @(negedge clk);
    ptp_total_ns = seconds * 64'd1_000_000_000 + ns;
  endtask

  task automatic ptp_jump(longint signed delta_ns);
    @(negedge clk);
    ptp_total_ns = longint'(ptp_total_ns) + delta_ns;
  endtask

  // Link partner: answers verify mPackets with vr_respond_rcvd and sends
  // vr_verify_rcvd pulses of its own
  int partner_respond_percent = 100;
  int partner_delay_min = 20;
  int partner_delay_max = 400;
  int partner_verify_mean = 0;
  bit force_respond;
  bit force_verify;
  longint respond_due[$];
  longint verify_due;
  int verify_seen_before;
  int responds_sent;
  int verifies_sent;

  always @(posedge clk) begin
    bit respond_now;
    bit verify_now;
    respond_now = 0;
    verify_now  = 0;
    if (u_monitor.verify_headers != verify_seen_before) begin
      verify_seen_before = u_monitor.verify_headers;
      if (chance(partner_respond_percent))
        respond_due.push_back(cycle + rnd_range(partner_delay_min, partner_delay_max));
    end
    while (respond_due.size() != 0 && respond_due[0] <= cycle) begin
      void'(respond_due.pop_front());
      respond_now = rst_n;
    end
    if (partner_verify_mean > 0 && rst_n) begin
      if (verify_due == 0) verify_due = cycle + rnd_range(1, 2 * partner_verify_mean);
      if (cycle >= verify_due) begin
        verify_now = 1;
        verify_due = 0;
      end
    end
    if (respond_now) responds_sent++;
    if (verify_now) verifies_sent++;
    vr_respond_rcvd <= respond_now || force_respond;
    vr_verify_rcvd  <= verify_now || force_verify;
    force_respond = 0;
    force_verify  = 0;
  end

  // One-cycle pulses from tests, driven at the next edge
  task automatic pulse_respond();
    @(negedge clk);
    force_respond = 1;
    @(posedge clk);
  endtask

  task automatic pulse_verify();
    @(negedge clk);
    force_verify = 1;
    @(posedge clk);
  endtask

  task automatic set_link(bit value);
    @(negedge clk);
    link_up = value;
  endtask

  // Model inputs of every edge and the register writes that complete there
  longint verify_pulse_cycles [$];
  longint respond_pulse_cycles[$];

  always @(posedge clk) begin
    if (vr_verify_rcvd === 1'b1) verify_pulse_cycles.push_back(cycle);
    if (vr_respond_rcvd === 1'b1) respond_pulse_cycles.push_back(cycle);
    if (model != null) begin
      model.sample(cycle, rst_n !== 1'b1, xgmii_tx_dv === 1'b1, link_up === 1'b1,
                   vr_respond_rcvd === 1'b1, vr_verify_rcvd === 1'b1, gate_states);
      if (rst_n === 1'b1 && psel && penable && pready === 1'b1 && pwrite && pslverr === 1'b0)
        model.reg_write(cycle, paddr, pwdata);
      if (rst_n === 1'b1 && psel && penable && pready === 1'b1 && pwrite && pslverr === 1'b1 &&
          (paddr & 12'hFFC) == R_CMD && pwdata[1])
        model.commit_refused(cycle);
    end
  end

  // Reset
  always @(negedge rst_n) if (model != null) model.reset_seen();

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      check(0, $sformatf("watchdog fired after %0d cycles", cycle));
      end_test();
    end
  end

  // Registers
  task automatic reg_write_status(bit [11:0] addr, bit [31:0] data, output bit error);
    bit [31:0] rdata;
    u_apb.access(1, addr, data, rdata, error);
    if (trace) $display("%0d apb write 0x%03x = 0x%08x, pslverr %0d", cycle, addr, data, error);
  endtask

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit error;
    reg_write_status(addr, data, error);
    check(!error, $sformatf("write 0x%03x without pslverr", addr));
  endtask

  task automatic reg_read_status(bit [11:0] addr, output bit [31:0] data, output bit error);
    u_apb.access(0, addr, 0, data, error);
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    reg_read_status(addr, data, error);
    check(!error, $sformatf("read 0x%03x without pslverr", addr));
  endtask

  task automatic set_ctrl(bit [31:0] value);
    reg_write(R_CTRL, value);
  endtask

  // Frames
  function automatic txtb_frame new_frame(int cls, int length);
    txtb_frame f = new();
    f.id  = frame_id++;
    f.cls = cls;
    repeat (length) f.data.push_back(8'(rnd()));
    f.build(length);
    return f;
  endfunction

  function automatic void send(txtb_frame f);
    model.add_frame(f);
    if (f.cls == EXP) u_exp_src.pending.push_back(f);
    else u_pre_src.pending.push_back(f);
  endfunction

  function automatic int random_length(int lo, int hi);
    int pick = rnd_range(0, 99);
    if (pick < 15) return rnd_range(lo, (lo + 59 < hi) ? lo + 59 : hi);
    if (pick < 30) return rnd_range(lo, (hi < 130) ? hi : 130);
    return rnd_range(lo, hi);
  endfunction

  task automatic send_random(int cls, int count, int lo, int hi);
    repeat (count) send(new_frame(cls, random_length(lo, hi)));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_steps(int count);
    repeat (count) begin
      @(posedge clk);
      while (xgmii_tx_dv !== 1'b1) @(posedge clk);
    end
  endtask

  // Both clients idle, then the line idle long enough for every frame to end
  task automatic wait_sent(int quiet_steps = 64);
    int quiet = 0;
    while (!(u_exp_src.idle() && u_pre_src.idle())) @(posedge clk);
    while (quiet < quiet_steps) begin
      @(posedge clk);
      if (xgmii_tx_dv === 1'b1) quiet = u_monitor.in_packet ? 0 : quiet + 1;
    end
  endtask

  // Gate list, and the op that each value of gate_states stands for
  function automatic void set_state_op(bit [7:0] states, int op);
    model.set_state_op(states, op);
  endfunction

  task automatic list_entry(int i, int op, bit [7:0] states, int unsigned interval_ns);
    reg_write(R_LIST_BASE + 12'(8 * i), {22'd0, 2'(op), states});
    reg_write(R_LIST_BASE + 12'(8 * i + 4), interval_ns);
    set_state_op(states, op);
  endtask

  task automatic list_commit(int unsigned base_sec, int unsigned base_ns, int unsigned cycle_ns,
                             int length);
    reg_write(R_ADMIN_BASE_NS, base_ns);
    reg_write(R_ADMIN_BASE_SEC, base_sec);
    reg_write(R_ADMIN_CYCLE_TIME, cycle_ns);
    reg_write(R_ADMIN_LIST_LEN, length);
    reg_write(R_GATE_CTRL, 32'h0000_FF01);
    reg_write(R_CMD, 32'h2);
  endtask


  // Counters and STATUS against the model
  task automatic check_counters();
    bit [31:0] value;
    for (int i = 0; i < C_NUM; i++) begin
      counter_e which = counter_e'(i);
      if (i == C_HOLD && model.gate_used && !model.hold_known) begin
        $display("note: HOLD not compared, the test gave the bench no gate entry ops");
        continue;
      end
      reg_read(R_CNT_BASE + 12'(4 * i), value);
      check(value == model.counters[i], $sformatf(
            "counter %s reads %0d, model %0d", which.name(), value, model.counters[i]));
    end
  endtask

  task automatic check_status();
    bit [31:0] value;
    reg_read(R_STATUS, value);
    check(value[2:0] == 3'(model.vstat), $sformatf(
          "STATUS.VSTAT reads %0d, model %0d", value[2:0], model.vstat));
    check(value[3] == model.p_active, $sformatf(
          "STATUS.P_ACTIVE reads %0d, model %0d", value[3], model.p_active));
    check(value[5] == link_up, $sformatf("STATUS.LINK_UP reads %0d", value[5]));
  endtask

  task automatic settle();
    wait_sent();
    wait_cycles(LAG + 40 * period + 40);
  endtask

  bit ending;

  task automatic end_test();
    if (ending) return;
    ending = 1;
    if (model.errors != 0) failed += model.errors;
    failed += gate_failed;
    $display("%s: %0d mPackets, %0d frames, %0d breaks, %0d verify, %0d respond, counters %p",
             run_name, u_monitor.mpackets, model.frames_matched, model.breaks, model.verify_starts,
             model.respond_starts, model.counters);
    $display(
        "%s: express waits measured %0d (max %0d cycles at addFragSize 0), excluded %0d, quiet starts %0d (%0d to %0d cycles), hold words %0d (max %0d steps)",
        run_name, model.exp_delay_count, model.exp_delay_max, model.exp_delay_excluded,
        model.quiet_latency_count, model.quiet_latency_min, model.quiet_latency_max,
        model.hold_checked_words, model.hold_octet_max);
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $error("%s failed", run_name);
    $finish;
  endtask

  task automatic finish_test();
    settle();
    model.final_check();
    check_counters();
    check_status();
    check(u_apb.unknown_reads == 0, "APB read with unknown prdata or pslverr");
    end_test();
  endtask

  `include "mms_txtb_tests.svh"

  initial begin
    string text;
    if ($value$plusargs("test=%s", text)) test_name = text;
    if ($value$plusargs("name=%s", text)) run_name = text;
    else run_name = test_name;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    trace = $test$plusargs("trace");
    rng_seed(seed);
    model = new();
    model.period = period;
    u_monitor.model = model;
    u_monitor.trace = trace;
    phase = rnd_range(0, period - 1);
    xgmii_tx_dv = is_step(0);

    // ptp_time starts some microseconds before a second boundary
    ptp_total_ns = 64'(rnd_range(1, 2_000_000)) * 64'd1_000_000_000 + 64'd1_000_000_000 -
        64'(rnd_range(1_000, 40_000));
    ptp_time = ptp_value(ptp_total_ns);

    // a real falling edge before the first clock edge, so that the reset acts at once
    #0.5 rst_n = 1'b0;
    apply_reset(rnd_range(3, 10));
    run_test(test_name);
    finish_test();
  end

endmodule
