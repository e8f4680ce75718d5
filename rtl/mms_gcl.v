// IEEE 802.1Qbv gate control list. Software fills the admin bank and commits
// it, and the list runs from its switch time on, a new cycle every cycle time,
// until a later commit switches banks and the new operating bank is copied
// back into the admin bank. The end of the current entry, the next cycle start
// and the pending switch time are kept computed ahead, and the earliest one
// that ptp_time reaches sets gate_states and hold three cycles later. A time
// jump of more than 1,000 ns stops the list. The start time unit then finds
// the restart time on the same base and cycle, which waits as the next cycle
// start, and after it the new switch time of a pending commit.
module mms_gcl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] ptp_time,
    // configuration
    input  wire        cfg_gate_en,
    input  wire [ 7:0] cfg_admin_states,
    input  wire [63:0] cfg_admin_base,
    input  wire [29:0] cfg_admin_cycle,
    input  wire [ 5:0] cfg_admin_len,
    input  wire        cfg_commit,
    // admin list
    input  wire        regs_list_wr_en,
    input  wire [ 4:0] regs_list_wr_index,
    input  wire        regs_list_wr_word,
    input  wire [31:0] regs_list_wr_data,
    input  wire [ 4:0] regs_list_rd_index,
    output wire [41:0] gcl_list_rd_data,
    // status
    output reg         gcl_pending,
    output reg         gcl_restart,
    output reg         gcl_copy_busy,
    output reg         gcl_oper_bank,
    output reg  [ 4:0] gcl_entry,
    output reg  [63:0] gcl_oper_base,
    output reg  [29:0] gcl_oper_cycle,
    output reg  [ 5:0] gcl_oper_len,
    // gates
    output reg  [ 7:0] gcl_gate_states,
    output reg         gcl_hold,
    // counter event
    output reg         gcl_cnt_time_jump
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_tx_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEC_LSB = PTP_W / 2;
  localparam integer HALF_W = PTP_W / 2;

  // Entry fields
  localparam integer ENTRY_STATES_LSB = GCL_INTERVAL_W;
  localparam integer ENTRY_OP_LSB = GCL_INTERVAL_W + GATES_W;
  localparam integer LIST_WORD_OP_STATES = GCL_OP_W + GATES_W;

  localparam [GCL_INDEX_W-1:0] INDEX_ZERO = 0;
  localparam [GCL_INDEX_W-1:0] INDEX_ONE = 1;
  localparam integer LAST_INDEX = GCL_DEPTH - 1;
  localparam [GCL_INDEX_W-1:0] INDEX_LAST = LAST_INDEX[GCL_INDEX_W-1:0];
  localparam [GCL_LEN_W-1:0] LEN_ONE = 1;
  localparam [GCL_LEN_W-1:0] LEN_TWO = 2;
  localparam [HALF_W-1:0] ONE_SEC = 1;

  // Every candidate that is still being computed lies at least one minimum
  // interval after the event that started it, and is settled five cycles after
  // that event. Time steps up to 12 ns therefore never reach an unsettled
  // candidate, and after a larger step we fire nothing until all are settled.
  localparam [HALF_W-1:0] STEP_MAX = 32'd12;

  // Steps back or forward of up to GCL_SMALL_STEP_MAX are small, larger ones
  // are time jumps. They are told from the same two sums as the 12 ns steps,
  // each compared with a constant. A step back across a second shows as a
  // nanosecond difference of at least 10^9 - GCL_SMALL_STEP_MAX.
  localparam [HALF_W-1:0] SMALL_BACK_NS = ~GCL_SMALL_STEP_MAX + 32'd1;
  localparam [HALF_W:0] SMALL_BACK_MIN = {1'b1, SMALL_BACK_NS};
  localparam [HALF_W:0] SMALL_WRAP_BACK = {1'b0, TX_NS_PER_SEC - GCL_SMALL_STEP_MAX};

  // Time and enable, stage 1, and the step from the sample before
  reg [PTP_W-1:0] gcl_time_s1;
  reg gcl_valid_s1;
  reg gcl_enable_s1;
  reg [GATES_W-1:0] gcl_admin_states_s1;

  reg [PTP_W-1:0] gcl_time_s2;
  reg gcl_valid_s2;
  reg [HALF_W-1:0] gcl_sec_next_s2;
  reg [HALF_W-1:0] gcl_sec_prev_s2;
  reg [HALF_W-1:0] gcl_ns_left_s2;
  reg gcl_large_step_s2;
  reg gcl_time_jump_s2;
  reg gcl_enable_s2;

  wire [HALF_W-1:0] gcl_sec_s1 = gcl_time_s1[PTP_W-1:SEC_LSB];
  wire [HALF_W-1:0] gcl_ns_s1 = gcl_time_s1[HALF_W-1:0];
  wire [HALF_W:0] gcl_step_ns = {1'b0, gcl_ns_s1} - {1'b0, gcl_time_s2[HALF_W-1:0]};
  wire [HALF_W-1:0] gcl_step_wrap = gcl_ns_s1 + gcl_ns_left_s2;
  wire gcl_sec_same = gcl_sec_s1 == gcl_time_s2[PTP_W-1:SEC_LSB];
  wire gcl_sec_next = gcl_sec_s1 == gcl_sec_next_s2;
  wire gcl_sec_prev = gcl_sec_s1 == gcl_sec_prev_s2;
  wire gcl_step_same = gcl_sec_same && !gcl_step_ns[HALF_W] && gcl_step_ns[HALF_W-1:0] <= STEP_MAX;
  wire gcl_step_next = gcl_sec_next && gcl_step_wrap <= STEP_MAX;

  // Small steps
  wire gcl_small_ahead = gcl_sec_same && !gcl_step_ns[HALF_W] &&
      gcl_step_ns[HALF_W-1:0] <= GCL_SMALL_STEP_MAX;
  wire gcl_small_back = gcl_sec_same && gcl_step_ns >= SMALL_BACK_MIN;
  wire gcl_small_next = gcl_sec_next && gcl_step_wrap <= GCL_SMALL_STEP_MAX;
  wire gcl_small_prev = gcl_sec_prev && gcl_step_ns >= SMALL_WRAP_BACK && !gcl_step_ns[HALF_W];
  wire gcl_step_small = gcl_small_ahead || gcl_small_back || gcl_small_next || gcl_small_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_time_s1         <= {PTP_W{1'b0}};
      gcl_valid_s1        <= 1'b0;
      gcl_enable_s1       <= 1'b0;
      gcl_admin_states_s1 <= TX_GATE_ADMIN_STATES_RESET;
      gcl_time_s2         <= {PTP_W{1'b0}};
      gcl_valid_s2        <= 1'b0;
      gcl_sec_next_s2     <= ONE_SEC;
      gcl_sec_prev_s2     <= {HALF_W{1'b1}};
      gcl_ns_left_s2      <= TX_NS_PER_SEC;
      gcl_large_step_s2   <= 1'b1;
      gcl_time_jump_s2    <= 1'b0;
      gcl_enable_s2       <= 1'b0;
    end else begin
      gcl_time_s1         <= ptp_time;
      gcl_valid_s1        <= 1'b1;
      gcl_enable_s1       <= cfg_gate_en;
      gcl_admin_states_s1 <= cfg_admin_states;
      gcl_time_s2         <= gcl_time_s1;
      gcl_valid_s2        <= gcl_valid_s1;
      gcl_sec_next_s2     <= gcl_sec_s1 + ONE_SEC;
      gcl_sec_prev_s2     <= gcl_sec_s1 - ONE_SEC;
      gcl_ns_left_s2      <= TX_NS_PER_SEC - gcl_ns_s1;
      gcl_large_step_s2   <= !gcl_step_same && !gcl_step_next;
      gcl_time_jump_s2    <= gcl_valid_s2 && !gcl_step_small;
      gcl_enable_s2       <= gcl_enable_s1;
    end
  end

  // A jump in stage 2 fires nothing and stops the list at this edge
  wire gcl_jump_now = gcl_time_jump_s2 && gcl_enable_s2;

  // Banks
  wire gcl_admin_bank = !gcl_oper_bank;
  reg [GCL_INDEX_W-1:0] gcl_copy_index;
  reg gcl_fetch;

  wire gcl_copy_write = gcl_copy_busy && !gcl_fetch;
  wire [GCL_INDEX_W-1:0] gcl_oper_rd_index = gcl_fetch ? gcl_entry + INDEX_ONE : gcl_copy_index;
  wire [GCL_INDEX_W-1:0] gcl_admin_rd_index = regs_list_wr_en ? regs_list_wr_index :
      cfg_commit ? INDEX_ZERO : regs_list_rd_index;

  wire [GCL_ENTRY_W-1:0] bank0_rd_data;
  wire [GCL_ENTRY_W-1:0] bank1_rd_data;
  wire [GCL_ENTRY_W-1:0] gcl_oper_rd_data = gcl_oper_bank ? bank1_rd_data : bank0_rd_data;
  wire [GCL_ENTRY_W-1:0] gcl_admin_rd_data = gcl_oper_bank ? bank0_rd_data : bank1_rd_data;

  // A list write keeps the other word of the entry, read in the write cycle.
  // The merged entry is stored at the next edge, so a read of it in between
  // takes the merged entry instead.
  wire [GCL_ENTRY_W-1:0] gcl_list_merged = regs_list_wr_word ?
      {gcl_admin_rd_data[GCL_ENTRY_W-1:ENTRY_STATES_LSB], regs_list_wr_data} :
      {regs_list_wr_data[LIST_WORD_OP_STATES-1:0], gcl_admin_rd_data[GCL_INTERVAL_W-1:0]};

  reg gcl_list_write;
  reg [GCL_INDEX_W-1:0] gcl_list_index;
  reg [GCL_ENTRY_W-1:0] gcl_list_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_list_write <= 1'b0;
    end else begin
      gcl_list_write <= regs_list_wr_en;
    end
  end

  always @(posedge clk) begin
    if (regs_list_wr_en) begin
      gcl_list_index <= regs_list_wr_index;
      gcl_list_entry <= gcl_list_merged;
    end
  end

  wire gcl_admin_wr_en = gcl_list_write || gcl_copy_write;
  wire [GCL_INDEX_W-1:0] gcl_admin_wr_index = gcl_copy_write ? gcl_copy_index : gcl_list_index;
  wire [GCL_ENTRY_W-1:0] gcl_admin_wr_data = gcl_copy_write ? gcl_oper_rd_data : gcl_list_entry;
  wire gcl_bank0_wr_en = gcl_admin_wr_en && !gcl_admin_bank;
  wire gcl_bank1_wr_en = gcl_admin_wr_en && gcl_admin_bank;
  wire [GCL_INDEX_W-1:0] gcl_bank0_rd_index = gcl_oper_bank ? gcl_admin_rd_index : gcl_oper_rd_index;
  wire [GCL_INDEX_W-1:0] gcl_bank1_rd_index = gcl_oper_bank ? gcl_oper_rd_index : gcl_admin_rd_index;

  assign gcl_list_rd_data = gcl_list_write && regs_list_rd_index == gcl_list_index ?
      gcl_list_entry : gcl_admin_rd_data;

  mms_ram_1r1w #(
      .WIDTH (GCL_ENTRY_W),
      .DEPTH (GCL_DEPTH),
      .ADDR_W(GCL_INDEX_W)
  ) u_bank0 (
      .clk    (clk),
      .wr_en  (gcl_bank0_wr_en),
      .wr_addr(gcl_admin_wr_index),
      .wr_data(gcl_admin_wr_data),
      .rd_addr(gcl_bank0_rd_index),
      .rd_data(bank0_rd_data)
  );

  mms_ram_1r1w #(
      .WIDTH (GCL_ENTRY_W),
      .DEPTH (GCL_DEPTH),
      .ADDR_W(GCL_INDEX_W)
  ) u_bank1 (
      .clk    (clk),
      .wr_en  (gcl_bank1_wr_en),
      .wr_addr(gcl_admin_wr_index),
      .wr_data(gcl_admin_wr_data),
      .rd_addr(gcl_bank1_rd_index),
      .rd_data(bank1_rd_data)
  );

  // Engine state
  reg gcl_running;
  reg [GCL_ENTRY_W-1:0] gcl_oper_entry0;
  reg [GCL_ENTRY_W-1:0] gcl_next_entry;
  reg gcl_next_valid;
  reg gcl_fast;

  reg [PTP_W-1:0] gcl_entry_end;
  reg gcl_entry_end_valid;
  reg gcl_entry_written;
  reg gcl_entry_go;

  reg [PTP_W-1:0] gcl_cycle_start;
  reg [PTP_W-1:0] gcl_cycle_entry0_end;
  reg gcl_cycle_ready;
  reg gcl_cycle_go;
  reg gcl_cycle_second;
  reg gcl_cycle_written;

  reg [NS_W-1:0] gcl_pend_cycle;
  reg [GCL_LEN_W-1:0] gcl_pend_len;
  reg [GCL_ENTRY_W-1:0] gcl_pend_entry0;
  reg [PTP_W-1:0] gcl_switch_time;
  reg [PTP_W-1:0] gcl_switch_entry0_end;
  reg gcl_switch_ready;
  reg gcl_switch_written;
  wire gcl_margin_known;
  wire [PTP_W-1:0] gcl_margin;
  reg gcl_margin_settled;

  // Time order with the seconds compared modulo 2^32, so that it holds
  // across the wrap of the seconds
  function time_before;
    input [PTP_W-1:0] early;
    input [PTP_W-1:0] late;
    reg [HALF_W-1:0] sec_diff;
    begin
      sec_diff = early[PTP_W-1:SEC_LSB] - late[PTP_W-1:SEC_LSB];
      if (early[PTP_W-1:SEC_LSB] == late[PTP_W-1:SEC_LSB]) begin
        time_before = early[HALF_W-1:0] < late[HALF_W-1:0];
      end else begin
        time_before = sec_diff[HALF_W-1];
      end
    end
  endfunction

  // Candidate order and time reached, registered. The time compares take the
  // sample that moves to stage 2 at the same edge. A compare is used only
  // while none of its candidates was written at that edge, that is, while
  // they are settled.
  reg gcl_entry_before_cycle;
  reg gcl_entry_before_switch;
  reg gcl_cycle_before_switch;
  reg gcl_entry_reached;
  reg gcl_cycle_reached;
  reg gcl_switch_reached;
  reg gcl_entry_before_margin;
  reg gcl_cycle_before_margin;

  always @(posedge clk) begin
    gcl_entry_before_margin <= time_before(gcl_entry_end, gcl_margin);
    gcl_cycle_before_margin <= time_before(gcl_cycle_start, gcl_margin);
    gcl_entry_before_cycle  <= time_before(gcl_entry_end, gcl_cycle_start);
    gcl_entry_before_switch <= time_before(gcl_entry_end, gcl_switch_time);
    gcl_cycle_before_switch <= time_before(gcl_cycle_start, gcl_switch_time);
    gcl_entry_reached       <= !time_before(gcl_time_s1, gcl_entry_end);
    gcl_cycle_reached       <= !time_before(gcl_time_s1, gcl_cycle_start);
    gcl_switch_reached      <= !time_before(gcl_time_s1, gcl_switch_time);
  end

  // Candidates, stage 2. A candidate is dropped when it is not earlier than
  // one that ends its list cycle or its list, so the earliest one due is the
  // first of entry end, cycle start and switch that is due.
  wire [GCL_LEN_W-1:0] gcl_index_len = {1'b0, gcl_entry};
  wire gcl_entry_has_next = gcl_index_len + LEN_ONE < gcl_oper_len;
  wire gcl_entry_settled = gcl_entry_end_valid && !gcl_entry_written;
  wire gcl_cycle_settled = (gcl_cycle_ready || gcl_cycle_second) && !gcl_cycle_written;
  wire gcl_switch_settled = gcl_switch_ready && !gcl_switch_written;

  wire gcl_cycle_live = (gcl_running || gcl_restart) && gcl_cycle_settled &&
      (!gcl_switch_settled || gcl_cycle_before_switch);
  wire gcl_entry_live = gcl_running && gcl_entry_settled &&
      (!gcl_cycle_settled || gcl_entry_before_cycle) &&
      (!gcl_switch_settled || gcl_entry_before_switch);

  wire gcl_switch_due = gcl_switch_settled && gcl_switch_reached;
  wire gcl_cycle_due = gcl_cycle_live && gcl_cycle_reached;
  wire gcl_entry_due = gcl_entry_live && gcl_entry_reached;
  wire gcl_any_due = gcl_switch_due || gcl_cycle_due || gcl_entry_due;

  // While the switch time of a commit is computed, an event before the margin
  // point of that commit is known to come first. A list waiting for its
  // restart has only the cycle start.
  wire gcl_list_settled = gcl_running ?
      (gcl_cycle_settled && (!gcl_entry_has_next || gcl_entry_settled)) :
      (!gcl_restart || gcl_cycle_settled);
  wire gcl_all_settled = (!gcl_pending || gcl_switch_settled) && gcl_list_settled;
  wire gcl_before_margin = gcl_margin_settled && gcl_margin_known &&
      (gcl_entry_due ? gcl_entry_before_margin : gcl_cycle_before_margin);
  wire gcl_order_known = (!gcl_pending || gcl_switch_settled || gcl_before_margin) &&
      gcl_list_settled;
  wire gcl_fast_now = gcl_fast || gcl_large_step_s2;
  wire gcl_ordered = gcl_enable_s2 && !gcl_time_jump_s2 && (!gcl_fast_now || gcl_order_known);

  wire gcl_fire_entry = gcl_ordered && gcl_entry_due && gcl_next_valid;
  wire gcl_fire_cycle = gcl_ordered && !gcl_entry_due && gcl_cycle_due && gcl_cycle_ready;
  wire gcl_fire_switch = gcl_ordered && !gcl_entry_due && !gcl_cycle_due && gcl_switch_due;
  wire gcl_fire_any = gcl_fire_switch || gcl_fire_cycle || gcl_fire_entry;
  wire gcl_restart_cycle = gcl_fire_switch || gcl_fire_cycle;
  wire gcl_fire_restart = gcl_fire_cycle && gcl_restart;
  wire gcl_list_start = gcl_fire_switch || gcl_fire_restart;

  // A large step stays in force until the engine has caught up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_fast <= 1'b0;
    end else begin
      gcl_fast <= gcl_fast_now && !(gcl_all_settled && !gcl_any_due);
    end
  end

  // Entry end adder
  wire gcl_entry_add_done;
  wire gcl_entry_kill = gcl_fire_any || !gcl_enable_s2 || gcl_jump_now;
  wire [PTP_W-1:0] gcl_entry_add_sum;

  mms_gcl_time_add u_entry_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_start(gcl_entry_go),
      .add_kill (gcl_entry_kill),
      .add_time (gcl_entry_end),
      .add_delta(gcl_next_entry[GCL_INTERVAL_W-1:0]),
      .add_done (gcl_entry_add_done),
      .add_sum  (gcl_entry_add_sum)
  );

  // Cycle start adder, the next start first and then its entry 0 end
  wire gcl_cycle_add_done;
  wire [PTP_W-1:0] gcl_cycle_add_sum;
  wire [GCL_INTERVAL_W-1:0] gcl_cycle_delta = gcl_cycle_second ?
      gcl_oper_entry0[GCL_INTERVAL_W-1:0] : {{(GCL_INTERVAL_W - NS_W) {1'b0}}, gcl_oper_cycle};
  wire gcl_cycle_kill = gcl_restart_cycle || !gcl_enable_s2 || gcl_jump_now;

  mms_gcl_time_add u_cycle_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .add_start(gcl_cycle_go),
      .add_kill (gcl_cycle_kill),
      .add_time (gcl_cycle_start),
      .add_delta(gcl_cycle_delta),
      .add_done (gcl_cycle_add_done),
      .add_sum  (gcl_cycle_add_sum)
  );

  // Requests. A jump restarts an operating or restarting list, and its
  // restart time is computed first. A pending commit is computed again after
  // it, from the jump's sample, unless the commit took its own sample after
  // the jump (a commit in this cycle or the one before). A commit that finds
  // the unit busy with a restart waits for it.
  reg gcl_commit_q;
  reg gcl_commit_wait;
  reg gcl_calc_restart;
  reg [PTP_W-1:0] gcl_again_now;
  wire gcl_start_busy;

  wire gcl_jump_taken = gcl_jump_now && cfg_gate_en;
  wire gcl_jump_restart = gcl_jump_taken && (gcl_running || gcl_restart);
  wire gcl_jump_again = gcl_jump_taken && gcl_pending && !gcl_commit_q;
  wire gcl_commit_defer = cfg_commit && (gcl_jump_restart || gcl_start_busy);
  wire gcl_commit_start = cfg_commit && !gcl_commit_defer;
  wire gcl_again_start = !gcl_jump_restart &&
      (gcl_jump_again || (gcl_commit_wait && !gcl_start_busy));
  wire gcl_start_req = gcl_jump_restart || gcl_commit_start || gcl_again_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_commit_q     <= 1'b0;
      gcl_commit_wait  <= 1'b0;
      gcl_calc_restart <= 1'b0;
    end else begin
      gcl_commit_q <= cfg_commit;
      if (!cfg_gate_en) begin
        gcl_commit_wait <= 1'b0;
      end else if ((gcl_jump_restart && gcl_pending) || gcl_commit_defer) begin
        gcl_commit_wait <= 1'b1;
      end else if (gcl_again_start) begin
        gcl_commit_wait <= 1'b0;
      end
      if (gcl_start_req) begin
        gcl_calc_restart <= gcl_jump_restart;
      end
    end
  end

  always @(posedge clk) begin
    if (cfg_commit) begin
      gcl_again_now <= ptp_time;
    end else if (gcl_jump_again) begin
      gcl_again_now <= gcl_time_s2;
    end
  end

  // Restart time, or switch time of a commit
  wire gcl_start_abort = !cfg_gate_en;
  wire gcl_start_done;
  wire [PTP_W-1:0] gcl_start_time;
  wire [PTP_W-1:0] gcl_start_entry0_end;

  reg [PTP_W-1:0] gcl_req_now;
  reg [PTP_W-1:0] gcl_req_base;
  reg [NS_W-1:0] gcl_req_cycle;
  reg [GCL_INTERVAL_W-1:0] gcl_req_interval;

  always @(*) begin
    if (gcl_jump_restart) begin
      gcl_req_now      = gcl_time_s2;
      gcl_req_base     = gcl_oper_base;
      gcl_req_cycle    = gcl_oper_cycle;
      gcl_req_interval = gcl_oper_entry0[GCL_INTERVAL_W-1:0];
    end else if (gcl_again_start) begin
      gcl_req_now      = gcl_jump_again ? gcl_time_s2 : gcl_again_now;
      gcl_req_base     = cfg_admin_base;
      gcl_req_cycle    = gcl_pend_cycle;
      gcl_req_interval = gcl_pend_entry0[GCL_INTERVAL_W-1:0];
    end else begin
      gcl_req_now      = ptp_time;
      gcl_req_base     = cfg_admin_base;
      gcl_req_cycle    = cfg_admin_cycle;
      gcl_req_interval = gcl_admin_rd_data[GCL_INTERVAL_W-1:0];
    end
  end

  mms_gcl_start_time u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_req         (gcl_start_req),
      .start_any         (gcl_jump_restart),
      .start_abort       (gcl_start_abort),
      .start_now         (gcl_req_now),
      .start_base        (gcl_req_base),
      .start_cycle       (gcl_req_cycle),
      .start_interval    (gcl_req_interval),
      .start_busy        (gcl_start_busy),
      .start_margin_known(gcl_margin_known),
      .start_margin      (gcl_margin),
      .start_done        (gcl_start_done),
      .start_time        (gcl_start_time),
      .start_entry0_end  (gcl_start_entry0_end)
  );

  // Results. A restart time becomes the next cycle start of the stopped list,
  // a switch time the switch candidate. A result that arrives with a new jump
  // is dropped, since the jump asks for it again.
  wire gcl_restart_write = gcl_start_done && gcl_calc_restart && gcl_restart &&
      cfg_gate_en && !gcl_jump_now;
  wire gcl_switch_write = gcl_start_done && !gcl_calc_restart && gcl_pending && !gcl_jump_taken;

  // RESTART shows a list stopped by a jump, until its restart or a switch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_pending        <= 1'b0;
      gcl_restart        <= 1'b0;
      gcl_switch_ready   <= 1'b0;
      gcl_switch_written <= 1'b0;
      gcl_margin_settled <= 1'b0;
    end else begin
      gcl_switch_written <= gcl_switch_write;
      gcl_margin_settled <= gcl_margin_known;
      if (!cfg_gate_en || gcl_fire_switch || gcl_fire_cycle) begin
        gcl_restart <= 1'b0;
      end else if (gcl_jump_restart) begin
        gcl_restart <= 1'b1;
      end

      if (!cfg_gate_en || gcl_fire_switch) begin
        gcl_pending      <= 1'b0;
        gcl_switch_ready <= 1'b0;
      end else begin
        if (cfg_commit) begin
          gcl_pending <= 1'b1;
        end
        if (cfg_commit || gcl_jump_taken) begin
          gcl_switch_ready <= 1'b0;
        end else if (gcl_switch_write) begin
          gcl_switch_ready <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cfg_commit) begin
      gcl_pend_cycle  <= cfg_admin_cycle;
      gcl_pend_len    <= cfg_admin_len;
      gcl_pend_entry0 <= gcl_admin_rd_data;
    end
    if (gcl_switch_write) begin
      gcl_switch_time       <= gcl_start_time;
      gcl_switch_entry0_end <= gcl_start_entry0_end;
    end
  end

  // Operating list
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_running     <= 1'b0;
      gcl_oper_bank   <= 1'b0;
      gcl_oper_base   <= {PTP_W{1'b0}};
      gcl_oper_cycle  <= {NS_W{1'b0}};
      gcl_oper_len    <= {GCL_LEN_W{1'b0}};
      gcl_oper_entry0 <= {GCL_ENTRY_W{1'b0}};
    end else begin
      if (!gcl_enable_s2 || gcl_time_jump_s2) begin
        gcl_running <= 1'b0;
      end else if (gcl_fire_switch || gcl_fire_restart) begin
        gcl_running <= 1'b1;
      end

      // A restart keeps the bank and configuration and moves only the base
      if (gcl_fire_switch) begin
        gcl_oper_bank   <= !gcl_oper_bank;
        gcl_oper_base   <= gcl_switch_time;
        gcl_oper_cycle  <= gcl_pend_cycle;
        gcl_oper_len    <= gcl_pend_len;
        gcl_oper_entry0 <= gcl_pend_entry0;
      end else if (gcl_fire_restart) begin
        gcl_oper_base <= gcl_cycle_start;
      end
    end
  end

  // Copy of the operating bank into the admin bank, after a switch only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_copy_busy  <= 1'b0;
      gcl_copy_index <= INDEX_ZERO;
    end else if (gcl_fire_switch) begin
      gcl_copy_busy  <= 1'b1;
      gcl_copy_index <= INDEX_ZERO;
    end else if (gcl_copy_write) begin
      gcl_copy_index <= gcl_copy_index + INDEX_ONE;
      if (gcl_copy_index == INDEX_LAST) begin
        gcl_copy_busy <= 1'b0;
      end
    end
  end

  // Entry sequence
  wire gcl_entry_after_last = gcl_index_len + LEN_TWO >= gcl_oper_len;
  wire gcl_entry_write = gcl_fire_switch || gcl_fire_cycle ||
      (gcl_entry_add_done && !gcl_fire_entry);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_entry           <= INDEX_ZERO;
      gcl_fetch           <= 1'b0;
      gcl_next_valid      <= 1'b0;
      gcl_entry_end_valid <= 1'b0;
      gcl_entry_written   <= 1'b0;
      gcl_entry_go        <= 1'b0;
    end else begin
      gcl_fetch         <= 1'b0;
      gcl_entry_go      <= 1'b0;
      gcl_entry_written <= gcl_entry_write;
      if (!gcl_enable_s2 || gcl_jump_now) begin
        gcl_next_valid      <= 1'b0;
        gcl_entry_end_valid <= 1'b0;
      end else if (gcl_fire_switch) begin
        gcl_entry           <= INDEX_ZERO;
        gcl_fetch           <= 1'b1;
        gcl_next_valid      <= 1'b0;
        gcl_entry_end_valid <= gcl_pend_len >= LEN_TWO;
      end else if (gcl_fire_cycle) begin
        gcl_entry           <= INDEX_ZERO;
        gcl_fetch           <= 1'b1;
        gcl_next_valid      <= 1'b0;
        gcl_entry_end_valid <= gcl_oper_len >= LEN_TWO;
      end else if (gcl_fire_entry) begin
        gcl_entry           <= gcl_entry + INDEX_ONE;
        gcl_fetch           <= 1'b1;
        gcl_next_valid      <= 1'b0;
        gcl_entry_end_valid <= 1'b0;
        gcl_entry_go        <= !gcl_entry_after_last;
      end else begin
        if (gcl_fetch) begin
          gcl_next_valid <= 1'b1;
        end
        if (gcl_entry_add_done) begin
          gcl_entry_end_valid <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (gcl_fire_switch) begin
      gcl_entry_end <= gcl_switch_entry0_end;
    end else if (gcl_fire_cycle) begin
      gcl_entry_end <= gcl_cycle_entry0_end;
    end else if (gcl_entry_add_done && !gcl_fire_entry) begin
      gcl_entry_end <= gcl_entry_add_sum;
    end
    if (gcl_fetch) begin
      gcl_next_entry <= gcl_oper_rd_data;
    end
  end

  // Cycle starts
  wire gcl_cycle_write = gcl_fire_switch || gcl_restart_write ||
      (!gcl_fire_cycle && gcl_cycle_add_done && !gcl_cycle_second);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_cycle_ready   <= 1'b0;
      gcl_cycle_go      <= 1'b0;
      gcl_cycle_second  <= 1'b0;
      gcl_cycle_written <= 1'b0;
    end else begin
      gcl_cycle_go      <= 1'b0;
      gcl_cycle_written <= gcl_cycle_write;
      if (!gcl_enable_s2 || gcl_jump_now) begin
        gcl_cycle_ready  <= 1'b0;
        gcl_cycle_second <= 1'b0;
      end else if (gcl_restart_cycle) begin
        gcl_cycle_ready  <= 1'b0;
        gcl_cycle_go     <= 1'b1;
        gcl_cycle_second <= 1'b0;
      end else if (gcl_restart_write) begin
        gcl_cycle_ready  <= 1'b1;
        gcl_cycle_second <= 1'b0;
      end else if (gcl_cycle_add_done) begin
        gcl_cycle_go     <= !gcl_cycle_second;
        gcl_cycle_second <= !gcl_cycle_second;
        gcl_cycle_ready  <= gcl_cycle_second;
      end
    end
  end

  always @(posedge clk) begin
    if (gcl_fire_switch) begin
      gcl_cycle_start <= gcl_switch_time;
    end else if (gcl_restart_write) begin
      gcl_cycle_start      <= gcl_start_time;
      gcl_cycle_entry0_end <= gcl_start_entry0_end;
    end else if (!gcl_fire_cycle && gcl_cycle_add_done) begin
      if (gcl_cycle_second) begin
        gcl_cycle_entry0_end <= gcl_cycle_add_sum;
      end else begin
        gcl_cycle_start <= gcl_cycle_add_sum;
      end
    end
  end

  // Gates and hold of the event
  reg [GCL_ENTRY_W-1:ENTRY_STATES_LSB] gcl_event_entry;

  always @(*) begin
    if (gcl_fire_switch) begin
      gcl_event_entry = gcl_pend_entry0[GCL_ENTRY_W-1:ENTRY_STATES_LSB];
    end else if (gcl_fire_cycle) begin
      gcl_event_entry = gcl_oper_entry0[GCL_ENTRY_W-1:ENTRY_STATES_LSB];
    end else begin
      gcl_event_entry = gcl_next_entry[GCL_ENTRY_W-1:ENTRY_STATES_LSB];
    end
  end

  wire [GCL_OP_W-1:0] gcl_event_op = gcl_event_entry[GCL_ENTRY_W-1:ENTRY_OP_LSB];

  // A gate enable write reaches the outputs one cycle ahead of the engine, as
  // the write itself takes the cycle of an event's time sample.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_gate_states <= TX_GATE_ADMIN_STATES_RESET;
      gcl_hold        <= 1'b0;
    end else if (!gcl_enable_s1 || gcl_jump_now || (!gcl_running && !gcl_restart_cycle)) begin
      gcl_gate_states <= gcl_admin_states_s1;
      gcl_hold        <= 1'b0;
    end else if (gcl_fire_any) begin
      gcl_gate_states <= gcl_event_entry[ENTRY_OP_LSB-1:ENTRY_STATES_LSB];
      // A switch or restart starts from hold low, so only a Set-And-Hold-MAC
      // entry 0 raises it again.
      if (gcl_event_op == GCL_OP_SET_AND_HOLD) begin
        gcl_hold <= 1'b1;
      end else if (gcl_event_op == GCL_OP_SET_AND_RELEASE || gcl_list_start) begin
        gcl_hold <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcl_cnt_time_jump <= 1'b0;
    end else begin
      gcl_cnt_time_jump <= gcl_jump_now;
    end
  end

endmodule
