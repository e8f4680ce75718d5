// Unit testbench of mms_asm, checked against the assembly rules of the interface specification

module tb_mms_asm;

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WAIT_MAX = (1 << WAIT_W) - 1;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // Stimulus keeps this many words away from every expiry, because an expiry
  // may act up to 16 words late and the unit sees each word a step or two
  // after the line does
  localparam int MARGIN_BEFORE = 3;
  localparam int MARGIN_AFTER = 18;

  // Counter events of the unit
  localparam int C_GOOD = 0;
  localparam int C_FCS = 1;
  localparam int C_RUNT = 2;
  localparam int C_OVERSIZE = 3;
  localparam int C_PHY = 4;
  localparam int C_UNCONF = 5;
  localparam int C_TIMEOUT = 6;
  localparam int C_SMD_ERR = 7;
  localparam int C_ASM_ERR = 8;
  localparam int C_ASM_OK = 9;
  localparam int C_FRAG_RX = 10;
  localparam int C_NUM = 11;

  function automatic string counter_name(input int index);
    case (index)
      C_GOOD: return "PRE_GOOD";
      C_FCS: return "PRE_FCS_ERR";
      C_RUNT: return "PRE_RUNT";
      C_OVERSIZE: return "PRE_OVERSIZE";
      C_PHY: return "PRE_PHY_ERR";
      C_UNCONF: return "PRE_UNCONFIRMED";
      C_TIMEOUT: return "PRE_TIMEOUT";
      C_SMD_ERR: return "SMD_ERR";
      C_ASM_ERR: return "ASM_ERR";
      C_ASM_OK: return "ASM_OK";
      default: return "FRAG_RX";
    endcase
  endfunction

  // Close statuses
  localparam bit [7:0] S_GOOD = 8'h01 << ST_GOOD;
  localparam bit [7:0] S_FCS = 8'h01 << ST_FCS_ERR;
  localparam bit [7:0] S_RUNT = 8'h01 << ST_RUNT;
  localparam bit [7:0] S_OVS = 8'h01 << ST_OVERSIZE;
  localparam bit [7:0] S_PHY = 8'h01 << ST_PHY_ERR;
  localparam bit [7:0] S_ASM = 8'h01 << ST_ASM_ERR;
  localparam bit [7:0] S_UNC = 8'h01 << ST_UNCONFIRMED;

  // Rules of the specification that every seed must exercise
  typedef enum int {
    RULE_IDLE_START,
    RULE_IDLE_CONT,
    RULE_IDLE_OTHER,
    RULE_OPEN_CONT_MATCH,
    RULE_OPEN_CONT_OTHER,
    RULE_OPEN_START,
    RULE_OPEN_NONFINAL,
    RULE_OPEN_FINAL,
    RULE_OPEN_BROKEN,
    RULE_OPEN_OTHER,
    RULE_PENDING_START,
    RULE_PENDING_CONT,
    RULE_PENDING_REJECT,
    RULE_PENDING_LINE_ERR,
    RULE_PENDING_PASS,
    RULE_DISCARDING_CONT_MATCH,
    RULE_DISCARDING_CONT_OTHER,
    RULE_DISCARDING_START,
    RULE_DISCARDING_OTHER,
    RULE_DISCARDING_END,
    RULE_RESUME_OPEN,
    RULE_CONFIRM_PENDING,
    RULE_RESUME_PENDING,
    RULE_RESUME_DISCARDING,
    RULE_PRE_EN_OPEN,
    RULE_PRE_EN_PENDING,
    RULE_PRE_EN_DISCARDING,
    RULE_CUT,
    RULE_LAST_BEAT_CUT,
    RULE_EMPTY_START,
    RULE_NUM
  } rule_e;

  typedef struct {
    bit        set_regs;
    bit        pre_en;
    bit [13:0] max_len;
    bit [23:0] confirm_wait;
    bit [23:0] resume_timeout;
    bit        hdr;
    bit [2:0]  hdr_class;
    bit        word;
    bit [31:0] data;
    bit [3:0]  keep;
    bit        first;
    bit        last;
    bit        end_event;
    bit [2:0]  cls;
    bit [1:0]  frame;
    bit [1:0]  frag;
    bit [1:0]  verdict;
    bit        err;
    bit        line_err;
    bit        sof;
    bit        ts_valid;
    bit [63:0] ts;
  } step_t;

  typedef struct {
    byte unsigned data[$];
    bit [63:0]    ts;
    bit [7:0]     status;
  } frame_t;

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic        rxin_step;
  logic        rxin_line_err_s2;
  logic        rxin_first_s2;
  logic        regs_pre_en;
  logic [13:0] regs_max_len;
  logic [23:0] regs_confirm_wait;
  logic [23:0] regs_resume_timeout;
  logic        smd_hdr_s3;
  logic [ 2:0] smd_class_s3;
  logic        crc_word_s3;
  logic        crc_end_s3;
  logic [31:0] crc_data_s3;
  logic [ 3:0] crc_keep_s3;
  logic        crc_first_s3;
  logic        crc_last_s3;
  logic [ 2:0] crc_class_s3;
  logic [ 1:0] crc_frame_s3;
  logic [ 1:0] crc_frag_s3;
  logic [ 1:0] crc_verdict_s3;
  logic        crc_err_s3;
  logic [63:0] exp_ts_s3;
  logic        asm_obuf_valid;
  logic [31:0] asm_obuf_data;
  logic [ 3:0] asm_obuf_keep;
  logic        asm_obuf_last;
  logic [71:0] asm_obuf_user;
  logic        asm_cnt_good;
  logic        asm_cnt_fcs_err;
  logic        asm_cnt_runt;
  logic        asm_cnt_oversize;
  logic        asm_cnt_phy_err;
  logic        asm_cnt_unconfirmed;
  logic        asm_cnt_timeout;
  logic        asm_cnt_smd_err;
  logic        asm_cnt_asm_err;
  logic        asm_cnt_asm_ok;
  logic        asm_cnt_frag_rx;

  mms_asm dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rxin_step          (rxin_step),
      .rxin_first_s2      (rxin_first_s2),
      .rxin_line_err_s2   (rxin_line_err_s2),
      .regs_pre_en        (regs_pre_en),
      .regs_max_len       (regs_max_len),
      .regs_confirm_wait  (regs_confirm_wait),
      .regs_resume_timeout(regs_resume_timeout),
      .smd_hdr_s3         (smd_hdr_s3),
      .smd_class_s3       (smd_class_s3),
      .crc_word_s3        (crc_word_s3),
      .crc_end_s3         (crc_end_s3),
      .crc_data_s3        (crc_data_s3),
      .crc_keep_s3        (crc_keep_s3),
      .crc_first_s3       (crc_first_s3),
      .crc_last_s3        (crc_last_s3),
      .crc_class_s3       (crc_class_s3),
      .crc_frame_s3       (crc_frame_s3),
      .crc_frag_s3        (crc_frag_s3),
      .crc_verdict_s3     (crc_verdict_s3),
      .crc_err_s3         (crc_err_s3),
      .exp_ts_s3          (exp_ts_s3),
      .asm_obuf_valid     (asm_obuf_valid),
      .asm_obuf_data      (asm_obuf_data),
      .asm_obuf_keep      (asm_obuf_keep),
      .asm_obuf_last      (asm_obuf_last),
      .asm_obuf_user      (asm_obuf_user),
      .asm_cnt_good       (asm_cnt_good),
      .asm_cnt_fcs_err    (asm_cnt_fcs_err),
      .asm_cnt_runt       (asm_cnt_runt),
      .asm_cnt_oversize   (asm_cnt_oversize),
      .asm_cnt_phy_err    (asm_cnt_phy_err),
      .asm_cnt_unconfirmed(asm_cnt_unconfirmed),
      .asm_cnt_timeout    (asm_cnt_timeout),
      .asm_cnt_smd_err    (asm_cnt_smd_err),
      .asm_cnt_asm_err    (asm_cnt_asm_err),
      .asm_cnt_asm_ok     (asm_cnt_asm_ok),
      .asm_cnt_frag_rx    (asm_cnt_frag_rx)
  );

  // Results
  int    passed;
  int    failed;
  int    frames_checked;
  int    failed_at_start;
  int    frames_at_start;
  string test_name;

  function automatic void fail(input string msg);
    failed++;
    $error("asm: [%s] %s", test_name, msg);
  endfunction

  // ------------------------------------------------------------------
  // Expected values
  // ------------------------------------------------------------------

  // Frames, closes and counter events follow the section Preemptable frames of
  // the receive block's interface specification. The model takes one step per
  // accepted word as the unit sees it: the s3 word with its class and end
  // event, the line error of that word, and W0 marked in the step in which it
  // reaches s3.

  typedef enum int {
    ASSEMBLY_IDLE,
    ASSEMBLY_OPEN,
    ASSEMBLY_PENDING,
    ASSEMBLY_DISCARDING
  } assembly_e;

  // What the fragment on the line does with its octets and its verdict
  typedef enum int {
    ROLE_NONE,
    ROLE_APPEND,
    ROLE_DISCARD
  } role_e;

  // Assembly state and the frame in hand
  assembly_e           assembly;
  bit           [ 1:0] frame_number;
  bit           [ 1:0] frag_count;
  byte unsigned        frame_octets    [       $];
  bit           [63:0] frame_ts;
  int                  frame_max;
  bit                  frame_continued;

  // mPacket on the line
  bit                  receiving;
  bit                  header_known;
  bit                  header_express;
  role_e               role;
  bit                  role_start;
  bit                  role_data;
  bit                  start_in_margin;
  int                  expired_value;
  assembly_e           expired_from;

  // Waits and registers
  int                  wait_count;
  bit                  wait_frozen;
  int                  confirm_latched;
  int                  resume_latched;
  int                  max_latched;
  bit                  pre_en_live;
  int                  max_live;
  int                  confirm_live;
  int                  resume_live;

  // Predictions
  int                  expected_counts [   C_NUM];
  bit           [ 7:0] closes          [       $];
  int                  close_lengths   [       $];
  frame_t              expected        [       $];
  bit                  rule_seen       [RULE_NUM];

  function automatic void predict_reset();
    assembly = ASSEMBLY_IDLE;
    frame_number = 0;
    frag_count = 0;
    frame_octets.delete();
    frame_ts = 0;
    frame_max = int'(MAX_LEN_RESET);
    frame_continued = 0;
    receiving = 0;
    header_known = 0;
    header_express = 0;
    role = ROLE_NONE;
    role_start = 0;
    role_data = 0;
    start_in_margin = 0;
    expired_value = -1;
    expired_from = ASSEMBLY_IDLE;
    wait_count = 0;
    wait_frozen = 0;
    confirm_latched = int'(CONFIRM_WAIT_RESET);
    resume_latched = int'(RESUME_TIMEOUT_RESET);
    max_latched = int'(MAX_LEN_RESET);
    pre_en_live = 1;
    max_live = int'(MAX_LEN_RESET);
    confirm_live = int'(CONFIRM_WAIT_RESET);
    resume_live = int'(RESUME_TIMEOUT_RESET);
    foreach (expected_counts[i]) expected_counts[i] = 0;
    closes.delete();
    close_lengths.delete();
    expected.delete();
  endfunction

  function automatic bit near_wait(input int value);
    return wait_count + MARGIN_BEFORE >= value && wait_count <= value + MARGIN_AFTER;
  endfunction

  // Stimulus keeps clear of both waits whatever the state
  function automatic bit wait_in_margin();
    return !wait_frozen && (near_wait(confirm_latched) || near_wait(resume_latched));
  endfunction

  // The wait that the current state expires on, or -1
  function automatic int due_value();
    case (assembly)
      ASSEMBLY_OPEN, ASSEMBLY_DISCARDING: return resume_latched;
      ASSEMBLY_PENDING:
      return (confirm_latched < resume_latched) ? confirm_latched : resume_latched;
      default: return -1;
    endcase
  endfunction

  // An event here could meet an expiry that the unit takes a few words
  // earlier or up to 16 words later than the model. A line error matters only
  // to a pending frame.
  function automatic bit expiry_race(input bit line_error);
    bit approaching;
    bit recent;
    if (wait_frozen) return 0;
    approaching = due_value() >= 0 && wait_count + MARGIN_BEFORE >= due_value();
    recent = expired_value >= 0 && wait_count <= expired_value + MARGIN_AFTER;
    if (line_error)
      return (assembly == ASSEMBLY_PENDING && approaching) ||
          (recent && expired_from == ASSEMBLY_PENDING);
    return approaching || recent;
  endfunction

  function automatic bit frame_short();
    return frame_octets.size() + 4 < C99_MIN_FRAME_LEN;
  endfunction

  // Close the frame in hand and go idle
  function automatic void close_frame(input bit [7:0] how, input bit resume_expired);
    frame_t       frame;
    bit     [7:0] status;
    int           length;
    status = how;
    length = frame_octets.size();

    if (status[ST_GOOD]) expected_counts[C_GOOD]++;
    if (status[ST_GOOD] && frame_continued) expected_counts[C_ASM_OK]++;
    if (status[ST_FCS_ERR]) expected_counts[C_FCS]++;
    if (status[ST_RUNT]) expected_counts[C_RUNT]++;
    if (status[ST_OVERSIZE]) expected_counts[C_OVERSIZE]++;
    if (status[ST_PHY_ERR]) expected_counts[C_PHY]++;
    if (status[ST_ASM_ERR]) expected_counts[C_ASM_ERR]++;
    if (status[ST_UNCONFIRMED]) expected_counts[C_UNCONF]++;
    if (resume_expired) expected_counts[C_TIMEOUT]++;

    closes.push_back(status);
    close_lengths.push_back(length);
    if (length > 0) begin
      frame.data = frame_octets;
      frame.ts = frame_ts;
      frame.status = status;
      expected.push_back(frame);
    end
    frame_octets.delete();
    assembly = ASSEMBLY_IDLE;
  endfunction

  function automatic void release_frame();
    close_frame(frame_short() ? S_RUNT : S_GOOD, 0);
  endfunction

  function automatic void unconfirm_frame();
    close_frame(frame_short() ? (S_UNC | S_RUNT) : S_UNC, 0);
  endfunction

  function automatic void open_frame(input step_t s);
    assembly = ASSEMBLY_OPEN;
    frame_number = s.frame;
    frag_count = 0;
    frame_octets.delete();
    frame_ts = s.ts;
    frame_max = max_latched;
    frame_continued = 0;
  endfunction

  // SMD-S or SMD-C, acting at its first data word or at its end when it has none
  function automatic void fragment_start(input step_t s);
    bit in_sequence;
    role = ROLE_NONE;
    role_start = (s.cls == CLASS_START);
    role_data = s.word;

    if (s.cls == CLASS_START) begin
      case (assembly)
        ASSEMBLY_IDLE: rule_seen[RULE_IDLE_START] = 1;
        ASSEMBLY_OPEN: begin
          rule_seen[RULE_OPEN_START] = 1;
          close_frame(S_ASM, 0);
        end
        ASSEMBLY_PENDING: begin
          rule_seen[RULE_PENDING_START] = 1;
          release_frame();
        end
        default: rule_seen[RULE_DISCARDING_START] = 1;
      endcase
      open_frame(s);
      role = ROLE_APPEND;
      return;
    end

    expected_counts[C_FRAG_RX]++;
    in_sequence = (s.frame == frame_number) && (s.frag == frag_count);
    case (assembly)
      ASSEMBLY_IDLE: begin
        rule_seen[RULE_IDLE_CONT] = 1;
        expected_counts[C_SMD_ERR]++;
      end
      ASSEMBLY_OPEN: begin
        if (in_sequence) begin
          rule_seen[RULE_OPEN_CONT_MATCH] = 1;
          frag_count++;
          frame_continued = 1;
          role = ROLE_APPEND;
        end else begin
          rule_seen[RULE_OPEN_CONT_OTHER] = 1;
          close_frame(S_ASM, 0);
        end
      end
      ASSEMBLY_PENDING: begin
        rule_seen[RULE_PENDING_CONT] = 1;
        close_frame(S_ASM, 0);
      end
      default: begin
        if (in_sequence) begin
          rule_seen[RULE_DISCARDING_CONT_MATCH] = 1;
          frag_count++;
          role = ROLE_DISCARD;
        end else begin
          rule_seen[RULE_DISCARDING_CONT_OTHER] = 1;
          assembly = ASSEMBLY_IDLE;
        end
      end
    endcase
  endfunction

  // Octets in lane order. A full beat past the maximum cuts the frame, and
  // the rest of the fragment follows the discarding rules.
  function automatic void fragment_word(input step_t s);
    int count;
    count = s.keep[3] ? 4 : s.keep[2] ? 3 : s.keep[1] ? 2 : 1;
    for (int lane = 0; lane < count && role == ROLE_APPEND; lane++) begin
      frame_octets.push_back(s.data[8*lane+:8]);
      if (frame_octets.size() % 4 == 0 && frame_octets.size() + 4 > frame_max) begin
        rule_seen[RULE_CUT] = 1;
        close_frame(S_OVS, 0);
        assembly = ASSEMBLY_DISCARDING;
        role = ROLE_DISCARD;
      end
    end
  endfunction

  // Verdict of an SMD-S or SMD-C; a dropped SMD-C has role none and no effect
  function automatic void fragment_end(input step_t s);
    bit [7:0] status;
    bit       broken;
    broken = s.err || (s.verdict == VERDICT_BAD);
    case (role)
      ROLE_APPEND: begin
        if (frame_octets.size() % 4 != 0 && frame_octets.size() + 4 > frame_max) begin
          // The partial last beat counts at the fragment's end, whatever the
          // verdict, and the end then follows the discarding rows
          rule_seen[RULE_LAST_BEAT_CUT] = 1;
          close_frame(S_OVS, 0);
          if (!broken && s.verdict != VERDICT_FINAL) assembly = ASSEMBLY_DISCARDING;
        end else if (broken) begin
          rule_seen[RULE_OPEN_BROKEN] = 1;
          status = 0;
          status[ST_FCS_ERR] = (s.verdict == VERDICT_BAD);
          status[ST_PHY_ERR] = s.err;
          close_frame(status, 0);
        end else if (s.verdict == VERDICT_FINAL) begin
          rule_seen[RULE_OPEN_FINAL] = 1;
          if (role_start && !role_data) begin
            rule_seen[RULE_EMPTY_START] = 1;
            release_frame();
          end else begin
            assembly = ASSEMBLY_PENDING;
          end
        end else begin
          rule_seen[RULE_OPEN_NONFINAL] = 1;
        end
      end
      ROLE_DISCARD: begin
        if (broken || s.verdict == VERDICT_FINAL) begin
          rule_seen[RULE_DISCARDING_END] = 1;
          assembly = ASSEMBLY_IDLE;
        end
      end
      default: ;
    endcase
    role = ROLE_NONE;
  endfunction

  // Reject, express, verify or respond at its end, and a line error
  function automatic void other_event(input bit reject, input bit line_error);
    case (assembly)
      ASSEMBLY_IDLE: rule_seen[RULE_IDLE_OTHER] = 1;
      ASSEMBLY_OPEN: rule_seen[RULE_OPEN_OTHER] = 1;
      ASSEMBLY_PENDING: begin
        if (line_error) begin
          rule_seen[RULE_PENDING_LINE_ERR] = 1;
          close_frame(S_ASM, 0);
        end else if (reject) begin
          rule_seen[RULE_PENDING_REJECT] = 1;
          close_frame(S_ASM, 0);
        end else begin
          rule_seen[RULE_PENDING_PASS] = 1;
        end
      end
      default: rule_seen[RULE_DISCARDING_OTHER] = 1;
    endcase
  endfunction

  // Preemptable enable and wait expiries, while no mPacket holds them
  function automatic void timed_effects();
    if (!pre_en_live) begin
      case (assembly)
        ASSEMBLY_OPEN: begin
          rule_seen[RULE_PRE_EN_OPEN] = 1;
          close_frame(S_ASM, 0);
        end
        ASSEMBLY_PENDING: begin
          rule_seen[RULE_PRE_EN_PENDING] = 1;
          unconfirm_frame();
        end
        ASSEMBLY_DISCARDING: begin
          rule_seen[RULE_PRE_EN_DISCARDING] = 1;
          assembly = ASSEMBLY_IDLE;
        end
        default: ;
      endcase
      return;
    end

    if (due_value() >= 0 && wait_count >= due_value()) begin
      expired_value = due_value();
      expired_from  = assembly;
    end
    case (assembly)
      ASSEMBLY_OPEN:
      if (wait_count >= resume_latched) begin
        rule_seen[RULE_RESUME_OPEN] = 1;
        close_frame(S_ASM, 1);
      end
      ASSEMBLY_PENDING:
      if (confirm_latched < resume_latched) begin
        if (wait_count >= confirm_latched) begin
          rule_seen[RULE_CONFIRM_PENDING] = 1;
          unconfirm_frame();
        end
      end else if (wait_count >= resume_latched) begin
        rule_seen[RULE_RESUME_PENDING] = 1;
        release_frame();
      end
      ASSEMBLY_DISCARDING:
      if (wait_count >= resume_latched) begin
        rule_seen[RULE_RESUME_DISCARDING] = 1;
        assembly = ASSEMBLY_IDLE;
      end
      default: ;
    endcase
  endfunction

  function automatic void predict_step(input step_t s);
    bit fragment;

    // W0 in s3. The unit took it from s2 a step earlier, under the registers
    // of that step, so we latch before this step's write.
    if (s.sof) begin
      start_in_margin = expiry_race(0);
      receiving = 1;
      header_known = 0;
      header_express = 0;
      confirm_latched = confirm_live;
      resume_latched = resume_live;
      max_latched = max_live;
    end

    if (s.set_regs) begin
      if (pre_en_live && !s.pre_en && expiry_race(0))
        fail("stimulus clears PRE_EN inside an expiry margin");
      pre_en_live = s.pre_en;
      max_live = int'(s.max_len);
      confirm_live = int'(s.confirm_wait);
      resume_live = int'(s.resume_timeout);
    end

    // Wait counter
    if (!wait_frozen && wait_count < WAIT_MAX) wait_count++;
    if (s.hdr) begin
      header_known   = 1;
      header_express = (s.hdr_class == CLASS_EXPRESS);
      if (!header_express) begin
        wait_frozen = 1;
        if (start_in_margin)
          fail($sformatf(
               "stimulus starts an mPacket inside an expiry margin (wait %0d, state %s, due %0d)",
               wait_count,
               assembly.name(),
               due_value()
               ));
      end
    end

    // Fragment, then its words, then its end
    fragment = (s.cls == CLASS_START || s.cls == CLASS_CONT);
    if (fragment && ((s.word && s.first) || (s.end_event && !s.word))) fragment_start(s);
    if (fragment && s.word) fragment_word(s);
    if (s.end_event) begin
      if (fragment) fragment_end(s);
      else other_event(s.cls == CLASS_REJECT, 0);
      if (s.cls != CLASS_EXPRESS) begin
        wait_count = 0;
        wait_frozen = 0;
        expired_value = -1;
      end
      receiving = 0;
    end

    if (s.line_err) begin
      if (expiry_race(1)) fail("stimulus puts a line error inside an expiry margin");
      other_event(0, 1);
    end

    if (!receiving || (header_known && header_express)) timed_effects();
  endfunction

  // ------------------------------------------------------------------
  // Stimulus: steps of the crc bundle, one per accepted word
  // ------------------------------------------------------------------

  step_t steps           [$];
  bit    g_pre_en;
  int    g_max;
  int    g_cw;
  int    g_rt;
  int    g_period;
  int    g_clear_at_word;

  function automatic step_t idle_step();
    step_t s;
    s = '{default: 0};
    return s;
  endfunction

  function automatic void push(input step_t s);
    steps.push_back(s);
    predict_step(s);
  endfunction

  function automatic void gen_idle(input int count);
    for (int i = 0; i < count; i++) push(idle_step());
  endfunction

  function automatic void gen_regs(input bit pre_en, input int max_len, input int cw, input int rt);
    step_t s;
    if (g_pre_en && !pre_en) clear_waits();
    g_pre_en = pre_en;
    g_max = max_len;
    g_cw = cw;
    g_rt = rt;
    s = idle_step();
    s.set_regs = 1;
    s.pre_en = pre_en;
    s.max_len = max_len[13:0];
    s.confirm_wait = cw[23:0];
    s.resume_timeout = rt[23:0];
    push(s);
  endfunction

  // Keep every non-express mPacket, line error and enable clear of the
  // words in which a wait may still be expiring
  function automatic void clear_waits();
    int guard;
    guard = 0;
    while (wait_in_margin() && guard < 100) begin
      push(idle_step());
      guard++;
    end
  endfunction

  // One mPacket. short_at: -1 normal, 0 ends in W0, 1 ends in W1, 2 in W2.
  // Words are released only for express, SMD-S and SMD-C classes.
  function automatic void push_mpacket(input bit [2:0] hdr_class, input bit [2:0] end_class,
                                       input bit [1:0] frame, input bit [1:0] frag,
                                       input int length, input bit [1:0] verdict, input bit err,
                                       input int short_at);
    step_t        s;
    step_t        pkt    [$];
    bit           words;
    bit    [63:0] ts;
    int           count;
    int           offset;
    if (hdr_class != CLASS_EXPRESS || short_at >= 0) clear_waits();
    ts = {$urandom(), $urandom()};
    words = (end_class == CLASS_EXPRESS || end_class == CLASS_START || end_class == CLASS_CONT);
    s = idle_step();
    if (short_at >= 0) begin
      // Short: W0, W1 and W2 at most, the end on the last of them
      for (int i = 0; i <= short_at; i++) begin
        s = idle_step();
        s.hdr = (i == 1);
        s.hdr_class = hdr_class;
        if (i == short_at) begin
          s.end_event = 1;
          s.cls = CLASS_REJECT;
          s.verdict = VERDICT_BAD;
          s.err = err;
        end
        pkt.push_back(s);
      end
    end else begin
      pkt.push_back(idle_step());
      s = idle_step();
      s.hdr = 1;
      s.hdr_class = hdr_class;
      pkt.push_back(s);
      if (words && length > 0) begin
        offset = 0;
        while (offset < length) begin
          count = (length - offset > 4) ? 4 : length - offset;
          s = idle_step();
          s.word = 1;
          s.cls = end_class;
          s.frame = frame;
          s.frag = frag;
          s.first = (offset == 0);
          s.last = (offset + count == length);
          s.keep = (count == 4) ? 4'hF : (count == 3) ? 4'h7 : (count == 2) ? 4'h3 : 4'h1;
          s.data = $urandom();
          s.ts_valid = 1;
          s.ts = ts;
          if (offset / 4 == g_clear_at_word) begin
            s.set_regs = 1;
            s.pre_en = 0;
            s.max_len = g_max[13:0];
            s.confirm_wait = g_cw[23:0];
            s.resume_timeout = g_rt[23:0];
            g_pre_en = 0;
            g_clear_at_word = -1;
          end
          if (s.last) begin
            s.end_event = 1;
            s.verdict = verdict;
            s.err = err;
          end
          pkt.push_back(s);
          offset += count;
        end
      end else begin
        // Data without released words, or no data: the end stands alone
        for (int i = 4; i < length; i += 4) pkt.push_back(idle_step());
        s = idle_step();
        s.end_event = 1;
        s.cls = end_class;
        s.frame = frame;
        s.frag = frag;
        s.verdict = verdict;
        s.err = err;
        s.ts_valid = 1;
        s.ts = ts;
        pkt.push_back(s);
      end
      // Trailer word, and the terminate word when the trailer filled its word
      if (length > 0) pkt.push_back(idle_step());
      if ((length % 4) == 0) pkt.push_back(idle_step());
    end
    // The start word is in s2 one step before it reaches s3
    pkt[0].sof = 1;
    foreach (pkt[i]) push(pkt[i]);
  endfunction

  // Tests are written as lists of operations, which run_ops turns into steps.
  // This keeps one copy of the generator and the model, because Verilator
  // inlines every function at every call.
  localparam int OP_START = 0;
  localparam int OP_CONT = 1;
  localparam int OP_EXPRESS = 2;
  localparam int OP_VERIFY = 3;
  localparam int OP_REJECT = 4;
  localparam int OP_IDLE = 5;
  localparam int OP_REGS = 6;
  localparam int OP_CLEAR_AT = 7;
  localparam int OP_LINE_ERR = 8;
  localparam int OP_SHORT_FRAGMENT = 9;

  typedef struct {
    int kind;
    int frame;
    int frag;
    int length;
    int verdict;
    int err;
  } op_t;

  op_t ops[$];
  bit [7:0] hand_closes[$];
  bit hand_closes_set;
  int hand_lengths[$];
  int hand_counts[$];

  function automatic void add_op(input int kind, input int frame, input int frag, input int length,
                                 input int verdict, input int err);
    op_t op;
    op.kind = kind;
    op.frame = frame;
    op.frag = frag;
    op.length = length;
    op.verdict = verdict;
    op.err = err;
    ops.push_back(op);
  endfunction

  function automatic void send_start(input bit [1:0] x, input int length, input bit [1:0] verdict,
                                     input bit err = 0);
    add_op(OP_START, x, 0, length, verdict, err);
  endfunction

  function automatic void send_cont(input bit [1:0] x, input bit [1:0] c, input int length,
                                    input bit [1:0] verdict, input bit err = 0);
    add_op(OP_CONT, x, c, length, verdict, err);
  endfunction

  function automatic void send_express(input int length);
    add_op(OP_EXPRESS, 0, 0, length, 0, 0);
  endfunction

  function automatic void send_verify(input bit respond);
    add_op(OP_VERIFY, 0, 0, 0, 0, respond);
  endfunction

  function automatic void send_reject(input int short_at);
    add_op(OP_REJECT, 0, 0, short_at, 0, 0);
  endfunction

  // Ends in W1 under an SMD-S or SMD-C header, so the reject at the end
  // arrives with the header
  function automatic void send_short_fragment(input bit cont);
    add_op(OP_SHORT_FRAGMENT, 0, 0, 1, 0, int'(cont));
  endfunction

  function automatic void push_idle(input int count);
    add_op(OP_IDLE, 0, 0, count, 0, 0);
  endfunction

  // Builders keep their own copy of the registers for the tests to read
  function automatic void set_regs(input bit pre_en, input int max_len, input int cw, input int rt);
    g_pre_en = pre_en;
    g_max = max_len;
    g_cw = cw;
    g_rt = rt;
    add_op(OP_REGS, max_len, pre_en, cw, rt, 0);
  endfunction

  // Words outside any mPacket that are not idle, such as a continuation
  // whose start character was damaged
  function automatic void send_line_err(input int count);
    add_op(OP_LINE_ERR, 0, 0, count, 0, 0);
  endfunction

  function automatic void clear_at_word(input int word);
    add_op(OP_CLEAR_AT, 0, 0, word, 0, 0);
  endfunction

  // A frame split into fragments at the given data lengths, nothing lost
  function automatic void send_frame(input bit [1:0] x, input int lengths[$]);
    for (int i = 0; i < lengths.size(); i++) begin
      bit [1:0] verdict;
      verdict = (i == lengths.size() - 1) ? VERDICT_FINAL : VERDICT_NONFINAL;
      if (i == 0) send_start(x, lengths[i], verdict);
      else send_cont(x, 2'(i - 1), lengths[i], verdict);
    end
  endfunction

  function automatic void gen_defaults();
    g_pre_en = 1;
    g_max = MAX_LEN_RESET;
    g_cw = CONFIRM_WAIT_RESET;
    g_rt = RESUME_TIMEOUT_RESET;
    g_clear_at_word = -1;
  endfunction

  function automatic void run_ops();
    foreach (ops[i]) begin
      op_t       op;
      bit  [2:0] cls;
      int        short_at;
      op = ops[i];
      short_at = -1;
      case (op.kind)
        OP_IDLE: gen_idle(op.length);
        OP_REGS: gen_regs(op.frag, op.frame, op.length, op.verdict);
        OP_CLEAR_AT: g_clear_at_word = op.length;
        OP_LINE_ERR: begin
          step_t line;
          clear_waits();
          line = idle_step();
          line.line_err = 1;
          for (int k = 0; k < op.length; k++) push(line);
        end
        OP_SHORT_FRAGMENT:
        push_mpacket(op.err != 0 ? CLASS_CONT : CLASS_START, CLASS_REJECT, 0, 0, 20, VERDICT_BAD, 0,
                     op.length);
        default: begin
          case (op.kind)
            OP_START: cls = g_pre_en ? CLASS_START : CLASS_REJECT;
            OP_CONT: cls = g_pre_en ? CLASS_CONT : CLASS_REJECT;
            OP_EXPRESS: cls = CLASS_EXPRESS;
            OP_VERIFY: cls = op.err ? CLASS_RESPOND : CLASS_VERIFY;
            default: begin
              cls = CLASS_REJECT;
              short_at = op.length;
            end
          endcase
          if (op.kind == OP_VERIFY) begin
            op.length = C99_VERIFY_LEN;
            op.verdict = VERDICT_NONFINAL;
            op.err = 0;
          end else if (op.kind == OP_REJECT) begin
            op.length  = 20;
            op.verdict = VERDICT_BAD;
          end else if (op.kind == OP_EXPRESS) begin
            op.verdict = VERDICT_FINAL;
          end
          push_mpacket(cls, cls, 2'(op.frame), 2'(op.frag), op.length, 2'(op.verdict), op.err[0],
                       short_at);
        end
      endcase
    end
  endfunction

  // ------------------------------------------------------------------
  // Driver, monitor and checks
  // ------------------------------------------------------------------

  int     dut_cnt    [C_NUM];
  frame_t got;
  bit     got_open;
  bit     monitor_on;

  task automatic drive_garbage();
    rxin_step = 1'b0;
    rxin_line_err_s2 = 1'($urandom());
    rxin_first_s2 = 1'($urandom());
    smd_hdr_s3 = 1'($urandom());
    smd_class_s3 = 3'($urandom());
    crc_word_s3 = 1'($urandom());
    crc_end_s3 = 1'($urandom());
    crc_data_s3 = $urandom();
    crc_keep_s3 = 4'($urandom());
    crc_first_s3 = 1'($urandom());
    crc_last_s3 = 1'($urandom());
    crc_class_s3 = 3'($urandom());
    crc_frame_s3 = 2'($urandom());
    crc_frag_s3 = 2'($urandom());
    crc_verdict_s3 = 2'($urandom());
    crc_err_s3 = 1'($urandom());
    exp_ts_s3 = {$urandom(), $urandom()};
  endtask

  task automatic drive_step(input step_t s);
    drive_garbage();
    rxin_step  = 1'b1;
    smd_hdr_s3 = s.hdr;
    if (s.hdr) smd_class_s3 = s.hdr_class;
    crc_word_s3 = s.word;
    crc_end_s3  = s.end_event;
    if (s.word || s.end_event) begin
      crc_class_s3 = s.cls;
      crc_frame_s3 = s.frame;
      crc_frag_s3  = s.frag;
    end
    if (s.word) begin
      crc_data_s3  = s.data;
      crc_keep_s3  = s.keep;
      crc_first_s3 = s.first;
      crc_last_s3  = s.last;
    end else begin
      crc_first_s3 = 1'b0;
      crc_last_s3  = 1'b0;
    end
    if (s.end_event) begin
      crc_verdict_s3 = s.verdict;
      crc_err_s3 = s.err;
    end
    if (s.ts_valid) exp_ts_s3 = s.ts;
  endtask

  task automatic play();
    while (steps.size() > 0) begin
      step_t s;
      s = steps.pop_front();
      for (int i = 1; i < g_period; i++) begin
        @(negedge clk);
        drive_garbage();
      end
      @(negedge clk);
      if (s.set_regs) begin
        regs_pre_en = s.pre_en;
        regs_max_len = s.max_len;
        regs_confirm_wait = s.confirm_wait;
        regs_resume_timeout = s.resume_timeout;
      end
      drive_step(s);
      rxin_line_err_s2 = (steps.size() > 0) ? steps[0].line_err : 1'b0;
      rxin_first_s2 = (steps.size() > 0) ? steps[0].sof : 1'b0;
    end
    @(negedge clk);
    drive_garbage();
  endtask

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      if (asm_cnt_good) dut_cnt[C_GOOD]++;
      if (asm_cnt_fcs_err) dut_cnt[C_FCS]++;
      if (asm_cnt_runt) dut_cnt[C_RUNT]++;
      if (asm_cnt_oversize) dut_cnt[C_OVERSIZE]++;
      if (asm_cnt_phy_err) dut_cnt[C_PHY]++;
      if (asm_cnt_unconfirmed) dut_cnt[C_UNCONF]++;
      if (asm_cnt_timeout) dut_cnt[C_TIMEOUT]++;
      if (asm_cnt_smd_err) dut_cnt[C_SMD_ERR]++;
      if (asm_cnt_asm_err) dut_cnt[C_ASM_ERR]++;
      if (asm_cnt_asm_ok) dut_cnt[C_ASM_OK]++;
      if (asm_cnt_frag_rx) dut_cnt[C_FRAG_RX]++;
      if (asm_obuf_valid) collect_beat();
    end
  end

  function automatic void collect_beat();
    int count;
    if (!got_open) begin
      got.data.delete();
      got.ts   = asm_obuf_user[71:8];
      got_open = 1;
    end
    if (asm_obuf_user[71:8] != got.ts) fail("timestamp changes inside a frame");
    if (!asm_obuf_last && asm_obuf_keep != 4'hF) fail("short beat before the last beat");
    if (!asm_obuf_last && asm_obuf_user[7:0] != 0) fail("status on a beat that is not last");
    case (asm_obuf_keep)
      4'h1: count = 1;
      4'h3: count = 2;
      4'h7: count = 3;
      4'hF: count = 4;
      default: begin
        count = 0;
        fail($sformatf("keep %h is not packed from byte 0", asm_obuf_keep));
      end
    endcase
    for (int i = 0; i < count; i++) got.data.push_back(asm_obuf_data[8*i+:8]);
    if (asm_obuf_last) begin
      got.status = asm_obuf_user[7:0];
      got_open   = 0;
      compare_frame();
    end
  endfunction

  function automatic void compare_frame();
    frame_t exp;
    string  why;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected frame of %0d octets, status %h", got.data.size(), got.status));
      return;
    end
    exp = expected.pop_front();
    why = "";
    if (exp.status != got.status) why = $sformatf("status %h, expected %h", got.status, exp.status);
    else if (exp.ts != got.ts) why = "timestamp differs";
    else if (exp.data.size() != got.data.size())
      why = $sformatf("%0d octets, expected %0d", got.data.size(), exp.data.size());
    else
      foreach (exp.data[i])
      if (exp.data[i] != got.data[i]) begin
        why = $sformatf("octet %0d is %h, expected %h", i, got.data[i], exp.data[i]);
        break;
      end
    if (why != "") fail({"frame ", why});
    frames_checked++;
  endfunction

  // Hand-written outcome of a directed case, checked against the model's
  // closes so that a model slip cannot hide behind a matching DUT
  function automatic void expect_closes(input bit [7:0] statuses[$]);
    hand_closes = statuses;
    hand_closes_set = 1;
  endfunction

  function automatic void expect_lengths(input int lengths[$]);
    hand_lengths = lengths;
  endfunction

  function automatic void expect_count(input int index, input int value);
    hand_counts.push_back(index);
    hand_counts.push_back(value);
  endfunction

  function automatic void check_hand();
    if (hand_closes_set) begin
      if (hand_closes.size() != closes.size())
        fail($sformatf(
             "model closed %0d frames, case expects %0d", closes.size(), hand_closes.size()));
      else
        foreach (hand_closes[i])
        if (hand_closes[i] != closes[i])
          fail($sformatf("close %0d has status %h, case expects %h", i, closes[i], hand_closes[i]));
    end
    if (hand_lengths.size() != 0) begin
      if (hand_lengths.size() != close_lengths.size())
        fail($sformatf(
             "model closed %0d frames, case expects %0d lengths",
             close_lengths.size(),
             hand_lengths.size()
             ));
      else
        foreach (hand_lengths[i])
        if (hand_lengths[i] != close_lengths[i])
          fail($sformatf(
               "close %0d has %0d octets, case expects %0d", i, close_lengths[i], hand_lengths[i]));
    end
    for (int i = 0; i + 1 < hand_counts.size(); i += 2)
    if (expected_counts[hand_counts[i]] != hand_counts[i+1])
      fail($sformatf(
           "model counter %s is %0d, case expects %0d",
           counter_name(
               hand_counts[i]
           ),
           expected_counts[hand_counts[i]],
           hand_counts[i+1]
           ));
  endfunction

  function automatic void name_test(input string name, input int period = 1);
    test_name = name;
    failed_at_start = failed;
    frames_at_start = frames_checked;
    g_period = period;
    ops.delete();
    hand_closes.delete();
    hand_closes_set = 0;
    hand_lengths.delete();
    hand_counts.delete();
    gen_defaults();
  endfunction

  task automatic begin_test();
    steps.delete();
    predict_reset();
    gen_defaults();
    foreach (dut_cnt[i]) dut_cnt[i] = 0;
    got_open = 0;
    monitor_on = 0;
    rst_n = 1'b0;
    regs_pre_en = 1'b1;
    regs_max_len = MAX_LEN_RESET;
    regs_confirm_wait = CONFIRM_WAIT_RESET;
    regs_resume_timeout = RESUME_TIMEOUT_RESET;
    drive_garbage();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    monitor_on = 1;
    @(negedge clk);
  endtask

  // Close whatever is left with the enable, then compare the totals
  task automatic end_test();
    gen_regs(0, g_max, g_cw, g_rt);
    gen_idle(8);
    gen_regs(1, g_max, g_cw, g_rt);
    gen_idle(8);
    play();
    repeat (40) @(negedge clk);
    if (got_open) fail("a frame was left open at the output");
    if (expected.size() != 0) fail($sformatf("%0d expected frames never arrived", expected.size()));
    foreach (expected_counts[i])
      if (expected_counts[i] != dut_cnt[i])
        fail($sformatf(
             "counter %s is %0d, expected %0d", counter_name(i), dut_cnt[i], expected_counts[i]));
    if (failed == failed_at_start) passed++;
    $display(
        "asm: test %s: %0d frames and %0d counters compared, %0d closes predicted, %0d failures",
        test_name, frames_checked - frames_at_start, C_NUM, closes.size(),
        failed - failed_at_start);
  endtask


  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  function automatic void test_first_continuation();
    name_test("first_continuation");
    push_idle(2);
    send_line_err(3);
    send_frame(1, '{64, 60});
    send_frame(2, '{61, 62, 63});
    send_start(3, 100, VERDICT_FINAL);
    expect_closes('{S_GOOD, S_GOOD});
  endfunction

  function automatic void test_count_wrap();
    name_test("count_wrap");
    send_frame(0, '{60, 61, 62, 63, 64, 65, 66});
    send_frame(1, '{60, 60, 60, 60, 60, 60});
    send_start(2, 70, VERDICT_FINAL);
    expect_closes('{S_GOOD, S_GOOD});
  endfunction

  function automatic void test_cont_without_frame();
    name_test("cont_without_frame");
    send_cont(0, 0, 80, VERDICT_FINAL);
    // Lost fragment: C0 count 0 never arrives
    send_start(1, 80, VERDICT_NONFINAL);
    send_cont(1, 1, 80, VERDICT_FINAL);
    send_cont(1, 2, 80, VERDICT_FINAL);
    // Wrong frame number
    send_start(2, 80, VERDICT_NONFINAL);
    send_cont(3, 0, 80, VERDICT_FINAL);
    expect_closes('{S_ASM, S_ASM});
  endfunction

  function automatic void test_start_while_open();
    name_test("start_while_open");
    send_start(0, 123, VERDICT_NONFINAL);
    send_start(1, 64, VERDICT_NONFINAL);
    send_cont(1, 0, 70, VERDICT_FINAL);
    send_start(2, 0, VERDICT_NONFINAL);
    send_start(3, 66, VERDICT_FINAL);
    send_start(0, 70, VERDICT_FINAL);
    expect_closes('{S_ASM, S_GOOD, S_ASM, S_GOOD});
  endfunction

  function automatic void test_false_close();
    name_test("false_close");
    // The SMD-S fragment closes final by mistake, its continuation follows
    send_start(0, 100, VERDICT_FINAL);
    send_cont(0, 0, 100, VERDICT_FINAL);
    // A later fragment closes final by mistake
    send_start(1, 100, VERDICT_NONFINAL);
    send_cont(1, 0, 100, VERDICT_FINAL);
    send_cont(1, 1, 100, VERDICT_FINAL);
    // Pending then the continuation with a wrong count or frame
    send_start(2, 90, VERDICT_FINAL);
    send_cont(2, 1, 90, VERDICT_FINAL);
    send_start(3, 90, VERDICT_FINAL);
    send_cont(0, 0, 90, VERDICT_FINAL);
    expect_closes('{S_ASM, S_ASM, S_ASM, S_ASM});
  endfunction

  function automatic void test_pending_events();
    name_test("pending_events");
    send_start(0, 100, VERDICT_FINAL);
    send_reject(-1);
    send_start(1, 100, VERDICT_FINAL);
    send_reject(0);
    send_start(2, 100, VERDICT_FINAL);
    send_verify(0);
    send_verify(1);
    send_express(70);
    send_start(3, 100, VERDICT_FINAL);
    send_verify(0);
    send_cont(3, 0, 50, VERDICT_FINAL);
    send_start(0, 100, VERDICT_FINAL);
    send_reject(2);
    expect_closes('{S_ASM, S_ASM, S_GOOD, S_ASM, S_ASM});
  endfunction

  function automatic void test_residual(input int period);
    name_test($sformatf("residual_p%0d", period), period);
    for (int last = 1; last <= 4; last++)
    for (int res = 0; res <= 3; res++) begin
      send_frame(2'(res), '{60 + res, 60 + last});
      send_frame(2'(last), '{64 + res, 61, 56 + last});
    end
    send_frame(0, '{3, 5});
    send_frame(1, '{3, 3, 1});
    send_frame(2, '{1, 1, 1, 1, 1, 1, 1});
    send_start(3, 1, VERDICT_FINAL);
    send_start(0, 7, VERDICT_FINAL);
  endfunction

  function automatic void test_max_len();
    name_test("max_len");
    set_regs(1, 200, g_cw, g_rt);
    push_idle(4);
    send_start(0, 150, VERDICT_NONFINAL);
    set_regs(1, 100, g_cw, g_rt);
    push_idle(4);
    send_cont(0, 0, 40, VERDICT_FINAL);
    send_start(1, 80, VERDICT_NONFINAL);
    set_regs(1, 400, g_cw, g_rt);
    push_idle(4);
    send_cont(1, 0, 80, VERDICT_FINAL);
    send_start(2, 60, VERDICT_FINAL);
    // Exactly at the maximum, one over, cut inside a later fragment
    set_regs(1, 128, g_cw, g_rt);
    push_idle(4);
    send_frame(3, '{60, 64});
    send_frame(0, '{60, 65});
    send_frame(1, '{60, 63, 10});
    send_frame(2, '{100, 100, 5});
    send_start(3, 200, VERDICT_NONFINAL);
    send_line_err(3);
    send_cont(3, 0, 10, VERDICT_NONFINAL);
    send_cont(2, 1, 10, VERDICT_NONFINAL);
    send_start(0, 200, VERDICT_NONFINAL);
    send_cont(0, 0, 10, VERDICT_NONFINAL);
    send_start(1, 61, VERDICT_FINAL);
    send_start(2, 130, VERDICT_FINAL);
    set_regs(1, MAX_LEN_RESET, g_cw, g_rt);
    push_idle(4);
    send_start(3, 70, VERDICT_FINAL);
    expect_closes('{S_GOOD, S_OVS, S_GOOD, S_GOOD, S_OVS, S_OVS, S_OVS, S_OVS, S_OVS, S_GOOD, S_OVS
                  });
  endfunction

  function automatic void test_waits();
    name_test("waits");
    set_regs(1, g_max, 100, 300);
    push_idle(4);
    // Continuation before the resume timeout, frame before the confirm wait
    send_start(0, 80, VERDICT_NONFINAL);
    push_idle(250);
    send_cont(0, 0, 80, VERDICT_FINAL);
    push_idle(60);
    send_start(1, 80, VERDICT_FINAL);
    // After the confirm wait the frame leaves unconfirmed
    push_idle(150);
    // After the resume timeout an open frame is aborted
    send_start(2, 80, VERDICT_NONFINAL);
    push_idle(350);
    send_cont(2, 0, 80, VERDICT_FINAL);
    // A long fragment does not use up either wait
    send_start(3, 1200, VERDICT_NONFINAL);
    push_idle(250);
    send_cont(3, 0, 300, VERDICT_FINAL);
    push_idle(80);
    send_start(0, 1514, VERDICT_FINAL);
    // Express traffic keeps counting, verify holds and restarts the wait
    push_idle(60);
    send_express(200);
    send_verify(0);
    push_idle(60);
    send_start(1, 70, VERDICT_NONFINAL);
    push_idle(200);
    send_verify(1);
    push_idle(200);
    send_cont(1, 0, 70, VERDICT_FINAL);
    // Confirm wait not below the resume timeout: a lone frame is released good
    set_regs(1, g_max, 300, 300);
    push_idle(4);
    send_start(2, 90, VERDICT_FINAL);
    push_idle(340);
    send_start(3, 90, VERDICT_FINAL);
    push_idle(200);
    send_start(0, 30, VERDICT_FINAL);
    push_idle(340);
    // Discarding times out too
    set_regs(1, 100, 300, 300);
    push_idle(4);
    send_start(1, 200, VERDICT_NONFINAL);
    push_idle(340);
    send_cont(1, 0, 20, VERDICT_FINAL);
    // A long frame leaves good when the next SMD-S follows at the minimum gap
    set_regs(1, MAX_LEN_RESET, 200, 1100);
    push_idle(4);
    send_start(2, 1514, VERDICT_FINAL);
    send_start(3, 60, VERDICT_FINAL);
    // Zero waits expire at once
    set_regs(1, MAX_LEN_RESET, 0, 0);
    push_idle(4);
    send_start(2, 90, VERDICT_FINAL);
    send_start(3, 90, VERDICT_NONFINAL);
    set_regs(1, MAX_LEN_RESET, 0, 100);
    push_idle(4);
    send_start(0, 90, VERDICT_FINAL);
    push_idle(10);
    expect_closes('{S_GOOD, S_UNC, S_ASM, S_GOOD, S_UNC, S_GOOD, S_GOOD, S_GOOD, S_RUNT, S_OVS,
                  S_GOOD, S_GOOD, S_GOOD, S_ASM, S_UNC});
  endfunction

  function automatic void test_pre_en();
    name_test("pre_en");
    // Cleared mid-fragment: the frame closes at the fragment end
    send_start(0, 100, VERDICT_NONFINAL);
    clear_at_word(10);
    send_cont(0, 0, 200, VERDICT_NONFINAL);
    push_idle(8);
    set_regs(1, g_max, g_cw, g_rt);
    push_idle(8);
    clear_at_word(20);
    send_start(1, 200, VERDICT_FINAL);
    push_idle(8);
    set_regs(1, g_max, g_cw, g_rt);
    push_idle(8);
    // Cleared between fragments of an open frame, a pending frame, while discarding
    send_start(2, 100, VERDICT_NONFINAL);
    set_regs(0, g_max, g_cw, g_rt);
    push_idle(8);
    set_regs(1, g_max, g_cw, g_rt);
    push_idle(8);
    send_cont(2, 0, 50, VERDICT_FINAL);
    send_start(3, 100, VERDICT_FINAL);
    set_regs(0, g_max, g_cw, g_rt);
    push_idle(8);
    set_regs(1, 64, g_cw, g_rt);
    push_idle(8);
    send_start(0, 100, VERDICT_NONFINAL);
    set_regs(0, MAX_LEN_RESET, g_cw, g_rt);
    push_idle(8);
    set_regs(1, MAX_LEN_RESET, g_cw, g_rt);
    push_idle(8);
    send_cont(0, 0, 50, VERDICT_FINAL);
    // Fragments that start while the enable is clear are rejected
    set_regs(0, MAX_LEN_RESET, g_cw, g_rt);
    push_idle(8);
    send_start(1, 50, VERDICT_FINAL);
    set_regs(1, MAX_LEN_RESET, g_cw, g_rt);
    push_idle(8);
    send_start(2, 30, VERDICT_FINAL);
    expect_closes('{S_ASM, S_UNC, S_ASM, S_UNC, S_OVS});
  endfunction

  function automatic void test_zero_data();
    name_test("zero_data");
    send_start(0, 0, VERDICT_FINAL);
    send_start(1, 0, VERDICT_NONFINAL);
    send_cont(1, 0, 70, VERDICT_NONFINAL);
    send_cont(1, 1, 0, VERDICT_NONFINAL);
    send_cont(1, 2, 0, VERDICT_FINAL);
    send_start(2, 0, VERDICT_NONFINAL);
    send_cont(2, 0, 0, VERDICT_FINAL);
    send_start(3, 0, VERDICT_FINAL);
    send_start(0, 0, VERDICT_BAD);
    send_start(1, 10, VERDICT_FINAL);
    send_start(2, 0, VERDICT_FINAL);
    send_start(3, 65, VERDICT_NONFINAL);
    send_cont(3, 0, 0, VERDICT_BAD);
    expect_closes('{S_RUNT, S_GOOD, S_RUNT, S_RUNT, S_FCS, S_RUNT, S_RUNT, S_FCS});
  endfunction

  function automatic void test_errors();
    name_test("errors");
    send_start(0, 100, VERDICT_NONFINAL);
    send_cont(0, 0, 50, VERDICT_BAD);
    send_start(1, 100, VERDICT_NONFINAL);
    // Link fault mid-fragment, then the continuation
    send_cont(1, 0, 50, VERDICT_NONFINAL, 1);
    send_cont(1, 1, 50, VERDICT_FINAL);
    send_start(2, 61, VERDICT_BAD, 1);
    send_start(3, 100, VERDICT_FINAL, 1);
    send_start(0, 70, VERDICT_NONFINAL);
    send_express(100);
    send_reject(-1);
    send_reject(1);
    send_verify(0);
    send_line_err(6);
    send_cont(0, 0, 70, VERDICT_FINAL);
    send_start(1, 70, VERDICT_FINAL);
    expect_closes('{S_FCS, S_PHY, S_FCS | S_PHY, S_PHY, S_GOOD});
  endfunction

  // Pending closes on any SMD-C, while verify and respond keep it pending
  function automatic void test_pending_rules();
    name_test("pending_rules");
    send_start(2, 100, VERDICT_FINAL);
    send_cont(2, 1, 80, VERDICT_FINAL);
    send_start(2, 100, VERDICT_FINAL);
    send_verify(0);
    send_cont(2, 1, 80, VERDICT_FINAL);
    send_start(2, 100, VERDICT_FINAL);
    send_verify(1);
    send_verify(0);
    send_start(3, 100, VERDICT_FINAL);
    send_cont(2, 3, 80, VERDICT_FINAL);
    expect_closes('{S_ASM, S_ASM, S_GOOD, S_ASM});
  endfunction

  // Cases from the fragment protocol model. A burst on the trailer shows up
  // here as the verdict that mms_crc would give.
  function automatic void test_model_cases();
    name_test("model_cases");
    // Burst makes fragment 0 final and the continuation is lost without
    // trace: the specification releases it good
    send_start(0, 100, VERDICT_FINAL);
    push_idle(30);
    send_start(1, 80, VERDICT_FINAL);
    // Burst, then the continuation with a damaged frag count
    send_start(2, 100, VERDICT_FINAL);
    send_reject(-1);
    send_start(3, 80, VERDICT_FINAL);
    // Burst, a hold past the confirm wait with express traffic, then SMD-C
    set_regs(1, g_max, 100, 400);
    push_idle(4);
    send_start(0, 100, VERDICT_FINAL);
    send_express(200);
    send_express(100);
    push_idle(20);
    send_cont(0, 0, 80, VERDICT_FINAL);
    // Burst on the final FCS, the frame stays open until the next SMD-S
    set_regs(1, g_max, int'(CONFIRM_WAIT_RESET), int'(RESUME_TIMEOUT_RESET));
    push_idle(4);
    send_start(1, 100, VERDICT_NONFINAL);
    send_start(2, 80, VERDICT_FINAL);
    // Four middle continuations rejected, the fifth matches count 0 again
    send_start(3, 70, VERDICT_NONFINAL);
    for (int i = 0; i < 4; i++) send_reject(-1);
    send_cont(3, 0, 70, VERDICT_BAD);
    // Six fragments without fault
    send_frame(0, '{61, 62, 63, 64, 65, 66});
    send_start(1, 60, VERDICT_FINAL);
    // Burst, then a continuation whose start character was damaged: its
    // words reach the line outside any mPacket
    send_start(2, 100, VERDICT_FINAL);
    send_line_err(12);
    send_start(3, 80, VERDICT_FINAL);
    // The same with no SMD-S after it, past the resume timeout
    send_start(0, 100, VERDICT_FINAL);
    send_line_err(5);
    push_idle(70000);
    expect_closes('{S_GOOD, S_GOOD, S_ASM, S_GOOD, S_UNC, S_ASM, S_GOOD, S_FCS, S_GOOD, S_GOOD,
                  S_ASM, S_GOOD, S_ASM});
    expect_count(C_FRAG_RX, 7);
    expect_count(C_SMD_ERR, 1);
    expect_count(C_ASM_OK, 1);
  endfunction

  function automatic void test_min_gap();
    name_test("min_gap");
    for (int i = 0; i < 200; i++) begin
      int count;
      count = 1 + $urandom_range(0, 6);
      begin
        int lengths[$];
        for (int k = 0; k < count; k++) lengths.push_back($urandom_range(1, 9));
        send_frame(2'(i), lengths);
      end
    end
    for (int i = 0; i < 100; i++) send_start(2'(i), 60, VERDICT_FINAL);
  endfunction

  // A partial last beat past the maximum at a non-final end, followed by an
  // SMD-S or by the resume timeout, and a cut inside an SMD-S that ends bad.
  // The frame is cut at the fragment's end, so the timeout meets discarding
  // and is not counted in PRE_TIMEOUT.
  function automatic void test_length_closes();
    name_test("length_closes");
    set_regs(1, 128, g_cw, g_rt);
    push_idle(4);
    send_start(1, 125, VERDICT_NONFINAL);
    send_start(2, 70, VERDICT_FINAL);
    send_start(3, 200, VERDICT_BAD);
    send_cont(3, 0, 10, VERDICT_FINAL);
    set_regs(1, 128, 100, 300);
    push_idle(4);
    send_start(0, 125, VERDICT_NONFINAL);
    push_idle(350);
    set_regs(1, int'(MAX_LEN_RESET), int'(CONFIRM_WAIT_RESET), int'(RESUME_TIMEOUT_RESET));
    push_idle(4);
    expect_closes('{S_OVS, S_GOOD, S_OVS, S_OVS});
    expect_lengths('{125, 70, 128, 125});
    expect_count(C_FRAG_RX, 1);
    expect_count(C_SMD_ERR, 1);
    expect_count(C_TIMEOUT, 0);
    expect_count(C_ASM_ERR, 0);
    expect_count(C_OVERSIZE, 3);
  endfunction

  // A final verdict whose partial last beat is past the maximum cuts the frame
  // and goes to idle, so the continuations that follow count as SMD-C in idle
  function automatic void test_final_past_max();
    name_test("final_past_max");
    set_regs(1, 128, g_cw, g_rt);
    push_idle(4);
    send_start(0, 125, VERDICT_FINAL);
    send_cont(0, 0, 20, VERDICT_FINAL);
    send_cont(0, 1, 20, VERDICT_FINAL);
    set_regs(1, int'(MAX_LEN_RESET), g_cw, g_rt);
    push_idle(4);
    expect_closes('{S_OVS});
    expect_count(C_FRAG_RX, 2);
    expect_count(C_SMD_ERR, 2);
    expect_count(C_OVERSIZE, 1);
  endfunction

  // A non-final fragment that ends with a partial beat past the maximum is cut
  // there, and nothing of the next fragment may fill that beat
  function automatic void test_cut_at_fragment_end();
    name_test("cut_at_fragment_end");
    set_regs(1, 124, g_cw, g_rt);
    push_idle(4);
    send_frame(0, '{60, 61, 100});
    send_start(1, 70, VERDICT_FINAL);
    set_regs(1, 125, g_cw, g_rt);
    push_idle(4);
    send_frame(2, '{60, 62, 100});
    send_start(3, 70, VERDICT_FINAL);
    set_regs(1, 126, g_cw, g_rt);
    push_idle(4);
    send_frame(0, '{60, 63, 100});
    send_start(1, 70, VERDICT_FINAL);
    // Middle fragments of 1 to 3 octets near the maximum
    set_regs(1, 128, g_cw, g_rt);
    push_idle(4);
    send_frame(2, '{60, 63, 2, 50});
    send_frame(3, '{60, 62, 1, 1, 1, 40});
    send_frame(0, '{60, 61, 3, 3, 20});
    send_start(1, 70, VERDICT_FINAL);
    set_regs(1, int'(MAX_LEN_RESET), g_cw, g_rt);
    push_idle(4);
    expect_closes('{S_OVS, S_GOOD, S_OVS, S_GOOD, S_OVS, S_GOOD, S_OVS, S_OVS, S_OVS});
    expect_lengths('{121, 70, 122, 70, 123, 70, 125, 125, 127});
    expect_count(C_OVERSIZE, 6);
    expect_count(C_GOOD, 3);
    expect_count(C_FRAG_RX, 18);
    expect_count(C_SMD_ERR, 0);
    expect_count(C_ASM_ERR, 0);
  endfunction

  // A partial last beat past the maximum on a fragment that ends bad or with
  // the error tag gives oversize alone and goes to idle. The same residue
  // within the maximum keeps the FCS error.
  function automatic void test_cut_at_broken_end();
    name_test("cut_at_broken_end");
    set_regs(1, 128, g_cw, g_rt);
    push_idle(4);
    send_start(0, 125, VERDICT_BAD);
    send_cont(0, 0, 20, VERDICT_FINAL);
    send_start(1, 60, VERDICT_NONFINAL);
    send_cont(1, 0, 66, VERDICT_NONFINAL, 1);
    send_cont(1, 1, 20, VERDICT_FINAL);
    send_start(2, 60, VERDICT_NONFINAL);
    send_cont(2, 0, 67, VERDICT_BAD, 1);
    // Cut at a non-final end, then a matching SMD-C with the error tag
    send_start(3, 125, VERDICT_NONFINAL);
    send_cont(3, 0, 20, VERDICT_NONFINAL, 1);
    send_cont(3, 1, 20, VERDICT_FINAL);
    send_start(0, 121, VERDICT_BAD);
    set_regs(1, int'(MAX_LEN_RESET), g_cw, g_rt);
    push_idle(4);
    expect_closes('{S_OVS, S_OVS, S_OVS, S_OVS, S_FCS});
    expect_lengths('{125, 126, 127, 125, 121});
    expect_count(C_OVERSIZE, 4);
    expect_count(C_FCS, 1);
    expect_count(C_PHY, 0);
    expect_count(C_SMD_ERR, 3);
    expect_count(C_FRAG_RX, 6);
    expect_count(C_ASM_ERR, 0);
  endfunction

  function automatic void test_wait_rules();
    name_test("wait_rules");
    set_regs(1, g_max, 100, 400);
    push_idle(4);
    // A verify restarts the wait of a pending frame
    send_start(0, 80, VERDICT_FINAL);
    push_idle(60);
    send_verify(0);
    push_idle(60);
    send_start(1, 80, VERDICT_FINAL);
    // Unconfirmed, with runt when short
    push_idle(150);
    send_start(2, 30, VERDICT_FINAL);
    push_idle(150);
    // A dropped SMD-C keeps its error tag and verdict to itself
    send_start(3, 80, VERDICT_FINAL);
    send_cont(3, 0, 50, VERDICT_FINAL, 1);
    send_start(0, 80, VERDICT_NONFINAL);
    send_cont(0, 1, 50, VERDICT_BAD, 1);
    // Short mPackets under fragment headers are rejects
    send_start(1, 80, VERDICT_FINAL);
    send_short_fragment(0);
    send_start(2, 80, VERDICT_NONFINAL);
    send_short_fragment(1);
    send_cont(2, 0, 40, VERDICT_FINAL);
    send_start(3, 70, VERDICT_FINAL);
    // Confirm wait above the resume timeout
    set_regs(1, g_max, 500, 300);
    push_idle(4);
    send_start(0, 80, VERDICT_FINAL);
    push_idle(600);
    // An express mPacket latches the waits too
    set_regs(1, g_max, int'(CONFIRM_WAIT_RESET), int'(RESUME_TIMEOUT_RESET));
    push_idle(4);
    send_start(1, 80, VERDICT_FINAL);
    set_regs(1, g_max, 100, 300);
    push_idle(4);
    send_express(100);
    push_idle(150);
    send_start(2, 80, VERDICT_FINAL);
    expect_closes('{S_GOOD, S_UNC, S_UNC | S_RUNT, S_ASM, S_ASM, S_ASM, S_GOOD, S_GOOD, S_GOOD,
                  S_UNC});
    expect_count(C_FRAG_RX, 3);
    expect_count(C_ASM_OK, 1);
    expect_count(C_PHY, 0);
    expect_count(C_FCS, 0);
    expect_count(C_UNCONF, 3);
    expect_count(C_SMD_ERR, 0);
  endfunction

  // ------------------------------------------------------------------
  // Random link partner with a lossy channel
  // ------------------------------------------------------------------

  function automatic void test_random(input int frames, input int period, input bit waits);
    bit [1:0] x;
    name_test($sformatf("random_p%0d%s", period, waits ? "_waits" : ""), period);
    x = 0;
    if (waits) begin
      set_regs(1, g_max, 120 + $urandom_range(0, 80), 400);
      push_idle(4);
    end
    for (int n = 0; n < frames; n++) begin
      int total;
      int count;
      int cuts[$];
      int lengths[$];
      int pick;
      pick = $urandom_range(0, 99);
      total = (pick < 10) ?
          $urandom_range(1, 59) : (pick < 85) ? $urandom_range(60, 400) : $urandom_range(401, 1600);
      count = $urandom_range(1, 7);
      for (int k = 0; k < count - 1; k++) cuts.push_back($urandom_range(0, total));
      cuts.sort();
      begin
        int prev;
        prev = 0;
        foreach (cuts[k]) begin
          lengths.push_back(cuts[k] - prev);
          prev = cuts[k];
        end
        lengths.push_back(total - prev);
      end
      for (int k = 0; k < lengths.size(); k++) begin
        bit [1:0] verdict;
        bit       err;
        bit [1:0] frame;
        bit [1:0] frag;
        int       fault;
        verdict = (k == lengths.size() - 1) ? VERDICT_FINAL : VERDICT_NONFINAL;
        err = 0;
        frame = x;
        frag = 2'(k - 1);
        fault = $urandom_range(0, 99);
        // Things that happen between fragments
        case ($urandom_range(
            0, 19
        ))
          0: send_express($urandom_range(0, 120));
          1: send_verify($urandom_range(0, 1));
          2: send_reject($urandom_range(0, 3) - 1);
          3: push_idle($urandom_range(1, 40));
          4: if (waits) push_idle($urandom_range(100, 600));
          5: begin
            set_regs(1, $urandom_range(64, 1600), g_cw, g_rt);
            push_idle(4);
          end
          6:
          if ($urandom_range(0, 3) == 0) begin
            set_regs(0, g_max, g_cw, g_rt);
            push_idle($urandom_range(4, 12));
            set_regs(1, g_max, g_cw, g_rt);
            push_idle(4);
          end
          default: ;
        endcase
        // Channel faults
        if (fault < 3) begin
          // Lost, mostly with a trace on the line
          if ($urandom_range(0, 3) != 0) send_line_err($urandom_range(1, 30));
          continue;
        end
        if (fault < 5) verdict = VERDICT_BAD;
        else if (fault < 6) err = 1;
        else if (fault < 8 && k > 0) frag = frag + 2'($urandom_range(1, 3));
        else if (fault < 9) frame = frame + 2'($urandom_range(1, 3));
        else if (fault < 11 && verdict == VERDICT_NONFINAL) verdict = VERDICT_FINAL;
        else if (fault < 12) begin
          send_reject(-1);
          continue;
        end
        if (k == 0) send_start(frame, lengths[k], verdict, err);
        else send_cont(frame, frag, lengths[k], verdict, err);
      end
      x++;
    end
  endfunction

  localparam int TEST_NUM = 25;

  function automatic void build_test(input int index);
    case (index)
      0: test_first_continuation();
      1: test_count_wrap();
      2: test_cont_without_frame();
      3: test_start_while_open();
      4: test_false_close();
      5: test_pending_events();
      6: test_pending_rules();
      7: test_residual(1);
      8: test_residual(4);
      9: test_max_len();
      10: test_waits();
      11: test_pre_en();
      12: test_zero_data();
      13: test_errors();
      14: test_model_cases();
      15: test_min_gap();
      16: test_random(2000, 1, 0);
      17: test_random(1000, 1, 1);
      18: test_random(500, 2, 1);
      19: test_random(200, 10, 0);
      20: test_length_closes();
      21: test_wait_rules();
      22: test_final_past_max();
      23: test_cut_at_fragment_end();
      default: test_cut_at_broken_end();
    endcase
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("asm: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("asm: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    int seed;
    int missing;
    passed = 0;
    failed = 0;
    frames_checked = 0;
    foreach (rule_seen[i]) rule_seen[i] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rxin_step = 1'b0;
    drive_garbage();

    for (int index = 0; index < TEST_NUM; index++) begin
      build_test(index);
      begin_test();
      run_ops();
      check_hand();
      end_test();
    end

    missing = 0;
    for (int i = 0; i < RULE_NUM; i++) begin
      rule_e rule;
      rule = rule_e'(i);
      if (!rule_seen[i]) begin
        missing++;
        $error("asm: rule %s was never exercised", rule.name());
      end
    end
    if (missing != 0) failed++;
    $display("asm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("asm: FAILED");
    $finish;
  end

endmodule
