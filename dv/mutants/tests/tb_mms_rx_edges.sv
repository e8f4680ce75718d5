// Directed top-level cases at the edges of the fault status hold, the length check and the
// timestamp wrap

module tb_mms_rx_edges;

  `include "mms_rx_defs.vh"
  `include "mms_c99_defs.vh"
  `include "mms_xgmii_defs.vh"
  `include "mms_regmap.vh"

  import "DPI-C" function int unsigned mms_crc32(
    int unsigned crc,
    input byte unsigned data[],
    input int len
  );

  localparam int CYCLE_LIMIT = 20000;
  localparam int MAX_OCTETS = 256;
  localparam [31:0] IDLE_WORD = {4{XGMII_IDLE}};

  reg         clk;
  reg         rst_n;
  reg  [31:0] xgmii_rxd;
  reg  [ 3:0] xgmii_rxc;
  reg         xgmii_rx_dv;
  reg  [63:0] ptp_time;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [11:0] paddr;
  reg  [31:0] pwdata;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        m_exp_tvalid;
  wire [31:0] m_exp_tdata;
  wire [ 3:0] m_exp_tkeep;
  wire        m_exp_tlast;
  wire [71:0] m_exp_tuser;
  wire        m_pre_tvalid;
  wire [31:0] m_pre_tdata;
  wire [ 3:0] m_pre_tkeep;
  wire        m_pre_tlast;
  wire [71:0] m_pre_tuser;
  wire        vr_verify_rcvd;
  wire        vr_respond_rcvd;

  mms_rx dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .xgmii_rxd      (xgmii_rxd),
      .xgmii_rxc      (xgmii_rxc),
      .xgmii_rx_dv    (xgmii_rx_dv),
      .ptp_time       (ptp_time),
      .m_exp_tvalid   (m_exp_tvalid),
      .m_exp_tready   (1'b1),
      .m_exp_tdata    (m_exp_tdata),
      .m_exp_tkeep    (m_exp_tkeep),
      .m_exp_tlast    (m_exp_tlast),
      .m_exp_tuser    (m_exp_tuser),
      .m_pre_tvalid   (m_pre_tvalid),
      .m_pre_tready   (1'b1),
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

  int                  failed;
  int                  cycle;
  byte unsigned        payload         [MAX_OCTETS];

  // Line words as {rxc, rxd}, idle when empty
  bit           [35:0] line_q          [         $];

  // Preemptable frames seen, octets and status
  int                  pre_octets;
  int                  pre_frame_octets[         $];
  bit           [ 7:0] pre_frame_status[         $];

  // Express frames seen, timestamp and status
  bit           [63:0] exp_frame_time  [         $];
  bit           [ 7:0] exp_frame_status[         $];

  // ptp_time holds ptp_value while ptp_hold is set
  bit                  ptp_hold;
  bit           [63:0] ptp_value;

  task automatic check(bit ok, string what);
    if (!ok) begin
      failed++;
      $display("%0d FAIL edges: %s", cycle, what);
    end
  endtask

  // Clock, time and cycle watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ptp_time <= ptp_hold ? ptp_value : ptp_time + 64'd3;
    if (cycle > CYCLE_LIMIT) begin
      $error("edges: watchdog fired after %0d cycles", cycle);
      $finish;
    end
  end

  // Line driver, one word a cycle
  always @(posedge clk) begin
    if (line_q.size() > 0) begin
      {xgmii_rxc, xgmii_rxd} <= line_q.pop_front();
    end else begin
      xgmii_rxc <= 4'hF;
      xgmii_rxd <= IDLE_WORD;
    end
  end

  // Preemptable sink, always ready
  always @(posedge clk) begin
    if (rst_n && m_pre_tvalid) begin
      for (int lane = 0; lane < 4; lane++) pre_octets += m_pre_tkeep[lane];
      if (m_pre_tlast) begin
        pre_frame_octets.push_back(pre_octets);
        pre_frame_status.push_back(m_pre_tuser[TUSER_STATUS_LSB+:STATUS_W]);
        pre_octets = 0;
      end
    end
  end

  // Express sink, always ready
  always @(posedge clk) begin
    if (rst_n && m_exp_tvalid && m_exp_tlast) begin
      exp_frame_time.push_back(m_exp_tuser[TUSER_W-1:STATUS_W]);
      exp_frame_status.push_back(m_exp_tuser[TUSER_STATUS_LSB+:STATUS_W]);
    end
  end

  // APB master
  task automatic apb(bit write, bit [11:0] address, bit [31:0] data, output bit [31:0] read);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(bit [11:0] address, bit [31:0] data);
    bit [31:0] unused;
    apb(1'b1, address, data, unused);
  endtask

  task automatic reg_read(bit [11:0] address, output bit [31:0] data);
    apb(1'b0, address, 32'd0, data);
  endtask

  task automatic wait_line_idle(int words);
    while (line_q.size() > 0) @(posedge clk);
    repeat (words) @(posedge clk);
  endtask

  // One mPacket: start word, preamble and SMD word, data, trailer, terminate
  task automatic send_mpacket(bit [7:0] smd, int length, bit [31:0] trailer);
    byte unsigned        octets[$];
    int                  lane;
    bit           [35:0] word;
    for (int i = 0; i < length; i++) octets.push_back(payload[i]);
    for (int i = 0; i < 4; i++) octets.push_back(trailer[8*i+:8]);
    line_q.push_back({4'b0001, C99_PREAMBLE, C99_PREAMBLE, C99_PREAMBLE, XGMII_START});
    line_q.push_back({4'b0000, smd, C99_PREAMBLE, C99_PREAMBLE, C99_PREAMBLE});
    lane = 0;
    word = 36'd0;
    foreach (octets[i]) begin
      word[8*lane+:8] = octets[i];
      lane++;
      if (lane == 4) begin
        line_q.push_back(word);
        lane = 0;
        word = 36'd0;
      end
    end
    word[32+lane]   = 1'b1;
    word[8*lane+:8] = XGMII_TERM;
    for (int i = lane + 1; i < 4; i++) begin
      word[32+i]   = 1'b1;
      word[8*i+:8] = XGMII_IDLE;
    end
    line_q.push_back(word);
    repeat (3) line_q.push_back({4'hF, IDLE_WORD});
  endtask

  task automatic fill_payload(int length);
    for (int i = 0; i < length; i++) payload[i] = 8'($urandom);
  endtask

  // A fault ordered set holds its status for 128 accepted words
  task automatic fault_hold();
    bit [31:0] status;
    line_q.push_back({4'b0001, XGMII_SEQ_REMOTE_FAULT, XGMII_SEQ});
    line_q.push_back({4'b0001, XGMII_SEQ_LOCAL_FAULT, XGMII_SEQ});
    wait_line_idle(40);
    reg_read(REG_STATUS, status);
    check(status[STATUS_RF_NOW] && status[STATUS_LF_NOW], $sformatf(
          "STATUS 0x%08x 40 words after a local and a remote fault", status));
    wait_line_idle(60);
    reg_read(REG_STATUS, status);
    check(status[STATUS_RF_NOW] && status[STATUS_LF_NOW], $sformatf(
          "STATUS 0x%08x 100 words after a local and a remote fault", status));
    wait_line_idle(128 + 40);
    reg_read(REG_STATUS, status);
    check(!status[STATUS_RF_NOW] && !status[STATUS_LF_NOW], $sformatf(
          "STATUS 0x%08x 268 words after the faults", status));
  endtask

  // A fragment whose last octets pass the maximum only at the abort that closes it
  task automatic oversize_at_abort();
    bit [31:0] count;
    int unsigned crc;
    reg_write(REG_MAX_LEN, 32'd68);
    wait_line_idle(4);

    fill_payload(66);
    crc = mms_crc32(0, payload, 66);
    send_mpacket(C99_SMD_S0, 66, crc ^ C99_MCRC_MASK);
    fill_payload(60);
    crc = mms_crc32(0, payload, 60);
    send_mpacket(C99_SMD_S1, 60, crc);
    wait_line_idle(64);

    check(pre_frame_octets.size() >= 1, "no preemptable frame after the abort");
    if (pre_frame_octets.size() >= 1) begin
      check(pre_frame_octets[0] == 66, $sformatf(
            "aborted frame has %0d octets, expected 66", pre_frame_octets[0]));
      check(pre_frame_status[0] == (8'd1 << ST_OVERSIZE), $sformatf(
            "aborted frame status 0x%02x, expected oversize alone", pre_frame_status[0]));
    end
    reg_read(REG_CNT_BASE + 12'(4 * CNT_PRE_OVERSIZE), count);
    check(count == 1, $sformatf("PRE_OVERSIZE reads %0d, expected 1", count));
  endtask

  // The specification's two examples: ptp_time {5, 999 999 990} with TS_OFFSET 25
  // gives {6, 15}, and with TS_OFFSET -999 999 995 gives {4, 999 999 995}
  task automatic timestamp_wrap();
    int signed offsets[2] = '{25, -999_999_995};
    bit [63:0] expected[2] = '{{32'd6, 32'd15}, {32'd4, 32'd999_999_995}};
    int unsigned crc;
    reg_write(REG_MAX_LEN, 32'd1522);
    ptp_value = {32'd5, 32'd999_999_990};
    ptp_hold  = 1'b1;
    foreach (offsets[i]) begin
      reg_write(REG_TS_OFFSET, offsets[i]);
      exp_frame_time.delete();
      exp_frame_status.delete();
      fill_payload(60);
      crc = mms_crc32(0, payload, 60);
      send_mpacket(C99_SMD_E, 60, crc);
      wait_line_idle(40);
      check(exp_frame_time.size() == 1, $sformatf(
            "%0d express frames at TS_OFFSET %0d, expected 1", exp_frame_time.size(), offsets[i]));
      if (exp_frame_time.size() == 1) begin
        check(exp_frame_status[0] == (8'd1 << ST_GOOD), $sformatf(
              "express status 0x%02x at TS_OFFSET %0d", exp_frame_status[0], offsets[i]));
        check(exp_frame_time[0] == expected[i], $sformatf(
              "timestamp {%0d, %0d} at TS_OFFSET %0d, expected {%0d, %0d}",
              exp_frame_time[0][63:32],
              exp_frame_time[0][31:0],
              offsets[i],
              expected[i][63:32],
              expected[i][31:0]
              ));
      end
    end
    ptp_hold = 1'b0;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    failed      = 0;
    cycle       = 0;
    pre_octets  = 0;
    ptp_time    = 64'd0;
    ptp_hold    = 1'b0;
    ptp_value   = 64'd0;
    xgmii_rx_dv = 1'b1;
    xgmii_rxc   = 4'hF;
    xgmii_rxd   = IDLE_WORD;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = 12'd0;
    pwdata      = 32'd0;
    rst_n       = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    fault_hold();
    oversize_at_abort();
    timestamp_wrap();

    $display("edges: %0d checks failed", failed);
    if (failed != 0) $error("edges: FAILED");
    $finish;
  end

endmodule
