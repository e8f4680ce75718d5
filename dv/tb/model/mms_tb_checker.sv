// Passive checker of the receive block against the reference model
`timescale 1ns / 1ps
module mms_tb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] xgmii_rxd,
    input logic [ 3:0] xgmii_rxc,
    input logic        xgmii_rx_dv,
    input logic [63:0] ptp_time,
    input logic        m_exp_tvalid,
    input logic        m_exp_tready,
    input logic [31:0] m_exp_tdata,
    input logic [ 3:0] m_exp_tkeep,
    input logic        m_exp_tlast,
    input logic [71:0] m_exp_tuser,
    input logic        m_pre_tvalid,
    input logic        m_pre_tready,
    input logic [31:0] m_pre_tdata,
    input logic [ 3:0] m_pre_tkeep,
    input logic        m_pre_tlast,
    input logic [71:0] m_pre_tuser,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        vr_verify_rcvd,
    input logic        vr_respond_rcvd
);

  import mms_model_pkg::*;

  localparam int MAX_HYPOTHESES = 32;
  localparam int QUIET_CYCLES = 64;
  localparam int FULL_STALLS = 29;

  string stream_name[2] = '{"express", "preemptable"};

  mms_ref_model hyp[$];
  mms_frame collecting[2];
  mms_frame observed[2][$];

  int error_count;
  bit verbose;
  longint cycle;
  int edges_high;
  bit active;
  longint last_dv_cycle = -1;
  int strobe_period = 10;
  bit counters_known = 1;
  longint last_counter_event = -1000;

  // output stream state
  longint idle_run[2];
  longint last_beat_cycle[2] = '{-1000, -1000};
  int busy_stalls[2];
  bit maybe_full[2];
  longint full_start[2][$];
  longint full_end[2][$];
  bit held[2];
  logic [108:0] held_beat[2];

  // tallies for the report
  int words_taken, mpackets_seen, writes_seen, reads_seen;
  int reads_register_compared, reads_counter_compared, reads_counter_skipped;
  int reads_status_partial;
  int frames_matched[2], frames_truncated[2], frames_dropped[2], beats_seen[2];
  int pulses_matched;
  int config_forks, expiry_forks, pre_en_forks, hypotheses_merged, hypotheses_lost;
  int hypotheses_discarded, ambiguous_frames;
  int resets_seen;

  // ------------------------------------------------------------------
  // Coverage

  kind_e cov_kind;
  reject_e cov_reason;
  int cov_end_lanes;
  verdict_e cov_verdict;
  bit cov_error_tag;
  asm_e cov_from;
  asm_event_e cov_event;
  int cov_stream;
  int cov_status_bit;
  int cov_counter;
  int cov_period;
  int cov_buffer_event;
  asm_e cov_reset_state;
  bit cov_reset_in_mpacket;

  covergroup cg_mpacket;
    cp_kind: coverpoint cov_kind {
      bins express = {K_EXPRESS};
      bins start = {K_START};
      bins cont = {K_CONT};
      bins verify = {K_VERIFY};
      bins respond = {K_RESPOND};
      bins reject = {K_REJECT};
    }
    cp_reason: coverpoint cov_reason {
      bins none = {R_NONE};
      bins short = {R_SHORT};
      bins preamble = {R_PREAMBLE};
      bins disabled = {R_DISABLED};
      bins smd = {R_SMD};
      bins frag = {R_FRAG};
    }
    cp_end_lanes: coverpoint cov_end_lanes {bins lanes[] = {[0 : 4]};}
    cp_verdict: coverpoint cov_verdict iff (cov_kind != K_REJECT) {
      bins final_fcs = {V_FINAL};
      bins nonfinal = {V_NONFINAL};
      bins bad = {V_BAD};
    }
    cp_judged_kind: coverpoint cov_kind {
      bins express = {K_EXPRESS};
      bins start = {K_START};
      bins cont = {K_CONT};
      bins verify = {K_VERIFY};
      bins respond = {K_RESPOND};
      ignore_bins reject = {K_REJECT};  // a rejected mPacket has no CRC run, so it gets no verdict
    }
    cp_error_tag: coverpoint cov_error_tag {bins untagged = {0}; bins error_tagged = {1};}
    x_kind_end: cross cp_kind, cp_end_lanes;
    x_kind_verdict: cross cp_judged_kind, cp_verdict;
    x_kind_tag: cross cp_kind, cp_error_tag;
  endgroup

  covergroup cg_assembly;
    cp_from: coverpoint cov_from {
      bins idle = {AS_IDLE};
      bins open = {AS_OPEN};
      bins pending = {AS_PENDING};
      bins discard = {AS_DISCARD};
    }
    cp_event: coverpoint cov_event {
      bins start = {EV_START};
      bins cont_match = {EV_CONT_MATCH};
      bins cont_other = {EV_CONT_OTHER};
      bins final_fcs = {EV_FINAL};
      bins nonfinal = {EV_NONFINAL};
      bins bad_or_tag = {EV_BAD_OR_TAG};
      bins reject = {EV_REJECT};
      bins verify_respond = {EV_VR};
      bins expiry = {EV_EXPIRY};
      bins pre_en = {EV_PRE_EN};
      bins line_error = {EV_LINE_ERROR};
    }

    // Transitions, one coverpoint per state, so that impossible pairs can be left out
    in_idle: coverpoint cov_event iff (cov_from == AS_IDLE) {
      bins start = {EV_START};
      bins cont_other = {EV_CONT_OTHER};
      bins final_fcs = {EV_FINAL};
      bins nonfinal = {EV_NONFINAL};
      bins bad_or_tag = {EV_BAD_OR_TAG};
      bins reject = {EV_REJECT};
      bins verify_respond = {EV_VR};
      bins line_error = {EV_LINE_ERROR};
      ignore_bins cont_match = {EV_CONT_MATCH};  // idle holds no frame number or frag count to match
      ignore_bins expiry = {EV_EXPIRY};  // no wait runs in idle
      ignore_bins pre_en = {EV_PRE_EN};  // a cleared PRE_EN has nothing to close in idle
    }
    in_open: coverpoint cov_event iff (cov_from == AS_OPEN) {
      bins start = {EV_START};
      bins cont_match = {EV_CONT_MATCH};
      bins cont_other = {EV_CONT_OTHER};
      bins final_fcs = {EV_FINAL};
      bins nonfinal = {EV_NONFINAL};
      bins bad_or_tag = {EV_BAD_OR_TAG};
      bins reject = {EV_REJECT};
      bins verify_respond = {EV_VR};
      bins expiry = {EV_EXPIRY};
      bins pre_en = {EV_PRE_EN};
      bins line_error = {EV_LINE_ERROR};
    }
    in_pending: coverpoint cov_event iff (cov_from == AS_PENDING) {
      bins start = {EV_START};
      bins cont_match = {EV_CONT_MATCH};
      bins cont_other = {EV_CONT_OTHER};
      bins reject = {EV_REJECT};
      bins verify_respond = {EV_VR};
      bins expiry = {EV_EXPIRY};
      bins pre_en = {EV_PRE_EN};
      bins line_error = {EV_LINE_ERROR};
      ignore_bins verdict = {EV_FINAL, EV_NONFINAL, EV_BAD_OR_TAG};  // an SMD-S or SMD-C header leaves pending before its verdict
    }
    in_discard: coverpoint cov_event iff (cov_from == AS_DISCARD) {
      bins start = {EV_START};
      bins cont_match = {EV_CONT_MATCH};
      bins cont_other = {EV_CONT_OTHER};
      bins final_fcs = {EV_FINAL};
      bins nonfinal = {EV_NONFINAL};
      bins bad_or_tag = {EV_BAD_OR_TAG};
      bins reject = {EV_REJECT};
      bins verify_respond = {EV_VR};
      bins expiry = {EV_EXPIRY};
      bins pre_en = {EV_PRE_EN};
      bins line_error = {EV_LINE_ERROR};
    }
  endgroup

  covergroup cg_status;
    cp_stream: coverpoint cov_stream {bins stream[] = {[0 : 1]};}
    cp_bit: coverpoint cov_status_bit {bins status_bit[] = {[0 : 7]};}
    express_bit: coverpoint cov_status_bit iff (cov_stream == S_EXP) {
      bins status_bit[] = {[0 : 5]};
      ignore_bins preemptable_only = {6, 7};  // assembly error and unconfirmed exist on the preemptable stream only
    }
    preemptable_bit: coverpoint cov_status_bit iff (cov_stream == S_PRE) {
      bins status_bit[] = {[0 : 7]};
    }
  endgroup

  covergroup cg_counter;
    cp_counter: coverpoint cov_counter {bins counter[] = {[0 : NUM_COUNTERS - 1]};}
  endgroup

  covergroup cg_rate;
    cp_period: coverpoint cov_period {bins period[] = {1, 2, 4, 10};}
    cp_kind: coverpoint cov_kind {
      bins express = {K_EXPRESS};
      bins start = {K_START};
      bins cont = {K_CONT};
      bins verify = {K_VERIFY};
      bins respond = {K_RESPOND};
      bins reject = {K_REJECT};
    }
    x_period_kind: cross cp_period, cp_kind;
  endgroup

  covergroup cg_buffer;
    cp_stream: coverpoint cov_stream {bins stream[] = {[0 : 1]};}
    cp_event: coverpoint cov_buffer_event {bins truncated = {0}; bins dropped = {1};}
    x_stream_event: cross cp_stream, cp_event;
  endgroup

  covergroup cg_reset;
    cp_state: coverpoint cov_reset_state {
      bins idle = {AS_IDLE};
      bins open = {AS_OPEN};
      bins pending = {AS_PENDING};
      bins discard = {AS_DISCARD};
    }
    cp_in_mpacket: coverpoint cov_reset_in_mpacket {bins between = {0}; bins within_mpacket = {1};}
    x_state_line: cross cp_state, cp_in_mpacket;
  endgroup

  cg_mpacket cov_mpacket = new();
  cg_assembly cov_assembly = new();
  cg_status cov_status = new();
  cg_counter cov_counters = new();
  cg_rate cov_rate = new();
  cg_buffer cov_buffer = new();
  cg_reset cov_reset = new();

  function automatic void sample_coverage();
    mms_ref_model h = hyp[0];
    foreach (h.mpacket_log[i]) begin
      cov_kind = h.mpacket_log[i].kind;
      cov_reason = h.mpacket_log[i].reason;
      cov_end_lanes = h.mpacket_log[i].end_lanes;
      cov_verdict = h.mpacket_log[i].verdict;
      cov_error_tag = h.mpacket_log[i].error_tag;
      cov_period = strobe_period;
      cov_mpacket.sample();
      cov_rate.sample();
      mpackets_seen++;
    end
    foreach (h.asm_log[i]) begin
      cov_from = h.asm_log[i].from;
      cov_event = h.asm_log[i].event_kind;
      cov_assembly.sample();
    end
    foreach (h.close_log[i]) begin
      cov_stream = h.close_log[i].stream;
      for (int b = 0; b < 8; b++)
        if (h.close_log[i].status[b]) begin
          cov_status_bit = b;
          cov_status.sample();
        end
    end
    foreach (h.counter_log[i]) begin
      cov_counter = h.counter_log[i];
      cov_counters.sample();
    end
    foreach (hyp[k]) begin
      if (hyp[k].counter_log.size() > 0) last_counter_event = cycle;
      hyp[k].mpacket_log.delete();
      hyp[k].asm_log.delete();
      hyp[k].close_log.delete();
      hyp[k].counter_log.delete();
    end
  endfunction

  // ------------------------------------------------------------------
  // Errors

  function automatic void fail(string what);
    error_count++;
    $error("mms_tb_checker: cycle %0d: %s", cycle, what);
  endfunction

  function automatic int errors();
    return error_count;
  endfunction

  // ------------------------------------------------------------------
  // Reset

  function automatic void flush();
    mms_ref_model fresh = new();
    if (hyp.size() > 0) begin
      cov_reset_state = hyp[0].state;
      cov_reset_in_mpacket = hyp[0].in_mpacket;
      cov_reset.sample();
    end
    hyp.delete();
    hyp.push_back(fresh);
    for (int s = 0; s < 2; s++) begin
      collecting[s] = null;
      observed[s].delete();
      idle_run[s] = 0;
      busy_stalls[s] = 0;
      maybe_full[s] = 0;
      full_start[s].delete();
      full_end[s].delete();
      held[s] = 0;
    end
    counters_known = 1;
    last_dv_cycle = -1;
    strobe_period = 10;
  endfunction

  initial begin
    flush();
    verbose = $test$plusargs("checker_verbose");
    model_trace = $test$plusargs("model_trace");
  end

  // ------------------------------------------------------------------
  // Hypotheses

  function automatic void keep_only(bit keep[$]);
    mms_ref_model survivors[$];
    foreach (hyp[i]) if (keep[i]) survivors.push_back(hyp[i]);
    hypotheses_lost += hyp.size() - survivors.size();
    hyp = survivors;
  endfunction

  function automatic void merge_hypotheses();
    string seen[string];
    mms_ref_model kept[$];
    if (hyp.size() < 2) return;
    foreach (hyp[i]) begin
      string sig = hyp[i].signature();
      if (seen.exists(sig)) hypotheses_merged++;
      else begin
        seen[sig] = "";
        kept.push_back(hyp[i]);
      end
    end
    // Extra hypotheses are discarded, which can only cause a false failure, never hide one.
    while (kept.size() > MAX_HYPOTHESES) begin
      void'(kept.pop_back());
      hypotheses_discarded++;
    end
    hyp = kept;
  endfunction

  // ------------------------------------------------------------------
  // APB

  function automatic void apb_expected(mms_ref_model h, bit [11:0] address, bit write, output bit [31:0] value,
                             output bit error);
    value = 0;
    error = 0;
    case (address)
      A_ID: begin
        value = ID_VALUE;
        error = write;
      end
      A_CTRL: value = {29'd0, h.cfg.ctrl};
      A_CMD: value = 0;
      A_MAX_LEN: value = {18'd0, h.cfg.max_len};
      A_TS_OFFSET: value = h.cfg.ts_offset;
      A_CONFIRM_WAIT: value = {8'd0, h.cfg.confirm_wait};
      A_RESUME_TIMEOUT: value = {8'd0, h.cfg.resume_timeout};
      A_STATUS: value = h.status_value();
      default: begin
        if (address >= A_COUNTERS && address < A_COUNTERS + 4 * NUM_COUNTERS) begin
          value = h.counter[(address-A_COUNTERS)/4];
          error = write;
        end else error = 1;
      end
    endcase
  endfunction

  // Why counters cannot be compared now, or "" when they can
  function automatic string counters_busy();
    if (!counters_known) return "counters cleared while not quiet";
    if (cycle - last_counter_event < QUIET_CYCLES) return "recent counter event";
    for (int s = 0; s < 2; s++) begin
      if (cycle - last_beat_cycle[s] < QUIET_CYCLES) return "recent output beat";
      if (observed[s].size() > 0 || collecting[s] != null) return "frame not yet matched";
    end
    foreach (hyp[i]) begin
      mms_ref_model h = hyp[i];
      int low, high;
      if (h.in_mpacket || cycle - h.last_end_cycle < QUIET_CYCLES) return "mPacket in progress";
      if (cycle - h.last_expiry_cycle < QUIET_CYCLES) return "recent wait expiry";
      if (h.expiry_window(low, high) && h.wait_count >= low) return "inside a wait-expiry margin";
      if (h.expected[S_EXP].size() > 0 || h.expected[S_PRE].size() > 0)
        return "expected frame outstanding";
      if (h.pulses.size() > 0) return "pulse outstanding";
    end
    return "";
  endfunction

  function automatic bit counters_quiet();
    return counters_busy() == "";
  endfunction

  function automatic void apb_transfer();
    bit [11:0] address = {paddr[11:2], 2'b00};
    bit [31:0] value;
    bit error;
    apb_expected(hyp[0], address, pwrite, value, error);
    if (pslverr !== error)
      fail($sformatf("APB %s 0x%03h: pslverr %b, expected %b", pwrite ? "write" : "read",
                     address, pslverr, error));

    if (pwrite) begin
      writes_seen++;
      if (verbose) $display("mms_tb_checker: cycle %0d: write 0x%03h = 0x%08h", cycle, address, pwdata);
      if (address == A_CMD && pwdata[0]) begin
        // frames still unmatched may yet add buffer events on either side of the clear
        foreach (hyp[i])
          if (hyp[i].expected[S_EXP].size() > 0 || hyp[i].expected[S_PRE].size() > 0 ||
              observed[S_EXP].size() > 0 || observed[S_PRE].size() > 0 ||
              collecting[S_EXP] != null || collecting[S_PRE] != null)
            counters_known = 0;
        if (verbose && !counters_known)
          $display("mms_tb_checker: cycle %0d: counter clear with frames unmatched", cycle);
      end
      foreach (hyp[i]) hyp[i].reg_write(address, pwdata, cycle);
      write_forks();
      apply_pre_en_rule();
      return;
    end

    reads_seen++;
    if (address >= A_COUNTERS && address < A_COUNTERS + 4 * NUM_COUNTERS) begin
      bit keep[$];
      bit any;
      if (!counters_quiet()) begin
        reads_counter_skipped++;
        if (verbose) $display("mms_tb_checker: cycle %0d: counter 0x%03h not compared: %s", cycle,
                              address, counters_busy());
        return;
      end
      reads_counter_compared++;
      foreach (hyp[i]) begin
        bit ok = !$isunknown(prdata) && hyp[i].counter_matches((address - A_COUNTERS) / 4, prdata);
        keep.push_back(ok);
        any |= ok;
      end
      if (any) begin
        keep_only(keep);
        foreach (hyp[i]) hyp[i].counter_settle((address - A_COUNTERS) / 4, prdata);
      end
      else begin
        apb_expected(hyp[0], address, 0, value, error);
        fail($sformatf("counter %0d (0x%03h) reads %0d, model %0d", (address - A_COUNTERS) / 4,
                       address, prdata, value));
      end
    end else if (address == A_STATUS) begin
      bit [31:0] mask = 32'hFFFF_FFC0;
      bit fault_ok = 1, pulse_ok = 1;
      foreach (hyp[i]) begin
        if (!hyp[i].fault_stable(cycle)) fault_ok = 0;
        if (hyp[i].pulses.size() > 0) pulse_ok = 0;
      end
      if (fault_ok) mask |= 32'h0000_000F;
      if (pulse_ok) mask |= 32'h0000_0030;
      if (mask != 32'hFFFF_FFFF) reads_status_partial++;
      reads_register_compared++;
      if ((prdata & mask) !== (value & mask))
        fail($sformatf("STATUS reads 0x%08h, model 0x%08h (compared bits 0x%08h)", prdata, value,
                       mask));
    end else begin
      reads_register_compared++;
      if (prdata !== value)
        fail($sformatf("register 0x%03h reads 0x%08h, model 0x%08h", address, prdata, value));
    end
  endfunction

  // A write that completes within 4P + 2 cycles after a start word may or may not reach that
  // mPacket, so we keep a copy for each. Wait registers written on a quiet line wait for the
  // next start and need no copy.
  function automatic void write_forks();
    mms_ref_model added[$];
    foreach (hyp[i]) begin
      mms_ref_model h = hyp[i];
      if (h.late_write_reaches(cycle, 4 * strobe_period + 2)) begin
        mms_ref_model other = h.clone();
        other.take_late_write();
        other.ambiguities++;
        added.push_back(other);
        config_forks++;
      end
    end
    foreach (added[i]) hyp.push_back(added[i]);
  endfunction

  // A cleared PRE_EN closes the frame between mPackets. We fork when a wait expiry could have
  // come first.
  function automatic void apply_pre_en_rule();
    mms_ref_model added[$];
    foreach (hyp[i]) begin
      mms_ref_model h = hyp[i];
      if (!h.pre_en_due()) continue;
      if (h.in_margin()) begin
        mms_ref_model other = h.clone();
        other.apply_expiry();
        other.ambiguities++;
        added.push_back(other);
        pre_en_forks++;
      end
      h.apply_pre_en();
    end
    foreach (added[i]) hyp.push_back(added[i]);
  endfunction

  // ------------------------------------------------------------------
  // Line

  function automatic void line_word();
    mms_ref_model added[$];
    words_taken++;
    foreach (hyp[i]) hyp[i].period = strobe_period;

    // a register write within 4 cycles of a start may apply either way
    foreach (hyp[i]) begin
      if (hyp[i].start_ambiguous(xgmii_rxd, xgmii_rxc, cycle)) begin
        mms_ref_model other = hyp[i].clone();
        other.use_base_cfg = 1;
        other.ambiguities++;
        added.push_back(other);
        config_forks++;
      end
    end
    foreach (added[i]) hyp.push_back(added[i]);
    added.delete();

    // an assembly event inside a wait-expiry margin may see the expiry or not, and so may a
    // start word that brings changed wait registers
    foreach (hyp[i]) begin
      if (hyp[i].word_conflicts(xgmii_rxd, xgmii_rxc) ||
          (hyp[i].in_margin() && hyp[i].waits_changed() && xgmii_rxc[0] === 1'b1 &&
           xgmii_rxd[7:0] == XC_START)) begin
        mms_ref_model other = hyp[i].clone();
        other.now = cycle;
        other.apply_expiry();
        other.ambiguities++;
        hyp[i].margin_resolved = 1;
        hyp[i].ambiguities++;
        added.push_back(other);
        expiry_forks++;
      end
    end
    foreach (added[i]) hyp.push_back(added[i]);

    foreach (hyp[i]) hyp[i].word(xgmii_rxd, xgmii_rxc, ptp_time, cycle);
    apply_pre_en_rule();
  endfunction

  // ------------------------------------------------------------------
  // Output streams

  function automatic bit buffer_could_fill(int s, mms_frame f);
    for (int i = 0; i < full_start[s].size(); i++)
      if (full_start[s][i] <= f.close_cycle + QUIET_CYCLES && full_end[s][i] >= f.first_cycle - 8)
        return 1;
    return 0;
  endfunction

  function automatic bit same_frame(mms_frame e, mms_frame o);
    return e.data == o.data && e.status == o.status && e.timestamp == o.timestamp;
  endfunction

  function automatic bit truncated_prefix(mms_frame e, mms_frame o);
    if (o.status != ST_TRUNC || o.timestamp != e.timestamp) return 0;
    if (o.data.size() == 0 || o.data.size() % 4 != 0 || o.data.size() >= e.data.size()) return 0;
    for (int i = 0; i < o.data.size(); i++) if (o.data[i] != e.data[i]) return 0;
    return 1;
  endfunction

  typedef enum int {
    M_MISMATCH,
    M_MATCH,
    M_WAIT
  } match_e;

  function automatic match_e try_match(mms_ref_model h, int s, mms_frame o, output int drops,
                             output bit truncated);
    drops = 0;
    truncated = 0;
    for (int i = 0; i < h.expected[s].size(); i++) begin
      mms_frame e = h.expected[s][i];
      if (same_frame(e, o)) begin
        drops = i;
        return M_MATCH;
      end
      if (truncated_prefix(e, o) && buffer_could_fill(s, e)) begin
        drops = i;
        truncated = 1;
        return M_MATCH;
      end
      if (!buffer_could_fill(s, e)) return M_MISMATCH;
    end
    return h.frame_in_progress(s) ? M_WAIT : M_MISMATCH;
  endfunction

  function automatic string mismatch_text(int s, mms_frame o);
    string t = $sformatf("%s frame seen: %s", stream_name[s], o.describe());
    if (hyp[0].expected[s].size() == 0) return {t, "; none expected"};
    begin
      mms_frame e = hyp[0].expected[s][0];
      t = {t, $sformatf("; expected: %s", e.describe())};
      for (int i = 0; i < o.data.size() && i < e.data.size(); i++)
        if (o.data[i] != e.data[i]) begin
          t = {t, $sformatf("; first octet difference at %0d (0x%02h, expected 0x%02h)", i,
                            o.data[i], e.data[i])};
          break;
        end
    end
    return t;
  endfunction

  function automatic int buffer_counter(int s, bit dropped);
    if (s == S_EXP) return dropped ? C_EXP_DROP : C_EXP_TRUNC;
    return dropped ? C_PRE_DROP : C_PRE_TRUNC;
  endfunction

  function automatic void count_buffer_event(mms_ref_model h, int s, bit dropped);
    h.counter[buffer_counter(s, dropped)]++;
  endfunction

  // Buffer events are inferred here rather than logged by the model, so they are sampled here
  function automatic void cover_buffer_event(int s, bit dropped);
    cov_stream = s;
    cov_buffer_event = dropped;
    cov_buffer.sample();
    cov_counter = buffer_counter(s, dropped);
    cov_counters.sample();
    if (!dropped) begin
      cov_status_bit = 5;
      cov_status.sample();
    end
  endfunction

  function automatic void match_stream(int s);
    while (observed[s].size() > 0) begin
      mms_frame o = observed[s][0];
      match_e result[$];
      int drops[$];
      bit truncs[$];
      bit keep[$];
      bit any_match = 0, any_wait = 0;
      foreach (hyp[i]) begin
        int d;
        bit t;
        result.push_back(try_match(hyp[i], s, o, d, t));
        drops.push_back(d);
        truncs.push_back(t);
        if (result[i] == M_MATCH) any_match = 1;
        if (result[i] == M_WAIT) any_wait = 1;
      end

      // A copy that is still building a frame may yet explain this one, a truncation in
      // particular, so we decide only once no copy is waiting.
      if (any_wait) break;

      if (any_match) begin
        int first = -1;
        foreach (hyp[i]) begin
          keep.push_back(result[i] == M_MATCH);
          if (first < 0 && result[i] == M_MATCH) first = i;
        end
        if (hyp.size() > 1) ambiguous_frames++;
        frames_dropped[s] += drops[0];
        if (truncs[0]) frames_truncated[s]++;
        else frames_matched[s]++;
        foreach (hyp[i]) begin
          if (result[i] != M_MATCH) continue;
          for (int k = 0; k < drops[i]; k++) begin
            void'(hyp[i].expected[s].pop_front());
            count_buffer_event(hyp[i], s, 1);
            if (i == first) cover_buffer_event(s, 1);
          end
          void'(hyp[i].expected[s].pop_front());
          if (truncs[i]) begin
            count_buffer_event(hyp[i], s, 0);
            if (i == first) cover_buffer_event(s, 0);
          end
        end
        keep_only(keep);
        void'(observed[s].pop_front());
      end else begin
        fail(mismatch_text(s, o));
        foreach (hyp[i]) if (hyp[i].expected[s].size() > 0) void'(hyp[i].expected[s].pop_front());
        void'(observed[s].pop_front());
      end
    end
  endfunction

  // Expected frames the stream never delivered: dropped whole if the buffer could have been full
  function automatic void check_overdue(int s);
    bit keep[$];
    int drops[$];
    bit any_ok = 0;
    bit any_due = 0;
    if (observed[s].size() > 0 || collecting[s] != null || idle_run[s] < QUIET_CYCLES) return;
    foreach (hyp[i]) begin
      bit ok = 1;
      int dropped = 0;
      while (hyp[i].expected[s].size() > 0 &&
             hyp[i].expected[s][0].close_cycle <= cycle - QUIET_CYCLES) begin
        any_due = 1;
        if (!buffer_could_fill(s, hyp[i].expected[s][0])) begin
          ok = 0;
          break;
        end
        void'(hyp[i].expected[s].pop_front());
        count_buffer_event(hyp[i], s, 1);
        dropped++;
        if (i == 0) frames_dropped[s]++;
      end
      keep.push_back(ok);
      drops.push_back(dropped);
      any_ok |= ok;
    end
    if (!any_due) return;
    if (any_ok) begin
      // coverage from the first copy that survives
      foreach (keep[i])
        if (keep[i]) begin
          repeat (drops[i]) cover_buffer_event(s, 1);
          break;
        end
      keep_only(keep);
    end else begin
      fail($sformatf("%s frame never delivered: %s", stream_name[s],
                     hyp[0].expected[s][0].describe()));
      foreach (hyp[i]) if (hyp[i].expected[s].size() > 0) void'(hyp[i].expected[s].pop_front());
    end
  endfunction

  function automatic void stream_beat(int s, logic valid, logic ready, logic [31:0] data, logic [3:0] keep,
                            logic last, logic [71:0] user);
    logic [108:0] beat = {data, keep, last, user};

    // AXI4-Stream hold rule
    if (held[s] && (valid !== 1'b1 || beat !== held_beat[s]))
      fail($sformatf("%s stream changed or dropped tvalid before tready", stream_name[s]));
    held[s] = valid === 1'b1 && ready !== 1'b1;
    held_beat[s] = beat;

    // occupancy bound for truncation and drop
    if (valid !== 1'b1) begin
      idle_run[s]++;
      busy_stalls[s] = 0;
      if (maybe_full[s]) begin
        full_end[s][full_end[s].size()-1] = cycle;
        maybe_full[s] = 0;
      end
    end else begin
      idle_run[s] = 0;
      if (ready !== 1'b1) busy_stalls[s]++;
      if (busy_stalls[s] >= FULL_STALLS && !maybe_full[s]) begin
        maybe_full[s] = 1;
        full_start[s].push_back(cycle);
        full_end[s].push_back(64'h7FFF_FFFF_FFFF_FFFF);
        if (full_start[s].size() > 256) begin
          void'(full_start[s].pop_front());
          void'(full_end[s].pop_front());
        end
      end
    end

    if (valid !== 1'b1 || ready !== 1'b1) return;
    beats_seen[s]++;
    last_beat_cycle[s] = cycle;
    if (collecting[s] == null) begin
      collecting[s] = new();
      collecting[s].stream = s;
      collecting[s].timestamp = user[71:8];
      collecting[s].first_cycle = cycle;
    end
    if (user[71:8] !== collecting[s].timestamp)
      fail($sformatf("%s timestamp changed within a frame", stream_name[s]));
    if (!last && keep !== 4'hF) fail($sformatf("%s tkeep 0x%h on a beat before the last",
                                               stream_name[s], keep));
    if (!last && user[7:0] !== 8'h00)
      fail($sformatf("%s status 0x%02h on a beat before the last", stream_name[s], user[7:0]));
    if (last && !(keep == 4'h1 || keep == 4'h3 || keep == 4'h7 || keep == 4'hF))
      fail($sformatf("%s tkeep 0x%h on the last beat", stream_name[s], keep));
    for (int k = 0; k < 4; k++) if (keep[k]) collecting[s].data.push_back(data[8*k+:8]);
    if (last) begin
      collecting[s].status = user[7:0];
      collecting[s].close_cycle = cycle;
      observed[s].push_back(collecting[s]);
      collecting[s] = null;
    end
  endfunction

  // ------------------------------------------------------------------
  // Verify and respond pulses

  function automatic void pulse_seen(bit respond);
    bit keep[$];
    bit any = 0;
    foreach (hyp[i]) begin
      bit found = 0;
      for (int k = 0; k < hyp[i].pulses.size(); k++) begin
        pulse_t p = hyp[i].pulses[k];
        if (p.respond == respond && p.earliest <= cycle && cycle <= p.deadline) begin
          hyp[i].pulses.delete(k);
          if (respond) hyp[i].respond_sticky = 1;
          else hyp[i].verify_sticky = 1;
          found = 1;
          break;
        end
      end
      keep.push_back(found);
      any |= found;
    end
    if (any) begin
      pulses_matched++;
      keep_only(keep);
    end else fail($sformatf("unexpected %s pulse", respond ? "vr_respond_rcvd" : "vr_verify_rcvd"));
  endfunction

  function automatic void check_pulse_deadlines();
    bit keep[$];
    bit any_ok = 0, any_late = 0;
    foreach (hyp[i]) begin
      bit ok = 1;
      for (int k = 0; k < hyp[i].pulses.size(); k++) if (hyp[i].pulses[k].deadline < cycle) ok = 0;
      keep.push_back(ok);
      any_ok |= ok;
      any_late |= !ok;
    end
    if (!any_late) return;
    if (any_ok) keep_only(keep);
    else begin
      fail($sformatf("%s pulse missing by its deadline",
                     hyp[0].pulses[0].respond ? "vr_respond_rcvd" : "vr_verify_rcvd"));
      foreach (hyp[i]) begin
        pulse_t live[$];
        for (int k = 0; k < hyp[i].pulses.size(); k++) if (hyp[i].pulses[k].deadline >= cycle)
          live.push_back(hyp[i].pulses[k]);
        hyp[i].pulses = live;
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Clocked monitor

  always @(negedge rst_n) flush();

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1) begin
      if (edges_high > 0) resets_seen++;
      edges_high = 0;
      active = 0;
    end else if (edges_high < 3) edges_high++;

    // outputs held low in reset and up to edge r + 1
    // the first edge is skipped, because registers take their reset value only at it
    if (cycle > 1 && (rst_n === 1'b0 || (rst_n === 1'b1 && edges_high <= 2))) begin
      if (m_exp_tvalid !== 1'b0 || m_pre_tvalid !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0 ||
          vr_verify_rcvd !== 1'b0 || vr_respond_rcvd !== 1'b0)
        fail("an output is not low during reset");
    end
    active = rst_n === 1'b1 && edges_high >= 3;

    if (active) begin
      foreach (hyp[i]) hyp[i].now = cycle;

      if (psel === 1'b1 && penable === 1'b1) begin
        if (pready !== 1'b1) fail("pready low out of reset");
        else apb_transfer();
      end

      if (xgmii_rx_dv === 1'b1) begin
        if (last_dv_cycle >= 0) begin
          strobe_period = int'(cycle - last_dv_cycle);
          if (strobe_period > 10) strobe_period = 10;
        end
        last_dv_cycle = cycle;
        line_word();
      end

      stream_beat(S_EXP, m_exp_tvalid, m_exp_tready, m_exp_tdata, m_exp_tkeep, m_exp_tlast,
                  m_exp_tuser);
      stream_beat(S_PRE, m_pre_tvalid, m_pre_tready, m_pre_tdata, m_pre_tkeep, m_pre_tlast,
                  m_pre_tuser);
      if (vr_verify_rcvd === 1'b1) pulse_seen(0);
      if (vr_respond_rcvd === 1'b1) pulse_seen(1);

      for (int s = 0; s < 2; s++) begin
        match_stream(s);
        check_overdue(s);
      end
      check_pulse_deadlines();
      merge_hypotheses();
      sample_coverage();
    end
  end

  // ------------------------------------------------------------------
  // Report

  function automatic void final_report();
    $display("mms_tb_checker: %0d words taken, %0d mPackets, %0d resets", words_taken, mpackets_seen,
             resets_seen);
    for (int s = 0; s < 2; s++)
      $display("mms_tb_checker: %s stream: %0d beats, %0d frames matched, %0d truncated, %0d dropped",
               stream_name[s], beats_seen[s], frames_matched[s], frames_truncated[s],
               frames_dropped[s]);
    $display("mms_tb_checker: %0d verify/respond pulses matched", pulses_matched);
    $display("mms_tb_checker: APB %0d writes, %0d reads: %0d registers compared (%0d STATUS partly), %0d counters compared, %0d counters not compared (not quiet)",
             writes_seen, reads_seen, reads_register_compared, reads_status_partial,
             reads_counter_compared, reads_counter_skipped);
    $display("mms_tb_checker: ambiguities: %0d register-write, %0d wait-expiry, %0d enable-vs-expiry; %0d frames matched while ambiguous; hypotheses merged %0d, ruled out %0d, discarded %0d",
             config_forks, expiry_forks, pre_en_forks, ambiguous_frames, hypotheses_merged,
             hypotheses_lost, hypotheses_discarded);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < observed[s].size(); i++)
        fail($sformatf("%s frame seen but never matched: %s", stream_name[s],
                       observed[s][i].describe()));
      if (collecting[s] != null)
        $display("mms_tb_checker: %s frame partly delivered at the end (%0d octets)",
                 stream_name[s], collecting[s].data.size());
      for (int i = 0; i < hyp[0].expected[s].size(); i++)
        $display("mms_tb_checker: %s frame still expected at the end: %s", stream_name[s],
                 hyp[0].expected[s][i].describe());
    end
    if (hyp[0].state != AS_IDLE)
      $display("mms_tb_checker: preemptable frame still being assembled at the end (state %s)",
               hyp[0].state.name());
    foreach (hyp[0].pulses[i])
      $display("mms_tb_checker: %s pulse still owed at the end",
               hyp[0].pulses[i].respond ? "respond" : "verify");
    $display("mms_tb_checker: %0d errors", error_count);
  endfunction

endmodule
