// Bound checker of mms_rxin

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_rxin_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] xgmii_rxd_lane0,
    input logic        xgmii_rxc_lane0,
    input logic        xgmii_rx_dv,
    input logic [63:0] ptp_time,
    input logic        rxin_step,
    input logic [ 7:0] rxin_data_s2_lane0,
    input logic        rxin_in_s2,
    input logic        rxin_first_s2,
    input logic        rxin_last_s2,
    input logic [ 2:0] rxin_bytes_s2,
    input logic        rxin_err_s2,
    input logic [63:0] rxin_sof_time,
    input logic        rxin_local_fault,
    input logic        rxin_remote_fault,
    input logic        rxin_cnt_align_err,
    input logic        rxin_cnt_code_err,
    input logic        rxin_cnt_link_fault
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_xgmii_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // One cycle out of reset, so that $past looks at a running block
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // mPacket open after the s2 word, from the tags alone
  logic tag_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open <= 1'b0;
    end else if (rxin_step && rxin_in_s2) begin
      tag_open <= !rxin_last_s2;
    end
  end

  logic fault_any;
  logic start_pin;

  assign fault_any = rxin_local_fault || rxin_remote_fault;
  assign start_pin = xgmii_rx_dv && xgmii_rxc_lane0 && (xgmii_rxd_lane0 == XGMII_START);

  // Step strobe
  a_step_follows_dv :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> rxin_step == $past(xgmii_rx_dv));

  // s2 tags
  a_first_in :
  assert property (@(posedge clk) disable iff (!rst_n) rxin_step && rxin_first_s2 |-> rxin_in_s2);

  a_first_is_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && rxin_first_s2 |-> rxin_data_s2_lane0 == XGMII_START);

  a_last_in :
  assert property (@(posedge clk) disable iff (!rst_n) rxin_step && rxin_last_s2 |-> rxin_in_s2);

  a_err_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) rxin_step && rxin_err_s2 |-> rxin_last_s2);

  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && rxin_in_s2 |-> rxin_bytes_s2 >= 3'd1 && rxin_bytes_s2 <= 3'd4);

  a_partial_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && rxin_in_s2 && rxin_bytes_s2 != 3'd4 |-> rxin_last_s2);

  a_word_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_step && rxin_in_s2 && !rxin_first_s2 |-> tag_open);

  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) rxin_step && rxin_first_s2 |-> !tag_open);

  a_outside_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) rxin_step && !rxin_in_s2 |-> !tag_open);

  // Counter strobes
  a_code_err_per_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> rxin_cnt_code_err == (rxin_step && rxin_last_s2 && rxin_err_s2));

  a_align_err_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxin_cnt_align_err |-> rxin_step && !rxin_in_s2 && !tag_open);

  a_link_fault_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> rxin_cnt_link_fault == (fault_any && !$past(
      fault_any
  )));

  // Start-of-frame time
  a_sof_time :
  assert property (@(posedge clk) disable iff (!rst_n) started && $past(
      start_pin
  ) |-> rxin_sof_time == $past(
      ptp_time
  ));

  a_sof_time_hold :
  assert property (@(posedge clk) disable iff (!rst_n) started && !$past(
      start_pin
  ) |-> $stable(
      rxin_sof_time
  ));

endmodule

bind mms_rxin mms_rxin_checker u_rxin_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .xgmii_rxd_lane0    (xgmii_rxd[7:0]),
    .xgmii_rxc_lane0    (xgmii_rxc[0]),
    .xgmii_rx_dv        (xgmii_rx_dv),
    .ptp_time           (ptp_time),
    .rxin_step          (rxin_step),
    .rxin_data_s2_lane0 (rxin_data_s2[7:0]),
    .rxin_in_s2         (rxin_in_s2),
    .rxin_first_s2      (rxin_first_s2),
    .rxin_last_s2       (rxin_last_s2),
    .rxin_bytes_s2      (rxin_bytes_s2),
    .rxin_err_s2        (rxin_err_s2),
    .rxin_sof_time      (rxin_sof_time),
    .rxin_local_fault   (rxin_local_fault),
    .rxin_remote_fault  (rxin_remote_fault),
    .rxin_cnt_align_err (rxin_cnt_align_err),
    .rxin_cnt_code_err  (rxin_cnt_code_err),
    .rxin_cnt_link_fault(rxin_cnt_link_fault)
);
