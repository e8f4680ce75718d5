// Two ports back to back, each transmitter driving the far receiver
`timescale 1ns / 1ps

module mms_txlb;
  import mms_tb_pkg::*;

  `include "mms_tx_regmap.vh"
  `include "mms_regmap.vh"

  localparam int VSTAT_INITIAL = 1;
  localparam int VSTAT_VERIFYING = 2;
  localparam int VSTAT_SUCCEEDED = 3;
  localparam int OP_SET = 0;
  localparam int OP_HOLD = 1;
  localparam int OP_RELEASE = 2;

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
  logic link_up_a = 1'b1;
  logic link_up_b = 1'b1;
  logic [63:0] ptp_time;

  int period = 1;
  int phase_ab;
  int phase_ba;
  int unsigned seed = 1;
  int frames_per_class = 40;
  int resume_words = 1024;
  int add_frag;
  longint unsigned watchdog_cycles = 3_000_000;
  longint unsigned ptp_start;
  string run_name = "tx-loopback";

  // Disturbances: a gate schedule on both transmitters, link losses on A or on both ports,
  // random tready
  bit gate_run;
  int link_losses;
  bit link_both;
  bit ready_run;

  mms_txlb_port u_port_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .edge_no  (edge_no),
      .ptp_time (ptp_time),
      .link_up  (link_up_a),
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
      .link_up  (link_up_b),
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

  // ptp_time sampled at edge n, in ns
  function automatic longint unsigned ns_at(longint unsigned n);
    return n * 16 / 5 + ptp_start;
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

  // Matching of the far clients' frames against what was sent
  typedef struct {
    int exp_sink_frames;
    int exp_sink_trunc;
    int exp_sink_bad;
    int pre_sink_frames;
    int pre_sink_good;
    int pre_sink_trunc;
    int pre_sink_bad;
    int unmatched;
    int exp_good;
    int exp_trunc;
    int exp_missing;
    int pre_good;
    int pre_trunc;
    int pre_missing;
    int pre_on_exp;
  } tally_t;

  // A good frame must be the frame sent, a truncated one a strict prefix of it
  function automatic bit fits(mms_frame frame, octets_t sent);
    if (frame.status == ST_GOOD) return frame.data == sent;
    if (frame.status != ST_TRUNC || frame.data.size() >= sent.size()) return 0;
    foreach (frame.data[i]) if (frame.data[i] != sent[i]) return 0;
    return 1;
  endfunction

  function automatic void report_unmatched(string stream, int index, mms_frame frame,
                                           ref tally_t tally);
    tally.unmatched++;
    if (tally.unmatched <= 5)
      $display(
          "%s frame %0d: status %s, %0d octets, matches no frame sent in order",
          stream,
          index,
          hex_status(
              frame.status
          ),
          frame.data.size()
      );
  endfunction

  // Frames are consumed in order per class. Skipped frames are missing, which
  // the counter checks then have to explain. Preemptable frames sent while
  // preemption was not active arrive on the express stream.
  function automatic void match_direction(string name, octets_t sent_exp[$], octets_t sent_pre[$],
                                          mms_frame exp_seen[$], mms_frame pre_seen[$],
                                          bit pre_as_express, output tally_t tally);
    byte unsigned exp_outcome[] = new[sent_exp.size()];
    byte unsigned pre_outcome[] = new[sent_pre.size()];
    int next_exp = 0;
    int next_pre_on_exp = 0;
    int next_pre = 0;
    tally = '{default: 0};

    // Express client
    foreach (exp_seen[i]) begin
      mms_frame frame = exp_seen[i];
      bit found = 0;
      tally.exp_sink_frames++;
      if (!(frame.status inside {ST_GOOD, ST_TRUNC})) begin
        tally.exp_sink_bad++;
        $display("%s express frame %0d: status %s", name, i, hex_status(frame.status));
        continue;
      end
      if (frame.status == ST_TRUNC) tally.exp_sink_trunc++;
      if (next_exp < sent_exp.size() && fits(frame, sent_exp[next_exp])) begin
        exp_outcome[next_exp] = frame.status;
        next_exp++;
        found = 1;
      end
      if (!found && pre_as_express) begin
        for (int j = next_pre_on_exp; j < sent_pre.size() && !found; j++) begin
          if (pre_outcome[j] == 0 && fits(frame, sent_pre[j])) begin
            pre_outcome[j]  = frame.status;
            next_pre_on_exp = j + 1;
            tally.pre_on_exp++;
            found = 1;
          end
        end
      end
      for (int j = next_exp + 1; j < sent_exp.size() && !found; j++) begin
        if (fits(frame, sent_exp[j])) begin
          exp_outcome[j] = frame.status;
          next_exp = j + 1;
          found = 1;
        end
      end
      if (!found) report_unmatched({name, " express"}, i, frame, tally);
    end

    // Preemptable client
    foreach (pre_seen[i]) begin
      mms_frame frame = pre_seen[i];
      bit found = 0;
      tally.pre_sink_frames++;
      if (!(frame.status inside {ST_GOOD, ST_TRUNC})) begin
        tally.pre_sink_bad++;
        if (tally.pre_sink_bad <= 5)
          $display(
              "%s preemptable frame %0d: status %s, %0d octets",
              name,
              i,
              hex_status(
                  frame.status
              ),
              frame.data.size()
          );
        continue;
      end
      if (frame.status == ST_TRUNC) tally.pre_sink_trunc++;
      else tally.pre_sink_good++;
      for (int j = next_pre; j < sent_pre.size() && !found; j++) begin
        if (pre_outcome[j] == 0 && fits(frame, sent_pre[j])) begin
          pre_outcome[j] = frame.status;
          next_pre = j + 1;
          found = 1;
        end
      end
      if (!found) report_unmatched({name, " preemptable"}, i, frame, tally);
    end

    foreach (exp_outcome[i])
    case (exp_outcome[i])
      ST_GOOD:  tally.exp_good++;
      ST_TRUNC: tally.exp_trunc++;
      default:  tally.exp_missing++;
    endcase
    foreach (pre_outcome[i])
    case (pre_outcome[i])
      ST_GOOD:  tally.pre_good++;
      ST_TRUNC: tally.pre_trunc++;
      default:  tally.pre_missing++;
    endcase
  endfunction

  // Register access, one caller at a time on each bus
  bit apb_busy[4];

  task automatic apb_access(int bus, bit write, bit [11:0] addr, bit [31:0] wdata,
                            output bit [31:0] rdata, output bit error);
    while (apb_busy[bus]) @(posedge clk);
    apb_busy[bus] = 1;
    case (bus)
      0: u_port_a.u_tx_apb.access(write, addr, wdata, rdata, error);
      1: u_port_a.u_rx_apb.access(write, addr, wdata, rdata, error);
      2: u_port_b.u_tx_apb.access(write, addr, wdata, rdata, error);
      default: u_port_b.u_rx_apb.access(write, addr, wdata, rdata, error);
    endcase
    apb_busy[bus] = 0;
  endtask

  function automatic string port_name(bit port_b);
    return port_b ? "B" : "A";
  endfunction

  task automatic tx_read(bit port_b, bit [11:0] addr, output bit [31:0] data);
    bit error;
    apb_access(port_b ? 2 : 0, 0, addr, 0, data, error);
    check(!error, $sformatf("port %s transmit read 0x%03x without pslverr", port_name(port_b), addr
          ));
  endtask

  task automatic tx_write(bit port_b, bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    apb_access(port_b ? 2 : 0, 1, addr, data, unused, error);
    check(!error, $sformatf("port %s transmit write 0x%03x without pslverr", port_name(port_b), addr
          ));
  endtask

  task automatic rx_read(bit port_b, bit [11:0] addr, output bit [31:0] data);
    bit error;
    apb_access(port_b ? 3 : 1, 0, addr, 0, data, error);
    check(!error, $sformatf("port %s receive read 0x%03x without pslverr", port_name(port_b), addr
          ));
  endtask

  task automatic rx_write(bit port_b, bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    apb_access(port_b ? 3 : 1, 1, addr, data, unused, error);
    check(!error, $sformatf("port %s receive write 0x%03x without pslverr", port_name(port_b), addr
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
    $display("port %s: STATUS 0x%08x at edge %0d", port_name(port_b), status, edge_no);
    check(status[2:0] == 3'(VSTAT_SUCCEEDED), $sformatf(
          "port %s verify status %0d, succeeded expected", port_name(port_b), status[2:0]));
    check(status[TX_STATUS_P_ACTIVE], $sformatf("port %s P_ACTIVE set", port_name(port_b)));
  endtask

  // Gate schedule: bit 7 of the gate states is clear exactly in the hold entries,
  // so that the line watchers know hold from gate_states
  int lists_committed[2];

  task automatic gate_program(bit port_b, longint unsigned base_ns);
    int hold_ns = rnd_range(150, 500) * period * 16 / 5;
    int release_ns = rnd_range(200, 1500) * period * 16 / 5;
    int ops[$];
    int states[$];
    int intervals[$];
    int split;
    bit [31:0] value;
    longint unsigned commit_ns;
    longint unsigned switch_ns;
    int polls = 0;

    // Release part, then hold part, each one or two entries
    split = chance(50) ? rnd_range(64, release_ns - 64) : release_ns;
    ops.push_back(OP_RELEASE);
    states.push_back(8'h80 | rnd_range(0, 127));
    intervals.push_back(split);
    if (split < release_ns) begin
      ops.push_back(OP_SET);
      states.push_back(8'h80 | rnd_range(0, 127));
      intervals.push_back(release_ns - split);
    end
    split = chance(50) ? rnd_range(64, hold_ns - 64) : hold_ns;
    ops.push_back(OP_HOLD);
    states.push_back(rnd_range(0, 127));
    intervals.push_back(split);
    if (split < hold_ns) begin
      ops.push_back(OP_SET);
      states.push_back(rnd_range(0, 127));
      intervals.push_back(hold_ns - split);
    end

    foreach (ops[i]) begin
      tx_write(port_b, TX_REG_LIST_BASE + 12'(8 * i), {22'd0, 2'(ops[i]), 8'(states[i])});
      tx_write(port_b, TX_REG_LIST_BASE + 12'(8 * i + 4), intervals[i]);
    end
    tx_write(port_b, TX_REG_ADMIN_BASE_NS, 32'(base_ns % 1_000_000_000));
    tx_write(port_b, TX_REG_ADMIN_BASE_SEC, 32'(base_ns / 1_000_000_000));
    tx_write(port_b, TX_REG_ADMIN_CYCLE_TIME, hold_ns + release_ns);
    tx_write(port_b, TX_REG_ADMIN_LIST_LEN, ops.size());
    tx_write(port_b, TX_REG_GATE_CTRL, 32'h0000_FF01);
    tx_write(port_b, TX_REG_CMD, 32'h2);
    commit_ns = ns_at(edge_no + 1);
    $display(
        "port %s: list of %0d entries, hold %0d ns in a cycle of %0d ns, committed at edge %0d",
        port_name(port_b), ops.size(), hold_ns, hold_ns + release_ns, edge_no);

    // Switch and copy-back
    do begin
      repeat (20) @(posedge clk);
      tx_read(port_b, TX_REG_STATUS, value);
      polls++;
    end while ((value[TX_STATUS_PENDING] || value[TX_STATUS_COPY_BUSY]) && polls < 2000);
    check(!value[TX_STATUS_PENDING] && !value[TX_STATUS_COPY_BUSY], $sformatf(
          "port %s: list switched and copied back", port_name(port_b)));
    tx_read(port_b, TX_REG_OPER_BASE_NS, value);
    switch_ns = value;
    tx_read(port_b, TX_REG_OPER_BASE_SEC, value);
    switch_ns += longint'(value) * 1_000_000_000;
    check(
        switch_ns >= base_ns && (switch_ns - base_ns) % (hold_ns + release_ns) == 0
          && switch_ns > commit_ns + 2000 && switch_ns <= commit_ns + 2010 + hold_ns + release_ns
          || switch_ns == base_ns && base_ns > commit_ns + 2010,
        $sformatf(
        "port %s: switch time %0d ns for base %0d ns, commit at %0d ns",
        port_name(
            port_b
        ),
        switch_ns,
        base_ns,
        commit_ns
        ));
    tx_read(port_b, TX_REG_OPER_CYCLE_TIME, value);
    check(value == hold_ns + release_ns, $sformatf("port %s: OPER_CYCLE_TIME", port_name(port_b)));
    tx_read(port_b, TX_REG_OPER_LIST_LEN, value);
    check(value == ops.size(), $sformatf("port %s: OPER_LIST_LEN", port_name(port_b)));
    lists_committed[port_b]++;
  endtask

  // First list with its base a few microseconds ahead, the second under traffic with a past base
  task automatic gate_start(bit port_b);
    bit [31:0] value;
    tx_read(port_b, TX_REG_HOLD_ADVANCE, value);
    check(value == 35 + 16 * add_frag, $sformatf(
          "port %s: HOLD_ADVANCE %0d, %0d expected", port_name(port_b), value, 35 + 16 * add_frag));
    if (port_b) u_port_b.u_line.hold_advance = value;
    else u_port_a.u_line.hold_advance = value;
    gate_program(port_b, ns_at(edge_no) + 64'(rnd_range(4_000, 20_000)));
  endtask

  task automatic gate_recommit(bit port_b);
    int target = frames_per_class / 3;
    while ((port_b ? u_port_b.u_exp_source.frames_sent : u_port_a.u_exp_source.frames_sent) < target)
      @(posedge clk);
    gate_program(port_b, ns_at(edge_no) - 64'(rnd_range(0, 5_000_000)));
  endtask

  task automatic gate_stop(bit port_b);
    tx_write(port_b, TX_REG_GATE_CTRL, 32'h0000_FF00);
  endtask

  // Link loss on one transmitter, timed into its preemptable mPackets when aimed
  int link_episodes[2];

  task automatic set_link(bit port_b, bit value);
    if (port_b) link_up_b = value;
    else link_up_a = value;
  endtask

  function automatic bit in_preemptable(bit port_b);
    return port_b ? u_port_b.u_line.in_preemptable() : u_port_a.u_line.in_preemptable();
  endfunction

  function automatic int express_sent(bit port_b);
    return port_b ? u_port_b.u_exp_source.frames_sent : u_port_a.u_exp_source.frames_sent;
  endfunction

  task automatic link_loss(bit port_b, bit aim, int down_cycles);
    bit [31:0] status;
    bit seen_verifying = 0;
    bit only_verifying = 1;
    longint unsigned rise_edge;
    string name = port_name(port_b);
    if (aim) begin
      int waited = 0;
      bit busy = 0;
      while (!busy && waited < 4000 * period) begin
        busy = in_preemptable(port_b);
        @(posedge clk);
        waited++;
      end
      repeat (rnd_range(0, 12) * period) @(posedge clk);
    end
    @(negedge clk) set_link(port_b, 1'b0);
    $display("port %s: link_up low at edge %0d", name, edge_no);
    fork
      begin
        repeat (4) @(posedge clk);
        tx_read(port_b, TX_REG_STATUS, status);
        check(
            !status[TX_STATUS_LINK_UP] && status[2:0] == 3'(VSTAT_INITIAL)
              && !status[TX_STATUS_P_ACTIVE],
            $sformatf(
            "port %s: STATUS 0x%08x while the link is down, LINK_UP and P_ACTIVE clear and initial",
            name,
            status
            ));
      end
      repeat (down_cycles) @(posedge clk);
    join
    @(negedge clk) set_link(port_b, 1'b1);
    rise_edge = edge_no;
    repeat (3) @(posedge clk);

    // Verifying, then succeeded again
    do begin
      tx_read(port_b, TX_REG_STATUS, status);
      if (status[2:0] == 3'(VSTAT_VERIFYING)) seen_verifying = 1;
      else if (status[2:0] != 3'(VSTAT_SUCCEEDED)) only_verifying = 0;
    end while (status[2:0] != 3'(VSTAT_SUCCEEDED) && edge_no - rise_edge < 64'(200_000 * period));
    $display("port %s: link_up high at edge %0d, succeeded at edge %0d", name, rise_edge, edge_no);
    check(seen_verifying && only_verifying, $sformatf(
          "port %s: verifying after the link came back", name));
    check(
        status[2:0] == 3'(VSTAT_SUCCEEDED) && status[TX_STATUS_P_ACTIVE] && status[TX_STATUS_LINK_UP],
        $sformatf("port %s: succeeded again, STATUS 0x%08x", name, status));
    link_episodes[port_b]++;
  endtask

  // Losses on port A only, spread over the run, most of them aimed
  task automatic link_losses_one();
    for (int i = 0; i < link_losses; i++) begin
      while (express_sent(0) < (i + 1) * frames_per_class / (link_losses + 1)) @(posedge clk);
      link_loss(0, chance(70), rnd_range(30, 1500) * period);
    end
  endtask

  // Losses on both ports in turn: A alone, B alone, then both at once, with the
  // second fall inside the first loss and either port rising first
  int overlaps;

  task automatic link_losses_both();
    for (int i = 0; i < link_losses; i++) begin
      int pattern = i % 3;
      bit first_b = (pattern == 1) || (pattern == 2 && chance(50));
      int first_down = rnd_range(100, 1500) * period;
      int offset = rnd_range(1, first_down / period - 20) * period;
      int second_down = first_down - offset + rnd_range(-8, 8) * period;
      if (chance(50)) second_down = rnd_range(10, 1500) * period;
      while (express_sent(0) < (i + 1) * frames_per_class / (link_losses + 1)) @(posedge clk);
      if (pattern < 2) link_loss(first_b, 1, first_down);
      else begin
        fork
          link_loss(first_b, 1, first_down);
          begin
            while ((first_b ? link_up_b : link_up_a) !== 1'b0) @(posedge clk);
            repeat (offset) @(posedge clk);
            link_loss(!first_b, 0, (second_down > 0) ? second_down : period);
          end
        join
        overlaps++;
      end
    end
  endtask

  // Random tready at the four receive clients
  bit ready_stop;

  task automatic set_ready(int which, int percent, bit stall);
    case (which)
      0: begin
        u_port_a.u_exp_sink.ready_percent = percent;
        u_port_a.u_exp_sink.force_stall   = stall;
      end
      1: begin
        u_port_a.u_pre_sink.ready_percent = percent;
        u_port_a.u_pre_sink.force_stall   = stall;
      end
      2: begin
        u_port_b.u_exp_sink.ready_percent = percent;
        u_port_b.u_exp_sink.force_stall   = stall;
      end
      default: begin
        u_port_b.u_pre_sink.ready_percent = percent;
        u_port_b.u_pre_sink.force_stall   = stall;
      end
    endcase
  endtask

  task automatic drive_ready(int which);
    while (!ready_stop) begin
      int pick = rnd_range(0, 99);
      int span = rnd_range(200, 3000) * period;
      if (pick < 35) set_ready(which, 100, 0);
      else if (pick < 65) set_ready(which, rnd_range(50, 95), 0);
      else if (pick < 85) set_ready(which, rnd_range(5, 40), 0);
      else begin
        set_ready(which, 100, 1);
        span = rnd_range(40, 1200) * period;
      end
      for (int i = 0; i < span && !ready_stop; i++) @(posedge clk);
    end
    set_ready(which, 100, 0);
  endtask

  // Counters of one direction: the near transmitter against the far receiver
  int losses_seen;
  int drops_seen;
  int breaks_seen;

  task automatic check_direction(bit from_b, octets_t sent_exp[$], octets_t sent_pre[$]);
    bit [31:0] tx_count[TX_CNT_NUM];
    bit [31:0] rx_count[CNT_NUM];
    string name = from_b ? "B to A" : "A to B";
    int exp_sent = sent_exp.size();
    int pre_sent = sent_pre.size();
    int near_losses = link_episodes[from_b];
    int far_losses = link_episodes[!from_b];
    int near_pulses = from_b ? u_port_b.verify_pulses : u_port_a.verify_pulses;
    int near_ignored = from_b ? u_port_b.verify_pulses_link_down : u_port_a.verify_pulses_link_down;
    int far_ignored = from_b ? u_port_a.verify_pulses_link_down : u_port_b.verify_pulses_link_down;
    bit lossy = near_losses > 0;
    int abandoned;
    int pre_express_drops;
    tally_t tally;
    mms_frame exp_seen[$];
    mms_frame pre_seen[$];
    int express_starts;
    int start_fragments;
    int continuations;
    int verify_packets;
    int respond_packets;
    int cut_headers;
    int hold_breaks;
    int hold_rises;
    int late;
    int latest_step;
    int error_ends;
    int other_headers;

    for (int i = 0; i < TX_CNT_NUM; i++) tx_read(from_b, TX_REG_CNT_BASE + 12'(4 * i), tx_count[i]);
    for (int i = 0; i < CNT_NUM; i++) rx_read(!from_b, REG_CNT_BASE + 12'(4 * i), rx_count[i]);
    abandoned = tx_count[TX_CNT_PRE_ABANDONED];

    if (from_b) begin
      exp_seen = u_port_a.u_exp_sink.frames;
      pre_seen = u_port_a.u_pre_sink.frames;
      express_starts = u_port_b.u_line.express_starts;
      start_fragments = u_port_b.u_line.start_fragments;
      continuations = u_port_b.u_line.continuations;
      verify_packets = u_port_b.u_line.verify_packets;
      respond_packets = u_port_b.u_line.respond_packets;
      cut_headers = u_port_b.u_line.cut_headers;
      hold_breaks = u_port_b.u_line.hold_breaks;
      hold_rises = u_port_b.u_line.hold_rises;
      late = u_port_b.u_line.late_octets + u_port_b.u_line.late_starts;
      latest_step = u_port_b.u_line.latest_step;
      error_ends = u_port_b.u_line.error_ends;
      other_headers = u_port_b.u_line.other_headers;
    end else begin
      exp_seen = u_port_b.u_exp_sink.frames;
      pre_seen = u_port_b.u_pre_sink.frames;
      express_starts = u_port_a.u_line.express_starts;
      start_fragments = u_port_a.u_line.start_fragments;
      continuations = u_port_a.u_line.continuations;
      verify_packets = u_port_a.u_line.verify_packets;
      respond_packets = u_port_a.u_line.respond_packets;
      cut_headers = u_port_a.u_line.cut_headers;
      hold_breaks = u_port_a.u_line.hold_breaks;
      hold_rises = u_port_a.u_line.hold_rises;
      late = u_port_a.u_line.late_octets + u_port_a.u_line.late_starts;
      latest_step = u_port_a.u_line.latest_step;
      error_ends = u_port_a.u_line.error_ends;
      other_headers = u_port_a.u_line.other_headers;
    end
    match_direction(name, sent_exp, sent_pre, exp_seen, pre_seen, lossy, tally);
    pre_express_drops = rx_count[CNT_EXP_DROP] - tally.exp_missing;

    $display(
        "%s: %0d express, %0d whole and %0d preempted frames, %0d continuations, %0d verify, %0d respond sent, %0d abandoned, %0d hold rises",
        name, tx_count[TX_CNT_EXP_FRAMES], tx_count[TX_CNT_PRE_WHOLE],
        tx_count[TX_CNT_PRE_PREEMPTED], tx_count[TX_CNT_FRAG], tx_count[TX_CNT_VERIFY],
        tx_count[TX_CNT_RESPOND], abandoned, tx_count[TX_CNT_HOLD]);
    $display(
        "%s: line %0d SMD-E, %0d SMD-S, %0d SMD-C, %0d cut after W0, %0d fragments broken by hold, last preemptable octet at hold step %0d",
        name, express_starts, start_fragments, continuations, cut_headers, hold_breaks,
        latest_step);
    $display(
        "%s: express %0d good, %0d truncated, %0d missing; preemptable %0d good (%0d as SMD-E), %0d truncated, %0d missing, %0d closed bad",
        name, tally.exp_good, tally.exp_trunc, tally.exp_missing, tally.pre_good, tally.pre_on_exp,
        tally.pre_trunc, tally.pre_missing, tally.pre_sink_bad);
    $display("%s: receive EXP_TRUNC %0d, EXP_DROP %0d, PRE_TRUNC %0d, PRE_DROP %0d", name,
             rx_count[CNT_EXP_TRUNC], rx_count[CNT_EXP_DROP], rx_count[CNT_PRE_TRUNC],
             rx_count[CNT_PRE_DROP]);

    // Delivered frames against those sent
    check(tally.unmatched == 0, $sformatf(
          "%s: %0d frames good with other data, out of order or twice", name, tally.unmatched));
    check(tally.exp_sink_bad == 0, $sformatf("%s: express frames closed bad", name));
    check(
        lossy ? tally.pre_sink_bad <= abandoned : tally.pre_sink_bad == 0, $sformatf(
        "%s: %0d preemptable frames closed bad, %0d abandoned", name, tally.pre_sink_bad, abandoned
        ));
    check(tally.exp_sink_trunc == rx_count[CNT_EXP_TRUNC], $sformatf(
          "%s: %0d express frames truncated, EXP_TRUNC %0d",
          name,
          tally.exp_sink_trunc,
          rx_count[CNT_EXP_TRUNC]
          ));
    check(tally.pre_sink_trunc == rx_count[CNT_PRE_TRUNC], $sformatf(
          "%s: %0d preemptable frames truncated, PRE_TRUNC %0d",
          name,
          tally.pre_sink_trunc,
          rx_count[CNT_PRE_TRUNC]
          ));
    check(tally.exp_sink_frames + rx_count[CNT_EXP_DROP] == rx_count[CNT_EXP_GOOD], $sformatf(
          "%s: express frames delivered %0d + EXP_DROP %0d, EXP_GOOD %0d",
          name,
          tally.exp_sink_frames,
          rx_count[CNT_EXP_DROP],
          rx_count[CNT_EXP_GOOD]
          ));
    check(tally.exp_missing <= rx_count[CNT_EXP_DROP], $sformatf(
          "%s: %0d express frames missing, EXP_DROP %0d",
          name,
          tally.exp_missing,
          rx_count[CNT_EXP_DROP]
          ));
    check(lossy || tally.pre_on_exp == 0 && pre_express_drops == 0, $sformatf(
          "%s: preemptable frames on the express client without a link loss", name));
    check(rx_count[CNT_EXP_GOOD] == exp_sent + tally.pre_on_exp + pre_express_drops, $sformatf(
          "%s: receive EXP_GOOD %0d", name, rx_count[CNT_EXP_GOOD]));
    check(rx_count[CNT_PRE_GOOD] == pre_sent - abandoned - tally.pre_on_exp - pre_express_drops,
          $sformatf("%s: receive PRE_GOOD %0d", name, rx_count[CNT_PRE_GOOD]));
    if (lossy)
      check(
          tally.pre_sink_good <= rx_count[CNT_PRE_GOOD] && rx_count[CNT_PRE_GOOD]
            <= tally.pre_sink_good + tally.pre_sink_trunc + rx_count[CNT_PRE_DROP],
          $sformatf("%s: PRE_GOOD against the preemptable client", name));
    else
      check(tally.pre_sink_frames + rx_count[CNT_PRE_DROP] == rx_count[CNT_PRE_GOOD], $sformatf(
            "%s: preemptable frames delivered %0d + PRE_DROP %0d, PRE_GOOD %0d",
            name,
            tally.pre_sink_frames,
            rx_count[CNT_PRE_DROP],
            rx_count[CNT_PRE_GOOD]
            ));
    check(tally.pre_good <= pre_sent - abandoned, $sformatf(
          "%s: an abandoned frame delivered good", name));
    check(tally.pre_missing <= abandoned + rx_count[CNT_PRE_DROP] + pre_express_drops, $sformatf(
          "%s: %0d preemptable frames missing", name, tally.pre_missing));
    if (!ready_run)
      check(tally.exp_good == exp_sent && tally.pre_good == pre_sent - abandoned, $sformatf(
            "%s: every express frame and every preemptable frame not abandoned good", name));

    // Transmit counters and the line
    check(tx_count[TX_CNT_EXP_FRAMES] == exp_sent, $sformatf("%s: EXP_FRAMES", name));
    check(tx_count[TX_CNT_PRE_WHOLE] + tx_count[TX_CNT_PRE_PREEMPTED] == pre_sent, $sformatf(
          "%s: PRE_WHOLE + PRE_PREEMPTED", name));
    check(tx_count[TX_CNT_PRE_PREEMPTED] > 0, $sformatf("%s: no frame was preempted", name));
    check(tx_count[TX_CNT_FRAG] + abandoned >= tx_count[TX_CNT_PRE_PREEMPTED], $sformatf(
          "%s: FRAG below PRE_PREEMPTED", name));
    // One verify after reset and after every loss, and one more for each verify
    // that reached the far transmitter while its own link was down
    check(
        tx_count[TX_CNT_VERIFY] >= 1 + near_losses
          && tx_count[TX_CNT_VERIFY] <= 1 + near_losses + far_ignored,
        $sformatf(
        "%s: VERIFY %0d, %0d to %0d expected",
        name,
        tx_count[TX_CNT_VERIFY],
        1 + near_losses,
        1 + near_losses + far_ignored
        ));
    check(tx_count[TX_CNT_RESPOND] == near_pulses - near_ignored, $sformatf(
          "%s: RESPOND %0d for %0d verify pulses, %0d of them with link_up low",
          name,
          tx_count[TX_CNT_RESPOND],
          near_pulses,
          near_ignored
          ));
    if (near_ignored == 0 && far_ignored == 0)
      check(
          tx_count[TX_CNT_VERIFY] == 1 + near_losses && tx_count[TX_CNT_RESPOND] == 1 + far_losses,
          $sformatf(
          "%s: VERIFY %0d and RESPOND %0d after %0d near and %0d far losses",
          name,
          tx_count[TX_CNT_VERIFY],
          tx_count[TX_CNT_RESPOND],
          near_losses,
          far_losses
          ));
    for (int i = TX_CNT_EXP_UNDERRUN; i <= TX_CNT_COMMIT_REFUSED; i++)
      check(tx_count[i] == 0, $sformatf("%s: transmit counter %0d is %0d", name, i, tx_count[i]));
    check(tx_count[TX_CNT_TIME_JUMPS] == 0, $sformatf("%s: TIME_JUMPS", name));
    check(other_headers == 0, $sformatf(
          "%s: %0d mPackets with an unknown header", name, other_headers));
    check(error_ends <= abandoned, $sformatf(
          "%s: %0d error ends on the line, %0d abandoned", name, error_ends, abandoned));
    check(abandoned <= near_losses, $sformatf(
          "%s: PRE_ABANDONED %0d after %0d link losses, one frame at most each",
          name,
          abandoned,
          near_losses
          ));
    check(lossy ? abandoned > 0 : abandoned == 0, $sformatf(
          "%s: PRE_ABANDONED %0d after %0d link losses", name, abandoned, near_losses));
    check(tx_count[TX_CNT_HOLD] == hold_rises, $sformatf(
          "%s: HOLD %0d, %0d rises on gate_states", name, tx_count[TX_CNT_HOLD], hold_rises));
    check(gate_run ? hold_rises > 0 : hold_rises == 0 && hold_breaks == 0, $sformatf(
          "%s: %0d hold rises, %0d fragments broken by hold", name, hold_rises, hold_breaks));
    breaks_seen += hold_breaks;
    check(late == 0, $sformatf("%s: preemptable mPackets started or sent late under hold", name));
    check(verify_packets == tx_count[TX_CNT_VERIFY] && respond_packets == tx_count[TX_CNT_RESPOND],
          $sformatf("%s: verify and respond mPackets on the line", name));
    if (lossy) begin
      check(
          express_starts >= exp_sent && start_fragments + express_starts - exp_sent <= pre_sent
            && pre_sent <= start_fragments + express_starts - exp_sent + cut_headers,
          $sformatf("%s: SMD-E and SMD-S mPackets on the line", name));
      check(continuations <= tx_count[TX_CNT_FRAG], $sformatf("%s: SMD-C mPackets", name));
    end else begin
      check(express_starts == exp_sent && start_fragments == pre_sent && cut_headers == 0,
            $sformatf("%s: SMD-E and SMD-S mPackets on the line", name));
      check(continuations == tx_count[TX_CNT_FRAG], $sformatf("%s: SMD-C mPackets", name));
    end

    // Receive counters
    if (lossy) begin
      check(
          rx_count[CNT_FRAG_RX] <= tx_count[TX_CNT_FRAG]
            && rx_count[CNT_FRAG_RX] + abandoned >= tx_count[TX_CNT_FRAG],
          $sformatf(
          "%s: receive FRAG_RX %0d, transmit FRAG %0d",
          name,
          rx_count[CNT_FRAG_RX],
          tx_count[TX_CNT_FRAG]
          ));
      check(
          rx_count[CNT_ASM_OK] <= tx_count[TX_CNT_PRE_PREEMPTED]
            && rx_count[CNT_ASM_OK] + abandoned >= tx_count[TX_CNT_PRE_PREEMPTED],
          $sformatf("%s: receive ASM_OK", name));
    end else begin
      check(rx_count[CNT_FRAG_RX] == tx_count[TX_CNT_FRAG], $sformatf(
            "%s: receive FRAG_RX %0d, transmit FRAG %0d",
            name,
            rx_count[CNT_FRAG_RX],
            tx_count[TX_CNT_FRAG]
            ));
      check(rx_count[CNT_ASM_OK] == tx_count[TX_CNT_PRE_PREEMPTED], $sformatf(
            "%s: receive ASM_OK", name));
    end
    check(rx_count[CNT_VERIFY_GOOD] == tx_count[TX_CNT_VERIFY], $sformatf(
          "%s: receive VERIFY_GOOD", name));
    check(rx_count[CNT_RESPOND_GOOD] == tx_count[TX_CNT_RESPOND], $sformatf(
          "%s: receive RESPOND_GOOD", name));
    check(rx_count[CNT_PRE_PHY_ERR] + rx_count[CNT_ASM_ERR] <= abandoned, $sformatf(
          "%s: receive PRE_PHY_ERR %0d + ASM_ERR %0d, %0d abandoned",
          name,
          rx_count[CNT_PRE_PHY_ERR],
          rx_count[CNT_ASM_ERR],
          abandoned
          ));
    foreach (rx_count[i])
      if (i inside {CNT_PRE_FCS_ERR, CNT_PRE_TIMEOUT, CNT_SHORT, CNT_CODE_ERR})
        check(rx_count[i] <= abandoned, $sformatf(
              "%s: receive counter %0d is %0d, %0d abandoned", name, i, rx_count[i], abandoned));
      else if (!(i inside {CNT_EXP_GOOD, CNT_PRE_GOOD, CNT_ASM_OK, CNT_FRAG_RX, CNT_VERIFY_GOOD,
                           CNT_RESPOND_GOOD, CNT_EXP_TRUNC, CNT_EXP_DROP, CNT_PRE_TRUNC,
                           CNT_PRE_DROP, CNT_PRE_PHY_ERR, CNT_ASM_ERR}))
        check(rx_count[i] == 0, $sformatf("%s: receive counter %0d is %0d", name, i, rx_count[i]));
    if (!ready_run)
      check(
          rx_count[CNT_EXP_TRUNC] + rx_count[CNT_EXP_DROP] + rx_count[CNT_PRE_TRUNC]
            + rx_count[CNT_PRE_DROP] == 0,
          $sformatf("%s: truncation or drop with tready high", name));
    losses_seen += rx_count[CNT_EXP_TRUNC] + rx_count[CNT_PRE_TRUNC];
    drops_seen += rx_count[CNT_EXP_DROP] + rx_count[CNT_PRE_DROP];
  endtask

  function automatic bit sources_done();
    return u_port_a.u_exp_source.done() && u_port_a.u_pre_source.done()
        && u_port_b.u_exp_source.done() && u_port_b.u_pre_source.done();
  endfunction

  function automatic bit all_received();
    return sources_done()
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
      if (now_received != received || !sources_done()) progress_edge = edge_no;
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
    void'($value$plusargs("link_losses=%d", link_losses));
    void'($value$plusargs("resume=%d", resume_words));
    void'($value$plusargs("add_frag=%d", add_frag));
    gate_run  = $test$plusargs("gate");
    ready_run = $test$plusargs("ready");
    link_both = $test$plusargs("link_both");
    rng_seed(seed);
    phase_ab = rnd_range(0, period - 1);
    phase_ba = rnd_range(0, period - 1);
    ptp_start = longint'(rnd()) * 1_000_000_000 + rnd_range(0, 999_999_999);
    u_port_a.u_exp_sink.name = "port A express sink";
    u_port_a.u_pre_sink.name = "port A preemptable sink";
    u_port_b.u_exp_sink.name = "port B express sink";
    u_port_b.u_pre_sink.name = "port B preemptable sink";
    u_port_a.u_line.name = "A to B line";
    u_port_b.u_line.name = "B to A line";

    #0.5 rst_n = 1'b0;
    repeat (rnd_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // The last preemptable frame of each direction is released by the resume timeout
    fork
      rx_write(0, REG_RESUME_TIMEOUT, resume_words);
      rx_write(1, REG_RESUME_TIMEOUT, resume_words);
    join

    fork
      wait_succeeded(0);
      wait_succeeded(1);
    join

    // A verify that arrives while the far link is down goes unanswered, so with
    // losses on both ports the wait is cut to a few thousand words and the limit raised
    if (link_both)
      for (int port = 0; port < 2; port++) begin
        tx_write(port, TX_REG_VERIFY_TIME, 3000 * period);
        tx_write(port, TX_REG_VERIFY_LIMIT, 50);
      end

    if (add_frag != 0)
      fork
        tx_write(0, TX_REG_CTRL, 32'h3 | add_frag << TX_CTRL_ADD_FRAG_LSB);
        tx_write(1, TX_REG_CTRL, 32'h3 | add_frag << TX_CTRL_ADD_FRAG_LSB);
      join
    if (gate_run)
      fork
        gate_start(0);
        gate_start(1);
      join

    queue_traffic();
    if (ready_run)
      for (int i = 0; i < 4; i++)
      fork
        automatic int which = i;
        drive_ready(which);
      join_none
    fork
      wait_received();
      if (gate_run) gate_recommit(0);
      if (gate_run) gate_recommit(1);
      if (link_both) link_losses_both();
      else link_losses_one();
    join
    ready_stop = 1;
    if (gate_run)
      fork
        gate_stop(0);
        gate_stop(1);
      join
    wait_received();
    check(sources_done(), "every frame taken by the transmitters before the line went quiet");
    if (!ready_run && link_losses == 0)
      check(all_received(), "every frame sent and received before the line went quiet");
    repeat (2 * resume_words * period + 200) @(posedge clk);

    fork
      check_direction(0, expected_exp_ab, expected_pre_ab);
      check_direction(1, expected_exp_ba, expected_pre_ba);
    join
    if (gate_run)
      check(lists_committed[0] == 2 && lists_committed[1] == 2, "two lists on each port");
    if (link_losses > 0 && !link_both)
      check(link_episodes[0] == link_losses && link_episodes[1] == 0, $sformatf(
            "%0d of %0d link losses", link_episodes[0], link_losses));
    if (link_both)
      check(
          link_episodes[0] == (link_losses + 2) / 3 + link_losses / 3 &&
            link_episodes[1] == (link_losses + 1) / 3 + link_losses / 3 && overlaps == link_losses / 3,
          $sformatf(
          "link losses %0d on A and %0d on B, %0d of them overlapping",
          link_episodes[0],
          link_episodes[1],
          overlaps
          ));
    if (gate_run) check(breaks_seen > 0, "hold broke a preemptable frame");
    if (ready_run)
      check(losses_seen > 0 && drops_seen > 0, $sformatf(
            "backpressure truncated %0d and dropped %0d frames", losses_seen, drops_seen));
    fork
      wait_succeeded(0);
      wait_succeeded(1);
    join
    close_test();
  end

endmodule
