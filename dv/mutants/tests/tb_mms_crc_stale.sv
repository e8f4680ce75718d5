// Rejected mPackets whose trailer is a valid FCS of the local run left by the express frame before

module tb_mms_crc_stale;

  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_xgmii_defs.vh"

  import "DPI-C" function int unsigned mms_crc32(
    int unsigned crc,
    input byte unsigned data[],
    input int len
  );

  localparam int CYCLE_LIMIT = 20000;
  localparam int MAX_DATA = 256;

  typedef struct {
    bit        in;
    bit        first;
    bit        last;
    bit [2:0]  bytes;
    bit [31:0] data;
    bit        w1;
    bit [2:0]  cls;
    bit [2:0]  reason;
  } line_word_t;

  typedef struct {
    bit [2:0] cls;
    bit [1:0] verdict;
    string    what;
  } end_t;

  reg         clk;
  reg         rst_n;
  reg         rxin_step;
  reg  [31:0] rxin_data_s2;
  reg         rxin_in_s2;
  reg         rxin_first_s2;
  reg         rxin_last_s2;
  reg  [ 2:0] rxin_bytes_s2;
  reg  [ 2:0] smd_class_s3;
  reg  [ 2:0] smd_reason_s3;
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
      .rxin_err_s2   (1'b0),
      .smd_class_s3  (smd_class_s3),
      .smd_reason_s3 (smd_reason_s3),
      .smd_frame_s3  (2'd0),
      .smd_frag_s3   (2'd0),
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

  line_word_t   line_q    [       $];
  end_t         expected  [       $];
  byte unsigned data_buf  [MAX_DATA];
  line_word_t   s2_word;
  int           failed;
  int           ends_seen;
  int           cycle;
  bit           running;

  function automatic line_word_t idle_word();
    line_word_t w;
    w = '{default: 0};
    return w;
  endfunction

  // Header, data_len octets from data_buf and the trailer, as s2 words
  task automatic add_mpacket(bit [2:0] cls, bit [2:0] reason, int data_len, bit [31:0] trailer,
                             string what);
    byte unsigned octets[$];
    int           words;
    end_t         e;
    repeat (3) octets.push_back(C99_PREAMBLE);
    octets.push_front(XGMII_START);
    repeat (3) octets.push_back(C99_PREAMBLE);
    octets.push_back(cls == CLASS_EXPRESS ? C99_SMD_E : 8'hAA);
    for (int i = 0; i < data_len; i++) octets.push_back(data_buf[i]);
    for (int i = 0; i < 4; i++) octets.push_back(trailer[8*i+:8]);
    words = (octets.size() + 3) / 4;
    for (int w = 0; w < words; w++) begin
      line_word_t lw = idle_word();
      lw.in     = 1'b1;
      lw.first  = (w == 0);
      lw.last   = (w == words - 1);
      lw.bytes  = lw.last ? 3'(octets.size() - 4 * w) : 3'd4;
      lw.w1     = (w == 1);
      lw.cls    = cls;
      lw.reason = reason;
      for (int lane = 0; lane < 4; lane++)
      if (4 * w + lane < octets.size()) lw.data[8*lane+:8] = octets[4*w+lane];
      line_q.push_back(lw);
    end
    repeat (2) line_q.push_back(idle_word());
    e.cls     = cls;
    e.verdict = (cls == CLASS_EXPRESS) ? VERDICT_FINAL : VERDICT_BAD;
    e.what    = what;
    expected.push_back(e);
  endtask

  // An express frame, then a rejected mPacket whose last data word and trailer
  // continue the express frame's CRC run as if it were still open
  task automatic add_pair(int express_len, int reject_len);
    int unsigned express_fcs;
    int unsigned stale_fcs;
    byte unsigned tail[4];
    int tail_len;
    for (int i = 0; i < express_len; i++) data_buf[i] = 8'($urandom);
    express_fcs = mms_crc32(0, data_buf, express_len);
    add_mpacket(CLASS_EXPRESS, REASON_NONE, express_len, express_fcs, $sformatf(
                "express of %0d octets", express_len));

    for (int i = 0; i < reject_len; i++) data_buf[i] = 8'($urandom);
    tail_len = reject_len - 4 * ((reject_len - 1) / 4);
    for (int i = 0; i < tail_len; i++) tail[i] = data_buf[reject_len-tail_len+i];
    stale_fcs = mms_crc32(express_fcs, tail, tail_len);
    add_mpacket(CLASS_REJECT, REASON_SMD, reject_len, stale_fcs, $sformatf(
                "reject of %0d octets after express of %0d", reject_len, express_len));
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Line model at 10 Gb/s: a word enters s2 every cycle, and the class is
  // registered in the cycle in which s2 holds W1, as mms_smd does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_step     <= 1'b0;
      rxin_data_s2  <= 32'd0;
      rxin_in_s2    <= 1'b0;
      rxin_first_s2 <= 1'b0;
      rxin_last_s2  <= 1'b0;
      rxin_bytes_s2 <= 3'd0;
      smd_class_s3  <= 3'd0;
      smd_reason_s3 <= 3'd0;
      s2_word       <= idle_word();
    end else if (running) begin
      line_word_t next_word;
      if (rxin_step && s2_word.in && s2_word.w1) begin
        smd_class_s3  <= s2_word.cls;
        smd_reason_s3 <= s2_word.reason;
      end
      next_word = (line_q.size() > 0) ? line_q.pop_front() : idle_word();
      s2_word       <= next_word;
      rxin_step     <= 1'b1;
      rxin_data_s2  <= next_word.data;
      rxin_in_s2    <= next_word.in;
      rxin_first_s2 <= next_word.first;
      rxin_last_s2  <= next_word.last;
      rxin_bytes_s2 <= next_word.bytes;
    end
  end

  // End events against the expected verdicts
  always @(negedge clk) begin
    if (rst_n && running) begin
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        $error("crc stale: watchdog fired after %0d cycles", cycle);
        $finish;
      end
      if (crc_end_s3) begin
        end_t e;
        ends_seen++;
        if (expected.size() == 0) begin
          failed++;
          $display("FAIL crc stale: end event with nothing expected");
        end else begin
          e = expected.pop_front();
          if (crc_class_s3 != e.cls || crc_verdict_s3 != e.verdict) begin
            failed++;
            $display("FAIL crc stale: %s ended with class %0d verdict %0d, expected %0d %0d",
                     e.what, crc_class_s3, crc_verdict_s3, e.cls, e.verdict);
          end
        end
      end
    end
  end

  initial begin
    int seed;
    int pairs;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    failed    = 0;
    ends_seen = 0;
    cycle     = 0;
    running   = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(posedge clk);
    for (int reject_len = 1; reject_len <= 12; reject_len++) add_pair(40 + reject_len, reject_len);
    pairs = 12;
    #1 rst_n = 1'b1;
    @(posedge clk);
    running = 1'b1;
    while (line_q.size() > 0 || expected.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (ends_seen != 2 * pairs) begin
      failed++;
      $display("FAIL crc stale: %0d end events, expected %0d", ends_seen, 2 * pairs);
    end
    $display("crc stale: %0d end events, %0d failed", ends_seen, failed);
    if (failed != 0) $error("crc stale: FAILED");
    $finish;
  end

endmodule
