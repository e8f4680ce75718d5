// Bound checker of mms_gcl
module mms_gcl_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] ptp_time,
    input logic        cfg_gate_en,
    input logic [ 7:0] cfg_admin_states,
    input logic [63:0] cfg_admin_base,
    input logic [29:0] cfg_admin_cycle,
    input logic        cfg_commit,
    input logic        regs_list_wr_en,
    input logic        gcl_pending,
    input logic        gcl_restart,
    input logic        gcl_switch_ready,
    input logic        gcl_cycle_ready,
    input logic        gcl_commit_wait,
    input logic        gcl_calc_restart,
    input logic        gcl_start_busy,
    input logic        gcl_copy_busy,
    input logic [ 4:0] gcl_copy_index,
    input logic        gcl_oper_bank,
    input logic [ 4:0] gcl_entry,
    input logic [63:0] gcl_oper_base,
    input logic [29:0] gcl_oper_cycle,
    input logic [ 7:0] gcl_gate_states,
    input logic        gcl_hold,
    input logic        gcl_running,
    input logic        gcl_enable_s1,
    input logic        gcl_enable_s2,
    input logic [63:0] gcl_time_s2,
    input logic        gcl_jump_now,
    input logic        gcl_cnt_time_jump,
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

  // Times as ns, and differences of times taken modulo 2^32 seconds, so that
  // the seconds may wrap
  localparam longint WRAP_NS = 64'sd4_294_967_296_000_000_000;

  function automatic longint to_ns(input logic [63:0] value);
    return longint'(value[63:32]) * 64'sd1_000_000_000 + longint'(value[31:0]);
  endfunction

  function automatic longint wrap_ns(input longint difference);
    if (difference > WRAP_NS / 2) return difference - WRAP_NS;
    if (difference <= -WRAP_NS / 2) return difference + WRAP_NS;
    return difference;
  endfunction

  function automatic longint time_diff(input logic [63:0] later, input logic [63:0] earlier);
    return wrap_ns(to_ns(later) - to_ns(earlier));
  endfunction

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

  // Only a commit's switch starts the copy, and nothing moves it back
  a_copy_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gcl_copy_busy
  ) |-> $past(
      gcl_fire_switch
  ));

  a_copy_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_copy_busy && $past(
      gcl_copy_busy
  ) |-> gcl_copy_index == $past(
      gcl_copy_index
  ) + 5'($past(
      gcl_copy_write
  )));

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
  ) |-> time_diff(
      $past(ptp_time, 3), gcl_oper_base
  ) >= 0);

  a_bank_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_oper_bank != $past(
      gcl_oper_bank
  ) |-> $past(
      gcl_fire_switch
  ));

  // A restart is the cycle start of a list stopped by a jump
  logic fire_restart;
  assign fire_restart = gcl_fire_cycle && gcl_restart;

  a_restart_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fire_restart
  ) |-> time_diff(
      $past(ptp_time, 3), gcl_oper_base
  ) >= 0);

  a_restart_keeps_list :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fire_restart
  ) |-> $stable(
      gcl_oper_cycle
  ) && $stable(
      gcl_oper_len
  ) && $stable(
      gcl_oper_bank
  ) && !$rose(
      gcl_copy_busy
  ));

  // Events take effect in time order, one at a time
  logic        fired;
  logic [63:0] fired_time;
  logic [63:0] last_fired_time;
  logic        fired_before;

  assign fired = gcl_fire_switch || gcl_fire_cycle || gcl_fire_entry;
  assign fired_time = gcl_fire_switch ? gcl_switch_time :
      gcl_fire_cycle ? gcl_cycle_start : gcl_entry_end;

  // A jump or a gate disable starts the order afresh, since the time may go
  // back in between
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fired_time <= '0;
      fired_before    <= 1'b0;
    end else if (gcl_jump_now || !gcl_enable_s2) begin
      fired_before <= 1'b0;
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
  assert property (@(posedge clk) disable iff (!rst_n) fired && fired_before |-> time_diff(
      fired_time, last_fired_time
  ) >= 0);

  // An event that is due takes effect within 20 cycles, also when catching
  // up. A restart passed before a pending switch time is known waits for it,
  // since either may come first.
  localparam integer DUE_WAIT_MAX = 20;
  int   due_wait;
  logic order_open;
  assign order_open = gcl_restart && gcl_pending && !gcl_switch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_wait <= 0;
    end else if (fired || !gcl_any_due || !gcl_enable_s2 || order_open) begin
      due_wait <= 0;
    end else begin
      due_wait <= due_wait + 1;
    end
  end

  a_event_progress :
  assert property (@(posedge clk) disable iff (!rst_n) due_wait < DUE_WAIT_MAX);

  // Time jumps. The jump's own decision cycle fires nothing, the list stops,
  // and only a switch or restart starts one again.
  a_jump_fires_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_jump_now |-> !fired);

  a_jump_stops_list :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_jump_now |=> !gcl_running);

  a_list_events_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_fire_entry |-> gcl_running);

  a_cycle_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_fire_cycle |-> gcl_running || gcl_restart);

  a_jump_counted :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_jump_now |=> gcl_cnt_time_jump);

  a_count_by_jump :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_cnt_time_jump |-> $past(gcl_jump_now));

  // The step between two samples, against the 1,000 ns limit

  logic [63:0] sample_q[3];
  logic [2:0] sample_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= '0;
    end else begin
      sample_valid_q <= {sample_valid_q[1:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    sample_q[0] <= ptp_time;
    sample_q[1] <= sample_q[0];
    sample_q[2] <= sample_q[1];
  end


  // Both samples lie one and two cycles behind the engine's stage 2 sample
  logic step_large;
  assign step_large = time_diff(
      sample_q[1], sample_q[2]
  ) > longint'(GCL_SMALL_STEP_MAX) || time_diff(
      sample_q[1], sample_q[2]
  ) < -longint'(GCL_SMALL_STEP_MAX);

  a_jump_detected :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_enable_s2 && &sample_valid_q |-> gcl_jump_now == step_large);

  a_restart_after_jump :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(gcl_restart) |-> $past(gcl_jump_now));

  // A jump restarts an operating or restarting list, also with a commit
  // pending, and with neither only counts
  a_restart_by_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_jump_now && cfg_gate_en |=> gcl_restart == $past(
      gcl_running || gcl_restart
  ));

  a_restart_waits :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_restart |-> !gcl_running);

  a_restart_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      gcl_restart
  ) |-> $past(
      gcl_fire_switch || gcl_fire_cycle || !cfg_gate_en
  ));

  // A commit during the wait leaves the restart in place
  a_restart_kept_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_commit && gcl_restart && !fired |=> gcl_restart);

  // The restart comes first only before a known switch time, and a switch at
  // or before a known restart time ends the wait
  a_restart_before_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_restart && gcl_pending |->
      gcl_switch_ready && time_diff(
      gcl_cycle_start, gcl_switch_time
  ) < 0);

  a_switch_before_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_fire_switch && gcl_restart && gcl_cycle_ready |->
      time_diff(
      gcl_switch_time, gcl_cycle_start
  ) <= 0);

  // A commit computation waits only behind a restart, and only for a
  // pending commit
  a_commit_wait_pending :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_commit_wait |-> gcl_pending);

  a_commit_wait_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_commit_wait && gcl_start_busy |-> gcl_calc_restart && gcl_restart);

  a_entry_kept_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_restart && $past(
      gcl_restart
  ) |-> $stable(
      gcl_entry
  ));

  // The restart time is known in cycle j + 2 + RESTART_KNOWN_MAX, and the
  // switch time of a commit pending at the jump in cycle j + 2 +
  // SWITCH_KNOWN_MAX
  localparam integer RESTART_KNOWN_MAX = 95;
  localparam integer SWITCH_KNOWN_MAX = 186;
  int   jump_wait;
  logic commit_age_jump;

  // The commit was accepted before the jump's decision cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age_jump <= 1'b0;
    end else if (gcl_jump_now) begin
      commit_age_jump <= 1'b1;
    end else if (cfg_commit) begin
      commit_age_jump <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_wait <= 0;
    end else if (gcl_jump_now) begin
      jump_wait <= 1;
    end else if (jump_wait != 0 && jump_wait < 1000) begin
      jump_wait <= jump_wait + 1;
    end
  end

  a_restart_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_restart && jump_wait >= RESTART_KNOWN_MAX |-> gcl_cycle_ready);

  a_switch_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_pending && commit_age_jump && jump_wait >= SWITCH_KNOWN_MAX |-> gcl_switch_ready);

  // The restart time lies on the grid of the base, past the jump's sample
  // plus the margin, and at most one cycle time past that point
  longint jump_ns_q;
  longint restart_base_q;
  longint restart_cycle_q;
  longint restart_ns;
  longint restart_margin;

  always_ff @(posedge clk) begin
    if (gcl_jump_now) begin
      jump_ns_q       <= to_ns(gcl_time_s2);
      restart_base_q  <= to_ns(gcl_oper_base);
      restart_cycle_q <= longint'(gcl_oper_cycle);
    end
  end

  assign restart_ns = to_ns(fired_time);
  assign restart_margin = jump_ns_q + longint'(GCL_COMMIT_MARGIN);

  a_restart_time :
  assert property (@(posedge clk) disable iff (!rst_n) fire_restart |-> wrap_ns(
      restart_ns - restart_margin
  ) > 0 && wrap_ns(
      restart_ns - restart_margin
  ) <= restart_cycle_q && wrap_ns(
      restart_ns - restart_base_q
  ) % restart_cycle_q == 0);

  // A commit's switch time follows the commit rule from its own sample, or
  // from the sample of a later jump while it is pending. A commit one or two
  // cycles before the jump's decision cycle took its sample after the jump,
  // or the jump's own, and keeps it.
  longint commit_from_q;
  longint commit_base_q;
  longint commit_cycle_q;
  logic [1:0] commit_age_q;
  longint commit_margin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age_q <= '0;
    end else begin
      commit_age_q <= {commit_age_q[0], cfg_commit};
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_commit) begin
      commit_from_q  <= to_ns(ptp_time);
      commit_base_q  <= to_ns(cfg_admin_base);
      commit_cycle_q <= longint'(cfg_admin_cycle);
    end else if (gcl_jump_now && gcl_pending && !commit_age_q[0]) begin
      commit_from_q <= to_ns(gcl_time_s2);
    end
  end

  assign commit_margin = commit_from_q + longint'(GCL_COMMIT_MARGIN);

  a_switch_time :
  assert property (@(posedge clk) disable iff (!rst_n) gcl_fire_switch |-> wrap_ns(
      commit_base_q - commit_margin
  ) > 0 ? restart_ns == commit_base_q : wrap_ns(
      restart_ns - commit_margin
  ) > 0 && wrap_ns(
      restart_ns - commit_margin
  ) <= commit_cycle_q && wrap_ns(
      restart_ns - commit_base_q
  ) % commit_cycle_q == 0);

  // From the jump's decision cycle on, ADMIN_GATE_STATES and no hold until a
  // switch or restart takes effect
  logic stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (gcl_fire_switch || fire_restart || !cfg_gate_en) begin
      stopped_q <= 1'b0;
    end else if (gcl_jump_now) begin
      stopped_q <= 1'b1;
    end
  end

  // Gates and hold
  logic idle;
  assign idle = !gcl_enable_s1 || !gcl_running || gcl_jump_now;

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
  ) && time_diff(
      $past(ptp_time, GCL_EVENT_LATENCY), $past(fired_time)
  ) >= 0));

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
  ) || $past(
      gcl_fire_switch || fire_restart
  ));

  // A switch or restart clears hold, and only its entry 0 can set it again
  a_hold_at_list_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gcl_fire_switch || fire_restart) && gcl_enable_s1 |=>
      gcl_hold == $past(
      gcl_event_op == GCL_OP_SET_AND_HOLD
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

  a_stopped_admin_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      stopped_q |-> gcl_gate_states == admin_delay[1] && !gcl_hold);

  a_restart_admin_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcl_restart |-> gcl_gate_states == admin_delay[1] && !gcl_hold);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        gcl_gate_states,
        gcl_hold,
        gcl_pending,
        gcl_restart,
        gcl_copy_busy,
        gcl_entry,
        gcl_cnt_time_jump
      }
  ));

endmodule

bind mms_gcl mms_gcl_checker u_gcl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ptp_time         (ptp_time),
    .cfg_gate_en      (cfg_gate_en),
    .cfg_admin_states (cfg_admin_states),
    .cfg_admin_base   (cfg_admin_base),
    .cfg_admin_cycle  (cfg_admin_cycle),
    .cfg_commit       (cfg_commit),
    .regs_list_wr_en  (regs_list_wr_en),
    .gcl_pending      (gcl_pending),
    .gcl_restart      (gcl_restart),
    .gcl_switch_ready (gcl_switch_ready),
    .gcl_cycle_ready  (gcl_cycle_ready),
    .gcl_commit_wait  (gcl_commit_wait),
    .gcl_calc_restart (gcl_calc_restart),
    .gcl_start_busy   (gcl_start_busy),
    .gcl_copy_busy    (gcl_copy_busy),
    .gcl_copy_index   (gcl_copy_index),
    .gcl_oper_bank    (gcl_oper_bank),
    .gcl_entry        (gcl_entry),
    .gcl_oper_base    (gcl_oper_base),
    .gcl_oper_cycle   (gcl_oper_cycle),
    .gcl_gate_states  (gcl_gate_states),
    .gcl_hold         (gcl_hold),
    .gcl_running      (gcl_running),
    .gcl_enable_s1    (gcl_enable_s1),
    .gcl_enable_s2    (gcl_enable_s2),
    .gcl_time_s2      (gcl_time_s2),
    .gcl_jump_now     (gcl_jump_now),
    .gcl_cnt_time_jump(gcl_cnt_time_jump),
    .gcl_any_due      (gcl_any_due),
    .gcl_oper_len     (gcl_oper_len),
    .gcl_fire_switch  (gcl_fire_switch),
    .gcl_fire_cycle   (gcl_fire_cycle),
    .gcl_fire_entry   (gcl_fire_entry),
    .gcl_switch_time  (gcl_switch_time),
    .gcl_cycle_start  (gcl_cycle_start),
    .gcl_entry_end    (gcl_entry_end),
    .gcl_event_op     (gcl_event_op),
    .gcl_list_write   (gcl_list_write),
    .gcl_copy_write   (gcl_copy_write),
    .bank0_wr_en      (u_bank0.wr_en),
    .bank1_wr_en      (u_bank1.wr_en)
);
