// Formal harness of mms_gcl: a two-entry list committed with a base time
// ahead, a time that moves by a small free step, and its own event times
module mms_gcl_formal (
    input logic        clk,
    input logic [ 3:0] time_step_choice,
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

  // Time: seconds 0, nanoseconds from a free start below 1,000
  logic [31:0] ns_q;
  always_ff @(posedge clk) begin
    ns_q <= ns_q + {28'd0, time_step_choice};
  end
  always_comb begin
    assume (time_step_choice <= 4'(STEP_LIMIT));
    if (init_q) assume (ns_q < 32'd1000);
  end
  wire [63:0] ptp_time = {32'd0, ns_q};

  // Admin list shadow, entries 0 and 1
  logic [9:0] shadow_op_states_q[2];
  logic [31:0] shadow_interval_q[2];
  logic [1:0] written_states_q;
  logic [1:0] written_interval_q;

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
      .gcl_copy_busy     (copy_busy),
      .gcl_oper_bank     (),
      .gcl_entry         (),
      .gcl_oper_base     (),
      .gcl_oper_cycle    (),
      .gcl_oper_len      (),
      .gcl_gate_states   (gate_states),
      .gcl_hold          (hold)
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

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_EVENTS
      a_gates_at_events : assert property (p_gates_at_events);
      a_hold_at_events : assert property (p_hold_at_events);
`endif
`ifdef COVER_EVENTS
      c_hold_rise : cover (settled && hold && !hold_q);
      c_second_cycle :
      cover (settled && event_slot && gate_states != gate_states_q &&
                              m_running_q && m_start_q != m_switch_q);
`endif
    end
  end

endmodule
