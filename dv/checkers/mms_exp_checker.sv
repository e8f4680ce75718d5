// Bound assertions for mms_exp

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_exp_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rxin_step,
    input logic        rxin_first_s2,
    input logic [63:0] rxin_sof_time,
    input logic [13:0] regs_max_len,
    input logic [31:0] regs_ts_offset,
    input logic        crc_word_s3,
    input logic        crc_end_s3,
    input logic [31:0] crc_data_s3,
    input logic [ 3:0] crc_keep_s3,
    input logic        crc_last_s3,
    input logic [ 2:0] crc_class_s3,
    input logic [ 1:0] crc_verdict_s3,
    input logic        crc_err_s3,
    input logic        exp_obuf_valid,
    input logic [31:0] exp_obuf_data,
    input logic [ 3:0] exp_obuf_keep,
    input logic        exp_obuf_last,
    input logic [71:0] exp_obuf_user,
    input logic [63:0] exp_ts_s3,
    input logic        exp_cnt_good,
    input logic        exp_cnt_fcs_err,
    input logic        exp_cnt_runt,
    input logic        exp_cnt_oversize,
    input logic        exp_cnt_phy_err
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint NS_PER_SEC_L = 1_000_000_000;
  localparam logic [STATUS_W-1:0] STATUS_OVERSIZE = 8'(1 << ST_OVERSIZE);

  function automatic int keep_bytes(input logic [3:0] keep);
    return int'(keep[0]) + int'(keep[1]) + int'(keep[2]) + int'(keep[3]);
  endfunction

  // Frame state rebuilt from the inputs
  int          chk_max;
  int          chk_count;
  logic        chk_closed;
  logic [63:0] chk_ts;
  logic        chk_ts_known;
  logic [ 4:0] chk_cnt_q;

  wire         chk_start = rxin_step && rxin_first_s2;
  wire         chk_exp_word = rxin_step && crc_word_s3 && crc_class_s3 == CLASS_EXPRESS;
  wire         chk_alone = rxin_step && crc_end_s3 && !crc_word_s3 && crc_class_s3 == CLASS_EXPRESS;
  wire  [ 7:0] chk_status = exp_obuf_user[STATUS_W-1:0];
  wire         chk_over_due = chk_count + keep_bytes(crc_keep_s3) + 4 > chk_max;
  wire         chk_runt_due = chk_count + keep_bytes(crc_keep_s3) + 4 < 64;

  always_ff @(posedge clk or negedge rst_n) begin
    longint ns;
    longint offset;
    logic [31:0] sec;

    if (!rst_n) begin
      chk_max      <= 0;
      chk_count    <= 0;
      chk_closed   <= 1'b0;
      chk_ts       <= '0;
      chk_ts_known <= 1'b0;
      chk_cnt_q    <= '0;
    end else begin
      if (chk_start) begin
        chk_max    <= int'(regs_max_len);
        chk_count  <= 0;
        chk_closed <= 1'b0;

        // Timestamp worked out in wide integers
        sec = rxin_sof_time[63:32];
        ns = longint'(rxin_sof_time[31:0]);
        offset = longint'(signed'(regs_ts_offset));
        chk_ts_known <= ns < NS_PER_SEC_L && offset < NS_PER_SEC_L && offset > -NS_PER_SEC_L;
        ns = ns + offset;
        if (ns >= NS_PER_SEC_L) begin
          ns  = ns - NS_PER_SEC_L;
          sec = sec + 1;
        end else if (ns < 0) begin
          ns  = ns + NS_PER_SEC_L;
          sec = sec - 1;
        end
        chk_ts <= {sec, ns[31:0]};
      end else if (exp_obuf_valid) begin
        chk_count <= chk_count + keep_bytes(exp_obuf_keep);
        if (exp_obuf_last) chk_closed <= 1'b1;
      end

      // Expected counter events, phy down to good
      if (exp_obuf_valid && exp_obuf_last) begin
        chk_cnt_q <= {
          chk_status[ST_PHY_ERR],
          chk_status[ST_OVERSIZE],
          chk_status[ST_RUNT],
          chk_status[ST_FCS_ERR],
          chk_status[ST_GOOD]
        };
      end else if (chk_alone && !chk_closed) begin
        chk_cnt_q <= {crc_err_s3, 1'b0, 1'b1, crc_verdict_s3 != VERDICT_FINAL, 1'b0};
      end else begin
        chk_cnt_q <= '0;
      end
    end
  end

  // Write port follows the express words of mms_crc
  a_only_express :
  assert property (@(posedge clk) disable iff (!rst_n) exp_obuf_valid |-> chk_exp_word);

  a_word_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_exp_word && !chk_closed |-> exp_obuf_valid);

  a_data_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid |-> exp_obuf_data == crc_data_s3 && exp_obuf_keep == crc_keep_s3);

  // At most one last beat per frame
  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n) exp_obuf_valid |-> !chk_closed);

  a_last_is_end_or_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid |-> exp_obuf_last == (crc_last_s3 || chk_over_due));

  // Beat format
  a_keep_full_mid_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && !exp_obuf_last |-> exp_obuf_keep == 4'hF);

  a_status_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && !exp_obuf_last |-> chk_status == '0);

  a_status_express_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid |-> !chk_status[ST_TRUNC] && !chk_status[ST_ASM_ERR]
      && !chk_status[ST_UNCONFIRMED]);

  a_good_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && exp_obuf_last |-> chk_status[ST_GOOD] == (chk_status[7:1] == '0));

  // Oversize cut and runt
  a_over_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid |-> chk_status[ST_OVERSIZE] == chk_over_due);

  a_over_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && chk_status[ST_OVERSIZE] |-> exp_obuf_last && chk_status == STATUS_OVERSIZE);

  a_runt_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && exp_obuf_last && !chk_over_due |-> chk_status[ST_RUNT] == chk_runt_due);

  a_fcs_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && crc_last_s3 && !chk_over_due
      |-> chk_status[ST_FCS_ERR] == (crc_verdict_s3 != VERDICT_FINAL)
      && chk_status[ST_PHY_ERR] == crc_err_s3);

  // Timestamp on every beat and towards mms_asm
  a_ts_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && chk_ts_known |-> exp_obuf_user[TUSER_W-1:STATUS_W] == chk_ts);

  a_ts_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && crc_word_s3 && chk_ts_known |-> exp_ts_s3 == chk_ts);

  a_ts_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && crc_word_s3 && chk_ts_known |-> exp_ts_s3[31:0] < NS_PER_SEC);

  // Counter events
  a_cnt_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      {exp_cnt_phy_err, exp_cnt_oversize, exp_cnt_runt, exp_cnt_fcs_err, exp_cnt_good} == chk_cnt_q);

  c_cut_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && chk_status[ST_OVERSIZE] && !crc_last_s3);
  c_runt :
  cover property (@(posedge clk) disable iff (!rst_n) exp_cnt_runt);
  c_alone :
  cover property (@(posedge clk) disable iff (!rst_n) chk_alone);
  c_ts_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      exp_obuf_valid && exp_obuf_user[TUSER_TS_LSB+32+:32] != rxin_sof_time[63:32]);

endmodule

bind mms_exp mms_exp_checker u_exp_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rxin_step       (rxin_step),
    .rxin_first_s2   (rxin_first_s2),
    .rxin_sof_time   (rxin_sof_time),
    .regs_max_len    (regs_max_len),
    .regs_ts_offset  (regs_ts_offset),
    .crc_word_s3     (crc_word_s3),
    .crc_end_s3      (crc_end_s3),
    .crc_data_s3     (crc_data_s3),
    .crc_keep_s3     (crc_keep_s3),
    .crc_last_s3     (crc_last_s3),
    .crc_class_s3    (crc_class_s3),
    .crc_verdict_s3  (crc_verdict_s3),
    .crc_err_s3      (crc_err_s3),
    .exp_obuf_valid  (exp_obuf_valid),
    .exp_obuf_data   (exp_obuf_data),
    .exp_obuf_keep   (exp_obuf_keep),
    .exp_obuf_last   (exp_obuf_last),
    .exp_obuf_user   (exp_obuf_user),
    .exp_ts_s3       (exp_ts_s3),
    .exp_cnt_good    (exp_cnt_good),
    .exp_cnt_fcs_err (exp_cnt_fcs_err),
    .exp_cnt_runt    (exp_cnt_runt),
    .exp_cnt_oversize(exp_cnt_oversize),
    .exp_cnt_phy_err (exp_cnt_phy_err)
);
