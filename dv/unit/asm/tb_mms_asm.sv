// Unit testbench of mms_asm: a fragmenter drives the crc bundle, a model of
// the assembly rules predicts every frame and counter

module tb_mms_asm;

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ST_IDLE = 0;
  localparam int ST_OPEN = 1;
  localparam int ST_PENDING = 2;
  localparam int ST_DISCARD = 3;

  localparam int MIN_DATA = C99_MIN_FRAME_LEN - 4;
  localparam int WAIT_MAX = (1 << WAIT_W) - 1;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // Rule coverage, one entry per row of the assembly rules and per wait rule
  localparam int ROW_IDLE_S = 0;
  localparam int ROW_IDLE_C = 1;
  localparam int ROW_OPEN_C_MATCH = 2;
  localparam int ROW_OPEN_C_OTHER = 3;
  localparam int ROW_OPEN_S = 4;
  localparam int ROW_OPEN_NONFINAL = 5;
  localparam int ROW_OPEN_FINAL = 6;
  localparam int ROW_OPEN_BAD = 7;
  localparam int ROW_OPEN_OTHER = 8;
  localparam int ROW_PEND_S = 9;
  localparam int ROW_PEND_C_REJ = 10;
  localparam int ROW_PEND_OTHER = 11;
  localparam int ROW_DISC_C_MATCH = 12;
  localparam int ROW_DISC_C_OTHER = 13;
  localparam int ROW_DISC_S = 14;
  localparam int ROW_DISC_OTHER = 15;
  localparam int ROW_OPEN_TIMEOUT = 16;
  localparam int ROW_PEND_CONFIRM = 17;
  localparam int ROW_PEND_RESUME = 18;
  localparam int ROW_DISC_TIMEOUT = 19;
  localparam int ROW_PRE_EN_OPEN = 20;
  localparam int ROW_PRE_EN_PEND = 21;
  localparam int ROW_PRE_EN_DISC = 22;
  localparam int ROW_ZERO_START = 23;
  localparam int ROW_CUT = 24;
  localparam int ROW_PEND_LINE = 25;
  localparam int ROW_LINE_OTHER = 26;
  localparam int ROW_NUM = 27;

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

  // Close causes in the model
  localparam int CAUSE_ASM = 0;
  localparam int CAUSE_TIMEOUT = 1;
  localparam int CAUSE_ERR = 2;
  localparam int CAUSE_RELEASE = 3;
  localparam int CAUSE_UNCONF = 4;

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
  string test_name;

  function automatic void fail(input string msg);
    failed++;
    $error("asm: [%s] %s", test_name, msg);
  endfunction

  // ------------------------------------------------------------------
  // Reference model of the assembly rules, fed step by step
  // ------------------------------------------------------------------

  int                  m_state;
  bit           [ 1:0] m_x;
  bit           [ 1:0] m_f;
  bit                  m_had_cont;
  byte unsigned        m_bytes    [      $];
  bit           [63:0] m_ts;
  int                  m_max;
  bit                  m_track;
  bit                  m_pkt_data;
  int unsigned         m_count;
  bit                  m_busy;
  bit                  m_pre_en;
  int                  m_max_live;
  int                  m_cw_live;
  int                  m_rt_live;
  int                  m_max_hdr;
  int                  m_cw;
  int                  m_rt;
  int                  m_cnt      [  C_NUM];
  bit           [ 7:0] m_close_log[      $];
  bit                  m_rows     [ROW_NUM];
  frame_t              expected   [      $];

  function automatic void model_reset();
    m_state = ST_IDLE;
    m_x = 0;
    m_f = 0;
    m_had_cont = 0;
    m_bytes.delete();
    m_ts = 0;
    m_max = MAX_LEN_RESET;
    m_track = 0;
    m_pkt_data = 0;
    m_count = 0;
    m_busy = 0;
    m_pre_en = 1;
    m_max_live = MAX_LEN_RESET;
    m_cw_live = CONFIRM_WAIT_RESET;
    m_rt_live = RESUME_TIMEOUT_RESET;
    m_max_hdr = MAX_LEN_RESET;
    m_cw = CONFIRM_WAIT_RESET;
    m_rt = RESUME_TIMEOUT_RESET;
    foreach (m_cnt[i]) m_cnt[i] = 0;
    m_close_log.delete();
    expected.delete();
  endfunction

  function automatic bit model_short();
    return m_bytes.size() < MIN_DATA;
  endfunction

  // Close the frame in hand. Open frames flush their residual octets as one
  // more beat, which is checked against the maximum like every beat.
  function automatic void model_close(input bit [7:0] status_in, input int cause);
    bit [7:0] status;
    frame_t frame;
    status = status_in;
    if (m_state == ST_OPEN && (m_bytes.size() % 4) != 0 && m_bytes.size() + 4 > m_max)
      status = 8'h01 << ST_OVERSIZE;
    if (status[ST_OVERSIZE]) m_cnt[C_OVERSIZE]++;
    if (status[ST_ASM_ERR]) m_cnt[C_ASM_ERR]++;
    if (status[ST_FCS_ERR]) m_cnt[C_FCS]++;
    if (status[ST_PHY_ERR]) m_cnt[C_PHY]++;
    if (status[ST_RUNT]) m_cnt[C_RUNT]++;
    if (status[ST_UNCONFIRMED]) m_cnt[C_UNCONF]++;
    if (status[ST_GOOD]) begin
      m_cnt[C_GOOD]++;
      if (m_had_cont) m_cnt[C_ASM_OK]++;
    end
    if (cause == CAUSE_TIMEOUT) m_cnt[C_TIMEOUT]++;
    m_close_log.push_back(status);
    if (m_bytes.size() > 0) begin
      frame.data = m_bytes;
      frame.ts = m_ts;
      frame.status = status;
      expected.push_back(frame);
    end
    m_bytes.delete();
    m_state = ST_IDLE;
  endfunction

  function automatic void model_release();
    model_close(model_short() ? (8'h01 << ST_RUNT) : (8'h01 << ST_GOOD), CAUSE_RELEASE);
  endfunction

  function automatic void model_unconfirmed();
    bit [7:0] status;
    status = 8'h01 << ST_UNCONFIRMED;
    if (model_short()) status[ST_RUNT] = 1'b1;
    model_close(status, CAUSE_UNCONF);
  endfunction

  function automatic void model_start(input step_t s);
    if (s.cls == CLASS_START) begin
      case (m_state)
        ST_IDLE: m_rows[ROW_IDLE_S] = 1;
        ST_OPEN: begin
          m_rows[ROW_OPEN_S] = 1;
          model_close(8'h01 << ST_ASM_ERR, CAUSE_ASM);
        end
        ST_PENDING: begin
          m_rows[ROW_PEND_S] = 1;
          model_release();
        end
        default: m_rows[ROW_DISC_S] = 1;
      endcase
      m_state = ST_OPEN;
      m_x = s.frame;
      m_f = 0;
      m_had_cont = 0;
      m_bytes.delete();
      m_ts = s.ts;
      m_max = m_max_hdr;
      m_track = 1;
    end else begin
      m_cnt[C_FRAG_RX]++;
      m_track = 0;
      case (m_state)
        ST_IDLE: begin
          m_rows[ROW_IDLE_C] = 1;
          m_cnt[C_SMD_ERR]++;
        end
        ST_OPEN: begin
          if (s.frame == m_x && s.frag == m_f) begin
            m_rows[ROW_OPEN_C_MATCH] = 1;
            m_f++;
            m_had_cont = 1;
            m_track = 1;
          end else begin
            m_rows[ROW_OPEN_C_OTHER] = 1;
            model_close(8'h01 << ST_ASM_ERR, CAUSE_ASM);
          end
        end
        ST_PENDING: begin
          m_rows[ROW_PEND_C_REJ] = 1;
          model_close(8'h01 << ST_ASM_ERR, CAUSE_ASM);
        end
        default: begin
          if (s.frame == m_x && s.frag == m_f) begin
            m_rows[ROW_DISC_C_MATCH] = 1;
            m_f++;
            m_track = 1;
          end else begin
            m_rows[ROW_DISC_C_OTHER] = 1;
            m_state = ST_IDLE;
          end
        end
      endcase
    end
  endfunction

  function automatic void model_append(input step_t s);
    int count;
    count = s.keep[3] ? 4 : s.keep[2] ? 3 : s.keep[1] ? 2 : 1;
    for (int i = 0; i < count; i++) begin
      if (m_state != ST_OPEN) break;
      m_bytes.push_back(s.data[8*i+:8]);
      if ((m_bytes.size() % 4) == 0 && m_bytes.size() + 4 > m_max) begin
        m_rows[ROW_CUT] = 1;
        model_close(8'h01 << ST_OVERSIZE, CAUSE_ERR);
        m_state = ST_DISCARD;
      end
    end
  endfunction

  function automatic void model_end(input step_t s);
    if (s.cls == CLASS_START || s.cls == CLASS_CONT) begin
      if (m_track) begin
        if (m_state == ST_OPEN) begin
          if (s.err || s.verdict == VERDICT_BAD) begin
            bit [7:0] status;
            m_rows[ROW_OPEN_BAD] = 1;
            status = 0;
            status[ST_FCS_ERR] = (s.verdict == VERDICT_BAD);
            status[ST_PHY_ERR] = s.err;
            model_close(status, CAUSE_ERR);
          end else if (s.verdict == VERDICT_FINAL) begin
            m_rows[ROW_OPEN_FINAL] = 1;
            if (s.cls == CLASS_START && !m_pkt_data) begin
              m_rows[ROW_ZERO_START] = 1;
              model_close(8'h01 << ST_RUNT, CAUSE_RELEASE);
            end else if ((m_bytes.size() % 4) != 0 && m_bytes.size() + 4 > m_max) begin
              m_rows[ROW_CUT] = 1;
              model_close(8'h01 << ST_OVERSIZE, CAUSE_ERR);
            end else begin
              m_state = ST_PENDING;
            end
          end else begin
            m_rows[ROW_OPEN_NONFINAL] = 1;
          end
        end else if (m_state == ST_DISCARD) begin
          if (s.err || s.verdict != VERDICT_NONFINAL) m_state = ST_IDLE;
        end
      end
      m_track = 0;
    end else begin
      case (m_state)
        ST_OPEN: m_rows[ROW_OPEN_OTHER] = 1;
        ST_PENDING: begin
          if (s.cls == CLASS_REJECT) begin
            m_rows[ROW_PEND_C_REJ] = 1;
            model_close(8'h01 << ST_ASM_ERR, CAUSE_ASM);
          end else begin
            m_rows[ROW_PEND_OTHER] = 1;
          end
        end
        ST_DISCARD: m_rows[ROW_DISC_OTHER] = 1;
        default: ;
      endcase
    end
  endfunction

  function automatic void model_timed();
    if (!m_pre_en) begin
      case (m_state)
        ST_OPEN: begin
          m_rows[ROW_PRE_EN_OPEN] = 1;
          model_close(8'h01 << ST_ASM_ERR, CAUSE_ASM);
        end
        ST_PENDING: begin
          m_rows[ROW_PRE_EN_PEND] = 1;
          model_unconfirmed();
        end
        ST_DISCARD: begin
          m_rows[ROW_PRE_EN_DISC] = 1;
          m_state = ST_IDLE;
        end
        default: ;
      endcase
    end else if (m_state == ST_OPEN && m_count >= m_rt) begin
      m_rows[ROW_OPEN_TIMEOUT] = 1;
      model_close(8'h01 << ST_ASM_ERR, CAUSE_TIMEOUT);
    end else if (m_state == ST_PENDING && m_cw < m_rt && m_count >= m_cw) begin
      m_rows[ROW_PEND_CONFIRM] = 1;
      model_unconfirmed();
    end else if (m_state == ST_PENDING && m_cw >= m_rt && m_count >= m_rt) begin
      m_rows[ROW_PEND_RESUME] = 1;
      model_release();
    end else if (m_state == ST_DISCARD && m_count >= m_rt) begin
      m_rows[ROW_DISC_TIMEOUT] = 1;
      m_state = ST_IDLE;
    end
  endfunction

  function automatic void model_step(input step_t s);
    bit fragment;
    bit start;
    bit event_now;
    bit was_busy;
    if (s.set_regs) begin
      m_pre_en   = s.pre_en;
      m_max_live = s.max_len;
      m_cw_live  = s.confirm_wait;
      m_rt_live  = s.resume_timeout;
    end
    if (s.hdr) begin
      m_max_hdr = m_max_live;
      m_cw = m_cw_live;
      m_rt = m_rt_live;
    end
    fragment = (s.cls == CLASS_START || s.cls == CLASS_CONT);
    start = fragment && ((s.word && s.first) || (s.end_event && !s.word));
    if (start) begin
      m_pkt_data = s.word;
      model_start(s);
    end
    if (s.word && fragment && m_track) model_append(s);
    if (s.end_event) model_end(s);
    if (s.line_err) begin
      if (m_state == ST_PENDING) begin
        m_rows[ROW_PEND_LINE] = 1;
        model_close(8'h01 << ST_ASM_ERR, CAUSE_ASM);
      end else begin
        m_rows[ROW_LINE_OTHER] = 1;
      end
    end
    event_now = s.line_err || start || (s.end_event && s.cls != CLASS_EXPRESS) ||
        (s.hdr && s.hdr_class != CLASS_EXPRESS);
    was_busy = m_busy;
    if (s.end_event && s.cls != CLASS_EXPRESS) begin
      m_count = 0;
      m_busy  = 0;
    end else begin
      if (!was_busy && m_count < WAIT_MAX) m_count++;
      if (s.hdr && s.hdr_class != CLASS_EXPRESS) m_busy = 1;
    end
    if (!m_busy && !event_now) model_timed();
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
    model_step(s);
  endfunction

  function automatic void gen_idle(input int count);
    for (int i = 0; i < count; i++) push(idle_step());
  endfunction

  function automatic void gen_regs(input bit pre_en, input int max_len, input int cw, input int rt);
    step_t s;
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

  // Keep every non-express mPacket clear of the window in which a wait may
  // still be expiring, because the DUT can act up to 16 words late
  function automatic bit near(input int wait_value);
    return (m_count + 3 >= wait_value) && (m_count <= wait_value + 18);
  endfunction

  function automatic void clear_waits();
    int guard;
    guard = 0;
    while (!m_busy && (near(
        m_cw
    ) || near(
        m_rt
    )) && guard < 100) begin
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
          line = idle_step();
          line.line_err = 1;
          for (int k = 0; k < op.length; k++) push(line);
        end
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

  function automatic void expect_count(input int index, input int value);
    hand_counts.push_back(index);
    hand_counts.push_back(value);
  endfunction

  function automatic void check_hand();
    if (hand_closes_set) begin
      if (hand_closes.size() != m_close_log.size())
        fail($sformatf(
             "model closed %0d frames, case expects %0d", m_close_log.size(), hand_closes.size()));
      else
        foreach (hand_closes[i])
        if (hand_closes[i] != m_close_log[i])
          fail($sformatf(
               "close %0d has status %h, case expects %h", i, m_close_log[i], hand_closes[i]));
    end
    for (int i = 0; i + 1 < hand_counts.size(); i += 2)
    if (m_cnt[hand_counts[i]] != hand_counts[i+1])
      fail($sformatf(
           "model counter %0d is %0d, case expects %0d",
           hand_counts[i],
           m_cnt[hand_counts[i]],
           hand_counts[i+1]
           ));
  endfunction

  function automatic void name_test(input string name, input int period = 1);
    test_name = name;
    g_period  = period;
    ops.delete();
    hand_closes.delete();
    hand_closes_set = 0;
    hand_counts.delete();
    gen_defaults();
  endfunction

  task automatic begin_test();
    steps.delete();
    model_reset();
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
    int failed_before;
    gen_regs(0, g_max, g_cw, g_rt);
    gen_idle(8);
    gen_regs(1, g_max, g_cw, g_rt);
    gen_idle(8);
    failed_before = failed;
    play();
    repeat (40) @(negedge clk);
    if (got_open) fail("a frame was left open at the output");
    if (expected.size() != 0) fail($sformatf("%0d expected frames never arrived", expected.size()));
    foreach (m_cnt[i])
      if (m_cnt[i] != dut_cnt[i])
        fail($sformatf("counter %0d is %0d, expected %0d", i, dut_cnt[i], m_cnt[i]));
    if (failed == failed_before) passed++;
    $display("asm: test %s done, %0d frames compared", test_name, frames_checked);
  endtask

  // ------------------------------------------------------------------
  // Directed cases
  // ------------------------------------------------------------------

  localparam bit [7:0] S_GOOD = 8'h01 << ST_GOOD;
  localparam bit [7:0] S_FCS = 8'h01 << ST_FCS_ERR;
  localparam bit [7:0] S_RUNT = 8'h01 << ST_RUNT;
  localparam bit [7:0] S_OVS = 8'h01 << ST_OVERSIZE;
  localparam bit [7:0] S_PHY = 8'h01 << ST_PHY_ERR;
  localparam bit [7:0] S_ASM = 8'h01 << ST_ASM_ERR;
  localparam bit [7:0] S_UNC = 8'h01 << ST_UNCONFIRMED;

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
    set_regs(1, g_max, CONFIRM_WAIT_RESET, RESUME_TIMEOUT_RESET);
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

  localparam int TEST_NUM = 20;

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
      default: test_random(200, 10, 0);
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
    foreach (m_rows[i]) m_rows[i] = 0;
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
    foreach (m_rows[i])
    if (!m_rows[i]) begin
      missing++;
      $error("asm: rule %0d was never exercised", i);
    end
    if (missing != 0) failed++;
    $display("asm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("asm: FAILED");
    $finish;
  end

endmodule
