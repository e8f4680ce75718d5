// Transaction-level reference model of the receive block
`timescale 1ns / 1ps
package mms_model_pkg;

  import "DPI-C" function int unsigned mms_crc32(
    input int unsigned crc,
    input byte unsigned data[],
    input int len
  );

  // Line characters
  localparam byte unsigned XC_IDLE = 8'h07;
  localparam byte unsigned XC_START = 8'hFB;
  localparam byte unsigned XC_TERM = 8'hFD;
  localparam byte unsigned XC_ERROR = 8'hFE;
  localparam byte unsigned XC_SEQ = 8'h9C;

  // SMD and frag-count values
  localparam byte unsigned SMD_E = 8'hD5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
  localparam byte unsigned PREAMBLE = 8'h55;
  localparam int unsigned MCRC_XOR = 32'hFFFF_0000;

  // Status bits in tuser[7:0]
  localparam byte unsigned ST_GOOD = 8'h01;
  localparam byte unsigned ST_FCS = 8'h02;
  localparam byte unsigned ST_RUNT = 8'h04;
  localparam byte unsigned ST_OVERSIZE = 8'h08;
  localparam byte unsigned ST_PHY = 8'h10;
  localparam byte unsigned ST_TRUNC = 8'h20;
  localparam byte unsigned ST_ASM = 8'h40;
  localparam byte unsigned ST_UNCONF = 8'h80;

  // Counter indices, in register order
  localparam int C_EXP_GOOD = 0;
  localparam int C_EXP_FCS_ERR = 1;
  localparam int C_EXP_RUNT = 2;
  localparam int C_EXP_OVERSIZE = 3;
  localparam int C_EXP_PHY_ERR = 4;
  localparam int C_EXP_TRUNC = 5;
  localparam int C_EXP_DROP = 6;
  localparam int C_PRE_GOOD = 7;
  localparam int C_PRE_FCS_ERR = 8;
  localparam int C_PRE_RUNT = 9;
  localparam int C_PRE_OVERSIZE = 10;
  localparam int C_PRE_PHY_ERR = 11;
  localparam int C_PRE_TRUNC = 12;
  localparam int C_PRE_DROP = 13;
  localparam int C_PRE_UNCONFIRMED = 14;
  localparam int C_PRE_TIMEOUT = 15;
  localparam int C_SMD_ERR = 16;
  localparam int C_ASM_ERR = 17;
  localparam int C_ASM_OK = 18;
  localparam int C_FRAG_RX = 19;
  localparam int C_VERIFY_GOOD = 20;
  localparam int C_VERIFY_BAD = 21;
  localparam int C_RESPOND_GOOD = 22;
  localparam int C_RESPOND_BAD = 23;
  localparam int C_ALIGN_ERR = 24;
  localparam int C_CODE_ERR = 25;
  localparam int C_BAD_PREAMBLE = 26;
  localparam int C_SHORT = 27;
  localparam int C_LINK_FAULT = 28;
  localparam int NUM_COUNTERS = 29;

  // Register map
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_CTRL = 12'h004;
  localparam bit [11:0] A_CMD = 12'h008;
  localparam bit [11:0] A_MAX_LEN = 12'h00C;
  localparam bit [11:0] A_TS_OFFSET = 12'h010;
  localparam bit [11:0] A_CONFIRM_WAIT = 12'h014;
  localparam bit [11:0] A_RESUME_TIMEOUT = 12'h018;
  localparam bit [11:0] A_STATUS = 12'h01C;
  localparam bit [11:0] A_COUNTERS = 12'h100;
  localparam int unsigned ID_VALUE = 32'h4D4D_5210;

  // Streams
  localparam int S_EXP = 0;
  localparam int S_PRE = 1;

  bit model_trace;

  // Ambiguity margins in accepted words, around a wait expiry
  localparam int EXPIRY_EARLY = 2;
  localparam int EXPIRY_LATE = 18;

  function automatic byte unsigned smd_s(int x);
    byte unsigned codes[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
    return codes[x&3];
  endfunction

  function automatic byte unsigned smd_c(int x);
    byte unsigned codes[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
    return codes[x&3];
  endfunction

  typedef enum int {
    K_EXPRESS,
    K_START,
    K_CONT,
    K_VERIFY,
    K_RESPOND,
    K_REJECT
  } kind_e;

  typedef enum int {
    R_NONE,
    R_SHORT,
    R_PREAMBLE,
    R_DISABLED,
    R_SMD,
    R_FRAG
  } reject_e;

  typedef enum int {
    V_FINAL,
    V_NONFINAL,
    V_BAD
  } verdict_e;

  typedef enum int {
    AS_IDLE,
    AS_OPEN,
    AS_PENDING,
    AS_DISCARD
  } asm_e;

  // Assembly events, for coverage
  typedef enum int {
    EV_START,
    EV_CONT_MATCH,
    EV_CONT_OTHER,
    EV_FINAL,
    EV_NONFINAL,
    EV_BAD_OR_TAG,
    EV_REJECT,
    EV_VR,
    EV_EXPIRY,
    EV_PRE_EN,
    EV_LINE_ERROR
  } asm_event_e;

  typedef struct packed {
    bit [2:0]  ctrl;
    bit [13:0] max_len;
    bit [31:0] ts_offset;
    bit [23:0] confirm_wait;
    bit [23:0] resume_timeout;
  } cfg_t;

  function automatic cfg_t cfg_reset();
    cfg_t c;
    c.ctrl = 3'b111;
    c.max_len = 14'd1522;
    c.ts_offset = 0;
    c.confirm_wait = 24'hFF_FFFF;
    c.resume_timeout = 24'h00_FFFF;
    return c;
  endfunction

  // Fields latched at an mPacket start
  function automatic bit cfg_packet_differs(cfg_t a, cfg_t b);
    return a.ctrl != b.ctrl || a.max_len != b.max_len || a.ts_offset != b.ts_offset;
  endfunction

  function automatic bit cfg_waits_differ(cfg_t a, cfg_t b);
    return a.confirm_wait != b.confirm_wait || a.resume_timeout != b.resume_timeout;
  endfunction

  function automatic bit cfg_latched_differs(cfg_t a, cfg_t b);
    return cfg_packet_differs(a, b) || cfg_waits_differ(a, b);
  endfunction

  function automatic bit [63:0] add_offset(bit [63:0] ptp, bit [31:0] offset);
    longint sec;
    longint ns;
    sec = longint'(ptp[63:32]);
    ns  = longint'(ptp[31:0]) + longint'($signed(offset));
    if (ns >= 64'sd1_000_000_000) begin
      ns  = ns - 64'sd1_000_000_000;
      sec = sec + 1;
    end else if (ns < 0) begin
      ns  = ns + 64'sd1_000_000_000;
      sec = sec - 1;
    end
    return {sec[31:0], ns[31:0]};
  endfunction

  // Fixed-size chunks, because Verilator passes no dynamic array to an open-array argument
  function automatic int unsigned crc_of(ref byte unsigned data[$], input int from, input int count,
                                         input int unsigned seed);
    byte unsigned chunk[256];
    int unsigned crc = seed;
    int done = 0;
    while (done < count) begin
      int n = (count - done > 256) ? 256 : count - done;
      for (int i = 0; i < n; i++) chunk[i] = data[from+done+i];
      crc = mms_crc32(crc, chunk, n);
      done += n;
    end
    return crc;
  endfunction

  function automatic string status_name(byte unsigned s);
    string r = "";
    string names[8] = '{"good", "fcs", "runt", "oversize", "phy", "trunc", "asm", "unconf"};
    for (int i = 0; i < 8; i++) if (s[i]) r = (r == "") ? names[i] : {r, "+", names[i]};
    return (r == "") ? "none" : r;
  endfunction

  // One frame as a client sees it
  class mms_frame;
    byte unsigned data[$];
    bit [63:0] timestamp;
    byte unsigned status;
    int stream;
    longint first_cycle;
    longint close_cycle;

    function int unsigned digest();
      return crc_of(data, 0, data.size(), {24'd0, status}) ^ timestamp[31:0] ^ timestamp[63:32];
    endfunction

    function string describe();
      return $sformatf("%0d octets, status %s, timestamp %0d.%09d, started cycle %0d",
                       data.size(), status_name(status), timestamp[63:32], timestamp[31:0],
                       first_cycle);
    endfunction
  endclass

  // A verify or respond pulse the block owes
  typedef struct {
    bit     respond;
    longint earliest;
    longint deadline;
  } pulse_t;

  // Coverage records, drained by the checker
  typedef struct {
    kind_e     kind;
    reject_e   reason;
    int        end_lanes;
    bit        error_tag;
    verdict_e  verdict;
  } mpacket_rec_t;

  typedef struct {
    asm_e       from;
    asm_event_e event_kind;
  } asm_rec_t;

  typedef struct {
    int          stream;
    byte unsigned status;
  } close_rec_t;

  // One hypothesis of the block state. The checker keeps one per unresolved ambiguity.
  class mms_ref_model;

    // registers
    cfg_t cfg;
    cfg_t cfg_base;
    longint last_write_cycle = -1000;
    bit use_base_cfg;
    bit lf_sticky, rf_sticky, verify_sticky, respond_sticky;
    int unsigned counter[NUM_COUNTERS];
    int counter_above[NUM_COUNTERS];
    int counter_below[NUM_COUNTERS];
    longint recent_cycle[$];
    int recent_index[$];
    longint last_clear_cycle = -1000;
    bit ending;

    // fault status
    int lf_since = 1 << 20;
    int rf_since = 1 << 20;
    bit fault_any;
    longint fault_change_cycle = -1000;

    // line
    bit in_mpacket;
    bit align_ignore;
    int word_index;
    byte unsigned octets[$];
    cfg_t pkt_cfg;
    bit [63:0] pkt_time;
    bit [63:0] pkt_ptp;
    longint pkt_start_cycle;
    bit frozen;
    int end_lanes;
    longint last_end_cycle = -1000;

    // preemptable CRC run
    int unsigned pre_run;

    // assembly state
    asm_e state;
    int frame_number;
    int frag_count;
    mms_frame frame;
    int frame_max;
    bit had_cont;
    int wait_count;
    cfg_t wait_cfg;
    int wait_latch_count = -1;
    bit margin_resolved;
    longint last_expiry_cycle = -1000;

    // expectations
    mms_frame expected[2][$];
    pulse_t pulses[$];

    // bookkeeping
    int ambiguities;
    int period = 10;
    longint now;
    mpacket_rec_t mpacket_log[$];
    asm_rec_t asm_log[$];
    close_rec_t close_log[$];
    int counter_log[$];

    function new();
      cfg = cfg_reset();
      cfg_base = cfg;
      pkt_cfg = cfg;
      wait_cfg = cfg;
      state = AS_IDLE;
    endfunction

    function mms_ref_model clone();
      mms_ref_model c = new();
      c.cfg = cfg;
      c.cfg_base = cfg_base;
      c.last_write_cycle = last_write_cycle;
      c.use_base_cfg = use_base_cfg;
      c.lf_sticky = lf_sticky;
      c.rf_sticky = rf_sticky;
      c.verify_sticky = verify_sticky;
      c.respond_sticky = respond_sticky;
      c.counter = counter;
      c.counter_above = counter_above;
      c.counter_below = counter_below;
      c.recent_cycle = recent_cycle;
      c.recent_index = recent_index;
      c.last_clear_cycle = last_clear_cycle;
      c.lf_since = lf_since;
      c.rf_since = rf_since;
      c.fault_any = fault_any;
      c.fault_change_cycle = fault_change_cycle;
      c.in_mpacket = in_mpacket;
      c.align_ignore = align_ignore;
      c.word_index = word_index;
      c.octets = octets;
      c.pkt_cfg = pkt_cfg;
      c.pkt_time = pkt_time;
      c.pkt_ptp = pkt_ptp;
      c.pkt_start_cycle = pkt_start_cycle;
      c.frozen = frozen;
      c.end_lanes = end_lanes;
      c.last_end_cycle = last_end_cycle;
      c.pre_run = pre_run;
      c.state = state;
      c.frame_number = frame_number;
      c.frag_count = frag_count;
      if (frame != null) begin
        c.frame = new();
        c.frame.data = frame.data;
        c.frame.timestamp = frame.timestamp;
        c.frame.status = frame.status;
        c.frame.stream = frame.stream;
        c.frame.first_cycle = frame.first_cycle;
      end
      c.frame_max = frame_max;
      c.had_cont = had_cont;
      c.wait_count = wait_count;
      c.wait_cfg = wait_cfg;
      c.wait_latch_count = wait_latch_count;
      c.margin_resolved = margin_resolved;
      c.last_expiry_cycle = last_expiry_cycle;
      c.expected[0] = expected[0];
      c.expected[1] = expected[1];
      c.pulses = pulses;
      c.ambiguities = ambiguities;
      c.period = period;
      c.now = now;
      return c;
    endfunction

    // Everything that decides future behaviour, for merging equal hypotheses
    function string signature();
      string s;
      s = $sformatf("%h %h %h %0d%0d%0d%0d %p %0d %0d %0d %0d%0d %0d %0d %h %0d",
                    cfg, cfg_base, use_base_cfg, lf_sticky, rf_sticky, verify_sticky,
                    respond_sticky, counter, lf_since, rf_since, in_mpacket, align_ignore,
                    frozen, word_index, octets.size(), pre_run, state);
      s = {s, $sformatf(" %0d %0d %0d %0d %0d %0d %0d", frame_number, frag_count, frame_max,
                        had_cont, wait_count, wait_latch_count, margin_resolved)};
      s = {s, $sformatf(" %h %h %h %0d", pkt_cfg, pkt_time, wait_cfg, last_write_cycle)};
      if (frame != null) s = {s, $sformatf(" f%h", frame.digest())};
      for (int k = 0; k < 2; k++) begin
        s = {s, $sformatf(" q%0d:", k)};
        for (int i = 0; i < expected[k].size(); i++) s = {s, $sformatf("%h,", expected[k][i].digest())};
      end
      s = {s, $sformatf(" p%0d %p %p", pulses.size(), counter_above, counter_below)};
      return s;
    endfunction

    function void count(int index);
      counter[index]++;
      counter_log.push_back(index);
      recent_cycle.push_back(now);
      recent_index.push_back(index);
      while (recent_cycle.size() > 0 && recent_cycle[0] < now - 64) begin
        void'(recent_cycle.pop_front());
        void'(recent_index.pop_front());
      end
      // the block may have counted this mPacket's event before a clear that came during it
      if (ending && pkt_start_cycle <= last_clear_cycle) counter_below[index]++;
    endfunction

    // A counter clear. Events of the last 40 cycles may still reach the counter after it,
    // because the block counts up to 32 cycles after the event.
    function void clear_counters(longint cycle);
      int low, high;
      counter = '{default: 0};
      counter_above = '{default: 0};
      counter_below = '{default: 0};
      last_clear_cycle = cycle;
      foreach (recent_cycle[i]) if (recent_cycle[i] >= cycle - 40) counter_above[recent_index[i]]++;
      if (expiry_window(low, high) && wait_count >= low) begin
        counter_above[C_PRE_TIMEOUT]++;
        counter_above[C_ASM_ERR]++;
        counter_above[C_PRE_UNCONFIRMED]++;
        counter_above[C_PRE_RUNT]++;
        counter_above[C_PRE_GOOD]++;
        counter_above[C_ASM_OK]++;
      end
    endfunction

    // Compare a counter read. A value inside the slack left by a clear settles it.
    function bit counter_matches(int index, bit [31:0] value);
      int unsigned model = counter[index];
      if (value == model) return 1;
      if (value - model <= counter_above[index] || model - value <= counter_below[index]) return 1;
      return 0;
    endfunction

    function void counter_settle(int index, bit [31:0] value);
      counter[index] = value;
      counter_above[index] = 0;
      counter_below[index] = 0;
    endfunction

    // ------------------------------------------------------------------
    // Registers

    function void reg_write(bit [11:0] address, bit [31:0] value, longint cycle);
      cfg_t old_cfg = cfg;
      case (address)
        A_CTRL: cfg.ctrl = value[2:0];
        A_MAX_LEN: cfg.max_len = value[13:0];
        A_TS_OFFSET: cfg.ts_offset = value;
        A_CONFIRM_WAIT: cfg.confirm_wait = value[23:0];
        A_RESUME_TIMEOUT: cfg.resume_timeout = value[23:0];
        A_CMD: if (value[0]) clear_counters(cycle);
        A_STATUS: begin
          if (value[2] && !lf_now()) lf_sticky = 0;
          if (value[3] && !rf_now()) rf_sticky = 0;
          if (value[4]) verify_sticky = 0;
          if (value[5]) respond_sticky = 0;
        end
        default: ;
      endcase
      if (cycle - last_write_cycle > 3) cfg_base = old_cfg;
      if (old_cfg != cfg) last_write_cycle = cycle;
    endfunction

    function bit lf_now();
      return lf_since < 128;
    endfunction

    function bit rf_now();
      return rf_since < 128;
    endfunction

    function bit [31:0] status_value();
      return {26'd0, respond_sticky, verify_sticky, rf_sticky, lf_sticky, rf_now(), lf_now()};
    endfunction

    // Fault status is only compared away from a transition, because the block reports it a
    // few cycles after the word.
    function bit fault_stable(longint cycle);
      return cycle - fault_change_cycle >= 64 &&
          !(lf_since >= 120 && lf_since <= 136) && !(rf_since >= 120 && rf_since <= 136);
    endfunction

    // ------------------------------------------------------------------
    // Waits

    // A value latched below the count is reached at the start that latched it.
    function bit expiry_window(output int low, output int high);
      int value;
      case (state)
        AS_OPEN, AS_DISCARD: value = wait_cfg.resume_timeout;
        AS_PENDING: begin
          if (wait_cfg.confirm_wait < wait_cfg.resume_timeout) value = wait_cfg.confirm_wait;
          else value = wait_cfg.resume_timeout;
        end
        default: return 0;
      endcase
      if (wait_latch_count > value) value = wait_latch_count;
      low  = value - EXPIRY_EARLY;
      high = value + EXPIRY_LATE;
      if (low < 0) low = 0;
      return 1;
    endfunction

    function bit in_margin();
      int low, high;
      if (!expiry_window(low, high)) return 0;
      return !margin_resolved && wait_count >= low;
    endfunction

    function void apply_expiry();
      asm_log.push_back('{state, EV_EXPIRY});
      last_expiry_cycle = now;
      case (state)
        AS_OPEN: begin
          count(C_PRE_TIMEOUT);
          close_frame(ST_ASM);
        end
        AS_PENDING: begin
          if (wait_cfg.confirm_wait < wait_cfg.resume_timeout) close_frame(ST_UNCONF);
          else close_frame(ST_GOOD);
        end
        AS_DISCARD: state = AS_IDLE;
        default: ;
      endcase
      state = AS_IDLE;
      margin_resolved = 0;
    endfunction

    // Would this word bring an assembly event while an expiry is inside its margin?
    function bit word_conflicts(bit [31:0] rxd, bit [3:0] rxc);
      bit start0 = rxc[0] && rxd[7:0] == XC_START;
      if (!in_margin()) return 0;
      if (in_mpacket && word_index == 0) begin
        if (rxc != 0) return 1;
        return !(rxd[7:0] == PREAMBLE && rxd[15:8] == PREAMBLE && rxd[23:16] == PREAMBLE &&
                 rxd[31:24] == SMD_E);
      end
      if (start0 && (!in_mpacket || word_index >= 1)) return rxc[3:1] != 0;
      return state == AS_PENDING && line_error_word(rxd, rxc);
    endfunction

    function bit pre_en_due();
      return !cfg.ctrl[1] && state != AS_IDLE && !(in_mpacket && (word_index == 0 || frozen));
    endfunction

    function void apply_pre_en();
      asm_log.push_back('{state, EV_PRE_EN});
      case (state)
        AS_OPEN: close_frame(ST_ASM);
        AS_PENDING: close_frame(ST_UNCONF);
        default: ;
      endcase
      state = AS_IDLE;
      margin_resolved = 0;
    endfunction

    // Is this word a start that a recent register write may or may not reach?
    function bit start_ambiguous(bit [31:0] rxd, bit [3:0] rxc, longint cycle);
      bit start0 = rxc[0] && rxd[7:0] == XC_START;
      if (!start0 || cycle - last_write_cycle > 3) return 0;
      if (!in_mpacket && align_ignore) return 0;
      return cfg_latched_differs(cfg_base, cfg);
    endfunction

    // A write that completes up to 4P + 2 cycles after a start word may still reach that
    // mPacket. The wait registers are taken even when the mPacket has already ended.
    function bit late_write_reaches(longint cycle, int window);
      if (cycle - pkt_start_cycle > window) return 0;
      return (in_mpacket && cfg_packet_differs(pkt_cfg, cfg)) || cfg_waits_differ(pkt_cfg, cfg);
    endfunction

    function void take_late_write();
      if (in_mpacket) begin
        pkt_cfg.ctrl = cfg.ctrl;
        pkt_cfg.max_len = cfg.max_len;
        pkt_cfg.ts_offset = cfg.ts_offset;
        pkt_time = add_offset(pkt_ptp, pkt_cfg.ts_offset);
      end
      pkt_cfg.confirm_wait = cfg.confirm_wait;
      pkt_cfg.resume_timeout = cfg.resume_timeout;
      latch_waits(pkt_cfg);
    endfunction

    function bit waits_changed();
      return cfg_waits_differ(wait_cfg, cfg);
    endfunction

    function void latch_waits(cfg_t source);
      if (!cfg_waits_differ(wait_cfg, source)) return;
      wait_cfg.confirm_wait = source.confirm_wait;
      wait_cfg.resume_timeout = source.resume_timeout;
      wait_latch_count = wait_count;
    endfunction

    // ------------------------------------------------------------------
    // Line words

    function void fault_word(bit [31:0] rxd, bit [3:0] rxc);
      bit seq = rxc == 4'b0001 && rxd[7:0] == XC_SEQ;
      bit fault_was = lf_now() || rf_now();
      if (lf_since < (1 << 20)) lf_since++;
      if (rf_since < (1 << 20)) rf_since++;
      if (seq && rxd[31:8] == 24'h01_0000) lf_since = 0;
      if (seq && rxd[31:8] == 24'h02_0000) rf_since = 0;
      if (lf_now()) lf_sticky = 1;
      if (rf_now()) rf_sticky = 1;
      if ((lf_now() || rf_now()) != fault_was) fault_change_cycle = now;
      if (!fault_was && (lf_now() || rf_now())) count(C_LINK_FAULT);
    endfunction

    function void open_mpacket(bit [63:0] ptp);
      pkt_cfg = use_base_cfg ? cfg_base : cfg;
      use_base_cfg = 0;
      if (!pkt_cfg.ctrl[0]) return;
      in_mpacket = 1;
      word_index = 0;
      octets.delete();
      pkt_ptp = ptp;
      pkt_time = add_offset(ptp, pkt_cfg.ts_offset);
      pkt_start_cycle = now;
      frozen = 0;
      latch_waits(pkt_cfg);
    endfunction

    // Does this word, taken outside any mPacket, count as a line error?
    function bit line_error_word(bit [31:0] rxd, bit [3:0] rxc);
      if (in_mpacket || !cfg.ctrl[0]) return 0;
      if (align_ignore) return 1;
      if (rxc[0] && rxd[7:0] == XC_START) return 0;
      for (int k = 0; k < 4; k++) if (!(rxc[k] && rxd[8*k+:8] == XC_IDLE)) return 1;
      return 0;
    endfunction

    function bit misaligned_start(bit [31:0] rxd, bit [3:0] rxc);
      for (int k = 1; k < 4; k++) if (rxc[k] && rxd[8*k+:8] == XC_START) return 1;
      return 0;
    endfunction

    function bit ends_skip(bit [31:0] rxd, bit [3:0] rxc);
      for (int k = 0; k < 4; k++)
        if (rxc[k] && (rxd[8*k+:8] == XC_IDLE || rxd[8*k+:8] == XC_TERM)) return 1;
      return 0;
    endfunction

    function void word(bit [31:0] rxd, bit [3:0] rxc, bit [63:0] ptp, longint cycle);
      byte unsigned lane[4];
      bit ctrl[4];
      int first;
      bit line_error;
      now = cycle;
      for (int k = 0; k < 4; k++) begin
        lane[k] = rxd[8*k+:8];
        ctrl[k] = rxc[k];
      end

      fault_word(rxd, rxc);
      if (!(in_mpacket && frozen) && wait_count < (1 << 30)) wait_count++;
      line_error = line_error_word(rxd, rxc);

      // The word with a misaligned start never ends its own skip, every misaligned start
      // inside a skip counts, and one in the word that ends a skip starts the next one.
      if (!in_mpacket) begin
        first = 4;
        if (align_ignore) begin
          if (cfg.ctrl[0] && misaligned_start(rxd, rxc)) count(C_ALIGN_ERR);
          if (ends_skip(rxd, rxc)) align_ignore = cfg.ctrl[0] && misaligned_start(rxd, rxc);
        end else if (ctrl[0] && lane[0] == XC_START) begin
          open_mpacket(ptp);
          if (in_mpacket) first = 1;
        end else if (cfg.ctrl[0] && misaligned_start(rxd, rxc)) begin
          count(C_ALIGN_ERR);
          align_ignore = 1;
        end
      end else begin
        word_index++;
        first = 0;
      end

      // lanes of the open mPacket
      for (int k = first; k < 4 && in_mpacket; k++) begin
        if (!ctrl[k]) begin
          octets.push_back(lane[k]);
        end else if (lane[k] == XC_START && k == 0) begin
          end_lanes = 4;
          end_mpacket(1);
          open_mpacket(ptp);
          if (!in_mpacket) break;
        end else begin
          end_lanes = k;
          end_mpacket(lane[k] != XC_TERM);
          break;
        end
      end

      if (in_mpacket && word_index == 1 && !frozen) begin
        if (!(octets.size() == 7 && octets[0] == PREAMBLE && octets[1] == PREAMBLE &&
              octets[2] == PREAMBLE && octets[3] == PREAMBLE && octets[4] == PREAMBLE &&
              octets[5] == PREAMBLE && octets[6] == SMD_E))
          frozen = 1;
      end

      // line error
      if (line_error) begin
        asm_log.push_back('{state, EV_LINE_ERROR});
        if (state == AS_PENDING) begin
          close_frame(ST_ASM);
          margin_resolved = 0;
        end
      end

      // wait expiry
      begin
        int low, high;
        if (expiry_window(low, high) && wait_count >= high) apply_expiry();
      end
    endfunction

    // ------------------------------------------------------------------
    // mPacket end

    function void end_mpacket(bit error_tag);
      kind_e kind;
      reject_e reason;
      int x, fc;
      int data_len;
      verdict_e verdict;
      int unsigned crc;
      bit [31:0] trailer;
      byte unsigned h[7];
      bit preamble_ok;
      mpacket_rec_t rec;

      in_mpacket = 0;
      last_end_cycle = now;
      ending = 1;
      if (error_tag) count(C_CODE_ERR);

      // classification
      reason = R_NONE;
      kind = K_REJECT;
      x = 0;
      fc = 0;
      for (int i = 0; i < 7; i++) h[i] = (i < octets.size()) ? octets[i] : 8'h00;
      preamble_ok = 1;
      for (int i = 0; i < 5; i++) if (h[i] != PREAMBLE) preamble_ok = 0;
      if (octets.size() < 11) reason = R_SHORT;
      else if (!preamble_ok) reason = R_PREAMBLE;
      else if (h[5] == PREAMBLE) begin
        if (h[6] == SMD_E) kind = K_EXPRESS;
        else if (h[6] == SMD_V) kind = K_VERIFY;
        else if (h[6] == SMD_R) kind = K_RESPOND;
        else begin
          reason = R_SMD;
          for (int i = 0; i < 4; i++)
            if (h[6] == smd_s(i)) begin
              kind = K_START;
              x = i;
              reason = R_NONE;
            end
        end
      end else begin
        reason = R_SMD;
        for (int i = 0; i < 4; i++)
          if (h[5] == smd_c(i)) begin
            reason = R_FRAG;
            x = i;
            for (int j = 0; j < 4; j++)
              if (h[6] == smd_s(j)) begin
                kind = K_CONT;
                fc = j;
                reason = R_NONE;
              end
          end
      end
      if ((kind == K_START || kind == K_CONT) && !pkt_cfg.ctrl[1]) begin
        kind = K_REJECT;
        reason = R_DISABLED;
      end
      if (reason != R_NONE) kind = K_REJECT;

      // verdict over the data
      data_len = octets.size() - 11;
      if (data_len < 0) data_len = 0;
      verdict = V_BAD;
      if (kind != K_REJECT) begin
        trailer = {octets[octets.size()-1], octets[octets.size()-2], octets[octets.size()-3],
                   octets[octets.size()-4]};
        if (kind == K_START) crc = crc_of(octets, 7, data_len, 0);
        else if (kind == K_CONT) crc = crc_of(octets, 7, data_len, pre_run);
        else crc = crc_of(octets, 7, data_len, 0);
        if (kind == K_START || kind == K_CONT) pre_run = crc;
        if (trailer == crc) verdict = V_FINAL;
        else if (trailer == (crc ^ MCRC_XOR)) verdict = V_NONFINAL;
      end

      if (model_trace)
        $display("mms_model: cycle %0d: mPacket %s %s, %0d data octets, verdict %s%s, assembly %s",
                 now, kind.name(), reason.name(), data_len, verdict.name(),
                 error_tag ? ", error tag" : "", state.name());
      rec.kind = kind;
      rec.reason = reason;
      rec.end_lanes = end_lanes;
      rec.error_tag = error_tag;
      rec.verdict = verdict;
      mpacket_log.push_back(rec);

      case (kind)
        K_EXPRESS: express_end(data_len, verdict, error_tag);
        K_START: start_end(x, data_len, verdict, error_tag);
        K_CONT: cont_end(x, fc, data_len, verdict, error_tag);
        K_VERIFY, K_RESPOND: vr_end(kind == K_RESPOND, data_len, verdict, error_tag);
        default: reject_end(reason);
      endcase

      if (kind != K_EXPRESS) begin
        wait_count = 0;
        wait_latch_count = -1;
        margin_resolved = 0;
      end
      frozen = 0;
      ending = 0;
    endfunction

    function void reject_end(reject_e reason);
      case (reason)
        R_SHORT: count(C_SHORT);
        R_PREAMBLE: count(C_BAD_PREAMBLE);
        default: count(C_SMD_ERR);
      endcase
      asm_log.push_back('{state, EV_REJECT});
      if (state == AS_PENDING) close_frame(ST_ASM);
    endfunction

    function void vr_end(bit respond, int data_len, verdict_e verdict, bit error_tag);
      asm_log.push_back('{state, EV_VR});
      if (!pkt_cfg.ctrl[2]) return;
      if (!error_tag && data_len == 60 && verdict == V_NONFINAL) begin
        pulse_t p;
        p.respond = respond;
        p.earliest = now + 1;
        p.deadline = now + 2 * period + 6;
        pulses.push_back(p);
        count(respond ? C_RESPOND_GOOD : C_VERIFY_GOOD);
      end else begin
        count(respond ? C_RESPOND_BAD : C_VERIFY_BAD);
      end
    endfunction

    function void express_end(int data_len, verdict_e verdict, bit error_tag);
      mms_frame f = new();
      int max = pkt_cfg.max_len;
      bit cut = 0;
      f.stream = S_EXP;
      f.timestamp = pkt_time;
      f.first_cycle = pkt_start_cycle;
      f.close_cycle = now;
      for (int i = 0; i < data_len && !cut; i++) begin
        f.data.push_back(octets[7+i]);
        if ((f.data.size() % 4 == 0 || i == data_len - 1) && f.data.size() + 4 > max) cut = 1;
      end
      if (cut) f.status = ST_OVERSIZE;
      else begin
        f.status = 0;
        if (verdict != V_FINAL) f.status |= ST_FCS;
        if (data_len + 4 < 64) f.status |= ST_RUNT;
        if (error_tag) f.status |= ST_PHY;
        if (f.status == 0) f.status = ST_GOOD;
      end
      if (f.status & ST_GOOD) count(C_EXP_GOOD);
      if (f.status & ST_FCS) count(C_EXP_FCS_ERR);
      if (f.status & ST_RUNT) count(C_EXP_RUNT);
      if (f.status & ST_OVERSIZE) count(C_EXP_OVERSIZE);
      if (f.status & ST_PHY) count(C_EXP_PHY_ERR);
      close_log.push_back('{S_EXP, f.status});
      if (f.data.size() > 0) expected[S_EXP].push_back(f);
    endfunction

    // ------------------------------------------------------------------
    // Assembly

    function void open_frame(int x);
      frame = new();
      frame.stream = S_PRE;
      frame.timestamp = pkt_time;
      frame.first_cycle = pkt_start_cycle;
      frame_number = x;
      frag_count = 0;
      frame_max = pkt_cfg.max_len;
      had_cont = 0;
      state = AS_OPEN;
    endfunction

    // Append fragment data. A full beat that passes the maximum cuts the frame, and so
    // does the partial beat left at the fragment's end, before the verdict acts.
    function void append(int data_len);
      for (int i = 0; i < data_len && state == AS_OPEN; i++) begin
        frame.data.push_back(octets[7+i]);
        if (frame.data.size() % 4 == 0 && frame.data.size() + 4 > frame_max) begin
          close_frame(ST_OVERSIZE);
          state = AS_DISCARD;
        end
      end
      if (state == AS_OPEN && frame.data.size() % 4 != 0 && frame.data.size() + 4 > frame_max)
      begin
        close_frame(ST_OVERSIZE);
        state = AS_DISCARD;
      end
    endfunction

    // Close the open or pending frame. ST_GOOD asks for a release and ST_UNCONF for an
    // unconfirmed close, which both add runt for a short frame.
    function void close_frame(byte unsigned how);
      byte unsigned status = how;
      int length = frame.data.size();
      if (how == ST_GOOD || how == ST_UNCONF) begin
        if (length + 4 < 64) status = (how == ST_GOOD) ? ST_RUNT : (ST_UNCONF | ST_RUNT);
      end
      frame.status = status;
      frame.close_cycle = now;
      if (status & ST_GOOD) begin
        count(C_PRE_GOOD);
        if (had_cont) count(C_ASM_OK);
      end
      if (status & ST_FCS) count(C_PRE_FCS_ERR);
      if (status & ST_RUNT) count(C_PRE_RUNT);
      if (status & ST_OVERSIZE) count(C_PRE_OVERSIZE);
      if (status & ST_PHY) count(C_PRE_PHY_ERR);
      if (status & ST_ASM) count(C_ASM_ERR);
      if (status & ST_UNCONF) count(C_PRE_UNCONFIRMED);
      close_log.push_back('{S_PRE, status});
      if (length > 0) expected[S_PRE].push_back(frame);
      frame = null;
      state = AS_IDLE;
    endfunction

    // The verdict of a fragment, logged in the state it meets, dropped SMD-C mPackets included
    function void log_verdict(verdict_e verdict, bit error_tag);
      asm_event_e kind = EV_FINAL;
      if (error_tag || verdict == V_BAD) kind = EV_BAD_OR_TAG;
      else if (verdict == V_NONFINAL) kind = EV_NONFINAL;
      asm_log.push_back('{state, kind});
    endfunction

    function void verdict_effect(int data_len, verdict_e verdict, bit error_tag, bit is_start);
      log_verdict(verdict, error_tag);
      if (state == AS_DISCARD) begin
        if (error_tag || verdict != V_NONFINAL) state = AS_IDLE;
        return;
      end
      if (state != AS_OPEN) return;
      if (error_tag || verdict == V_BAD) begin
        close_frame(((verdict == V_BAD) ? ST_FCS : 8'h00) | (error_tag ? ST_PHY : 8'h00));
      end else if (verdict == V_FINAL) begin
        if (is_start && data_len == 0) close_frame(ST_RUNT);
        else state = AS_PENDING;
      end
    endfunction

    function void start_end(int x, int data_len, verdict_e verdict, bit error_tag);
      asm_log.push_back('{state, EV_START});
      case (state)
        AS_OPEN: close_frame(ST_ASM);
        AS_PENDING: close_frame(ST_GOOD);
        default: ;
      endcase
      open_frame(x);
      append(data_len);
      verdict_effect(data_len, verdict, error_tag, 1);
    endfunction

    function void cont_end(int x, int fc, int data_len, verdict_e verdict, bit error_tag);
      bit match = (x == frame_number) && (fc == frag_count);
      count(C_FRAG_RX);
      case (state)
        AS_IDLE: begin
          asm_log.push_back('{state, EV_CONT_OTHER});
          count(C_SMD_ERR);
          log_verdict(verdict, error_tag);
        end
        AS_OPEN: begin
          asm_log.push_back('{state, match ? EV_CONT_MATCH : EV_CONT_OTHER});
          if (match) begin
            frag_count = (frag_count + 1) % 4;
            had_cont = 1;
            append(data_len);
            verdict_effect(data_len, verdict, error_tag, 0);
          end else begin
            close_frame(ST_ASM);
            log_verdict(verdict, error_tag);
          end
        end
        AS_PENDING: begin
          asm_log.push_back('{state, match ? EV_CONT_MATCH : EV_CONT_OTHER});
          close_frame(ST_ASM);
          log_verdict(verdict, error_tag);
        end
        AS_DISCARD: begin
          asm_log.push_back('{state, match ? EV_CONT_MATCH : EV_CONT_OTHER});
          if (match) begin
            frag_count = (frag_count + 1) % 4;
            verdict_effect(data_len, verdict, error_tag, 0);
          end else begin
            state = AS_IDLE;
            log_verdict(verdict, error_tag);
          end
        end
      endcase
    endfunction

    // Is a frame of this stream still being built, so that an early or truncated beat may
    // belong to it?
    function bit frame_in_progress(int stream);
      if (stream == S_EXP) return in_mpacket && !frozen;
      return state != AS_IDLE || (in_mpacket && (word_index < 2 || frozen));
    endfunction

  endclass

endpackage
