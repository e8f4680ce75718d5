// Formal harness of mms_gcl: a two-entry list committed with a base time
// ahead, a time that moves by a small free step or jumps, and its own event
// times
module mms_gcl_formal (
    input logic        clk,
    input logic [ 3:0] time_step_choice,
    input logic        jump_choice,
    input logic        jump_back_choice,
    input logic [ 9:0] jump_size_choice,
    input logic [63:0] free_time_choice,
    input logic        write_choice,
    input logic        write_index_choice,
    input logic        write_word_choice,
    input logic [31:0] write_data_choice,
    input logic        commit_choice,
    input logic [ 7:0] base_ahead_choice,
    input logic [ 7:0] cycle_choice,
    input logic        len_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Largest time step and interval of the harness, in ns
  localparam integer STEP_LIMIT = 12;
  localparam [31:0] INTERVAL_LIMIT = 32'd255;
  localparam integer SETTLE_CYCLES = 4;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Cycles since reset, saturated
  logic [2:0] age_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= 3'd0;
    else if (age_q != 3'd7) age_q <= age_q + 3'd1;
  end

  // Gate control constant over the trace
  logic [7:0] admin_states_k;
  always_ff @(posedge clk) admin_states_k <= admin_states_k;

  // Time: seconds 0, nanoseconds from a free start below 1,000, moving by up
  // to 12 ns a cycle. With jumps the start lies below 4,096, so that a jump
  // back fits, the steps are multiples of 4 up to 60 ns, which reach the
  // switch sooner and include small steps, and a trace has at most one jump,
  // of 1,001 to 2,024 ns either way.
  localparam [31:0] START_LIMIT = 32'd4096;
  localparam [31:0] JUMP_MIN = GCL_SMALL_STEP_MAX + 32'd1;

  wire [31:0] jump_size = JUMP_MIN + {22'd0, jump_size_choice};
  logic jumped_q;

`ifdef JUMPS
  wire jump = jump_choice && !init_q && !jumped_q;
  wire [31:0] time_step = {26'd0, time_step_choice, 2'b00};
`else
  wire jump = 1'b0;
  wire [31:0] time_step = {28'd0, time_step_choice};
`endif

  logic [31:0] ns_q;
  always_ff @(posedge clk) begin
    if (jump && jump_back_choice) ns_q <= ns_q - jump_size;
    else if (jump) ns_q <= ns_q + jump_size;
    else ns_q <= ns_q + time_step;
  end
  always_comb begin
`ifdef JUMPS
    if (init_q) assume (ns_q < START_LIMIT);
    if (jump && jump_back_choice) assume (ns_q >= jump_size);
`else
    assume (time_step_choice <= 4'(STEP_LIMIT));
    if (init_q) assume (ns_q < 32'd1000);
`endif
  end

  // The step job takes any legal time in every cycle
`ifdef CHECK_STEP
  wire [63:0] ptp_time = free_time_choice;
  always_comb begin
    assume (free_time_choice[31:0] < TX_NS_PER_SEC);
    assume (free_time_choice[63:32] != 32'hFFFF_FFFF);
  end
`else
  wire [63:0] ptp_time = {32'd0, ns_q};
`endif

  // Admin list shadow, entries 0 and 1
  logic [ 9:0] shadow_op_states_q [2];
  logic [31:0] shadow_interval_q  [2];
  logic [ 1:0] written_states_q;
  logic [ 1:0] written_interval_q;

  // A list write is stored in the cycle after it, which stays free of
  // writes and commits as on the register bus
  logic pending, copy_busy;
  logic wrote_q;
  wire  write_en = write_choice && !pending && !copy_busy && !wrote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wrote_q <= 1'b0;
    else wrote_q <= write_en;
  end
  wire [4:0] write_index = {4'd0, write_index_choice};

  always_comb begin
    if (write_en && write_word_choice) begin
      assume (write_data_choice >= GCL_MIN_INTERVAL && write_data_choice <= INTERVAL_LIMIT);
    end
    if (write_en && !write_word_choice) assume (write_data_choice[9:8] != 2'd3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_states_q   <= 2'b00;
      written_interval_q <= 2'b00;
    end else if (write_en) begin
      if (write_word_choice) begin
        shadow_interval_q[write_index_choice]  <= write_data_choice;
        written_interval_q[write_index_choice] <= 1'b1;
      end else begin
        shadow_op_states_q[write_index_choice] <= write_data_choice[9:0];
        written_states_q[write_index_choice]   <= 1'b1;
      end
    end
  end

  // Commit of a written list, base ahead of the margin point
  wire [1:0] commit_len = len_choice ? 2'd2 : 2'd1;
  wire list_written = (commit_len == 2'd2) ? (&written_states_q && &written_interval_q) :
      (written_states_q[0] && written_interval_q[0]);
  wire [31:0] commit_cycle = {24'd0, cycle_choice};
  wire commit = commit_choice && !pending && !copy_busy && !write_en && !wrote_q && list_written &&
      commit_cycle >= GCL_MIN_INTERVAL && age_q >= 3'd2;
  wire [63:0] commit_base = ptp_time + {32'd0, GCL_COMMIT_MARGIN} + 64'd1 +
      {56'd0, base_ahead_choice};

  logic [7:0] gate_states;
  logic hold;
  logic restart;
  logic time_jump_count;

  /* verilator lint_off PINCONNECTEMPTY */
  mms_gcl dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ptp_time          (ptp_time),
      .cfg_gate_en       (1'b1),
      .cfg_admin_states  (admin_states_k),
      .cfg_admin_base    (commit_base),
      .cfg_admin_cycle   (commit_cycle[29:0]),
      .cfg_admin_len     ({4'd0, commit_len}),
      .cfg_commit        (commit),
      .regs_list_wr_en   (write_en),
      .regs_list_wr_index(write_index),
      .regs_list_wr_word (write_word_choice),
      .regs_list_wr_data (write_data_choice),
      .regs_list_rd_index(5'd0),
      .gcl_list_rd_data  (),
      .gcl_pending       (pending),
      .gcl_restart       (restart),
      .gcl_copy_busy     (copy_busy),
      .gcl_oper_bank     (),
      .gcl_entry         (),
      .gcl_oper_base     (),
      .gcl_oper_cycle    (),
      .gcl_oper_len      (),
      .gcl_gate_states   (gate_states),
      .gcl_hold          (hold),
      .gcl_cnt_time_jump (time_jump_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ------------------------------------------------------------------
  // Event model
  // ------------------------------------------------------------------

  logic m_pending_q;
  logic m_running_q;
  logic [63:0] m_switch_q;
  logic [31:0] m_pend_cycle_q;
  logic m_pend_two_q;
  logic [31:0] m_pend_first_q;
  logic [31:0] m_cycle_q;
  logic m_two_q;
  logic [31:0] m_first_q;
  logic [63:0] m_start_q;
  logic [63:0] m_next_q;

  // Entry 1 starts inside the list cycle only when entry 0 is shorter
  function automatic logic [63:0] first_event(input logic [63:0] start, input logic two,
                                              input logic [31:0] first, input logic [31:0] cycle);
    if (two && first < cycle) first_event = start + {32'd0, first};
    else first_event = start + {32'd0, cycle};
  endfunction

  wire switch_due = m_pending_q && ptp_time >= m_switch_q;
  wire list_due = m_running_q && ptp_time >= m_next_q && (!m_pending_q || m_next_q < m_switch_q);
  wire [1:0] due_count = {1'b0, switch_due} + {1'b0, list_due};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_pending_q <= 1'b0;
      m_running_q <= 1'b0;
    end else begin
      if (list_due) begin
        if (m_next_q == m_start_q + {32'd0, m_cycle_q}) begin
          m_start_q <= m_next_q;
          m_next_q  <= first_event(m_next_q, m_two_q, m_first_q, m_cycle_q);
        end else begin
          m_next_q <= m_start_q + {32'd0, m_cycle_q};
        end
      end
      if (switch_due) begin
        m_pending_q <= 1'b0;
        m_running_q <= 1'b1;
        m_cycle_q   <= m_pend_cycle_q;
        m_two_q     <= m_pend_two_q;
        m_first_q   <= m_pend_first_q;
        m_start_q   <= m_switch_q;
        m_next_q    <= first_event(m_switch_q, m_pend_two_q, m_pend_first_q, m_pend_cycle_q);
      end
      if (commit) begin
        m_pending_q    <= 1'b1;
        m_switch_q     <= commit_base;
        m_pend_cycle_q <= commit_cycle;
        m_pend_two_q   <= commit_len == 2'd2;
        m_pend_first_q <= shadow_interval_q[0];
      end
    end
  end

  // Events owed to the outputs, each in its own cycle from t + 3 on
  logic [1:0] due_d1_q, due_d2_q, due_d3_q;
  logic [2:0] owed_q;
  wire [2:0] owed_now = owed_q + {1'b0, due_d3_q};
  wire event_slot = owed_now != 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_d1_q <= 2'd0;
      due_d2_q <= 2'd0;
      due_d3_q <= 2'd0;
      owed_q   <= 3'd0;
    end else begin
      due_d1_q <= due_count;
      due_d2_q <= due_d1_q;
      due_d3_q <= due_d2_q;
      owed_q   <= owed_now - {2'd0, event_slot};
    end
  end

  logic [7:0] gate_states_q;
  logic hold_q;
  always_ff @(posedge clk) begin
    gate_states_q <= gate_states;
    hold_q <= hold;
  end

  wire settled = age_q >= 3'(SETTLE_CYCLES);
  wire p_gates_at_events = !settled || gate_states == gate_states_q || event_slot;
  wire p_hold_at_events = !settled || hold == hold_q || event_slot;

  // ------------------------------------------------------------------
  // Jumps
  // ------------------------------------------------------------------

  // From cycle j + 3 the outputs show the admin states with hold low, and
  // nothing may change them before a switch or restart time, which lies
  // past the jump's sample plus the margin. The cover asks for a jump past
  // an event of the running list that shows at the outputs.
  logic [2:0] jump_age_q;
  logic [31:0] jump_ns_q;
  logic jump_passes_q;
  logic [31:0] ns_d1_q, ns_d2_q, ns_d3_q;
  wire [31:0] jump_to = jump_back_choice ? ns_q - jump_size : ns_q + jump_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_age_q    <= 3'd0;
      jumped_q      <= 1'b0;
      jump_passes_q <= 1'b0;
    end else begin
      if (jump) begin
        jumped_q <= 1'b1;
        jump_ns_q <= jump_to;
        jump_passes_q <= m_running_q && !m_pending_q && !jump_back_choice && m_next_q[31:0] <= jump_to;
      end
      if (jumped_q && jump_age_q != 3'd7) jump_age_q <= jump_age_q + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    ns_d1_q <= ns_q;
    ns_d2_q <= ns_d1_q;
    ns_d3_q <= ns_d2_q;
  end

  // jump_age_q counts edges from the one that moves the time, so 3 is
  // cycle j + 3
  wire  stopped = jumped_q && jump_age_q >= 3'd3;
  wire  restart_possible = ns_d3_q > jump_ns_q + GCL_COMMIT_MARGIN;
  wire  p_jump_stops = !stopped || restart_possible || (gate_states == admin_states_k && !hold);

  // Nor may a pending commit switch before then
  logic pending_q;
  always_ff @(posedge clk) pending_q <= pending;
  wire  p_jump_keeps_commit = !stopped || restart_possible || !(pending_q && !pending);

  // Nor does RESTART fall before then
  logic restart_q;
  always_ff @(posedge clk) restart_q <= restart;
  wire p_restart_kept = !stopped || restart_possible || !restart_q || restart;

  // The step job: the counter pulse in cycle n stands for the step from the
  // sample of cycle n - 4 to that of n - 3
  logic [63:0] time_d1_q, time_d2_q, time_d3_q, time_d4_q;

  always_ff @(posedge clk) begin
    time_d1_q <= ptp_time;
    time_d2_q <= time_d1_q;
    time_d3_q <= time_d2_q;
    time_d4_q <= time_d3_q;
  end

  // The step as one signed number of ns. With ns below 10^9, seconds that
  // differ by two or more always make a jump, so the seconds difference is
  // multiplied out only for -1, 0 and 1.
  wire signed [33:0] step_sec = $signed(
      {2'b00, time_d3_q[63:32]}
  ) - $signed(
      {2'b00, time_d4_q[63:32]}
  );
  wire signed [33:0] step_ns = $signed(
      {2'b00, time_d3_q[31:0]}
  ) - $signed(
      {2'b00, time_d4_q[31:0]}
  );
  wire signed [33:0] step_whole = step_sec == 34'sd1 ? step_ns + 34'sd1_000_000_000 :
      step_sec == -34'sd1 ? step_ns - 34'sd1_000_000_000 : step_ns;
  wire signed [33:0] step_limit = $signed({2'b00, GCL_SMALL_STEP_MAX});
  wire step_is_jump = step_sec > 34'sd1 || step_sec < -34'sd1 || step_whole > step_limit ||
      step_whole < -step_limit;
  wire p_step_detected = age_q < 3'd5 || time_jump_count == step_is_jump;

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_EVENTS
      a_gates_at_events : assert property (p_gates_at_events);
      a_hold_at_events : assert property (p_hold_at_events);
`endif
`ifdef CHECK_JUMP
      a_jump_stops : assert property (p_jump_stops);
      a_jump_keeps_commit : assert property (p_jump_keeps_commit);
      a_restart_kept : assert property (p_restart_kept);
`endif
`ifdef CHECK_STEP
      a_step_detected : assert property (p_step_detected);
`endif
`ifdef COVER_EVENTS
      c_hold_rise : cover (settled && hold && !hold_q);
      c_second_cycle :
      cover (settled && event_slot && gate_states != gate_states_q &&
                              m_running_q && m_start_q != m_switch_q);
`endif
`ifdef COVER_JUMP
      c_jump_over_event :
      cover (jump_age_q == 3'd3 && jump_passes_q && (gate_states != gate_states_q || hold != hold_q));
`endif
    end
  end

endmodule
