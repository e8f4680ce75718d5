// Bound checker of mms_asm
module mms_asm_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] asm_state_s4,
    input logic        asm_step_s4,
    input logic        asm_busy_s4,
    input logic        asm_wait_restart_s4,
    input logic [23:0] asm_wait_count_s4,
    input logic        pack_open_s4,
    input logic        pack_close_s4,
    input logic        pack_empty_s4,
    input logic [ 1:0] pack_hold_valid_s4,
    input logic        pack_overflow_s4,
    input logic        asm_obuf_valid,
    input logic [ 3:0] asm_obuf_keep,
    input logic        asm_obuf_last,
    input logic [71:0] asm_obuf_user,
    input logic        asm_cnt_good,
    input logic        asm_cnt_asm_ok,
    input logic        asm_cnt_smd_err,
    input logic        asm_cnt_frag_rx
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic [7:0] status;
  assign status = asm_obuf_user[STATUS_W-1:0];

  // Frame seen at the write port
  logic out_open;
  logic [TS_W-1:0] out_ts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_ts   <= '0;
    end else if (asm_obuf_valid) begin
      out_open <= !asm_obuf_last;
      out_ts   <= asm_obuf_user[TUSER_W-1:TUSER_TS_LSB];
    end
  end

  // Hold and write port
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pack_overflow_s4);

  a_hold_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pack_hold_valid_s4 != 2'b10);

  a_open_closes_first :
  assert property (@(posedge clk) disable iff (!rst_n) pack_open_s4 |-> pack_close_s4 || pack_empty_s4);

  a_frame_keeps_ts :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && out_open |-> asm_obuf_user[TUSER_W-1:TUSER_TS_LSB] == out_ts);

  a_status_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && !asm_obuf_last |-> status == '0);

  a_last_has_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && asm_obuf_last |-> status != '0);

  a_good_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && status[ST_GOOD] |-> status[STATUS_W-1:1] == '0);

  a_truncated_never :
  assert property (@(posedge clk) disable iff (!rst_n) asm_obuf_valid |-> !status[ST_TRUNC]);

  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && !asm_obuf_last |-> asm_obuf_keep == 4'hF);

  a_packed_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_obuf_valid && asm_obuf_last |->
      asm_obuf_keep == 4'h1 || asm_obuf_keep == 4'h3 || asm_obuf_keep == 4'h7 ||
      asm_obuf_keep == 4'hF);

  // Assembly state and waits
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) asm_state_s4 <= 2'd3);

  a_wait_holds_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_busy_s4 && !asm_wait_restart_s4 |=> $stable(
      asm_wait_count_s4
  ));

  a_wait_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      asm_wait_restart_s4 |=> asm_wait_count_s4 == '0);

  a_wait_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !asm_step_s4 |=> $stable(asm_wait_count_s4));

  // Counter strobes
  a_asm_ok_is_good :
  assert property (@(posedge clk) disable iff (!rst_n) asm_cnt_asm_ok |-> asm_cnt_good);

  a_smd_err_is_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) asm_cnt_smd_err |-> asm_cnt_frag_rx);

endmodule

bind mms_asm mms_asm_checker u_asm_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .asm_state_s4       (asm_state_s4),
    .asm_step_s4        (in_step_s4),
    .asm_busy_s4        (asm_busy_s4),
    .asm_wait_restart_s4(asm_wait_restart_s4),
    .asm_wait_count_s4  (asm_wait_count_s4),
    .pack_open_s4       (pack_open_s4),
    .pack_close_s4      (pack_close_s4),
    .pack_empty_s4      (pack_empty_s4),
    .pack_hold_valid_s4 (pack_hold_valid_s4),
    .pack_overflow_s4   (pack_overflow_s4),
    .asm_obuf_valid     (asm_obuf_valid),
    .asm_obuf_keep      (asm_obuf_keep),
    .asm_obuf_last      (asm_obuf_last),
    .asm_obuf_user      (asm_obuf_user),
    .asm_cnt_good       (asm_cnt_good),
    .asm_cnt_asm_ok     (asm_cnt_asm_ok),
    .asm_cnt_smd_err    (asm_cnt_smd_err),
    .asm_cnt_frag_rx    (asm_cnt_frag_rx)
);
