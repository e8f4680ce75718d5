// Express checks and timestamps. Each express word released by mms_crc goes
// straight to the express buffer's write port in its decision cycle, with the
// status merged on the last beat. The length flags for every possible byte
// count and the timestamp are registered ahead of the decision, so the
// decision only selects among them.
module mms_exp (
    input  wire        clk,
    input  wire        rst_n,
    // mms_rxin
    input  wire        rxin_step,
    input  wire        rxin_first_s2,
    input  wire [63:0] rxin_sof_time,
    // configuration
    input  wire [13:0] regs_max_len,
    input  wire [31:0] regs_ts_offset,
    // mms_crc
    input  wire        crc_word_s3,
    input  wire        crc_end_s3,
    input  wire [31:0] crc_data_s3,
    input  wire [ 3:0] crc_keep_s3,
    input  wire        crc_first_s3,
    input  wire        crc_last_s3,
    input  wire [ 2:0] crc_class_s3,
    input  wire [ 1:0] crc_verdict_s3,
    input  wire        crc_err_s3,
    // express buffer write port
    output wire        exp_obuf_valid,
    output wire [31:0] exp_obuf_data,
    output wire [ 3:0] exp_obuf_keep,
    output wire        exp_obuf_last,
    output wire [71:0] exp_obuf_user,
    // timestamp of the mPacket in s3, to mms_asm
    output wire [63:0] exp_ts_s3,
    // counter events
    output wire        exp_cnt_good,
    output wire        exp_cnt_fcs_err,
    output wire        exp_cnt_runt,
    output wire        exp_cnt_oversize,
    output wire        exp_cnt_phy_err
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS_W = TS_W / 2;
  localparam integer SUM_W = NS_W + 1;
  localparam integer DIFF_W = LEN_W + 1;
  localparam integer MIN_DATA_LEN = 60;
  localparam [LEN_W-1:0] COUNT_STEP = KEEP_W[LEN_W-1:0];

  localparam [SUM_W-1:0] NS_WRAP = {1'b0, NS_PER_SEC};

  // crc_first_s3 is left unused. The length state is reset when W0 passes
  // s2, two steps before the first data word can reach s3.
  /* verilator lint_off UNUSEDSIGNAL */
  wire exp_first_unused = crc_first_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-mPacket state
  reg [MAX_LEN_W-1:0] exp_max_len_q;
  reg [LEN_W-1:0] exp_count_q;
  reg [KEEP_W-1:0] exp_runt_q;
  reg [KEEP_W-1:0] exp_over_q;
  reg exp_drop_q;

  // Timestamp stages
  reg [SUM_W-1:0] exp_ts_sum_q;
  reg [NS_W-1:0] exp_ts_sec_q;
  reg [TS_W-1:0] exp_ts_q;

  // Counter strobes
  reg exp_cnt_good_q;
  reg exp_cnt_fcs_err_q;
  reg exp_cnt_runt_q;
  reg exp_cnt_oversize_q;
  reg exp_cnt_phy_err_q;

  // Flags selected by byte count
  wire exp_class = (crc_class_s3 == CLASS_EXPRESS);
  wire exp_start = rxin_step && rxin_first_s2;
  wire exp_end = rxin_step && crc_end_s3;
  wire exp_word = rxin_step && crc_word_s3 && exp_class && !exp_drop_q;
  wire exp_alone = exp_end && !crc_word_s3 && exp_class && !exp_drop_q;

  wire                 exp_runt_sel = crc_keep_s3[3] ? exp_runt_q[3] :
                                      crc_keep_s3[2] ? exp_runt_q[2] :
                                      crc_keep_s3[1] ? exp_runt_q[1] : exp_runt_q[0];
  wire                 exp_over_sel = crc_keep_s3[3] ? exp_over_q[3] :
                                      crc_keep_s3[2] ? exp_over_q[2] :
                                      crc_keep_s3[1] ? exp_over_q[1] : exp_over_q[0];

  wire exp_cut = exp_word && exp_over_sel;
  wire exp_close = crc_last_s3 && !exp_over_sel;
  wire exp_fcs_bad = (crc_verdict_s3 != VERDICT_FINAL);

  // A cut beat carries oversize alone. An mPacket without data has no beat
  // and is always a runt.
  wire [STATUS_W-1:0] exp_status;
  assign exp_status[ST_GOOD] = exp_close && !exp_fcs_bad && !exp_runt_sel && !crc_err_s3;
  assign exp_status[ST_FCS_ERR] = exp_close && exp_fcs_bad;
  assign exp_status[ST_RUNT] = exp_close && exp_runt_sel;
  assign exp_status[ST_OVERSIZE] = exp_over_sel;
  assign exp_status[ST_PHY_ERR] = exp_close && crc_err_s3;
  assign exp_status[ST_TRUNC] = 1'b0;
  assign exp_status[ST_ASM_ERR] = 1'b0;
  assign exp_status[ST_UNCONFIRMED] = 1'b0;

  assign exp_obuf_valid = exp_word;
  assign exp_obuf_data = crc_data_s3;
  assign exp_obuf_keep = crc_keep_s3;
  assign exp_obuf_last = crc_last_s3 || exp_over_sel;
  assign exp_obuf_user = {exp_ts_q, exp_status};

  // Length flags for the next word, for one to four octets in it. They are
  // computed from registers and only selected by the decision.
  wire [   DIFF_W-1:0] exp_room = {{(DIFF_W - MAX_LEN_W) {1'b0}}, exp_max_len_q} -
                                  {{(DIFF_W - LEN_W) {1'b0}}, exp_count_q};
  wire exp_room_neg = exp_room[DIFF_W-1];
  wire [LEN_W-1:0] exp_count_next = exp_count_q + COUNT_STEP;

  wire [KEEP_W-1:0] exp_runt_start = {KEEP_W{1'b1}};
  wire [KEEP_W-1:0] exp_over_start;
  wire [KEEP_W-1:0] exp_runt_word;
  wire [KEEP_W-1:0] exp_over_word;

  genvar bytes;
  generate
    for (bytes = 1; bytes <= KEEP_W; bytes = bytes + 1) begin : g_flags
      localparam [MAX_LEN_W-1:0] START_OVER_MAX = bytes + 3;
      localparam integer RUNT_BELOW = MIN_DATA_LEN - 4 - bytes;
      localparam [LEN_W-1:0] WORD_RUNT_COUNT = RUNT_BELOW[LEN_W-1:0];
      localparam [DIFF_W-1:0] WORD_OVER_ROOM = bytes + 8;

      // Over at b + 4 > max with nothing delivered
      assign exp_over_start[bytes-1] = (regs_max_len <= START_OVER_MAX);

      // After one more full word, runt at count + 4 + b < 60 and over at
      // count + 8 + b > max
      assign exp_runt_word[bytes-1]  = (exp_count_q < WORD_RUNT_COUNT);
      assign exp_over_word[bytes-1]  = exp_room_neg || (exp_room < WORD_OVER_ROOM);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_max_len_q <= {MAX_LEN_W{1'b0}};
      exp_count_q   <= {LEN_W{1'b0}};
      exp_runt_q    <= {KEEP_W{1'b0}};
      exp_over_q    <= {KEEP_W{1'b0}};
      exp_drop_q    <= 1'b0;
    end else begin
      if (exp_start) begin
        exp_max_len_q <= regs_max_len;
        exp_count_q   <= {LEN_W{1'b0}};
        exp_runt_q    <= exp_runt_start;
        exp_over_q    <= exp_over_start;
      end else if (exp_word) begin
        exp_count_q <= exp_count_next;
        exp_runt_q  <= exp_runt_word;
        exp_over_q  <= exp_over_word;
      end

      if (exp_end) begin
        exp_drop_q <= 1'b0;
      end else if (exp_cut) begin
        exp_drop_q <= 1'b1;
      end
    end
  end

  // Offset added at W0, nanoseconds wrapped a cycle later
  wire [SUM_W-1:0] exp_ts_sum = {1'b0, rxin_sof_time[NS_W-1:0]} +
                                {regs_ts_offset[NS_W-1], regs_ts_offset};
  wire [SUM_W-1:0] exp_ts_sum_up = exp_ts_sum_q - NS_WRAP;
  wire [NS_W-1:0] exp_ts_sum_down = exp_ts_sum_q[NS_W-1:0] + NS_PER_SEC;
  wire exp_ts_borrow = exp_ts_sum_q[SUM_W-1];
  wire exp_ts_carry = !exp_ts_borrow && !exp_ts_sum_up[SUM_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_ts_sum_q <= {SUM_W{1'b0}};
      exp_ts_sec_q <= {NS_W{1'b0}};
      exp_ts_q     <= {TS_W{1'b0}};
    end else begin
      if (exp_start) begin
        exp_ts_sum_q <= exp_ts_sum;
        exp_ts_sec_q <= rxin_sof_time[TS_W-1:NS_W];
      end

      if (exp_ts_borrow) begin
        exp_ts_q <= {exp_ts_sec_q - 1'b1, exp_ts_sum_down[NS_W-1:0]};
      end else if (exp_ts_carry) begin
        exp_ts_q <= {exp_ts_sec_q + 1'b1, exp_ts_sum_up[NS_W-1:0]};
      end else begin
        exp_ts_q <= {exp_ts_sec_q, exp_ts_sum_q[NS_W-1:0]};
      end
    end
  end

  assign exp_ts_s3 = exp_ts_q;

  // Counter events, one per closed frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_cnt_good_q     <= 1'b0;
      exp_cnt_fcs_err_q  <= 1'b0;
      exp_cnt_runt_q     <= 1'b0;
      exp_cnt_oversize_q <= 1'b0;
      exp_cnt_phy_err_q  <= 1'b0;
    end else begin
      exp_cnt_good_q     <= exp_word && exp_status[ST_GOOD];
      exp_cnt_fcs_err_q  <= (exp_word && exp_status[ST_FCS_ERR]) || (exp_alone && exp_fcs_bad);
      exp_cnt_runt_q     <= (exp_word && exp_status[ST_RUNT]) || exp_alone;
      exp_cnt_oversize_q <= exp_cut;
      exp_cnt_phy_err_q  <= (exp_word && exp_status[ST_PHY_ERR]) || (exp_alone && crc_err_s3);
    end
  end

  assign exp_cnt_good     = exp_cnt_good_q;
  assign exp_cnt_fcs_err  = exp_cnt_fcs_err_q;
  assign exp_cnt_runt     = exp_cnt_runt_q;
  assign exp_cnt_oversize = exp_cnt_oversize_q;
  assign exp_cnt_phy_err  = exp_cnt_phy_err_q;

endmodule
