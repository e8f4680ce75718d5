// Bound assertions for mms_verify

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_verify_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_pre_en,
    input logic        cfg_verify_dis,
    input logic [25:0] cfg_verify_time,
    input logic [ 7:0] cfg_verify_limit,
    input logic        link_up,
    input logic        vr_verify_rcvd,
    input logic        vr_respond_rcvd,
    input logic        gcl_hold,
    input logic        merge_verify_start,
    input logic        merge_respond_start,
    input logic        vfy_verify_req,
    input logic        vfy_respond_req,
    input logic        vfy_p_active,
    input logic [ 2:0] vfy_status,
    input logic        vfy_verify_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic disabled;
  logic enabled_up;
  logic verifying;

  assign disabled   = !cfg_pre_en || cfg_verify_dis;
  assign enabled_up = !disabled && link_up;
  assign verifying  = vfy_status == VSTAT_VERIFYING;

  // Reference of the timer and the respond request
  logic timer_on;
  int unsigned timer_cycles;
  int unsigned timer_length;
  int unsigned sent;
  logic model_respond;
  logic expiry_now;

  assign expiry_now = timer_on && timer_cycles == timer_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_on      <= 1'b0;
      timer_cycles  <= 0;
      timer_length  <= 0;
      sent          <= 0;
      model_respond <= 1'b0;
    end else begin
      if (!verifying) begin
        timer_on <= 1'b0;
        sent     <= 0;
      end else if (merge_verify_start && vfy_verify_q) begin
        timer_on     <= 1'b1;
        timer_cycles <= 1;
        timer_length <= (cfg_verify_time == 0) ? 1 : int'(cfg_verify_time);
        sent         <= sent + 1;
      end else if (expiry_now) begin
        timer_on <= 1'b0;
      end else if (timer_on) begin
        timer_cycles <= timer_cycles + 1;
      end

      model_respond <= (model_respond && !merge_respond_start) ||
          (vr_verify_rcvd && cfg_pre_en && link_up);
    end
  end

  // Legal statuses and transitions. The synchronized reset rises at a clock
  // edge, so each antecedent also takes rst_n as sampled there; else an
  // attempt started at that edge would expect a step the unit did not take.
  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n) vfy_status <= VSTAT_FAILED);

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && disabled |=> vfy_status == VSTAT_DISABLED);

  a_link_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !disabled && !link_up |=> vfy_status == VSTAT_INITIAL);

  a_leave_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && vfy_status == VSTAT_DISABLED |=> vfy_status == VSTAT_INITIAL);

  a_start_verifying :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && vfy_status == VSTAT_INITIAL |=> verifying && vfy_verify_q);

  a_succeed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && verifying && vr_respond_rcvd |=> vfy_status == VSTAT_SUCCEEDED && !vfy_verify_q);

  a_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && verifying && !vr_respond_rcvd && expiry_now && sent < int'(cfg_verify_limit)
      |=> verifying && vfy_verify_q);

  a_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && verifying && !vr_respond_rcvd && expiry_now && sent >= int'(cfg_verify_limit)
      |=> vfy_status == VSTAT_FAILED && !vfy_verify_q);

  a_keep_verifying :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && verifying && !vr_respond_rcvd && !expiry_now |=> verifying &&
      vfy_verify_q == ($past(
      vfy_verify_q
  ) && !$past(
      merge_verify_start
  )));

  a_final_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enabled_up && vfy_status inside {VSTAT_SUCCEEDED, VSTAT_FAILED} |=> $stable(
      vfy_status
  ));

  a_request_only_verifying :
  assert property (@(posedge clk) disable iff (!rst_n) vfy_verify_q |-> verifying);

  // Requests, masked while hold is asserted
  a_verify_masked :
  assert property (@(posedge clk) disable iff (!rst_n) vfy_verify_req == (vfy_verify_q && !gcl_hold));

  a_respond_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      vfy_respond_req == (model_respond && !gcl_hold));

  a_hold_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_hold |-> !vfy_verify_req && !vfy_respond_req);

  // Preemption active, one cycle after its causes
  a_p_active :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> vfy_p_active == ($past(
      cfg_pre_en && link_up
  ) && (vfy_status == VSTAT_SUCCEEDED || $past(
      cfg_verify_dis
  ))));

  a_reset_status :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> vfy_status == VSTAT_INITIAL && !vfy_p_active && !vfy_verify_q && !model_respond);

  c_succeeded :
  cover property (@(posedge clk) disable iff (!rst_n) vfy_status == VSTAT_SUCCEEDED);
  c_failed :
  cover property (@(posedge clk) disable iff (!rst_n) vfy_status == VSTAT_FAILED);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) verifying && expiry_now && vfy_verify_q == 1'b0
      ##1 vfy_verify_q);
  c_respond_merge :
  cover property (@(posedge clk) disable iff (!rst_n) vfy_respond_req && vr_verify_rcvd);
  c_hold_masks :
  cover property (@(posedge clk) disable iff (!rst_n) gcl_hold && (vfy_verify_q || model_respond));

endmodule

bind mms_verify mms_verify_checker u_verify_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_pre_en         (cfg_pre_en),
    .cfg_verify_dis     (cfg_verify_dis),
    .cfg_verify_time    (cfg_verify_time),
    .cfg_verify_limit   (cfg_verify_limit),
    .link_up            (link_up),
    .vr_verify_rcvd     (vr_verify_rcvd),
    .vr_respond_rcvd    (vr_respond_rcvd),
    .gcl_hold           (gcl_hold),
    .merge_verify_start (merge_verify_start),
    .merge_respond_start(merge_respond_start),
    .vfy_verify_req     (vfy_verify_req),
    .vfy_respond_req    (vfy_respond_req),
    .vfy_p_active       (vfy_p_active),
    .vfy_status         (vfy_status),
    .vfy_verify_q       (vfy_verify_q)
);
