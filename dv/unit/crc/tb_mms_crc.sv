// Unit testbench for mms_crc, checked against zlib's crc32

module tb_mms_crc;

  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_xgmii_defs.vh"

  import "DPI-C" function int unsigned mms_crc32(
    int unsigned crc,
    input byte unsigned data[],
    input int len
  );

  localparam longint CYCLE_LIMIT = 2_000_000;
  localparam int PRINT_LIMIT = 40;
  localparam int RUN_PERIODS[2] = '{1, 4};
  localparam int MAX_DATA = 2048;

  // Trailer kinds
  localparam int TRAILER_FCS = 0;
  localparam int TRAILER_MCRC = 1;
  localparam int TRAILER_BAD = 2;
  // The previous express frame's CRC run continued over the last data word only
  localparam int TRAILER_STALE = 3;

  typedef struct {
    bit        in;
    bit        first;
    bit        last;
    bit        err;
    bit [2:0]  bytes;
    bit [31:0] data;
    bit        w1;
    bit [2:0]  cls;
    bit [2:0]  reason;
    bit [1:0]  frame;
    bit [1:0]  frag;
  } line_word_t;

  typedef struct {
    int        pkt;
    int        idx;
    bit [31:0] data;
    bit [3:0]  keep;
    bit        first;
    bit        last;
    bit [2:0]  cls;
    bit [1:0]  frame;
    bit [1:0]  frag;
  } exp_word_t;

  typedef struct {
    int       pkt;
    int       lo;
    int       hi;
    bit [2:0] cls;
    bit [2:0] reason;
    bit [1:0] frame;
    bit [1:0] frag;
    bit [1:0] verdict;
    bit       err;
    int       len;
  } exp_end_t;

  // DUT ports
  reg         clk;
  reg         rst_n;
  reg         rxin_step;
  reg  [31:0] rxin_data_s2;
  reg         rxin_in_s2;
  reg         rxin_first_s2;
  reg         rxin_last_s2;
  reg  [ 2:0] rxin_bytes_s2;
  reg         rxin_err_s2;
  reg  [ 2:0] smd_class_s3;
  reg  [ 2:0] smd_reason_s3;
  reg  [ 1:0] smd_frame_s3;
  reg  [ 1:0] smd_frag_s3;
  wire        crc_word_s3;
  wire        crc_end_s3;
  wire [31:0] crc_data_s3;
  wire [ 3:0] crc_keep_s3;
  wire        crc_first_s3;
  wire        crc_last_s3;
  wire [ 2:0] crc_class_s3;
  wire [ 2:0] crc_reason_s3;
  wire [ 1:0] crc_frame_s3;
  wire [ 1:0] crc_frag_s3;
  wire [ 1:0] crc_verdict_s3;
  wire        crc_err_s3;
  wire [15:0] crc_len_s3;

  mms_crc dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rxin_step     (rxin_step),
      .rxin_data_s2  (rxin_data_s2),
      .rxin_in_s2    (rxin_in_s2),
      .rxin_first_s2 (rxin_first_s2),
      .rxin_last_s2  (rxin_last_s2),
      .rxin_bytes_s2 (rxin_bytes_s2),
      .rxin_err_s2   (rxin_err_s2),
      .smd_class_s3  (smd_class_s3),
      .smd_reason_s3 (smd_reason_s3),
      .smd_frame_s3  (smd_frame_s3),
      .smd_frag_s3   (smd_frag_s3),
      .crc_word_s3   (crc_word_s3),
      .crc_end_s3    (crc_end_s3),
      .crc_data_s3   (crc_data_s3),
      .crc_keep_s3   (crc_keep_s3),
      .crc_first_s3  (crc_first_s3),
      .crc_last_s3   (crc_last_s3),
      .crc_class_s3  (crc_class_s3),
      .crc_reason_s3 (crc_reason_s3),
      .crc_frame_s3  (crc_frame_s3),
      .crc_frag_s3   (crc_frag_s3),
      .crc_verdict_s3(crc_verdict_s3),
      .crc_err_s3    (crc_err_s3),
      .crc_len_s3    (crc_len_s3)
  );

  // Stream and scoreboard
  line_word_t   line_q         [       $];
  exp_word_t    exp_words      [       $];
  exp_end_t     exp_ends       [       $];
  bit           pkt_bad        [int];
  bit           pkt_ended      [int];
  int unsigned  pre_run;
  int unsigned  express_run;
  int           pkt_count;
  int           spurious;
  int           printed;
  int           period;
  int           phase_count;
  int           s2_idx;
  bit           running;
  line_word_t   s2_word;
  longint       cycle;

  // Outcomes seen, each of which must occur in a run
  int           seen_verdict   [       3];
  int           seen_lanes     [       5];
  int           seen_short;
  int           seen_err;
  int           seen_local_end;

  // Fixed size because Verilator passes no dynamic array to an open-array import
  byte unsigned crc_buf        [MAX_DATA];
  byte unsigned tail_buf       [       4];

  // Helpers
  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic string class_name(bit [2:0] cls);
    case (cls)
      CLASS_EXPRESS: return "express";
      CLASS_START: return "start";
      CLASS_CONT: return "cont";
      CLASS_VERIFY: return "verify";
      CLASS_RESPOND: return "respond";
      CLASS_REJECT: return "reject";
      default: return "?";
    endcase
  endfunction

  function automatic bit [7:0] smd_start(bit [1:0] frame);
    case (frame)
      2'd0: return C99_SMD_S0;
      2'd1: return C99_SMD_S1;
      2'd2: return C99_SMD_S2;
      default: return C99_SMD_S3;
    endcase
  endfunction

  function automatic bit [7:0] smd_cont(bit [1:0] frame);
    case (frame)
      2'd0: return C99_SMD_C0;
      2'd1: return C99_SMD_C1;
      2'd2: return C99_SMD_C2;
      default: return C99_SMD_C3;
    endcase
  endfunction

  function automatic bit [7:0] frag_octet(bit [1:0] frag);
    case (frag)
      2'd0: return C99_FRAG_0;
      2'd1: return C99_FRAG_1;
      2'd2: return C99_FRAG_2;
      default: return C99_FRAG_3;
    endcase
  endfunction

  function automatic line_word_t idle_word();
    line_word_t w;
    w.in     = 1'b0;
    w.first  = 1'($urandom);
    w.last   = 1'($urandom);
    w.err    = 1'($urandom);
    w.bytes  = 3'($urandom);
    w.data   = $urandom;
    w.w1     = 1'b0;
    w.cls    = 3'd0;
    w.reason = 3'd0;
    w.frame  = 2'd0;
    w.frag   = 2'd0;
    return w;
  endfunction

  task automatic report(int pkt, string msg);
    if (pkt >= 0) pkt_bad[pkt] = 1'b1;
    else spurious++;
    if (printed < PRINT_LIMIT)
      $display("crc mismatch at cycle %0d, mPacket %0d: %s", cycle, pkt, msg);
    printed++;
  endtask

  // One mPacket on the line
  //
  // total is the octet count from the start character on, so W0 and W1 take
  // 8 and the trailer 4: below 12 the mPacket is short. The verdict is found
  // by comparing the trailer sent with crc32 of the data sent.
  task automatic add_packet(bit [2:0] cls, bit [2:0] reason, bit [1:0] frame, bit [1:0] frag,
                            int total, int trailer_kind, bit corrupt_data, bit err, int gap);
    byte unsigned       octets    [];
    int                 data_len;
    int                 words;
    int                 base_idx;
    int                 id;
    bit                 is_short;
    bit                 accepted;
    bit                 releases;
    int unsigned        run_base;
    int unsigned        run_sent;
    int unsigned        run_seen;
    int unsigned        trailer;
    int                 tail_len;
    bit           [1:0] verdict;
    exp_end_t           end_event;
    id       = pkt_count++;
    is_short = total < 12;
    data_len = is_short ? 0 : total - 12;
    accepted = !is_short && cls != CLASS_REJECT;
    releases = accepted && (cls == CLASS_EXPRESS || cls == CLASS_START || cls == CLASS_CONT);
    octets   = new[total];
    if (data_len > MAX_DATA) $fatal(1, "crc: data length %0d over the testbench buffer", data_len);

    // Header octets
    for (int i = 0; i < total; i++) octets[i] = 8'($urandom);
    octets[0] = XGMII_START;
    for (int i = 1; i < 8 && i < total; i++) octets[i] = C99_PREAMBLE;
    if (total >= 8) begin
      case (cls)
        CLASS_EXPRESS: octets[7] = C99_SMD_E;
        CLASS_VERIFY:  octets[7] = C99_SMD_V;
        CLASS_RESPOND: octets[7] = C99_SMD_R;
        CLASS_START:   octets[7] = smd_start(frame);
        CLASS_CONT: begin
          octets[6] = smd_cont(frame);
          octets[7] = frag_octet(frag);
        end
        default:       octets[7] = 8'hAA;
      endcase
    end

    // Data and trailer
    if (!is_short) begin
      for (int i = 0; i < data_len; i++) crc_buf[i] = 8'($urandom);
      run_base = (cls == CLASS_CONT) ? pre_run : 32'd0;
      run_sent = mms_crc32(run_base, crc_buf, data_len);
      case (trailer_kind)
        TRAILER_FCS:  trailer = run_sent;
        TRAILER_MCRC: trailer = run_sent ^ C99_MCRC_MASK;
        TRAILER_STALE: begin
          tail_len = data_len - 4 * ((data_len - 1) / 4);
          for (int i = 0; i < tail_len; i++) tail_buf[i] = crc_buf[data_len-tail_len+i];
          trailer = mms_crc32(express_run, tail_buf, tail_len);
        end
        default:      trailer = run_sent ^ (32'd1 << rnd(0, 31)) ^ ($urandom & $urandom & $urandom);
      endcase
      if (corrupt_data && data_len > 0) begin
        int flip = rnd(0, data_len * 8 - 1);
        crc_buf[flip/8] = crc_buf[flip/8] ^ (8'd1 << (flip % 8));
      end
      run_seen = mms_crc32(run_base, crc_buf, data_len);
      if (!accepted) verdict = VERDICT_BAD;
      else if (trailer == run_seen) verdict = VERDICT_FINAL;
      else if (trailer == (run_seen ^ C99_MCRC_MASK)) verdict = VERDICT_NONFINAL;
      else verdict = VERDICT_BAD;
      if (accepted && (cls == CLASS_START || cls == CLASS_CONT)) pre_run = run_seen;
      if (accepted && cls == CLASS_EXPRESS) express_run = run_seen;
      for (int i = 0; i < data_len; i++) octets[8+i] = crc_buf[i];
      for (int i = 0; i < 4; i++) octets[8+data_len+i] = 8'(trailer >> (8 * i));
    end else begin
      verdict = VERDICT_BAD;
    end

    // Words with their s2 tags
    words    = (total + 3) / 4;
    base_idx = line_q.size();
    for (int w = 0; w < words; w++) begin
      line_word_t lw;
      lw        = idle_word();
      lw.in     = 1'b1;
      lw.first  = (w == 0);
      lw.last   = (w == words - 1);
      lw.err    = lw.last && err;
      lw.bytes  = lw.last ? 3'(total - 4 * w) : 3'd4;
      lw.w1     = (w == 1);
      lw.cls    = cls;
      lw.reason = reason;
      lw.frame  = frame;
      lw.frag   = frag;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * w + lane < total) lw.data[8*lane+:8] = octets[4*w+lane];
      end
      line_q.push_back(lw);
    end

    // Expected words
    if (releases && data_len > 0) begin
      int data_words = (data_len + 3) / 4;
      for (int w = 0; w < data_words; w++) begin
        exp_word_t ew;
        int lanes = (w == data_words - 1) ? data_len - 4 * w : 4;
        ew.pkt   = id;
        ew.idx   = base_idx + 2 + w;
        ew.data  = line_q[base_idx+2+w].data;
        ew.keep  = 4'((1 << lanes) - 1);
        ew.first = (w == 0);
        ew.last  = (w == data_words - 1);
        ew.cls   = cls;
        ew.frame = frame;
        ew.frag  = frag;
        exp_words.push_back(ew);
      end
      end_event.lo = base_idx + 2 + data_words - 1;
      end_event.hi = end_event.lo;
    end else begin
      end_event.lo = base_idx;
      end_event.hi = base_idx + words - 1;
    end

    // Expected end
    end_event.pkt     = id;
    end_event.cls     = is_short ? CLASS_REJECT : cls;
    end_event.reason  = is_short ? REASON_SHORT : reason;
    end_event.frame   = frame;
    end_event.frag    = frag;
    end_event.verdict = verdict;
    end_event.err     = err;
    end_event.len     = data_len;
    exp_ends.push_back(end_event);
    pkt_bad[id]   = 1'b0;
    pkt_ended[id] = 1'b0;

    for (int i = 0; i < gap; i++) line_q.push_back(idle_word());
  endtask

  // Random pieces
  function automatic int random_gap();
    if (chance(40)) return 0;
    if (chance(90)) return rnd(1, 3);
    return rnd(4, 12);
  endfunction

  function automatic int random_trailer();
    int pick = rnd(0, 99);
    if (pick < 45) return TRAILER_FCS;
    if (pick < 90) return TRAILER_MCRC;
    return TRAILER_BAD;
  endfunction

  function automatic bit [2:0] random_reason();
    case (rnd(
        0, 3
    ))
      0: return REASON_PREAMBLE;
      1: return REASON_SMD;
      2: return REASON_FRAG;
      default: return REASON_DISABLED;
    endcase
  endfunction

  task automatic add_local(bit [2:0] cls, int data_len);
    add_packet(cls, REASON_NONE, 2'($urandom), 2'($urandom), 12 + data_len, random_trailer(),
               chance(8), chance(8), random_gap());
  endtask

  task automatic add_reject(int data_len);
    add_packet(CLASS_REJECT, random_reason(), 2'($urandom), 2'($urandom), 12 + data_len,
               random_trailer(), 1'b0, chance(8), random_gap());
  endtask

  // A short mPacket with any header, 1 to 11 octets from the start character
  task automatic add_short(int total);
    bit [2:0] cls;
    case (rnd(
        0, 5
    ))
      0: cls = CLASS_EXPRESS;
      1: cls = CLASS_START;
      2: cls = CLASS_CONT;
      3: cls = CLASS_VERIFY;
      4: cls = CLASS_RESPOND;
      default: cls = CLASS_REJECT;
    endcase
    add_packet(cls, cls == CLASS_REJECT ? random_reason() : REASON_NONE, 2'($urandom), 2'($urandom),
               total, TRAILER_FCS, 1'b0, chance(20), random_gap());
  endtask

  task automatic add_other();
    case (rnd(
        0, 5
    ))
      0, 1: add_local(CLASS_EXPRESS, rnd(0, 120));
      2: add_local(chance(50) ? CLASS_VERIFY : CLASS_RESPOND, chance(70) ? 60 : rnd(0, 80));
      3: add_reject(rnd(0, 80));
      default: add_short(rnd(1, 11));
    endcase
  endtask

  // A preemptable frame of one SMD-S and some SMD-C mPackets with other classes in between
  task automatic add_frame(int fragments, int max_data);
    bit [1:0] frame = 2'($urandom);
    for (int f = 0; f < fragments; f++) begin
      bit final_fragment = (f == fragments - 1);
      int kind = final_fragment ? TRAILER_FCS : TRAILER_MCRC;
      if (chance(5)) kind = TRAILER_BAD;
      add_packet(f == 0 ? CLASS_START : CLASS_CONT, REASON_NONE, frame, 2'(f - 1), 12 + rnd(
                 0, max_data), kind, chance(5), chance(5), random_gap());
      for (int k = rnd(0, 2); k > 0; k--) add_other();
    end
  endtask

  // The whole stream of one run
  task automatic build_stream();
    // Every data length up to 70 for every class and trailer
    for (int len = 0; len <= 70; len++) begin
      add_packet(CLASS_EXPRESS, REASON_NONE, 2'd0, 2'd0, 12 + len, TRAILER_FCS, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_START, REASON_NONE, 2'(len), 2'd0, 12 + len, TRAILER_MCRC, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_EXPRESS, REASON_NONE, 2'd0, 2'd0, 12 + len, TRAILER_MCRC, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_CONT, REASON_NONE, 2'(len), 2'd0, 12 + len, TRAILER_MCRC, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_VERIFY, REASON_NONE, 2'd0, 2'd0, 12 + len, TRAILER_MCRC, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_CONT, REASON_NONE, 2'(len), 2'd1, 12 + len, TRAILER_FCS, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_RESPOND, REASON_NONE, 2'd0, 2'd0, 12 + len, TRAILER_FCS, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_EXPRESS, REASON_NONE, 2'd0, 2'd0, 12 + len, TRAILER_BAD, 1'b0, 1'b0,
                 random_gap());
      add_packet(CLASS_START, REASON_NONE, 2'(len), 2'd0, 12 + len, TRAILER_FCS, len > 0, 1'b0,
                 random_gap());
      add_reject(len);
      add_packet(CLASS_EXPRESS, REASON_NONE, 2'd0, 2'd0, 12 + len, TRAILER_FCS, 1'b0, 1'b1,
                 random_gap());
    end

    // Short mPackets of every size with every header, and with a run open around them
    for (int total = 1; total <= 11; total++) begin
      for (int c = 0; c < 6; c++) begin
        add_packet(CLASS_START, REASON_NONE, 2'd2, 2'd0, 12 + rnd(0, 30), TRAILER_MCRC, 1'b0, 1'b0,
                   random_gap());
        add_packet(3'(c), c == int'(CLASS_REJECT) ? random_reason() : REASON_NONE, 2'd2, 2'd0,
                   total, TRAILER_FCS, 1'b0, chance(30), rnd(0, 2));
        add_packet(CLASS_CONT, REASON_NONE, 2'd2, 2'd0, 12 + rnd(0, 30), TRAILER_FCS, 1'b0, 1'b0,
                   random_gap());
      end
    end

    // Back-to-back mPackets with no gap at all
    for (int i = 0; i < 60; i++) begin
      add_packet(3'(rnd(0, 5)), random_reason(), 2'($urandom), 2'($urandom), rnd(1, 40),
                 random_trailer(), 1'b0, chance(10), 0);
    end

    // Multi-fragment preemptable frames
    for (int i = 0; i < 40; i++) add_frame(rnd(1, 7), 200);

    // Random longer mPackets
    for (int i = 0; i < 40; i++) begin
      case (rnd(
          0, 3
      ))
        0: add_local(CLASS_EXPRESS, rnd(71, 1600));
        1: add_frame(rnd(1, 3), 1600);
        2: add_reject(rnd(71, 400));
        default: add_local(chance(50) ? CLASS_VERIFY : CLASS_RESPOND, rnd(71, 300));
      endcase
    end

    // Rejects whose trailer matches the express frame before them, continued over the
    // reject's last data word, as if that run were still open
    for (int len = 1; len <= 12; len++) begin
      add_packet(CLASS_EXPRESS, REASON_NONE, 2'd0, 2'd0, 52 + len, TRAILER_FCS, 1'b0, 1'b0, 2);
      add_packet(CLASS_REJECT, REASON_SMD, 2'd0, 2'd0, 12 + len, TRAILER_STALE, 1'b0, 1'b0, 2);
    end
    for (int i = 0; i < 16; i++) line_q.push_back(idle_word());
  endtask

  // Line model
  //
  // A word enters s2 at each strobe edge and rxin_step is high in the cycle
  // after. The class of an mPacket is registered at the end of the decision
  // cycle in which s2 holds its W1, as mms_smd does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_step     <= 1'b0;
      rxin_data_s2  <= 32'd0;
      rxin_in_s2    <= 1'b0;
      rxin_first_s2 <= 1'b0;
      rxin_last_s2  <= 1'b0;
      rxin_bytes_s2 <= 3'd0;
      rxin_err_s2   <= 1'b0;
      smd_class_s3  <= 3'd0;
      smd_reason_s3 <= 3'd0;
      smd_frame_s3  <= 2'd0;
      smd_frag_s3   <= 2'd0;
      s2_idx        <= -1;
      s2_word       <= idle_word();
      phase_count   <= 0;
    end else if (running) begin
      if (rxin_step && s2_word.in && s2_word.w1) begin
        smd_class_s3  <= s2_word.cls;
        smd_reason_s3 <= s2_word.reason;
        smd_frame_s3  <= s2_word.frame;
        smd_frag_s3   <= s2_word.frag;
      end
      if (phase_count == 0) begin
        line_word_t next_word;
        next_word = (s2_idx + 1 < line_q.size()) ? line_q[s2_idx+1] : idle_word();
        s2_word       <= next_word;
        s2_idx        <= s2_idx + 1;
        rxin_step     <= 1'b1;
        rxin_data_s2  <= next_word.data;
        rxin_in_s2    <= next_word.in;
        rxin_first_s2 <= next_word.first;
        rxin_last_s2  <= next_word.last;
        rxin_bytes_s2 <= next_word.bytes;
        rxin_err_s2   <= next_word.err;
      end else begin
        rxin_step <= 1'b0;
      end
      phase_count <= (phase_count + 1) % period;
    end
  end

  // Scoreboard, sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n && running) begin
      int               s3_idx;
      exp_word_t        ew;
      exp_end_t         ee;
      bit        [31:0] mask;
      s3_idx = s2_idx - 1;
      cycle++;
      if (!rxin_step) begin
        if (crc_word_s3 || crc_end_s3) report(-1, "event outside a decision cycle");
      end else begin
        while (exp_words.size() > 0 && exp_words[0].idx < s3_idx) begin
          report(exp_words[0].pkt, $sformatf("word %0d not released", exp_words[0].idx));
          void'(exp_words.pop_front());
        end
        while (exp_ends.size() > 0 && exp_ends[0].hi < s3_idx) begin
          report(exp_ends[0].pkt, "no end event");
          void'(exp_ends.pop_front());
        end

        if (crc_word_s3) begin
          if (exp_words.size() == 0 || exp_words[0].idx != s3_idx) begin
            report(-1, $sformatf("unexpected word at stream index %0d", s3_idx));
          end else begin
            ew   = exp_words.pop_front();
            mask = {{8{ew.keep[3]}}, {8{ew.keep[2]}}, {8{ew.keep[1]}}, {8{ew.keep[0]}}};
            if ((crc_data_s3 & mask) != (ew.data & mask) || crc_keep_s3 != ew.keep ||
                crc_first_s3 != ew.first || crc_last_s3 != ew.last || crc_class_s3 != ew.cls)
              report(ew.pkt, $sformatf(
                     "word %0d: data %h keep %h first %0d last %0d class %s, expected %h %h %0d %0d %s",
                     s3_idx,
                     crc_data_s3,
                     crc_keep_s3,
                     crc_first_s3,
                     crc_last_s3,
                     class_name(
                         crc_class_s3
                     ),
                     ew.data,
                     ew.keep,
                     ew.first,
                     ew.last,
                     class_name(
                         ew.cls
                     )
                     ));
            else if ((ew.cls == CLASS_START || ew.cls == CLASS_CONT) &&
                     (crc_frame_s3 != ew.frame || crc_frag_s3 != ew.frag))
              report(ew.pkt, "frame or frag count on a word");
          end
        end else if (exp_words.size() > 0 && exp_words[0].idx == s3_idx) begin
          report(exp_words[0].pkt, $sformatf("word %0d not released", s3_idx));
          void'(exp_words.pop_front());
        end

        if (crc_end_s3) begin
          if (exp_ends.size() == 0 || s3_idx < exp_ends[0].lo) begin
            report(-1, $sformatf("unexpected end event at stream index %0d", s3_idx));
          end else begin
            ee = exp_ends.pop_front();
            pkt_ended[ee.pkt] = 1'b1;
            if (ee.cls != CLASS_REJECT) begin
              seen_verdict[ee.verdict]++;
              seen_lanes[crc_word_s3?ee.len-4*((ee.len-1)/4) : 0]++;
            end
            if (ee.cls == CLASS_REJECT && ee.reason == REASON_SHORT) seen_short++;
            if (ee.cls == CLASS_VERIFY || ee.cls == CLASS_RESPOND) seen_local_end++;
            if (ee.err) seen_err++;
            if (crc_class_s3 != ee.cls || crc_verdict_s3 != ee.verdict || crc_err_s3 != ee.err ||
                int'(crc_len_s3) != ee.len ||
                (ee.cls == CLASS_REJECT && crc_reason_s3 != ee.reason) ||
                ((ee.cls == CLASS_START || ee.cls == CLASS_CONT) &&
                 (crc_frame_s3 != ee.frame || crc_frag_s3 != ee.frag)))
              report(ee.pkt, $sformatf(
                     "end: class %s reason %0d verdict %0d err %0d len %0d, expected %s %0d %0d %0d %0d",
                     class_name(
                         crc_class_s3
                     ),
                     crc_reason_s3,
                     crc_verdict_s3,
                     crc_err_s3,
                     crc_len_s3,
                     class_name(
                         ee.cls
                     ),
                     ee.reason,
                     ee.verdict,
                     ee.err,
                     ee.len
                     ));
          end
        end
      end
    end
  end

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    int seed;
    int passed;
    int failed;
    longint watchdog;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    pkt_count = 0;
    spurious  = 0;
    printed   = 0;
    cycle     = 0;
    running   = 1'b0;
    period    = 1;
    rst_n     = 1'b0;

    foreach (RUN_PERIODS[r]) begin
      // Reset, then one full stream at this strobe period
      running = 1'b0;
      rst_n   = 1'b0;
      repeat (3) @(posedge clk);
      line_q.delete();
      pre_run = 32'd0;
      express_run = 32'd0;
      build_stream();
      period = RUN_PERIODS[r];
      #1 rst_n = 1'b1;
      @(posedge clk);
      running  = 1'b1;
      watchdog = 0;
      while ((s2_idx < line_q.size() + 4 || exp_ends.size() > 0) && watchdog < CYCLE_LIMIT) begin
        @(posedge clk);
        watchdog++;
      end
      if (watchdog >= CYCLE_LIMIT) report(-1, $sformatf("watchdog at period %0d", period));
      $display("crc: period %0d ran %0d words", period, line_q.size());
      if (exp_words.size() > 0) begin
        report(exp_words[0].pkt, $sformatf("%0d words never released", exp_words.size()));
        exp_words.delete();
      end
      if (exp_ends.size() > 0) begin
        report(exp_ends[0].pkt, $sformatf("%0d end events missing", exp_ends.size()));
        exp_ends.delete();
      end
      @(negedge clk);
    end

    passed = 0;
    failed = spurious;
    foreach (pkt_bad[id]) begin
      if (!pkt_bad[id] && pkt_ended[id]) passed++;
      else failed++;
    end
    $display("crc: verdicts final %0d, non-final %0d, bad %0d", seen_verdict[VERDICT_FINAL],
             seen_verdict[VERDICT_NONFINAL], seen_verdict[VERDICT_BAD]);
    $display("crc: accepted ends with no word, or a last word of 1 to 4 lanes: %0d %0d %0d %0d %0d",
             seen_lanes[0], seen_lanes[1], seen_lanes[2], seen_lanes[3], seen_lanes[4]);
    $display("crc: short %0d, error tag %0d, verify or respond %0d", seen_short, seen_err,
             seen_local_end);
    if (seen_verdict[VERDICT_FINAL] == 0 || seen_verdict[VERDICT_NONFINAL] == 0 ||
        seen_verdict[VERDICT_BAD] == 0 || seen_lanes[0] == 0 || seen_lanes[1] == 0 ||
        seen_lanes[2] == 0 || seen_lanes[3] == 0 || seen_lanes[4] == 0 || seen_short == 0 ||
        seen_err == 0 || seen_local_end == 0) begin
      $display("crc: an expected outcome never occurred");
      failed++;
    end
    $display("crc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("crc: %0d mPackets failed", failed);
    $finish;
  end

endmodule
