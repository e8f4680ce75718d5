// Bound checker of mms_gcl
module mms_gcl_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] ptp_time,
    input logic        cfg_gate_en,
    input logic [ 7:0] cfg_admin_states,
    input logic        cfg_commit,
    input logic        regs_list_wr_en,
    input logic        gcl_pending,
    input logic        gcl_copy_busy,
    input logic        gcl_oper_bank,
    input logic [ 4:0] gcl_entry,
    input logic [63:0] gcl_oper_base,
    input logic [ 7:0] gcl_gate_states,
    input logic        gcl_hold,
    input logic        gcl_running,
    input logic        gcl_enable_s1,
    input logic        gcl_enable_s2,
    input logic        gcl_any_due,
    input logic [ 5:0] gcl_oper_len,
    input logic        gcl_fire_switch,
    input logic        gcl_fire_cycle,
    input logic        gcl_fire_entry,
    input logic [63:0] gcl_switch_time,
    input logic [63:0] gcl_cycle_start,
    input logic [63:0] gcl_entry_end,
    input logic [ 1:0] gcl_event_op,
    input logic        gcl_list_write,
    input logic        gcl_copy_write,
    input logic        bank0_wr_en,
    input logic        bank1_wr_en
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COPY_CYCLES_MAX = 2 * GCL_DEPTH;

  // Commits and list writes
  a_commit_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_commit |-> cfg_gate_en && !gcl_pending && !gcl_copy_busy);

  a_list_write_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_list_wr_en |-> !gcl_pending && !gcl_copy_busy);

  // The merged entry of a list write is stored in the next cycle, so nothing
  // else may need the admin bank then
  a_list_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_list_write |-> !regs_list_wr_en && !cfg_commit && !gcl_copy_write);

  a_pending_not_copying :
  assert property (@(posedge clk) disable iff (!rst_n) !(gcl_pending && gcl_copy_busy));

  a_switch_starts_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      gcl_pending
  ) && $past(
      cfg_gate_en
  ) |-> gcl_copy_busy);

  a_copy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gcl_copy_busy
  ) |-> ##[1:COPY_CYCLES_MAX] !gcl_copy_busy);

  // Bank writes come from the list port or the copy, into the admin bank only
  a_bank0_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank0_wr_en |-> (gcl_list_write || gcl_copy_write) && gcl_oper_bank);

  a_bank1_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank1_wr_en |-> (gcl_list_write || gcl_copy_write) && !gcl_oper_bank);

  // Running list
  a_entry_below_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_running |-> {1'b0, gcl_entry} < gcl_oper_len);

  a_switch_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_oper_bank != $past(
      gcl_oper_bank
  ) |-> $past(
      ptp_time, 3
  ) >= gcl_oper_base);

  // Events take effect in time order, one at a time
  logic        fired;
  logic [63:0] fired_time;
  logic [63:0] last_fired_time;
  logic        fired_before;

  assign fired = gcl_fire_switch || gcl_fire_cycle || gcl_fire_entry;
  assign fired_time = gcl_fire_switch ? gcl_switch_time :
      gcl_fire_cycle ? gcl_cycle_start : gcl_entry_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fired_time <= '0;
      fired_before    <= 1'b0;
    end else if (fired) begin
      last_fired_time <= fired_time;
      fired_before    <= 1'b1;
    end
  end

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {gcl_fire_switch, gcl_fire_cycle, gcl_fire_entry}
  ));

  a_events_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired && fired_before |-> fired_time >= last_fired_time);

  // An event that is due takes effect within 20 cycles, also when catching up
  localparam integer DUE_WAIT_MAX = 20;
  int due_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_wait <= 0;
    end else if (fired || !gcl_any_due || !gcl_enable_s2) begin
      due_wait <= 0;
    end else begin
      due_wait <= due_wait + 1;
    end
  end

  a_event_progress :
  assert property (@(posedge clk) disable iff (!rst_n) due_wait < DUE_WAIT_MAX);

  // Gates and hold
  logic idle;
  assign idle = !gcl_enable_s1 || !gcl_running;

  a_gates_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_gate_states != $past(
      gcl_gate_states
  ) || gcl_hold != $past(
      gcl_hold
  ) |-> $past(
      fired || idle
  ));

  // A change from an event comes three cycles after the sampled ptp_time
  // reached that event's time
  a_change_at_event_time :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_gate_states != $past(
      gcl_gate_states
  ) || gcl_hold != $past(
      gcl_hold
  ) |-> $past(
      idle
  ) || ($past(
      fired
  ) && $past(
      ptp_time, GCL_EVENT_LATENCY
  ) >= $past(
      fired_time
  )));

  a_hold_by_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gcl_hold
  ) |-> $past(
      fired && gcl_event_op == GCL_OP_SET_AND_HOLD
  ));

  a_release_by_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      gcl_hold
  ) |-> $past(
      idle
  ) || $past(
      fired && gcl_event_op == GCL_OP_SET_AND_RELEASE
  ));

  // Gate disabled, ADMIN_GATE_STATES two cycles later
  logic [1:0] disabled_delay;
  logic [7:0] admin_delay[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_delay <= '0;
    end else begin
      disabled_delay <= {disabled_delay[0], !cfg_gate_en};
    end
  end

  always_ff @(posedge clk) begin
    admin_delay[0] <= cfg_admin_states;
    admin_delay[1] <= admin_delay[0];
  end

  a_disabled_admin_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      disabled_delay[1] |-> gcl_gate_states == admin_delay[1] && !gcl_hold);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {gcl_gate_states, gcl_hold, gcl_pending, gcl_copy_busy, gcl_entry}
  ));

endmodule

bind mms_gcl mms_gcl_checker u_gcl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ptp_time        (ptp_time),
    .cfg_gate_en     (cfg_gate_en),
    .cfg_admin_states(cfg_admin_states),
    .cfg_commit      (cfg_commit),
    .regs_list_wr_en (regs_list_wr_en),
    .gcl_pending     (gcl_pending),
    .gcl_copy_busy   (gcl_copy_busy),
    .gcl_oper_bank   (gcl_oper_bank),
    .gcl_entry       (gcl_entry),
    .gcl_oper_base   (gcl_oper_base),
    .gcl_gate_states (gcl_gate_states),
    .gcl_hold        (gcl_hold),
    .gcl_running     (gcl_running),
    .gcl_enable_s1   (gcl_enable_s1),
    .gcl_enable_s2   (gcl_enable_s2),
    .gcl_any_due     (gcl_any_due),
    .gcl_oper_len    (gcl_oper_len),
    .gcl_fire_switch (gcl_fire_switch),
    .gcl_fire_cycle  (gcl_fire_cycle),
    .gcl_fire_entry  (gcl_fire_entry),
    .gcl_switch_time (gcl_switch_time),
    .gcl_cycle_start (gcl_cycle_start),
    .gcl_entry_end   (gcl_entry_end),
    .gcl_event_op    (gcl_event_op),
    .gcl_list_write  (gcl_list_write),
    .gcl_copy_write  (gcl_copy_write),
    .bank0_wr_en     (u_bank0.wr_en),
    .bank1_wr_en     (u_bank1.wr_en)
);
