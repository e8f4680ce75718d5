// Top-level testbench of mms_frer; the test is chosen with +test=NAME
`timescale 1ns / 1ps

module mms_frtb;
  import mms_frtb_pkg::*;
  import mms_frtb_model_pkg::*;

  `include "mms_frer_defs.vh"
  `include "mms_frer_regmap.vh"

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle;
  always #1.6 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_a_tvalid, s_a_tready, s_a_tlast;
  logic [31:0] s_a_tdata;
  logic [3:0] s_a_tkeep;
  logic [FR_RX_TUSER_W-1:0] s_a_tuser;
  logic s_b_tvalid, s_b_tready, s_b_tlast;
  logic [31:0] s_b_tdata;
  logic [3:0] s_b_tkeep;
  logic [FR_RX_TUSER_W-1:0] s_b_tuser;
  logic m_rcv_tvalid, m_rcv_tready, m_rcv_tlast;
  logic [31:0] m_rcv_tdata;
  logic [3:0] m_rcv_tkeep;
  logic [FR_HOST_TUSER_W-1:0] m_rcv_tuser;
  logic s_gen_tvalid, s_gen_tready, s_gen_tlast;
  logic [31:0] s_gen_tdata;
  logic [3:0] s_gen_tkeep;
  logic [FR_TX_TUSER_W-1:0] s_gen_tuser;
  logic m_a_tvalid, m_a_tready, m_a_tlast;
  logic [31:0] m_a_tdata;
  logic [3:0] m_a_tkeep;
  logic [FR_TX_TUSER_W-1:0] m_a_tuser;
  logic m_b_tvalid, m_b_tready, m_b_tlast;
  logic [31:0] m_b_tdata;
  logic [3:0] m_b_tkeep;
  logic [FR_TX_TUSER_W-1:0] m_b_tuser;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic pready, pslverr;

  mms_frer u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_a_tvalid  (s_a_tvalid),
      .s_a_tready  (s_a_tready),
      .s_a_tdata   (s_a_tdata),
      .s_a_tkeep   (s_a_tkeep),
      .s_a_tlast   (s_a_tlast),
      .s_a_tuser   (s_a_tuser),
      .s_b_tvalid  (s_b_tvalid),
      .s_b_tready  (s_b_tready),
      .s_b_tdata   (s_b_tdata),
      .s_b_tkeep   (s_b_tkeep),
      .s_b_tlast   (s_b_tlast),
      .s_b_tuser   (s_b_tuser),
      .m_rcv_tvalid(m_rcv_tvalid),
      .m_rcv_tready(m_rcv_tready),
      .m_rcv_tdata (m_rcv_tdata),
      .m_rcv_tkeep (m_rcv_tkeep),
      .m_rcv_tlast (m_rcv_tlast),
      .m_rcv_tuser (m_rcv_tuser),
      .s_gen_tvalid(s_gen_tvalid),
      .s_gen_tready(s_gen_tready),
      .s_gen_tdata (s_gen_tdata),
      .s_gen_tkeep (s_gen_tkeep),
      .s_gen_tlast (s_gen_tlast),
      .s_gen_tuser (s_gen_tuser),
      .m_a_tvalid  (m_a_tvalid),
      .m_a_tready  (m_a_tready),
      .m_a_tdata   (m_a_tdata),
      .m_a_tkeep   (m_a_tkeep),
      .m_a_tlast   (m_a_tlast),
      .m_a_tuser   (m_a_tuser),
      .m_b_tvalid  (m_b_tvalid),
      .m_b_tready  (m_b_tready),
      .m_b_tdata   (m_b_tdata),
      .m_b_tkeep   (m_b_tkeep),
      .m_b_tlast   (m_b_tlast),
      .m_b_tuser   (m_b_tuser),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr)
  );

  // Sources, sinks and the APB master
  mms_frtb_source #(
      .CLIENT (0),
      .TUSER_W(FR_RX_TUSER_W)
  ) u_src_a (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_a_tvalid),
      .tready(s_a_tready),
      .tdata (s_a_tdata),
      .tkeep (s_a_tkeep),
      .tlast (s_a_tlast),
      .tuser (s_a_tuser)
  );

  mms_frtb_source #(
      .CLIENT (0),
      .TUSER_W(FR_RX_TUSER_W)
  ) u_src_b (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_b_tvalid),
      .tready(s_b_tready),
      .tdata (s_b_tdata),
      .tkeep (s_b_tkeep),
      .tlast (s_b_tlast),
      .tuser (s_b_tuser)
  );

  mms_frtb_source #(
      .CLIENT (1),
      .TUSER_W(FR_TX_TUSER_W)
  ) u_src_gen (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(s_gen_tvalid),
      .tready(s_gen_tready),
      .tdata (s_gen_tdata),
      .tkeep (s_gen_tkeep),
      .tlast (s_gen_tlast),
      .tuser (s_gen_tuser)
  );

  mms_frtb_sink u_sink_rcv (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_rcv_tvalid),
      .tready(m_rcv_tready),
      .tlast (m_rcv_tlast),
      .tkeep (m_rcv_tkeep)
  );

  mms_frtb_sink u_sink_a (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_a_tvalid),
      .tready(m_a_tready),
      .tlast (m_a_tlast),
      .tkeep (m_a_tkeep)
  );

  mms_frtb_sink u_sink_b (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(m_b_tvalid),
      .tready(m_b_tready),
      .tlast (m_b_tlast),
      .tkeep (m_b_tkeep)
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

  frtb_model model;
  frtb_path path_a;
  frtb_path path_b;

  // Test bookkeeping
  string test_name = "smoke";
  string run_name;
  int unsigned seed = 1;
  longint watchdog_cycles = 2_000_000;
  int passed;
  int failed;
  int frame_id;
  bit trace;
  bit room_trace;
  bit allow_ambiguous;

  // Number of the edge being sampled, inside the edge block: cycle reads one
  // less there, because it advances at the same edge
  longint edge_now;

  // Edge r of the last reset, and the first handshakes after it (s_a, s_b,
  // s_gen) and the first APB completion
  bit reset_low_seen;
  longint reset_edge = -100;
  longint first_take[3] = '{-1, -1, -1};
  longint first_apb_done = -1;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("%0d FAIL %s: %s", cycle, test_name, what);
    end
  endfunction

  // One measured figure, printed in a fixed format and failed when missed
  function automatic void figure(string name, string value, string target, bit ok);
    if (ok) $display("figure: %s = %s (target %s)", name, value, target);
    else $display("figure: %s = %s (target %s) MISSED", name, value, target);
    check(ok, $sformatf("figure %s = %s misses its target %s", name, value, target));
  endfunction

  // Input monitors: a frame as the pins carried it, with what the model
  // sampled at its first beat and at its lookup
  class frtb_inbound;
    frtb_frame frame;
    bit en;
    bit looked_up;
    bit hit;
    int stream;
    bit [1:0] epoch;
    bit [1:0] mask;
    int len_field;
    bit abort;
    bit keep_error;
    bit keep_error_middle;
  endclass

  frtb_inbound in_a, in_b, in_gen;

  function automatic void take_beat(ref frtb_inbound in, input bit gen, input logic [31:0] data,
                                    input logic [3:0] keep, input logic last,
                                    input logic [FR_RX_TUSER_W-1:0] user);
    int valid_lanes;
    if (in == null) begin
      in = new();
      in.frame = new();
      in.frame.id = frame_id++;
      in.frame.first_edge = edge_now;
      in.en = gen ? model.gen_en : model.rcv_en;
      // an enable written at the edge of the first beat may be seen or not
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
          {paddr[11:2], 2'b00} == FR_REG_CTRL &&
          pwdata[gen ? FR_CTRL_GEN_EN : FR_CTRL_RCV_EN] != in.en)
        model.note_ambiguous(
            $sformatf("%s enable written at the edge of a first beat", gen ? "GEN_EN" : "RCV_EN"));
      if (gen) in.len_field = user[13:0];
      else in.frame.ts = user[FR_TS_LSB+:FR_TS_W];
    end
    valid_lanes = 4;
    if (last) begin
      if (!(keep inside {4'h1, 4'h3, 4'h7, 4'hF})) in.keep_error = 1;
      valid_lanes = keep[3] ? 4 : keep[2] ? 3 : keep[1] ? 2 : 1;
    end else if (keep !== 4'hF) begin
      in.keep_error = 1;
      in.keep_error_middle = 1;
    end
    if (!gen) check(!in.keep_error, "the bench sends only legal tkeep on s_a and s_b");
    for (int lane = 0; lane < valid_lanes; lane++) in.frame.data.push_back(data[8*lane+:8]);
    if (last) begin
      in.frame.last_edge = edge_now;
      if (gen) in.abort = user[FR_TUSER_ABORT];
      else in.frame.status = user[7:0];
    end
  endfunction

  // Lookup once the key is complete: after beat 3, or at the last beat of a
  // shorter frame; frames under 14 octets are never looked up
  function automatic void maybe_lookup(frtb_inbound in, bit gen, bit last);
    int b = in.frame.beats() - 1;
    if (in.looked_up || in.frame.key_edge != 0) return;
    if (b == 3 || (last && b < 3)) begin
      in.frame.key_edge = edge_now;
      if (in.frame.data.size() >= FR_MIN_KEY_LEN) begin
        in.looked_up = 1;
        in.hit = model.lookup(gen, frame_key(in.frame.data), in.stream, in.epoch, in.mask);
      end
    end
  endfunction

  // Output monitors
  class frtb_outbound;
    logic [31:0] data[$];
    logic [3:0] keep[$];
    logic [79:0] user[$];
    longint first_edge;
    longint last_edge;
  endclass

  // Outputs that a test checks itself (0 m_rcv, 1 m_a, 2 m_b): with
  // compare_out clear, or keep_seen set, finished frames go to seen_out
  bit compare_out[3] = '{1, 1, 1};
  bit keep_seen = 0;
  frtb_outbound seen_out[3][$];

  frtb_outbound out_rcv, out_a, out_b;
  int rcv_frames_seen, a_frames_seen, b_frames_seen;
  longint rcv_beats_seen, a_beats_seen, b_beats_seen;

  // Latency bounds and what was measured
  int rcv_latency_bound = 12;
  int gen_latency_bound = 8;
  int rcv_latency_min = 1_000_000, rcv_latency_max = -1, rcv_latency_count;
  int gen_latency_min = 1_000_000, gen_latency_max = -1, gen_latency_count;
  int rcv_latency_hist[int];
  int gen_latency_hist[int];
  longint rcv_busy_until;
  longint a_busy_until, b_busy_until;
  longint last_close_a = -100, last_close_b = -100;


  // Branches of the model where the specification leaves a no-room drop
  // open; the outputs and counters later rule out the ones that do not hold
  frtb_model forks[$];
  int fork_limit = 256;
  int forks_made;

  function automatic void branches(ref frtb_model list[$]);
    list.delete();
    list.push_back(model);
    foreach (forks[i]) list.push_back(forks[i]);
    foreach (list[i]) list[i].noting = i == 0;
  endfunction

  // Keep the branches whose flag is set, the first of them as the model
  function automatic void keep_branches(bit keep[$]);
    frtb_model list[$];
    frtb_model kept[$];
    branches(list);
    foreach (list[i]) if (keep[i]) kept.push_back(list[i]);
    if (kept.size() == 0) return;
    model = kept.pop_front();
    forks = kept;
  endfunction

  // Why an output frame differs from an expected one, or "" when it matches
  function automatic string frame_diff(int which, frtb_outbound o, frtb_expect e);
    int length = e.data.size();
    int beats = beats_of(length);
    if (o.data.size() != beats) return $sformatf("%0d beats, expected %0d", o.data.size(), beats);
    for (int b = 0; b < beats; b++) begin
      bit [31:0] word = '0;
      bit [ 3:0] keep = 4'hF;
      if (4 * b + 4 > length) keep = 4'((1 << (length - 4 * b)) - 1);
      for (int lane = 0; lane < 4; lane++) if (keep[lane]) word[8*lane+:8] = e.data[4*b+lane];
      if (o.keep[b] !== keep)
        return $sformatf("beat %0d tkeep %h, expected %h", b, o.keep[b], keep);
      for (int lane = 0; lane < 4; lane++)
      if (keep[lane] && o.data[b][8*lane+:8] !== word[8*lane+:8])
        return $sformatf("beat %0d tdata %h, expected %h (tkeep %h)", b, o.data[b], word, keep);
      if (which == 0) begin
        logic [79:0] u = o.user[b];
        bit   [13:0] len_want = (b == 0) ? 14'(e.len_field) : 14'd0;
        if (u[13:0] !== len_want || u[15:14] !== 2'b00 || u[FR_HOST_TS_LSB+:FR_TS_W] !== e.ts)
          return $sformatf(
              "beat %0d tuser %h, expected length %0d and timestamp %h", b, u, len_want, e.ts
          );
      end else begin
        logic [15:0] u = o.user[b][15:0];
        bit   [13:0] len_want = (b == 0) ? 14'(e.len_field) : 14'd0;
        if (u[13:0] !== len_want || u[15:14] !== 2'b00)
          return $sformatf(
              "beat %0d tuser %h, expected length %0d on the first beat, no abort", b, u, len_want
          );
      end
    end
    return "";
  endfunction

  // Discard mode on m_a and m_b, followed from the ports: an episode enters
  // after STALL_CYCLES cycles with a beat held, is closed when the held beat
  // (and the closing beat of a cut frame) has been taken, and is left at the
  // next edge x that samples tready high. Every frame behind the held one that
  // commits at edge x or earlier is skipped, and later ones are sent.
  class frtb_episode;
    longint enter;
    longint closed = -1;
    longint leave  = -1;
    frtb_expect held;
  endclass

  frtb_episode episodes[3][$];
  bit gen_room_known = 1;
  int egress_state[3];
  longint stall_run[3];
  bit cut_pending[3];
  int skipped_seen[3];

  // Both take the edge of the frame's last beat on s_gen, two before its commit
  function automatic bit may_skip(int which, longint close);
    foreach (episodes[which][i])
    if (episodes[which][i].leave < 0 || close + 2 <= episodes[which][i].leave) return 1;
    return 0;
  endfunction

  function automatic bit must_skip(int which, frtb_expect e);
    foreach (episodes[which][i]) begin
      frtb_episode ep = episodes[which][i];
      bit behind = ep.held == null ? e.close_edge + 2 > ep.enter :
          e != ep.held && e.close_edge >= ep.held.close_edge;
      if (behind && (ep.leave < 0 || e.close_edge + 2 <= ep.leave)) return 1;
    end
    return 0;
  endfunction

  // The first beats of an egress frame, which are all full, against a frame
  function automatic bit prefix_match(frtb_outbound o, frtb_expect e, int beats);
    if (4 * beats >= e.data.size()) return 0;
    for (int b = 0; b < beats; b++) begin
      bit [31:0] word;
      for (int lane = 0; lane < 4; lane++) word[8*lane+:8] = e.data[4*b+lane];
      if (o.keep[b] !== 4'hF || o.data[b] !== word) return 0;
      if (b == 0 && o.user[b][13:0] !== 14'(e.len_field)) return 0;
    end
    return 1;
  endfunction

  // The head frame of an egress is skipped, in every branch. The count
  // comes after the frame's commit, and no later than 34 cycles after the
  // egress leaves discard mode.
  function automatic frtb_expect skip_head(int which);
    frtb_model list[$];
    frtb_expect e;
    longint hi = edge_now + 1_000_000_000;
    if (egress_state[which] == 0 && episodes[which].size() != 0) hi = episodes[which][$].leave + 34;
    branches(list);
    foreach (list[i]) begin
      frtb_expect head;
      if (which == 1 && list[i].expect_a.size() != 0) head = list[i].expect_a.pop_front();
      if (which == 2 && list[i].expect_b.size() != 0) head = list[i].expect_b.pop_front();
      list[i].count_port(which == 1 ? FR_CNT_A_SKIPPED : FR_CNT_B_SKIPPED,
                         head != null ? head.close_edge + 2 : edge_now, hi);
      if (i == 0) e = head;
    end
    skipped_seen[which]++;
    return e;
  endfunction

  function automatic frtb_expect egress_head(int which);
    if (which == 1 && model.expect_a.size() != 0) return model.expect_a[0];
    if (which == 2 && model.expect_b.size() != 0) return model.expect_b[0];
    return null;
  endfunction

  // A finished frame on m_a or m_b: a frame cut in discard mode, or a whole
  // one after the frames that discard mode skipped
  function automatic void egress_frame(int which, frtb_outbound o);
    string port_name = which == 1 ? "m_a" : "m_b";
    int last = o.data.size() - 1;
    frtb_expect e = egress_head(which);
    frtb_expect skipped_alike;
    if (o.user[last][FR_TUSER_ABORT] === 1'b1) begin
      bit ok;
      while (e != null && !prefix_match(
          o, e, last
      ) && may_skip(
          which, e.close_edge
      )) begin
        void'(skip_head(which));
        e = egress_head(which);
      end
      ok = e != null && last >= 1 && prefix_match(o, e, last) && o.keep[last] === 4'h1 &&
          o.data[last][7:0] === 8'h00 && o.user[last][15:0] === 16'h8000;
      check(ok && egress_state[which] >= 2, $sformatf(
            "%s frame cut in discard mode: %0d beats of the model's %s, then the closing beat",
            port_name,
            last,
            e == null ? "nothing" : e.what
            ));
      void'(skip_head(which));
      return;
    end
    // Frames that must be skipped go first. A frame sent with the contents
    // of one of them may still be a later frame, because short unmatched
    // frames are often alike, so it fails only if no later frame matches.
    while (e != null && must_skip(
        which, e
    )) begin
      if (frame_diff(which, o, e) == "") skipped_alike = e;
      void'(skip_head(which));
      e = egress_head(which);
    end
    while (e != null && frame_diff(
        which, o, e
    ) != "" && may_skip(
        which, e.close_edge
    )) begin
      void'(skip_head(which));
      e = egress_head(which);
    end
    if (skipped_alike != null && (e == null || frame_diff(which, o, e) != ""))
      check(0, $sformatf(
            "%s sent the %s, committed while the egress held its stalled beat (episode %0d to %0d, left %0d)",
            port_name,
            skipped_alike.what,
            episodes[which][$].enter,
            episodes[which][$].closed,
            episodes[which][$].leave
            ));
    compare_frame(which, o);
  endfunction

  // An install while a frame that hit the entry arrives: 1 on s_a, 2 on s_b, 3 on s_gen
  function automatic void note_install(bit [11:0] addr, bit [31:0] data);
    bit [11:0] a = {addr[11:2], 2'b00};
    int index = data[FR_INSTALL_INDEX_LSB+:FR_STREAM_W];
    int during = 0;
    if (a == FR_REG_RCV_INSTALL) begin
      if (in_a != null && in_a.looked_up && in_a.hit && in_a.stream == index) during = 1;
      else if (in_b != null && in_b.looked_up && in_b.hit && in_b.stream == index) during = 2;
      cover_note(NOTE_INSTALL, 0, during, data[FR_INSTALL_VALID]);
    end else if (a == FR_REG_GEN_INSTALL) begin
      if (in_gen != null && in_gen.looked_up && in_gen.hit && in_gen.stream == index) during = 3;
      cover_note(NOTE_INSTALL, 1, during, data[FR_INSTALL_VALID]);
    end
  endfunction

  // Discard mode state of an egress after the edge being looked at
  function automatic void follow_discard(int which, logic valid, logic ready, logic last);
    frtb_episode ep;
    bit taken = valid === 1'b1 && ready === 1'b1;
    if (episodes[which].size() != 0) ep = episodes[which][$];
    if (valid === 1'b1 && ready !== 1'b1) stall_run[which]++;
    else stall_run[which] = 0;
    case (egress_state[which])
      0:
      if (model.stall_cycles != 0 && stall_run[which] >= model.stall_cycles) begin
        frtb_expect head = egress_head(which);
        // frames that earlier episodes skipped go first, so the head is the held frame
        while (head != null && may_skip(which, head.close_edge)) begin
          void'(skip_head(which));
          head = egress_head(which);
        end
        ep = new();
        ep.enter = edge_now;
        ep.held  = head;
        cover_note(NOTE_DISCARD, which, last !== 1'b1 ? 0 : 1, egress_state[3-which] != 0);
        // skipped frames leave no beats, so the send buffer is not followed
        // again until the traffic has drained
        gen_room_known = 0;
        episodes[which].push_back(ep);
        cut_pending[which]  = last !== 1'b1;
        egress_state[which] = 1;
      end
      1:
      if (taken) begin
        egress_state[which] = cut_pending[which] ? 2 : 3;
        if (!cut_pending[which]) ep.closed = edge_now;
      end
      2:
      if (taken) begin
        egress_state[which] = 3;
        ep.closed = edge_now;
      end
      default: begin
        check(valid !== 1'b1, $sformatf(
              "%s sends no beat in discard mode", which == 1 ? "m_a" : "m_b"));
        if (ready === 1'b1) begin
          frtb_model list[$];
          ep.leave = edge_now;
          branches(list);
          foreach (list[i])
          list[i].skips_close(which == 1 ? FR_CNT_A_SKIPPED : FR_CNT_B_SKIPPED, edge_now);
          cover_note(NOTE_DISCARD, which, 2);
          egress_state[which] = 0;
        end
      end
    endcase
  endfunction

  // Frames that discard mode may have skipped and that never came
  function automatic void settle_skips();
    for (int which = 1; which < 3; which++) begin
      frtb_expect e = egress_head(which);
      while (e != null && egress_state[which] == 0 && may_skip(
          which, e.close_edge
      )) begin
        void'(skip_head(which));
        e = egress_head(which);
      end
    end
  endfunction

  // A finished output frame against the head of the expected queue. On
  // m_rcv each branch is tried, and those that do not match are dropped.
  function automatic void compare_frame(int which, frtb_outbound o);
    string port_name = which == 0 ? "m_rcv" : which == 1 ? "m_a" : "m_b";
    frtb_model list[$];
    bit keep[$];
    bit any_match = 0;
    string why;
    frtb_expect e;
    branches(list);
    foreach (list[i]) begin
      frtb_model m = list[i];
      e = null;
      if (which == 0 && m.expect_rcv.size() != 0) e = m.expect_rcv.pop_front();
      if (which == 1 && m.expect_a.size() != 0) e = m.expect_a.pop_front();
      if (which == 2 && m.expect_b.size() != 0) e = m.expect_b.pop_front();

      // SENT counts when the expected frame's last beat leaves
      if (which != 0)
        m.count_port(which == 1 ? FR_CNT_A_SENT : FR_CNT_B_SENT, edge_now, m.count_hi(edge_now));
      if (e == null) keep.push_back(0);
      else
        keep.push_back(frame_diff(which, o, e) == "" || (e.alt != null && frame_diff(which, o, e.alt
                       ) == ""));
      if (keep[i]) any_match = 1;
      if (i == 0) begin
        if (e == null) why = "the model expects no frame";
        else why = {e.what, ": ", frame_diff(which, o, e)};
      end
    end
    check(any_match, $sformatf(
          "%s frame matches the model (%0d branches), first branch: %s", port_name, list.size(), why
          ));
    if (any_match) keep_branches(keep);
    else begin
      if (which == 0 && failed <= 40) begin
        $display("  seen: %0d beats, timestamp %h, length %0d", o.data.size(),
                 o.user[0][FR_HOST_TS_LSB+:FR_TS_W], o.user[0][13:0]);
        foreach (list[i])
        foreach (list[i].expect_rcv[k])
        if (k < 3)
          $display(
              "  branch %0d next %0d: %s, timestamp %h",
              i,
              k,
              list[i].expect_rcv[k].what,
              list[i].expect_rcv[k].ts
          );
      end
      forks.delete();
    end
  endfunction

  function automatic void out_beat(int which, ref frtb_outbound o, input logic [31:0] data,
                                   input logic [3:0] keep, input logic last,
                                   input logic [79:0] user);
    if (o == null) begin
      o = new();
      o.first_edge = edge_now;
    end
    o.data.push_back(data);
    o.keep.push_back(keep);
    o.user.push_back(user);
  endfunction

  // Latency of a frame whose first beat left at this edge, counted where the
  // egress was idle when the frame closed
  function automatic void note_latency(bit gen, longint close_edge, bit idle);
    int latency = int'(edge_now - close_edge);
    if (!idle) return;
    if (latency > (gen ? gen_latency_bound : rcv_latency_bound))
      $display(
          "%0d note: %s frame closed at edge %0d left %0d cycles later (last closes A %0d, B %0d)",
          edge_now,
          gen ? "send" : "receive",
          close_edge,
          latency,
          last_close_a,
          last_close_b
      );
    if (gen) begin
      gen_latency_count++;
      if (latency < gen_latency_min) gen_latency_min = latency;
      if (latency > gen_latency_max) gen_latency_max = latency;
      gen_latency_hist[latency]++;
    end else begin
      rcv_latency_count++;
      if (latency < rcv_latency_min) rcv_latency_min = latency;
      if (latency > rcv_latency_max) rcv_latency_max = latency;
      rcv_latency_hist[latency]++;
    end
  endfunction

  bit rcv_idle_at_close[longint];
  // a frame closed on s_b at the edge of an idle-egress s_a frame
  bit rcv_same_edge[longint];
  int same_edge_latency_max = -1;
  int same_edge_count;
  bit a_idle_at_close[longint];
  bit b_idle_at_close[longint];

  function automatic bit beat_unknown(logic [31:0] data, logic [3:0] keep, logic last);
    if ($isunknown({keep, last})) return 1;
    for (int lane = 0; lane < 4; lane++) if (keep[lane] && $isunknown(data[8*lane+:8])) return 1;
    return 0;
  endfunction

  function automatic bit sinks_ready(bit gen);
    if (gen)
      return u_sink_a.ready_percent == 100 && u_sink_b.ready_percent == 100 &&
          u_sink_a.stall_percent == 0 && u_sink_b.stall_percent == 0;
    return u_sink_rcv.ready_percent == 100 && u_sink_rcv.stall_percent == 0;
  endfunction

  // Branches that have become the same are merged
  function automatic void drop_twins();
    frtb_model list[$];
    string seen[string];
    bit keep[$];
    branches(list);
    foreach (list[i]) begin
      string text;
      list[i].prune(edge_now);
      text = list[i].signature();
      keep.push_back(!seen.exists(text));
      seen[text] = "";
    end
    keep_branches(keep);
  endfunction

  // Room for a receive beat in every branch; the first beat starts afresh
  function automatic void rx_room(int port, frtb_inbound in, bit last);
    frtb_model list[$];
    int stored = in.frame.beats() - 1;
    branches(list);
    foreach (list[i]) begin
      if (stored == 0) list[i].room_state[port] = 0;
      if (!in.en) continue;
      if (stored < 500) list[i].room_beat(port, edge_now, stored);
      if (last && in.frame.data.size() <= FR_MAX_LEN) list[i].room_last(port, edge_now);
    end
  endfunction

  function automatic void close_rx(int port, frtb_inbound in);
    frtb_model list[$];
    bit good = in.en && in.frame.data.size() <= FR_MAX_LEN && in.frame.status[FR_STATUS_GOOD];
    bit idle = model.expect_rcv.size() == 0 && out_rcv == null && m_rcv_tvalid !== 1'b1 &&
        edge_now - last_close_a > 8 && edge_now - last_close_b > 8;
    branches(list);
    if (room_trace) begin
      int beats_lo, beats_hi, frames_lo, frames_hi;
      model.held_bounds(port, edge_now, beats_lo, beats_hi, frames_lo, frames_hi);
      $display(
          "%0d room: port %0d frame of %0d octets closes, room state %0d, held %0d to %0d beats, %0d to %0d frames, %0d branches, m_rcv taken %0d",
          edge_now, port, in.frame.data.size(), model.room_state[port], beats_lo, beats_hi,
          frames_lo, frames_hi, list.size(), model.rcv_taken);
      if (frames_hi >= FR_DESC_DEPTH - 1)
        foreach (model.held[port][k])
        $display(
            "    held %0d: %0d beats, %s, closed %0d, m_rcv position %0d",
            k,
            model.held[port][k].beats,
            model.held[port][k].passed ? "passed" : "discarded",
            model.held[port][k].close,
            model.held[port][k].position
        );
    end
    foreach (list[i]) begin
      frtb_model m = list[i];
      if (m.room_state[port] == 2 && good) begin
        frtb_model trial = m.clone();
        frtb_model other;
        trial.trace = 0;
        trial.rx_frame(port, in.frame, in.en, in.looked_up, in.hit, in.stream, in.epoch);
        if (forks.size() + 1 >= fork_limit) begin
          m.note_ambiguous("more no-room outcomes open at once than the bench follows");
          other = null;
        end else other = m.clone();
        if (trial.last_pass) begin
          m.rx_frame(port, in.frame, in.en, in.looked_up, in.hit, in.stream, in.epoch);
          if (other != null)
            other.rx_frame(port, in.frame, in.en, in.looked_up, in.hit, in.stream, in.epoch, 1);
        end else begin
          m.rx_frame_either(port, in.frame, in.en, in.looked_up, in.hit, in.stream, in.epoch, 1);
          if (other != null)
            other.rx_frame_either(port, in.frame, in.en, in.looked_up, in.hit, in.stream, in.epoch,
                                  0);
        end
        if (other != null) begin
          forks.push_back(other);
          forks_made++;
        end
      end else
        m.rx_frame(port, in.frame, in.en, in.looked_up, in.hit, in.stream, in.epoch,
                   m.room_state[port] == 1);
    end
    if (forks.size() != 0) drop_twins();
    if (port && last_close_a == edge_now) rcv_same_edge[edge_now] = 1;
    if (model.expect_rcv.size() == 1) rcv_idle_at_close[edge_now] = idle;
    if (port) last_close_b = edge_now;
    else last_close_a = edge_now;
  endfunction

  // Calls that every branch takes alike
  function automatic void all_gen_frame(frtb_inbound in);
    frtb_model list[$];
    branches(list);
    foreach (list[i])
    list[i].gen_frame(in.frame, in.en, in.len_field, in.abort, in.keep_error, in.looked_up, in.hit,
                      in.stream, in.epoch, in.mask, in.keep_error_middle);
  endfunction

  function automatic void all_reg_write(bit [11:0] addr, bit [31:0] data);
    frtb_model list[$];
    branches(list);
    foreach (list[i]) list[i].reg_write(edge_now, addr, data);
  endfunction

  function automatic void all_take_now(bit take);
    frtb_model list[$];
    branches(list);
    foreach (list[i]) list[i].rcv_take_now = take;
  endfunction

  function automatic void all_rcv_beat();
    frtb_model list[$];
    branches(list);
    foreach (list[i]) list[i].rcv_taken++;
  endfunction

  function automatic void all_expire(longint now);
    frtb_model list[$];
    branches(list);
    foreach (list[i]) list[i].expire_all(now);
  endfunction

  // Send buffer room, from the release rules of the specification: a
  // committed frame is released in commit order once every egress of its
  // mask has sent it, at most 4 cycles after the last beat of its last copy,
  // and possibly while up to 12 beats of each egress are still to leave. The
  // check runs while neither egress can enter discard mode.
  //
  // The specification gives no release time for a frame with an empty mask.
  // We take it as released by 4 cycles after its commit, the bound of a
  // frame whose last copy left at the commit.
  class frtb_gen_held;
    int beats;
    bit [1:0] ports;
    longint position[2];
    longint last_edge[2];
    longint commit;
  endclass

  frtb_gen_held gen_held[$];
  longint gen_position[2];
  int gen_ready_errors;
  longint gen_ready_checked;
  longint gen_ready_full;
  // what the edge just processed allows for s_gen_tready in the next cycle:
  // 1 must be high, 0 must be low, 2 either
  int gen_ready_due = 2;

  // The unmatched frame committed at the edge before moved to other ports
  function automatic void reroute_held();
    frtb_model list[$];
    frtb_gen_held h;
    branches(list);
    foreach (list[i]) list[i].gen_rerouted = 0;
    if (gen_held.size() == 0 || gen_held[$].commit != edge_now + 1) return;
    h = gen_held[$];
    for (int e = 0; e < 2; e++) begin
      if (h.ports[e]) gen_position[e] -= beats_of(model.last_gen_length);
      if (model.last_gen_ports[e]) gen_position[e] += beats_of(model.last_gen_length);
      h.position[e] = gen_position[e];
    end
    h.ports = model.last_gen_ports;
  endfunction

  function automatic void gen_hold(int beats);
    frtb_gen_held h = new();
    h.beats  = beats;
    h.ports  = model.last_gen_ports;
    h.commit = edge_now + 2;
    for (int e = 0; e < 2; e++) begin
      if (h.ports[e]) gen_position[e] += beats_of(model.last_gen_length);
      h.position[e]  = gen_position[e];
      h.last_edge[e] = -1;
    end
    gen_held.push_back(h);
  endfunction

  function automatic int gen_room_after_edge();
    longint seen[2] = '{a_beats_seen, b_beats_seen};
    bit prev_sure = 1, prev_possible = 1;
    int beats_lo = 0, beats_hi = 0, frames_lo = 0, frames_hi = 0;
    int stored_lo, stored_hi;

    // last beats of each copy
    foreach (gen_held[i])
    for (int e = 0; e < 2; e++)
    if (gen_held[i].ports[e] && gen_held[i].last_edge[e] < 0 && seen[e] >= gen_held[i].position[e])
      gen_held[i].last_edge[e] = edge_now;
    while (gen_held.size() != 0) begin
      frtb_gen_held h = gen_held[0];
      bit sure = 1;
      for (int e = 0; e < 2; e++)
      if (h.ports[e] && (h.last_edge[e] < 0 || edge_now < h.last_edge[e] + 4)) sure = 0;
      if (h.ports == 0 && edge_now < h.commit + 4) sure = 0;
      if (!sure) break;
      void'(gen_held.pop_front());
    end
    foreach (gen_held[i]) begin
      frtb_gen_held h = gen_held[i];
      bit sure = prev_sure, possible = prev_possible;
      for (int e = 0; e < 2; e++)
      if (h.ports[e]) begin
        if (h.last_edge[e] < 0 || edge_now < h.last_edge[e] + 4) sure = 0;
        if (seen[e] + 12 < h.position[e]) possible = 0;
      end
      if (h.ports == 0 && edge_now < h.commit + 4) sure = 0;
      if (!sure) begin
        beats_hi += h.beats;
        frames_hi++;
      end
      if (!possible) begin
        beats_lo += h.beats;
        frames_lo++;
      end
      prev_sure = sure;
      prev_possible = possible;
    end

    // the frame being received, which holds no more than 501 beats if it
    // is to be dropped
    stored_lo = 0;
    stored_hi = 0;
    if (in_gen != null) begin
      stored_hi = in_gen.frame.beats();
      stored_lo = stored_hi;
      if (stored_hi > 501 || !in_gen.en || in_gen.keep_error || in_gen.len_field == 0 ||
          in_gen.len_field > FR_MAX_LEN || in_gen.frame.data.size() > in_gen.len_field ||
          (in_gen.looked_up && in_gen.hit && in_gen.len_field > FR_GEN_TAGGED_MAX))
        stored_lo = 0;
      if (u_src_gen.current != null && (u_src_gen.current.abort ||
          (u_src_gen.current.len_field >= 0 &&
           u_src_gen.current.len_field != u_src_gen.current.data.size())))
        stored_lo = 0;
      if (stored_hi > 501 && stored_lo == 0) stored_hi = 501;
    end
    if (beats_hi + stored_hi < 2 * FR_GEN_ROWS && frames_hi < FR_DESC_DEPTH) return 1;
    if (beats_lo + stored_lo >= 2 * FR_GEN_ROWS || frames_lo >= FR_DESC_DEPTH) return 0;
    return 2;
  endfunction

  // Everything seen at one edge, in the order the specification gives: first
  // beats sample the enables, then the APB write of this edge takes effect,
  // then lookups, the s_gen commit and the receive closes see it.
  always @(posedge clk) begin
    bit a_take, b_take, gen_take, rcv_take, ma_take, mb_take;
    bit apb_write_done;
    bit want_error;
    bit first;
    longint close;
    a_take = s_a_tvalid === 1'b1 && s_a_tready === 1'b1;
    b_take = s_b_tvalid === 1'b1 && s_b_tready === 1'b1;
    gen_take = s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1;
    rcv_take = m_rcv_tvalid === 1'b1 && m_rcv_tready === 1'b1;
    ma_take = m_a_tvalid === 1'b1 && m_a_tready === 1'b1;
    mb_take = m_b_tvalid === 1'b1 && m_b_tready === 1'b1;
    edge_now = cycle + 1;
    apb_write_done = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1;

    // Reset: edge r is the first to sample rst_n high. Outputs stay quiet up
    // to edge r + 1, the inputs are not ready up to r + 2, and from r + 3 on
    // s_a and s_b are always ready.
    if (rst_n !== 1'b1) reset_low_seen = 1;
    else if (reset_low_seen) begin
      reset_low_seen = 0;
      reset_edge = edge_now;
      if (model != null) model.reset_released(edge_now);
    end
    // Skipped at the first edge of the run: flops that start from a random
    // state while their asynchronous reset is already low keep that state in
    // simulation until a clock edge, which hardware does not do.
    if (edge_now > 1 && (rst_n !== 1'b1 || edge_now <= reset_edge + 1))
      check(
          m_rcv_tvalid === 1'b0 && m_a_tvalid === 1'b0 && m_b_tvalid === 1'b0 &&
            m_rcv_tlast === 1'b0 && m_a_tlast === 1'b0 && m_b_tlast === 1'b0 &&
            pready === 1'b0 && pslverr === 1'b0 && prdata === 32'd0,
          $sformatf(
          "outputs, pready, pslverr and prdata low in reset, at edge %0d (tvalid %b%b%b tlast %b%b%b pready %b pslverr %b prdata %h)",
          edge_now,
          m_rcv_tvalid,
          m_a_tvalid,
          m_b_tvalid,
          m_rcv_tlast,
          m_a_tlast,
          m_b_tlast,
          pready,
          pslverr,
          prdata
          ));
    if (edge_now == 1) begin
    end else if (rst_n !== 1'b1 || edge_now <= reset_edge + 2)
      check(s_a_tready === 1'b0 && s_b_tready === 1'b0 && s_gen_tready === 1'b0, $sformatf(
            "inputs not ready in reset, at edge %0d (tready %b%b%b)",
            edge_now,
            s_a_tready,
            s_b_tready,
            s_gen_tready
            ));
    else
      check(s_a_tready === 1'b1 && s_b_tready === 1'b1, $sformatf(
            "s_a and s_b ready out of reset, at edge %0d", edge_now));
    if (rst_n === 1'b1) begin
      if (a_take && first_take[0] < 0) first_take[0] = edge_now;
      if (b_take && first_take[1] < 0) first_take[1] = edge_now;
      if (gen_take && first_take[2] < 0) first_take[2] = edge_now;
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && first_apb_done < 0)
        first_apb_done = edge_now;
    end

    if (model == null) begin
    end else if (rst_n !== 1'b1) begin
      in_a = null;
      in_b = null;
      in_gen = null;
      out_rcv = null;
      out_a = null;
      out_b = null;
      gen_held.delete();
      gen_position  = '{a_beats_seen, b_beats_seen};
      gen_ready_due = 2;
      foreach (episodes[i]) episodes[i].delete();
      egress_state = '{0, 0, 0};
      stall_run = '{0, 0, 0};
    end else begin
      // s_gen_tready against the room left after the previous edge
      if (gen_ready_due != 2) begin
        gen_ready_checked++;
        if (gen_ready_due == 0) gen_ready_full++;
        if (s_gen_tready !== gen_ready_due[0]) begin
          gen_ready_errors++;
          check(0, $sformatf(
                "s_gen_tready is %b at edge %0d, the send buffer gives %0d",
                s_gen_tready,
                edge_now,
                gen_ready_due
                ));
        end
      end

      // First beats and the s_gen commit
      all_take_now(rcv_take);
      if (a_take) begin
        take_beat(in_a, 0, s_a_tdata, s_a_tkeep, s_a_tlast, s_a_tuser);
        rx_room(0, in_a, s_a_tlast === 1'b1);
      end
      if (b_take) begin
        take_beat(in_b, 0, s_b_tdata, s_b_tkeep, s_b_tlast, s_b_tuser);
        rx_room(1, in_b, s_b_tlast === 1'b1);
      end
      if (gen_take) take_beat(in_gen, 1, s_gen_tdata, s_gen_tkeep, s_gen_tlast, 72'(s_gen_tuser));

      // Register writes
      if (apb_write_done) begin
        want_error = model.write_error(paddr, pwdata);
        check(pslverr === want_error, $sformatf(
              "write 0x%03x = 0x%08x answers pslverr %b, expected %b",
              paddr,
              pwdata,
              pslverr,
              want_error
              ));
        if (!want_error) note_install(paddr, pwdata);
        all_reg_write(paddr, pwdata);
        if (model.gen_rerouted) reroute_held();
      end

      // Lookups
      if (a_take) maybe_lookup(in_a, 0, s_a_tlast === 1'b1);
      if (b_take) maybe_lookup(in_b, 0, s_b_tlast === 1'b1);
      if (gen_take) maybe_lookup(in_gen, 1, s_gen_tlast === 1'b1);

      // The s_gen commit sees an install that completes at its own edge
      if (gen_take && s_gen_tlast === 1'b1) begin
        a_idle_at_close[edge_now] = model.expect_a.size() == 0 && out_a == null &&
            m_a_tvalid !== 1'b1;
        b_idle_at_close[edge_now] = model.expect_b.size() == 0 && out_b == null &&
            m_b_tvalid !== 1'b1;
        all_gen_frame(in_gen);
        if (model.last_gen_committed) gen_hold(in_gen.frame.beats());
        in_gen = null;
      end

      // Receive closes, A before B
      if (a_take && s_a_tlast === 1'b1) begin
        close_rx(0, in_a);
        in_a = null;
      end
      if (b_take && s_b_tlast === 1'b1) begin
        close_rx(1, in_b);
        in_b = null;
      end

      // Outputs
      if (rcv_take) begin
        first = out_rcv == null;
        out_beat(0, out_rcv, m_rcv_tdata, m_rcv_tkeep, m_rcv_tlast, m_rcv_tuser);
        rcv_beats_seen++;
        all_rcv_beat();
        if (first && model.expect_rcv.size() != 0) begin
          close = model.expect_rcv[0].close_edge;
          if (rcv_same_edge.exists(
                  close
              ) && rcv_idle_at_close.exists(
                  close
              ) && rcv_idle_at_close[close] && sinks_ready(
                  0
              )) begin
            same_edge_count++;
            if (edge_now - close > same_edge_latency_max) same_edge_latency_max = edge_now - close;
          end else
            note_latency(0, close, rcv_idle_at_close.exists(close
                         ) && rcv_idle_at_close[close] && sinks_ready(0));
        end
        if (m_rcv_tlast === 1'b1) begin
          out_rcv.last_edge = edge_now;
          if (compare_out[0]) compare_frame(0, out_rcv);
          if (!compare_out[0] || keep_seen) seen_out[0].push_back(out_rcv);
          rcv_frames_seen++;
          out_rcv = null;
        end
      end
      if (ma_take) begin
        first = out_a == null;
        out_beat(1, out_a, m_a_tdata, m_a_tkeep, m_a_tlast, 80'(m_a_tuser));
        a_beats_seen++;
        if (first && model.expect_a.size() != 0) begin
          close = model.expect_a[0].close_edge;
          note_latency(1, close, a_idle_at_close.exists(close
                       ) && a_idle_at_close[close] && sinks_ready(1));
        end
        if (m_a_tlast === 1'b1) begin
          out_a.last_edge = edge_now;
          if (compare_out[1]) egress_frame(1, out_a);
          if (!compare_out[1] || keep_seen) seen_out[1].push_back(out_a);
          a_frames_seen++;
          out_a = null;
        end
      end
      if (mb_take) begin
        first = out_b == null;
        out_beat(2, out_b, m_b_tdata, m_b_tkeep, m_b_tlast, 80'(m_b_tuser));
        b_beats_seen++;
        if (first && model.expect_b.size() != 0) begin
          close = model.expect_b[0].close_edge;
          note_latency(1, close, b_idle_at_close.exists(close
                       ) && b_idle_at_close[close] && sinks_ready(1));
        end
        if (m_b_tlast === 1'b1) begin
          out_b.last_edge = edge_now;
          if (compare_out[2]) egress_frame(2, out_b);
          if (!compare_out[2] || keep_seen) seen_out[2].push_back(out_b);
          b_frames_seen++;
          out_b = null;
        end
      end

      // Output beats are known, except the lanes of a last beat beyond its tkeep
      check(!(m_rcv_tvalid === 1'b1 && (beat_unknown(m_rcv_tdata, m_rcv_tkeep, m_rcv_tlast
            ) || $isunknown(m_rcv_tuser))), "m_rcv beat is known");
      check(!(m_a_tvalid === 1'b1 && (beat_unknown(m_a_tdata, m_a_tkeep, m_a_tlast) || $isunknown(
            m_a_tuser))), "m_a beat is known");
      check(!(m_b_tvalid === 1'b1 && (beat_unknown(m_b_tdata, m_b_tkeep, m_b_tlast) || $isunknown(
            m_b_tuser))), "m_b beat is known");

      follow_discard(1, m_a_tvalid, m_a_tready, m_a_tlast);
      follow_discard(2, m_b_tvalid, m_b_tready, m_b_tlast);

      // room for s_gen in the next cycle
      if (compare_out[1] && compare_out[2] && gen_room_known && model.stall_cycles >= 10_000 &&
          edge_now >= reset_edge + 2)
        gen_ready_due = gen_room_after_edge();
      else gen_ready_due = 2;
    end
  end

  // Held beats must not change until taken
  logic [31+4+1+80:0] rcv_held, a_held, b_held;
  bit rcv_holding, a_holding, b_holding;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      rcv_holding <= 0;
      a_holding   <= 0;
      b_holding   <= 0;
    end else begin
      if (rcv_holding)
        check(
            m_rcv_tvalid === 1'b1 && {m_rcv_tdata, m_rcv_tkeep, m_rcv_tlast, m_rcv_tuser} ===
              rcv_held,
            "m_rcv holds its beat until taken");
      if (a_holding)
        check(m_a_tvalid === 1'b1 && {m_a_tdata, m_a_tkeep, m_a_tlast, 80'(m_a_tuser)} === a_held,
              "m_a holds its beat until taken");
      if (b_holding)
        check(m_b_tvalid === 1'b1 && {m_b_tdata, m_b_tkeep, m_b_tlast, 80'(m_b_tuser)} === b_held,
              "m_b holds its beat until taken");
      rcv_holding <= m_rcv_tvalid === 1'b1 && m_rcv_tready !== 1'b1;
      rcv_held <= {m_rcv_tdata, m_rcv_tkeep, m_rcv_tlast, m_rcv_tuser};
      a_holding <= m_a_tvalid === 1'b1 && m_a_tready !== 1'b1;
      a_held <= {m_a_tdata, m_a_tkeep, m_a_tlast, 80'(m_a_tuser)};
      b_holding <= m_b_tvalid === 1'b1 && m_b_tready !== 1'b1;
      b_held <= {m_b_tdata, m_b_tkeep, m_b_tlast, 80'(m_b_tuser)};
    end
  end

  // Paths hand their due frames to the sources
  bit paths_flush;
  frtb_frame due_a[$];
  frtb_frame due_b[$];
  always @(posedge clk) begin
    if (path_a != null && rst_n === 1'b1) begin
      due_a.delete();
      due_b.delete();
      path_a.release_due(cycle, paths_flush, due_a);
      path_b.release_due(cycle, paths_flush, due_b);
      foreach (due_a[i]) u_src_a.pending.push_back(due_a[i]);
      foreach (due_b[i]) u_src_b.pending.push_back(due_b[i]);
    end
  end

  // Reset
  always @(negedge rst_n) begin
    if (model != null) model.reset();
    forks.delete();
    if (path_a != null) begin
      path_a.held.delete();
      path_a.due.delete();
      path_a.held_back.delete();
      path_b.held.delete();
      path_b.due.delete();
      path_b.held_back.delete();
    end
  end

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    wait_ready();
  endtask

  // First cycle in which the inputs accept beats after a reset
  task automatic wait_ready();
    int waited = 0;
    while (s_gen_tready !== 1'b1 && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    check(s_gen_tready === 1'b1, "s_gen ready within 64 cycles of reset");
    @(negedge clk);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      check(0, $sformatf("watchdog fired after %0d cycles", cycle));
      end_test();
    end
  end

  // Registers. One process drives the APB master for every caller, so that
  // a register access stays a few lines where Verilator inlines it.
  class frtb_apb_request;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit error;
    bit done;
  endclass

  frtb_apb_request apb_requests[$];

  initial begin
    frtb_apb_request request;
    forever begin
      wait (apb_requests.size() != 0);
      request = apb_requests[0];
      u_apb.access(request.write, request.addr, request.wdata, request.rdata, request.error);
      if (trace)
        $display(
            "%0d apb %s 0x%03x = 0x%08x, pslverr %0d",
            cycle,
            request.write ? "write" : "read",
            request.addr,
            request.write ? request.wdata : request.rdata,
            request.error
        );
      request.done = 1;
      void'(apb_requests.pop_front());
    end
  end

  task automatic reg_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    frtb_apb_request request = new();
    request.write = write;
    request.addr  = addr;
    request.wdata = wdata;
    apb_requests.push_back(request);
    wait (request.done);
    rdata = request.rdata;
    error = request.error;
  endtask

  task automatic reg_write_status(bit [11:0] addr, bit [31:0] data, output bit error);
    bit [31:0] rdata;
    reg_access(1, addr, data, rdata, error);
  endtask

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit error;
    bit [31:0] rdata;
    reg_access(1, addr, data, rdata, error);
    if (error) check(0, $sformatf("write 0x%03x without pslverr", addr));
  endtask

  task automatic reg_read_status(bit [11:0] addr, output bit [31:0] data, output bit error);
    reg_access(0, addr, 0, data, error);
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    reg_access(0, addr, 0, data, error);
    if (error) check(0, $sformatf("read 0x%03x without pslverr", addr));
  endtask

  // A read whose value the model knows, sampled at the edge that completes it
  task automatic reg_check(bit [11:0] addr);
    bit [31:0] value;
    string want;
    reg_read(addr, value);
    check(read_allowed(addr, cycle, value, want), $sformatf(
          "read 0x%03x = 0x%08x at edge %0d, model %s", addr, value, cycle, want));
  endtask

  // Tables and stream settings
  task automatic install_rcv(int index, bit [47:0] da, bit vlan, bit [11:0] vid, bit valid = 1);
    reg_write(FR_REG_RCV_DA_HI, 32'(da[47:32]));
    reg_write(FR_REG_RCV_DA_LO, da[31:0]);
    reg_write(FR_REG_RCV_VLAN, 32'(vid) | 32'(vlan) << FR_VLAN_PRESENT);
    reg_write(FR_REG_RCV_INSTALL, 32'(index) | 32'(valid) << FR_INSTALL_VALID);
  endtask

  task automatic install_gen(int index, bit [47:0] da, bit vlan, bit [11:0] vid, bit [1:0] mask,
                             bit valid = 1);
    reg_write(FR_REG_GEN_DA_HI, 32'(da[47:32]));
    reg_write(FR_REG_GEN_DA_LO, da[31:0]);
    reg_write(FR_REG_GEN_VLAN,
              32'(vid) | 32'(vlan) << FR_VLAN_PRESENT | 32'(mask) << FR_VLAN_MASK_LSB);
    reg_write(FR_REG_GEN_INSTALL, 32'(index) | 32'(valid) << FR_INSTALL_VALID);
  endtask

  task automatic set_stream(int index, int hist_len, bit take_no_seq, int reset_ticks);
    reg_write(FR_REG_STREAM + 12'(16 * index),
              32'(hist_len) | 32'(take_no_seq) << FR_RCFG_TAKE_NO_SEQ);
    reg_write(FR_REG_STREAM + 12'(16 * index + 4), 32'(reset_ticks));
  endtask

  task automatic stream_reset(int s);
    reg_write(FR_REG_STREAM_CMD, 32'(s) | 32'(1) << FR_SCMD_RESET);
  endtask

  task automatic stream_clear(int s);
    reg_write(FR_REG_STREAM_CMD, 32'(s) | 32'(1) << FR_SCMD_CLEAR);
  endtask

  task automatic read_rcvy(int s, int index, output bit [31:0] value);
    reg_read(FR_REG_RCVY_CNT + 12'(32 * s + 4 * index), value);
  endtask

  task automatic set_ctrl(bit rcv_en, bit gen_en, bit strip, bit [1:0] default_ports);
    reg_write(FR_REG_CTRL,
              32'(rcv_en) << FR_CTRL_RCV_EN | 32'(gen_en) << FR_CTRL_GEN_EN |
              32'(strip) << FR_CTRL_STRIP | 32'(default_ports) << FR_CTRL_DEFAULT_LSB);
  endtask

  // Stream keys the talker and the host use: receive stream i and generation
  // stream i, each DA unique
  bit [47:0] rcv_da[FR_STREAMS];
  bit rcv_vlan[FR_STREAMS];
  bit [11:0] rcv_vid[FR_STREAMS];
  bit [15:0] talk_seq[FR_STREAMS];
  bit [47:0] gen_da[FR_STREAMS];
  bit gen_vlan[FR_STREAMS];
  bit [11:0] gen_vid[FR_STREAMS];
  bit [1:0] gen_mask_of[FR_STREAMS];

  function automatic void draw_keys();
    for (int s = 0; s < FR_STREAMS; s++) begin
      rcv_da[s] = {8'h01, 8'h1B, 8'h19, 8'(s), 16'(rnd())};
      rcv_vlan[s] = chance(50);
      rcv_vid[s] = 12'(rnd());
      gen_da[s] = {8'h01, 8'h80, 8'hC2, 8'(s), 16'(rnd())};
      gen_vlan[s] = chance(50);
      gen_vid[s] = 12'(rnd());
      gen_mask_of[s] = 2'd3;
    end
  endfunction

  // Frames
  function automatic frtb_frame new_frame(bit [47:0] da, bit vlan, bit [11:0] vid, bit has_tag,
                                          bit [15:0] seq, int length);
    frtb_frame f = build_frame(da, vlan, vid, has_tag, seq, length);
    f.id = frame_id++;
    return f;
  endfunction

  function automatic frtb_frame new_raw(int length);
    frtb_frame f = new();
    f.id = frame_id++;
    repeat (length) f.data.push_back(8'(rnd()));
    f.ts = {rnd(), rnd()};
    return f;
  endfunction

  function automatic void send_a(frtb_frame f);
    u_src_a.pending.push_back(f);
  endfunction

  function automatic void send_b(frtb_frame f);
    u_src_b.pending.push_back(f);
  endfunction

  function automatic void send_both(frtb_frame f);
    frtb_frame twin = f.copy();
    twin.ts = {rnd(), rnd()};
    u_src_a.pending.push_back(f);
    u_src_b.pending.push_back(twin);
  endfunction

  function automatic void send_gen(frtb_frame f);
    u_src_gen.pending.push_back(f);
  endfunction

  function automatic int random_length(int lo, int hi);
    int pick = rnd_range(0, 99);
    if (pick < 30) return rnd_range(lo, (lo + 40 < hi) ? lo + 40 : hi);
    if (pick < 60) return rnd_range(lo, (hi < 300) ? hi : 300);
    return rnd_range(lo, hi);
  endfunction

  // Talker: the next tagged frame of receive stream s, through both paths
  function automatic frtb_frame talk_frame(int s, int length);
    frtb_frame f = new_frame(rcv_da[s], rcv_vlan[s], rcv_vid[s], 1, talk_seq[s], length);
    f.stream = s;
    talk_seq[s]++;
    return f;
  endfunction

  // Talker impairments: one copy of a frame lost, or given bad status
  int talker_loss_percent;
  int talker_bad_percent;
  int talker_lost;
  int talker_bad;

  function automatic void talk(int s, int length);
    frtb_frame f = talk_frame(s, length);
    frtb_frame harmed = f.copy();
    bit which = rnd() & 1;
    if (chance(talker_loss_percent)) begin
      harmed = null;
      talker_lost++;
    end else if (chance(talker_bad_percent)) begin
      harmed.status = 8'(rnd()) & 8'hFE;
      talker_bad++;
    end
    if (harmed != null) begin
      if (which) path_a.offer(harmed, cycle);
      else path_b.offer(harmed, cycle);
    end
    if (which) path_b.offer(f, cycle);
    else path_a.offer(f, cycle);
  endfunction

  // Host: a frame of generation stream s
  function automatic frtb_frame host_frame(int s, int length);
    frtb_frame f = new_frame(gen_da[s], gen_vlan[s], gen_vid[s], 0, 0, length);
    f.stream = s;
    return f;
  endfunction

  // Waiting
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  function automatic bit inputs_idle();
    return u_src_a.idle() && u_src_b.idle() && u_src_gen.idle() && path_a.empty() && path_b.empty();
  endfunction

  // Inputs drained, every expected frame out, and a quiet spell
  // Range of a port counter (index below FR_CNT_NUM) or of recovery counter
  // j of stream s (index FR_CNT_NUM + 8 * s + j) over the branches
  function automatic void counter_range(int index, output longint low, output longint high);
    frtb_model list[$];
    branches(list);
    low  = 64'h7FFF_FFFF_FFFF;
    high = 0;
    foreach (list[i]) begin
      longint value, slack;
      if (index < FR_CNT_NUM) begin
        value = list[i].port_cnt[index];
        slack = list[i].port_slack[index];
      end else begin
        value = list[i].rec[(index-FR_CNT_NUM)/8].counters[(index-FR_CNT_NUM)%8];
        slack = list[i].rc_slack[(index-FR_CNT_NUM)/8][(index-FR_CNT_NUM)%8];
      end
      if (value < low) low = value;
      if (value + slack > high) high = value + slack;
    end
  endfunction

  // Frames of an egress that discard mode may skip before the model knows
  function automatic int skips_open(int which);
    frtb_expect queue[$];
    int count = 0;
    if (which == 1) queue = model.expect_a;
    else queue = model.expect_b;
    foreach (queue[i])
    if (egress_state[which] != 0 || may_skip(which, queue[i].close_edge)) count++;
    return count;
  endfunction

  // A read that completes at edge c shows the state after edge c - 1
  localparam int READ_LAG = 1;

  // A read of a port counter, GEN_SEQ or GEN_SENT that completes at edge c,
  // or of any register the model knows, against every branch
  function automatic bit read_allowed(bit [11:0] addr, longint c, bit [31:0] value,
                                      output string want);
    frtb_model list[$];
    bit [11:0] a = {addr[11:2], 2'b00};
    int index = (a - FR_REG_CNT_BASE) >> 2;
    int extra = 0;
    if (a == FR_REG_CNT_BASE + 4 * FR_CNT_A_SKIPPED) extra = skips_open(1);
    if (a == FR_REG_CNT_BASE + 4 * FR_CNT_B_SKIPPED) extra = skips_open(2);
    branches(list);
    want = "";
    foreach (list[i]) begin
      string text;
      bit ok = list[i].read_check(addr, c - READ_LAG, value, text);
      if (!ok && extra != 0) begin
        longint low, high;
        list[i].port_read_range(index, c - READ_LAG, low, high);
        ok   = value >= low && value <= high + extra;
        text = $sformatf("%s, or up to %0d more skipped", text, extra);
      end
      if (i == 0) want = text;
      if (ok) return 1;
    end
    return 0;
  endfunction

  function automatic bit some_branch_done();
    frtb_model list[$];
    branches(list);
    foreach (list[i]) if (list[i].outstanding() == 0) return 1;
    return 0;
  endfunction

  task automatic wait_idle(int quiet_cycles = 200, longint limit = 400_000);
    int quiet = 0;
    int silent = 0;
    longint start = cycle;
    frtb_model list[$];
    bit keep[$];
    paths_flush = 1;
    while (quiet < quiet_cycles && cycle - start < limit) begin
      @(posedge clk);
      if (inputs_idle() && m_rcv_tvalid !== 1'b1 && m_a_tvalid !== 1'b1 && m_b_tvalid !== 1'b1)
        silent++;
      else silent = 0;
      // frames that discard mode may skip and that have not come by now were skipped
      if (silent == 100) settle_skips();
      if (silent > 0 && some_branch_done()) quiet++;
      else quiet = 0;
    end
    paths_flush = 0;

    if (quiet >= quiet_cycles) begin
      gen_held.delete();
      gen_position   = '{a_beats_seen, b_beats_seen};
      gen_room_known = 1;
    end

    // branches still waiting for frames are ruled out
    branches(list);
    foreach (list[i]) keep.push_back(list[i].outstanding() == 0);
    keep_branches(keep);
    check(quiet >= quiet_cycles, $sformatf(
          "traffic drained within %0d cycles (%0d m_rcv, %0d m_a, %0d m_b frames still expected)",
          limit,
          model.expect_rcv.size(),
          model.expect_a.size(),
          model.expect_b.size()
          ));
  endtask

  // Counters and readable state against the model
  // Mismatches of one branch against the counters read, where a count
  // within the branch's slack is taken as what happened
  function automatic int branch_mismatches(frtb_model m, bit [31:0] ports[FR_CNT_NUM],
                                           longint edges[FR_CNT_NUM],
                                           bit [31:0] words[FR_STREAMS][8], bit report);
    int count = 0;
    for (int i = 0; i < FR_CNT_NUM; i++) begin
      longint low, high;
      m.port_read_range(i, edges[i] - READ_LAG, low, high);
      if (ports[i] < low || ports[i] > high) begin
        count++;
        if (report)
          check(0, $sformatf(
                "port counter %0d reads %0d at edge %0d, model %0d to %0d",
                i,
                ports[i],
                edges[i],
                low,
                high
                ));
      end
    end
    for (int s = 0; s < FR_STREAMS; s++)
    for (int i = 0; i <= FR_RC_STATE; i++) begin
      bit [31:0] want;
      int unsigned slack = (i < FR_RC_NUM) ? m.rc_slack[s][i] : 0;
      void'(m.read_value(FR_REG_RCVY_CNT + 12'(32 * s + 4 * i), want));
      if (words[s][i] < want || words[s][i] > want + slack) begin
        count++;
        if (report)
          check(0, $sformatf(
                "stream %0d recovery word %0d reads 0x%08x, model 0x%08x (slack %0d)",
                s,
                i,
                words[s][i],
                want,
                slack
                ));
      end
    end
    return count;
  endfunction

  task automatic check_counters();
    bit [31:0] ports[FR_CNT_NUM];
    longint edges[FR_CNT_NUM];
    bit [31:0] words[FR_STREAMS][8];
    frtb_model list[$];
    int best = 0;
    bit keep[$];
    all_expire(cycle);
    for (int i = 0; i < FR_CNT_NUM; i++) begin
      reg_read(FR_REG_CNT_BASE + 12'(4 * i), ports[i]);
      edges[i] = cycle;
    end
    for (int s = 0; s < FR_STREAMS; s++)
      for (int i = 0; i <= FR_RC_STATE; i++) read_rcvy(s, i, words[s][i]);

    // the first branch that explains every count stays
    branches(list);
    foreach (list[i])
      if (branch_mismatches(list[i], ports, edges, words, 0) == 0) begin
        best = i;
        break;
      end
    foreach (list[i]) keep.push_back(i == best);
    keep_branches(keep);
    check(branch_mismatches(model, ports, edges, words, 1) == 0, "counters match the model");

    // counts inside the slack become exact from here on
    for (int i = 0; i < FR_CNT_NUM; i++)
      model.resolve_port(i, edges[i] - READ_LAG, ports[i]);
    for (int s = 0; s < FR_STREAMS; s++)
      for (int i = 0; i < FR_RC_NUM; i++)
        if (words[s][i] >= model.rec[s].counters[i] &&
        words[s][i] <= model.rec[s].counters[i] + model.rc_slack[s][i]) begin
          model.rec[s].counters[i] = words[s][i];
          model.rc_slack[s][i] = 0;
        end

    for (int s = 0; s < FR_STREAMS; s++) begin
      for (int i = 0; i < 4; i++) reg_check(FR_REG_STREAM + 12'(16 * s + 4 * i));
      for (int i = 0; i < 3; i++) begin
        reg_check(FR_REG_RCV_TABLE + 12'(16 * s + 4 * i));
        reg_check(FR_REG_GEN_TABLE + 12'(16 * s + 4 * i));
      end
    end
    reg_check(FR_REG_ID);
    reg_check(FR_REG_CTRL);
    reg_check(FR_REG_TICK_CYCLES);
    reg_check(FR_REG_STALL_CYCLES);
  endtask

  function automatic void print_latency(string what, int hist[int]);
    string text = "";
    foreach (hist[k]) text = {text, $sformatf(" %0d:%0d", k, hist[k])};
    $display("%s: latency histogram (cycles:frames)%s", run_name, text);
  endfunction

  bit ending;

  task automatic end_test();
    if (ending) return;
    ending = 1;
    failed += model.errors;
    if (model.ambiguous != 0 && !allow_ambiguous)
      check(0, $sformatf("%0d stimulus events left the outcome open", model.ambiguous));
    $display(
        "%s: %0d receive events, %0d passed, %0d discarded, %0d timer resets; %0d m_rcv, %0d m_a, %0d m_b frames",
        run_name, model.events, model.passes, model.discards, model.resets_by_timer,
        rcv_frames_seen, a_frames_seen, b_frames_seen);
    if (path_a != null)
      $display(
          "%s: talker %0d lost, %0d bad; %s; %s",
          run_name,
          talker_lost,
          talker_bad,
          path_a.summary(),
          path_b.summary()
      );
    $display("%s: port counters %p", run_name, model.port_cnt);
    $display("%s: %0d model branches opened for an open no-room outcome", run_name, forks_made);
    $display("%s: s_gen_tready checked against the send buffer in %0d cycles, %0d of them full",
             run_name, gen_ready_checked, gen_ready_full);
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    if (failed != 0) $error("%s failed", run_name);
    $finish;
  endtask

  task automatic finish_test();
    wait_idle();
    check_counters();
    check(model.outstanding() == 0, "no expected frame left over");
    check(u_apb.unknown_reads == 0, "APB read with unknown prdata or pslverr");
    end_test();
  endtask

  `include "mms_frtb_directed.svh"
  `include "mms_frtb_registers.svh"
  `include "mms_frtb_edges.svh"
  `include "mms_frtb_coverage.svh"
  `include "mms_frtb_review.svh"
  `include "mms_frtb_counters.svh"
  `include "mms_frtb_tests.svh"

  initial begin
    string text;
    if ($value$plusargs("test=%s", text)) test_name = text;
    if ($value$plusargs("name=%s", text)) run_name = text;
    else run_name = test_name;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    trace = $test$plusargs("trace");
    room_trace = $test$plusargs("room_trace");
    rng_seed(seed);
    model = new();
    model.trace = trace;
    // the read-ahead of the m_rcv egress that the specification allows
    void'($value$plusargs("release_ahead=%d", model.release_ahead));
    path_a = new("A");
    path_b = new("B");
    draw_keys();

    // a real falling edge before the first clock edge, so that the reset acts at once
    #0.5 rst_n = 1'b0;
    apply_reset(rnd_range(3, 10));
    run_test(test_name);
    finish_test();
  end

endmodule
