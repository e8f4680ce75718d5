// Cover points of the transmit block, bound into every mms_tx
module mms_txtb_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        step,
    input logic [31:0] xgmii_txd,
    input logic [ 3:0] xgmii_txc,
    input logic        link_up,
    input logic        cfg_tx_en,
    input logic [ 1:0] cfg_add_frag,
    input logic        gcl_hold,
    input logic        vfy_verify_req,
    input logic        vfy_respond_req,
    input logic [ 2:0] vfy_status,
    input logic [ 2:0] merge_state,
    input logic [ 2:0] merge_fmt,
    input logic [ 1:0] merge_gap_left,
    input logic [ 1:0] merge_deficit,
    input logic        merge_preempted,
    input logic        merge_in_pad,
    input logic [13:0] merge_rest,
    input logic        merge_abandon,
    input logic        merge_exp_ready,
    input logic        merge_pre_ready,
    input logic        pre_valid,
    input logic [ 2:0] merge_kind_next,
    input logic        merge_last_next,
    input logic [ 1:0] merge_end_next,
    input logic [ 1:0] merge_cnt_underrun,
    input logic [ 1:0] merge_cnt_abort,
    input logic        exp_wr_store,
    input logic        exp_wr_err,
    input logic        exp_wr_last,
    input logic        exp_wr_late,
    input logic        pre_wr_store,
    input logic        pre_wr_err,
    input logic        pre_wr_last,
    input logic        pre_wr_late,
    input logic        gcl_running,
    input logic        gcl_fire_entry,
    input logic        gcl_fire_cycle,
    input logic        gcl_fire_switch,
    input logic        gcl_entry_has_next,
    input logic [ 1:0] gcl_event_op,
    input logic [ 3:0] start_state,
    input logic        start_abort,
    input logic        start_later
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_xgmii_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Copies of the unit encodings, kept apart from the RTL
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_HDR1 = 3'd1;
  localparam logic [2:0] ST_DATA = 3'd2;
  localparam logic [2:0] ST_VR = 3'd3;
  localparam logic [2:0] ST_END = 3'd4;
  localparam logic [2:0] ST_TERM = 3'd5;
  localparam logic [2:0] FMT_EXP = 3'd0;
  localparam logic [2:0] FMT_WHOLE = 3'd1;
  localparam logic [2:0] FMT_START = 3'd2;
  localparam logic [2:0] FMT_CONT = 3'd3;
  localparam logic [2:0] FMT_VERIFY = 3'd4;
  localparam logic [2:0] FMT_RESPOND = 3'd5;
  localparam logic [3:0] START_BORROW = 4'd3;

  localparam int MIN_FRAG_OCTETS = 60;
  localparam int ADD_FRAG_OCTETS = 64;
  localparam int TAIL_OCTETS = 64;

  // mPackets, breaks and the gap
  logic [2:0] sample_fmt;
  logic [1:0] sample_lane;
  logic [1:0] sample_deficit;
  logic [1:0] fragment_add;
  int fragment_words;
  bit break_minimum;
  bit break_last;

  covergroup cg_tx_mpacket;
    cp_kind: coverpoint sample_fmt {
      bins express = {FMT_EXP};
      bins preemptable_whole = {FMT_WHOLE};
      bins smd_s = {FMT_START};
      bins smd_c = {FMT_CONT};
      bins verify = {FMT_VERIFY};
      bins respond = {FMT_RESPOND};
    }
  endgroup

  covergroup cg_tx_break;
    cp_size: coverpoint break_minimum {bins minimum = {1'b1}; bins longer = {1'b0};}
    cp_tail: coverpoint break_last {bins last_before_tail = {1'b1}; bins earlier = {1'b0};}
    cp_add: coverpoint fragment_add;
    x_size_tail: cross cp_size, cp_tail;
    x_add_size: cross cp_add, cp_size;
  endgroup

  covergroup cg_tx_terminate;
    cp_lane: coverpoint sample_lane;
  endgroup

  covergroup cg_tx_deficit;
    cp_deficit: coverpoint sample_deficit;
  endgroup

  // Requests that meet at one boundary
  bit ready_exp, ready_respond, ready_verify, ready_cont, ready_new;

  covergroup cg_tx_priority;
    express_respond: coverpoint ready_exp && ready_respond {bins met = {1'b1};}
    express_verify: coverpoint ready_exp && ready_verify {bins met = {1'b1};}
    express_continuation: coverpoint ready_exp && ready_cont {bins met = {1'b1};}
    express_new: coverpoint ready_exp && ready_new {bins met = {1'b1};}
    respond_verify: coverpoint ready_respond && ready_verify {bins met = {1'b1};}
  endgroup

  // Hold and release against the merge state
  logic hold_q;
  logic sample_hold;
  logic [2:0] sample_state;

  covergroup cg_tx_hold;
    cp_edge: coverpoint sample_hold {bins hold = {1'b1}; bins released = {1'b0};}
    cp_state: coverpoint sample_state {
      bins idle = {ST_IDLE};
      bins header = {ST_HDR1};
      bins data = {ST_DATA};
      bins verify_respond = {ST_VR};
      bins trailer = {ST_END};
      bins terminate = {ST_TERM};
    }
    x_edge_state: cross cp_edge, cp_state;
  endgroup

  // Verify status, as from and to
  logic [2:0] status_q;
  logic [5:0] status_change;

  covergroup cg_tx_verify;
    cp_change: coverpoint status_change {
      bins disabled_initial = {{VSTAT_DISABLED, VSTAT_INITIAL}};
      bins initial_verifying = {{VSTAT_INITIAL, VSTAT_VERIFYING}};
      bins verifying_succeeded = {{VSTAT_VERIFYING, VSTAT_SUCCEEDED}};
      bins verifying_failed = {{VSTAT_VERIFYING, VSTAT_FAILED}};
      bins verifying_initial = {{VSTAT_VERIFYING, VSTAT_INITIAL}};
      bins succeeded_initial = {{VSTAT_SUCCEEDED, VSTAT_INITIAL}};
      bins failed_initial = {{VSTAT_FAILED, VSTAT_INITIAL}};
      bins initial_disabled = {{VSTAT_INITIAL, VSTAT_DISABLED}};
      bins verifying_disabled = {{VSTAT_VERIFYING, VSTAT_DISABLED}};
      bins succeeded_disabled = {{VSTAT_SUCCEEDED, VSTAT_DISABLED}};
      bins failed_disabled = {{VSTAT_FAILED, VSTAT_DISABLED}};
    }
  endgroup

  // Client errors per class
  bit sample_class;
  logic [1:0] sample_error;

  localparam logic [1:0] ERROR_UNDERRUN = 2'd0;
  localparam logic [1:0] ERROR_EARLY = 2'd1;
  localparam logic [1:0] ERROR_LATE = 2'd2;
  localparam logic [1:0] ERROR_ABORT = 2'd3;

  covergroup cg_tx_client;
    cp_class: coverpoint sample_class {bins express = {1'b0}; bins preemptable = {1'b1};}
    cp_error: coverpoint sample_error {
      bins underrun = {ERROR_UNDERRUN};
      bins length_early = {ERROR_EARLY};
      bins length_late = {ERROR_LATE};
      bins abort = {ERROR_ABORT};
    }
    x_class_error: cross cp_class, cp_error;
  endgroup

  // Gate events
  logic [1:0] sample_op;
  logic [1:0] sample_source;
  bit sample_cut, sample_running, sample_later;

  localparam logic [1:0] SOURCE_ENTRY = 2'd0;
  localparam logic [1:0] SOURCE_CYCLE = 2'd1;
  localparam logic [1:0] SOURCE_SWITCH = 2'd2;

  covergroup cg_tx_gate;
    cp_op: coverpoint sample_op {
      bins set_gate_states = {GCL_OP_SET_GATES};
      bins set_and_hold = {GCL_OP_SET_AND_HOLD};
      bins set_and_release = {GCL_OP_SET_AND_RELEASE};
    }
    cp_source: coverpoint sample_source {
      bins entry = {SOURCE_ENTRY}; bins cycle = {SOURCE_CYCLE}; bins list_switch = {SOURCE_SWITCH};
    }
    x_op_source: cross cp_op, cp_source;
    cut_entry: coverpoint sample_cut iff (sample_source == SOURCE_CYCLE) {bins cut = {1'b1};}
    switch_running: coverpoint sample_running iff (sample_source == SOURCE_SWITCH) {
      bins first_list = {1'b0}; bins running_list = {1'b1};
    }
  endgroup

  covergroup cg_tx_base;
    cp_base: coverpoint sample_later {bins past = {1'b0}; bins ahead = {1'b1};}
  endgroup

  cg_tx_mpacket cov_mpacket = new();
  cg_tx_break cov_break = new();
  cg_tx_terminate cov_terminate = new();
  cg_tx_deficit cov_deficit = new();
  cg_tx_priority cov_priority = new();
  cg_tx_hold cov_hold = new();
  cg_tx_verify cov_verify = new();
  cg_tx_client cov_client = new();
  cg_tx_gate cov_gate = new();
  cg_tx_base cov_base = new();

  // The sampled values are set with blocking assignments just before each sample()
  /* verilator lint_off BLKSEQ */

  // Line commands at the step
  always @(posedge clk) begin
    if (rst_n && step) begin
      if (merge_state == ST_HDR1 && !merge_abandon) begin
        sample_fmt = merge_fmt;
        cov_mpacket.sample();
      end

      if (merge_state == ST_IDLE && merge_gap_left == 2'd0 && cfg_tx_en) begin
        ready_exp     = merge_exp_ready;
        ready_respond = vfy_respond_req && !gcl_hold;
        ready_verify  = vfy_verify_req && !gcl_hold;
        ready_cont    = merge_preempted && pre_valid && !gcl_hold && link_up;
        ready_new     = merge_pre_ready && !gcl_hold && !merge_preempted;
        cov_priority.sample();
      end

      if (merge_state == ST_IDLE && merge_kind_next == CMD_HDR0) begin
        fragment_words = 0;
        fragment_add   = cfg_add_frag;
        sample_deficit = merge_deficit;
        cov_deficit.sample();
      end else if (merge_state == ST_DATA && !merge_in_pad && merge_kind_next == CMD_DATA) begin
        if (merge_last_next && merge_end_next == END_MCRC) begin
          break_minimum = (fragment_words + 1) * 4 == MIN_FRAG_OCTETS + ADD_FRAG_OCTETS * fragment_add;
          break_last = int'(merge_rest) < TAIL_OCTETS + 4;
          cov_break.sample();
        end
        fragment_words++;
      end

      for (int lane = 0; lane < 4; lane++) begin
        if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == XGMII_TERM) begin
          sample_lane = 2'(lane);
          cov_terminate.sample();
        end
      end
    end
  end

  // Hold edges and verify status changes, in any cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q   <= 1'b0;
      status_q <= VSTAT_INITIAL;
    end else begin
      hold_q   <= gcl_hold;
      status_q <= vfy_status;
      if (gcl_hold != hold_q) begin
        sample_hold  = gcl_hold;
        sample_state = merge_state;
        cov_hold.sample();
      end
      if (vfy_status != status_q) begin
        status_change = {status_q, vfy_status};
        cov_verify.sample();
      end
    end
  end

  // Client errors, underruns and aborts from the merge's counter pulses, length
  // errors where the buffer writes them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < 2; index++) begin
        sample_class = index[0];
        if (merge_cnt_underrun[index]) begin
          sample_error = ERROR_UNDERRUN;
          cov_client.sample();
        end
        if (merge_cnt_abort[index]) begin
          sample_error = ERROR_ABORT;
          cov_client.sample();
        end
      end
      if (exp_wr_store && exp_wr_err && (exp_wr_last || exp_wr_late)) begin
        sample_class = 1'b0;
        sample_error = exp_wr_last ? ERROR_EARLY : ERROR_LATE;
        cov_client.sample();
      end
      if (pre_wr_store && pre_wr_err && (pre_wr_last || pre_wr_late)) begin
        sample_class = 1'b1;
        sample_error = pre_wr_last ? ERROR_EARLY : ERROR_LATE;
        cov_client.sample();
      end
    end
  end

  // Gate events and commits
  always @(posedge clk) begin
    if (rst_n) begin
      if (gcl_fire_entry || gcl_fire_cycle || gcl_fire_switch) begin
        sample_op = gcl_event_op;
        sample_source = gcl_fire_switch ? SOURCE_SWITCH : gcl_fire_cycle ? SOURCE_CYCLE : SOURCE_ENTRY;
        sample_cut = gcl_fire_cycle && gcl_entry_has_next;
        sample_running = gcl_running;
        cov_gate.sample();
      end
      if (start_state == START_BORROW && !start_abort) begin
        sample_later = start_later;
        cov_base.sample();
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind mms_tx mms_txtb_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n_sync),
    .step              (xgmii_tx_dv),
    .xgmii_txd         (xgmii_txd),
    .xgmii_txc         (xgmii_txc),
    .link_up           (link_up),
    .cfg_tx_en         (regs_tx_en),
    .cfg_add_frag      (regs_add_frag),
    .gcl_hold          (gcl_hold),
    .vfy_verify_req    (vfy_verify_req),
    .vfy_respond_req   (vfy_respond_req),
    .vfy_status        (u_verify.vfy_status_q),
    .merge_state       (u_merge.merge_state),
    .merge_fmt         (u_merge.merge_fmt),
    .merge_gap_left    (u_merge.merge_gap_left),
    .merge_deficit     (u_merge.merge_deficit),
    .merge_preempted   (u_merge.merge_preempted),
    .merge_in_pad      (u_merge.merge_in_pad),
    .merge_rest        (u_merge.merge_rest),
    .merge_abandon     (u_merge.abandon_fragment),
    .merge_exp_ready   (u_merge.exp_ready),
    .merge_pre_ready   (u_merge.pre_ready),
    .pre_valid         (txq_pre_valid),
    .merge_kind_next   (u_merge.kind_next),
    .merge_last_next   (u_merge.last_next),
    .merge_end_next    (u_merge.end_next),
    .merge_cnt_underrun(merge_cnt_underrun),
    .merge_cnt_abort   (merge_cnt_abort),
    .exp_wr_store      (u_txq_exp.wr_store),
    .exp_wr_err        (u_txq_exp.wr_err),
    .exp_wr_last       (s_exp_tlast),
    .exp_wr_late       (!s_exp_tlast && u_txq_exp.wr_remain <= 14'd4),
    .pre_wr_store      (u_txq_pre.wr_store),
    .pre_wr_err        (u_txq_pre.wr_err),
    .pre_wr_last       (s_pre_tlast),
    .pre_wr_late       (!s_pre_tlast && u_txq_pre.wr_remain <= 14'd4),
    .gcl_running       (u_gcl.gcl_running),
    .gcl_fire_entry    (u_gcl.gcl_fire_entry),
    .gcl_fire_cycle    (u_gcl.gcl_fire_cycle),
    .gcl_fire_switch   (u_gcl.gcl_fire_switch),
    .gcl_entry_has_next(u_gcl.gcl_entry_has_next),
    .gcl_event_op      (u_gcl.gcl_event_op),
    .start_state       (u_gcl.u_start.start_state),
    .start_abort       (u_gcl.u_start.start_abort),
    .start_later       (u_gcl.u_start.start_later)
);
