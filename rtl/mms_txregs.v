// APB3 register slave of the transmit block: configuration, the admin gate
// list window, status and sixteen event counters. Accesses complete without
// wait states. Address, direction and write data are sampled every cycle and
// APB3 holds them from setup to access, so the access phase decodes from
// registers and only psel and penable arrive from the pins.
module mms_txregs (
    input  wire        clk,
    input  wire        rst_n,
    // APB3
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    // paddr[1:0] is ignored, every register is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    // configuration
    output wire        regs_tx_en,
    output wire        regs_pre_en,
    output wire        regs_verify_dis,
    output wire [ 1:0] regs_add_frag,
    output wire [25:0] regs_verify_time,
    output wire [ 7:0] regs_verify_limit,
    output wire [ 4:0] regs_start_exp,
    output wire [ 4:0] regs_start_pre,
    // gate control list
    output wire        regs_gate_en,
    output wire [ 7:0] regs_admin_states,
    output wire [63:0] regs_admin_base,
    output wire [29:0] regs_admin_cycle,
    output wire [ 5:0] regs_admin_len,
    output wire        regs_commit,
    output wire        regs_list_wr_en,
    output wire [ 4:0] regs_list_wr_index,
    output wire        regs_list_wr_word,
    output wire [31:0] regs_list_wr_data,
    output wire [ 4:0] regs_list_rd_index,
    input  wire [41:0] gcl_list_rd_data,
    // status
    input  wire        link_up,
    input  wire [ 2:0] vfy_status,
    input  wire        vfy_p_active,
    input  wire        gcl_hold,
    input  wire        gcl_pending,
    input  wire        gcl_restart,
    input  wire        gcl_copy_busy,
    input  wire        gcl_oper_bank,
    input  wire [ 4:0] gcl_entry,
    input  wire [63:0] gcl_oper_base,
    input  wire [29:0] gcl_oper_cycle,
    input  wire [ 5:0] gcl_oper_len,
    input  wire [ 7:0] merge_hold_advance,
    input  wire [ 7:0] merge_release_advance,
    // counter events
    input  wire        merge_cnt_exp_frame,
    input  wire        merge_cnt_pre_whole,
    input  wire        merge_cnt_pre_preempted,
    input  wire        merge_cnt_frag,
    input  wire        merge_cnt_verify,
    input  wire        merge_cnt_respond,
    input  wire [ 1:0] merge_cnt_underrun,
    input  wire [ 1:0] merge_cnt_len_err,
    input  wire [ 1:0] merge_cnt_abort,
    input  wire        merge_cnt_abandoned,
    input  wire        gcl_cnt_time_jump
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_tx_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_ADDR_W = TX_APB_ADDR_W - 2;
  localparam integer CNT_W = 32;
  localparam integer CNT_INDEX_W = 4;
  localparam integer CNT_SLOTS = 1 << CNT_INDEX_W;

  localparam [WORD_ADDR_W-1:0] WADDR_ID = TX_REG_ID[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CTRL = TX_REG_CTRL[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CMD = TX_REG_CMD[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_VERIFY_TIME = TX_REG_VERIFY_TIME[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_VERIFY_LIMIT = TX_REG_VERIFY_LIMIT[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_START_WORDS = TX_REG_START_WORDS[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_STATUS = TX_REG_STATUS[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_HOLD_ADVANCE = TX_REG_HOLD_ADVANCE[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_RELEASE_ADVANCE = TX_REG_RELEASE_ADVANCE[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_GATE_CTRL = TX_REG_GATE_CTRL[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_ADMIN_BASE_NS = TX_REG_ADMIN_BASE_NS[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_ADMIN_BASE_SEC = TX_REG_ADMIN_BASE_SEC[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_ADMIN_CYCLE = TX_REG_ADMIN_CYCLE_TIME[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_ADMIN_LEN = TX_REG_ADMIN_LIST_LEN[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_OPER_BASE_NS = TX_REG_OPER_BASE_NS[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_OPER_BASE_SEC = TX_REG_OPER_BASE_SEC[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_OPER_CYCLE = TX_REG_OPER_CYCLE_TIME[TX_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_OPER_LEN = TX_REG_OPER_LIST_LEN[TX_APB_ADDR_W-1:2];

  // Counter window of 64 word slots, the first TX_CNT_NUM mapped
  localparam integer CNT_PAGE_W = 4;
  localparam [CNT_PAGE_W-1:0] CNT_PAGE = TX_REG_CNT_BASE[TX_APB_ADDR_W-1:TX_APB_ADDR_W-CNT_PAGE_W];
  localparam [CNT_SLOTS-1:0] CNT_MAPPED = {CNT_SLOTS{1'b1}} >> (CNT_SLOTS - TX_CNT_NUM);

  // List window of two words for each of the 32 entries
  localparam [CNT_PAGE_W-1:0] LIST_PAGE = TX_REG_LIST_BASE[TX_APB_ADDR_W-1:TX_APB_ADDR_W-CNT_PAGE_W];
  localparam integer LIST_ENTRY_STATES_LSB = GCL_INTERVAL_W;
  localparam integer LIST_ENTRY_OP_LSB = GCL_INTERVAL_W + GATES_W;

  localparam [NS_W-1:0] CYCLE_RESET = TX_ADMIN_CYCLE_TIME_RESET;
  localparam [GCL_OP_W-1:0] GCL_OP_BAD = {GCL_OP_W{1'b1}};

  // Bus sample, loaded in every cycle. It needs no reset because an access
  // always follows the setup cycle that loaded it, also across a reset.
  reg [  WORD_ADDR_W-1:0] apb_waddr_q;
  reg                     apb_write_q;
  reg [TX_APB_DATA_W-1:0] apb_wdata_q;

  always @(posedge clk) begin
    apb_waddr_q <= paddr[TX_APB_ADDR_W-1:2];
    apb_write_q <= pwrite;
    apb_wdata_q <= pwdata;
  end

  // Configuration and status registers
  reg ctrl_tx_en_q;
  reg ctrl_pre_en_q;
  reg ctrl_verify_dis_q;
  reg [1:0] ctrl_add_frag_q;
  reg [VERIFY_TIME_W-1:0] verify_time_q;
  reg [VERIFY_LIMIT_W-1:0] verify_limit_q;
  reg [TXQ_START_W-1:0] start_exp_q;
  reg [TXQ_START_W-1:0] start_pre_q;
  reg gate_en_q;
  reg [GATES_W-1:0] admin_states_q;
  reg [NS_W-1:0] admin_base_ns_q;
  reg [31:0] admin_base_sec_q;
  reg [NS_W-1:0] admin_cycle_q;
  reg [GCL_LEN_W-1:0] admin_len_q;
  reg config_err_q;
  reg commit_q;
  reg list_wr_en_q;
  reg [GCL_INDEX_W-1:0] list_wr_index_q;
  reg list_wr_word_q;
  reg [TX_APB_DATA_W-1:0] list_wr_data_q;

  wire [CNT_SLOTS*CNT_W-1:0] cnt_value;
  reg [TX_APB_DATA_W-1:0] read_data;

  // Decode
  wire apb_access = psel && penable && rst_n;
  wire [CNT_INDEX_W-1:0] cnt_index = apb_waddr_q[CNT_INDEX_W-1:0];
  wire [CNT_PAGE_W-1:0] apb_page = apb_waddr_q[WORD_ADDR_W-1:WORD_ADDR_W-CNT_PAGE_W];
  wire cnt_slot_high = apb_waddr_q[WORD_ADDR_W-CNT_PAGE_W-1:CNT_INDEX_W] != 2'b00;
  wire list_word = apb_waddr_q[0];

  wire hit_id = apb_waddr_q == WADDR_ID;
  wire hit_ctrl = apb_waddr_q == WADDR_CTRL;
  wire hit_cmd = apb_waddr_q == WADDR_CMD;
  wire hit_verify_time = apb_waddr_q == WADDR_VERIFY_TIME;
  wire hit_verify_limit = apb_waddr_q == WADDR_VERIFY_LIMIT;
  wire hit_start_words = apb_waddr_q == WADDR_START_WORDS;
  wire hit_status = apb_waddr_q == WADDR_STATUS;
  wire hit_hold_advance = apb_waddr_q == WADDR_HOLD_ADVANCE;
  wire hit_release_advance = apb_waddr_q == WADDR_RELEASE_ADVANCE;
  wire hit_gate_ctrl = apb_waddr_q == WADDR_GATE_CTRL;
  wire hit_base_ns = apb_waddr_q == WADDR_ADMIN_BASE_NS;
  wire hit_base_sec = apb_waddr_q == WADDR_ADMIN_BASE_SEC;
  wire hit_cycle = apb_waddr_q == WADDR_ADMIN_CYCLE;
  wire hit_len = apb_waddr_q == WADDR_ADMIN_LEN;
  wire hit_oper_base_ns = apb_waddr_q == WADDR_OPER_BASE_NS;
  wire hit_oper_base_sec = apb_waddr_q == WADDR_OPER_BASE_SEC;
  wire hit_oper_cycle = apb_waddr_q == WADDR_OPER_CYCLE;
  wire hit_oper_len = apb_waddr_q == WADDR_OPER_LEN;
  wire hit_cnt = (apb_page == CNT_PAGE) && !cnt_slot_high && CNT_MAPPED[cnt_index];
  wire hit_list = apb_page == LIST_PAGE;

  wire hit_admin_time = hit_base_ns || hit_base_sec || hit_cycle || hit_len || hit_list;
  wire hit_writable = hit_ctrl || hit_cmd || hit_verify_time || hit_verify_limit ||
      hit_start_words || hit_status || hit_gate_ctrl || hit_admin_time;
  wire hit_read_only = hit_id || hit_hold_advance || hit_release_advance || hit_oper_base_ns ||
      hit_oper_base_sec || hit_oper_cycle || hit_oper_len || hit_cnt;

  // Value limits
  wire interval_bad = (apb_wdata_q < GCL_MIN_INTERVAL) || (apb_wdata_q > GCL_MAX_INTERVAL);
  wire start_bad = (apb_wdata_q[TX_START_EXP_LSB+:TXQ_START_W] == {TXQ_START_W{1'b0}}) ||
      (apb_wdata_q[TX_START_PRE_LSB+:TXQ_START_W] == {TXQ_START_W{1'b0}});
  wire len_bad = (apb_wdata_q == 32'd0) || (apb_wdata_q > GCL_DEPTH);
  wire op_bad = apb_wdata_q[TX_LIST_OP_LSB+:GCL_OP_W] == GCL_OP_BAD;
  wire value_bad = (hit_start_words && start_bad) ||
      (hit_base_ns && (apb_wdata_q >= TX_NS_PER_SEC)) || (hit_cycle && interval_bad) ||
      (hit_len && len_bad) || (hit_list && (list_word ? interval_bad : op_bad));

  // Refusals while the gate engine owns the admin state
  wire admin_busy = gcl_pending || gcl_copy_busy;
  wire commit_blocked = !gate_en_q || admin_busy;
  wire commit_refused = hit_cmd && apb_wdata_q[TX_CMD_COMMIT] && commit_blocked;
  wire write_bad = !hit_writable || value_bad || (hit_admin_time && admin_busy) || commit_refused;
  wire read_bad = !(hit_writable || hit_read_only) || (hit_list && gcl_copy_busy);

  wire apb_write = apb_access && apb_write_q;
  wire apb_read = apb_access && !apb_write_q;
  wire write_ok = apb_write && !write_bad;

  // APB response
  assign pready  = rst_n;
  assign pslverr = apb_access && (apb_write_q ? write_bad : read_bad);
  assign prdata  = (apb_read && !read_bad) ? read_data : {TX_APB_DATA_W{1'b0}};

  // Configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_tx_en_q      <= TX_CTRL_RESET[TX_CTRL_TX_EN];
      ctrl_pre_en_q     <= TX_CTRL_RESET[TX_CTRL_PRE_EN];
      ctrl_verify_dis_q <= TX_CTRL_RESET[TX_CTRL_VERIFY_DIS];
      ctrl_add_frag_q   <= TX_CTRL_RESET[TX_CTRL_ADD_FRAG_LSB+:TX_CTRL_ADD_FRAG_W];
      verify_time_q     <= TX_VERIFY_TIME_RESET;
      verify_limit_q    <= TX_VERIFY_LIMIT_RESET;
      start_exp_q       <= TX_START_EXP_RESET;
      start_pre_q       <= TX_START_PRE_RESET;
      gate_en_q         <= 1'b0;
      admin_states_q    <= TX_GATE_ADMIN_STATES_RESET;
      admin_base_ns_q   <= {NS_W{1'b0}};
      admin_base_sec_q  <= 32'd0;
      admin_cycle_q     <= CYCLE_RESET;
      admin_len_q       <= TX_ADMIN_LIST_LEN_RESET;
    end else if (write_ok) begin
      if (hit_ctrl) begin
        ctrl_tx_en_q      <= apb_wdata_q[TX_CTRL_TX_EN];
        ctrl_pre_en_q     <= apb_wdata_q[TX_CTRL_PRE_EN];
        ctrl_verify_dis_q <= apb_wdata_q[TX_CTRL_VERIFY_DIS];
        ctrl_add_frag_q   <= apb_wdata_q[TX_CTRL_ADD_FRAG_LSB+:TX_CTRL_ADD_FRAG_W];
      end
      if (hit_verify_time) verify_time_q <= apb_wdata_q[VERIFY_TIME_W-1:0];
      if (hit_verify_limit) verify_limit_q <= apb_wdata_q[VERIFY_LIMIT_W-1:0];
      if (hit_start_words) begin
        start_exp_q <= apb_wdata_q[TX_START_EXP_LSB+:TXQ_START_W];
        start_pre_q <= apb_wdata_q[TX_START_PRE_LSB+:TXQ_START_W];
      end
      if (hit_gate_ctrl) begin
        gate_en_q      <= apb_wdata_q[TX_GATE_EN];
        admin_states_q <= apb_wdata_q[TX_GATE_ADMIN_STATES_LSB+:GATES_W];
      end
      if (hit_base_ns) admin_base_ns_q <= apb_wdata_q[NS_W-1:0];
      if (hit_base_sec) admin_base_sec_q <= apb_wdata_q;
      if (hit_cycle) admin_cycle_q <= apb_wdata_q[NS_W-1:0];
      if (hit_len) admin_len_q <= apb_wdata_q[GCL_LEN_W-1:0];
    end
  end

  // Commit, list writes and the sticky config error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q        <= 1'b0;
      list_wr_en_q    <= 1'b0;
      list_wr_index_q <= {GCL_INDEX_W{1'b0}};
      list_wr_word_q  <= 1'b0;
      list_wr_data_q  <= {TX_APB_DATA_W{1'b0}};
      config_err_q    <= 1'b0;
    end else begin
      commit_q     <= write_ok && hit_cmd && apb_wdata_q[TX_CMD_COMMIT];
      list_wr_en_q <= write_ok && hit_list;
      if (write_ok && hit_list) begin
        list_wr_index_q <= apb_waddr_q[GCL_INDEX_W:1];
        list_wr_word_q  <= list_word;
        list_wr_data_q  <= apb_wdata_q;
      end

      if (apb_write && commit_refused) begin
        config_err_q <= 1'b1;
      end else if (write_ok && hit_status && apb_wdata_q[TX_STATUS_CONFIG_ERR]) begin
        config_err_q <= 1'b0;
      end
    end
  end

  assign regs_tx_en         = ctrl_tx_en_q;
  assign regs_pre_en        = ctrl_pre_en_q;
  assign regs_verify_dis    = ctrl_verify_dis_q;
  assign regs_add_frag      = ctrl_add_frag_q;
  assign regs_verify_time   = verify_time_q;
  assign regs_verify_limit  = verify_limit_q;
  assign regs_start_exp     = start_exp_q;
  assign regs_start_pre     = start_pre_q;
  assign regs_gate_en       = gate_en_q;
  assign regs_admin_states  = admin_states_q;
  assign regs_admin_base    = {admin_base_sec_q, {(32 - NS_W) {1'b0}}, admin_base_ns_q};
  assign regs_admin_cycle   = admin_cycle_q;
  assign regs_admin_len     = admin_len_q;
  assign regs_commit        = commit_q;
  assign regs_list_wr_en    = list_wr_en_q;
  assign regs_list_wr_index = list_wr_index_q;
  assign regs_list_wr_word  = list_wr_word_q;
  assign regs_list_wr_data  = list_wr_data_q;
  assign regs_list_rd_index = apb_waddr_q[GCL_INDEX_W:1];

  // Counter clear
  //
  // The clear is decoded from the pins in the setup phase and registered,
  // so no access-phase pin drives the select of all 480 counter bits late in
  // the cycle. Only the refusal of a commit in the same write is added in the
  // access phase, from registers, so a refused write clears nothing.
  reg cnt_clear_setup_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_clear_setup_q <= 1'b0;
    end else begin
      cnt_clear_setup_q <= psel && !penable && pwrite &&
          (paddr[TX_APB_ADDR_W-1:2] == WADDR_CMD) && pwdata[TX_CMD_CNT_CLEAR];
    end
  end

  wire                  cnt_clear = cnt_clear_setup_q && !commit_refused;

  // Counter events, registered before they count. The pulses come late in
  // the cycle from merge and the APB pins, and one cycle of delay leaves the
  // whole period to the increment. A clear drops the registered events, which
  // came before it, and the events of the clear's own cycle count one edge
  // later.
  reg                   hold_prev_q;
  reg  [TX_CNT_NUM-1:0] cnt_event_q;
  wire [TX_CNT_NUM-1:0] cnt_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_prev_q <= 1'b0;
      cnt_event_q <= {TX_CNT_NUM{1'b0}};
    end else begin
      hold_prev_q <= gcl_hold;
      cnt_event_q <= cnt_event;
    end
  end

  assign cnt_event[TX_CNT_EXP_FRAMES] = merge_cnt_exp_frame;
  assign cnt_event[TX_CNT_PRE_WHOLE] = merge_cnt_pre_whole;
  assign cnt_event[TX_CNT_PRE_PREEMPTED] = merge_cnt_pre_preempted;
  assign cnt_event[TX_CNT_FRAG] = merge_cnt_frag;
  assign cnt_event[TX_CNT_HOLD] = gcl_hold && !hold_prev_q;
  assign cnt_event[TX_CNT_VERIFY] = merge_cnt_verify;
  assign cnt_event[TX_CNT_RESPOND] = merge_cnt_respond;
  assign cnt_event[TX_CNT_EXP_UNDERRUN] = merge_cnt_underrun[TX_CLASS_EXP];
  assign cnt_event[TX_CNT_PRE_UNDERRUN] = merge_cnt_underrun[TX_CLASS_PRE];
  assign cnt_event[TX_CNT_EXP_LEN_ERR] = merge_cnt_len_err[TX_CLASS_EXP];
  assign cnt_event[TX_CNT_PRE_LEN_ERR] = merge_cnt_len_err[TX_CLASS_PRE];
  assign cnt_event[TX_CNT_EXP_ABORT] = merge_cnt_abort[TX_CLASS_EXP];
  assign cnt_event[TX_CNT_PRE_ABORT] = merge_cnt_abort[TX_CLASS_PRE];
  assign cnt_event[TX_CNT_COMMIT_REFUSED] = apb_write && commit_refused;
  assign cnt_event[TX_CNT_PRE_ABANDONED] = merge_cnt_abandoned;
  assign cnt_event[TX_CNT_TIME_JUMPS] = gcl_cnt_time_jump;

  // Counters
  genvar gi;
  generate
    for (gi = 0; gi < CNT_SLOTS; gi = gi + 1) begin : g_cnt
      if (gi < TX_CNT_NUM) begin : g_used
        reg [CNT_W-1:0] count_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {CNT_W{1'b0}};
          end else if (cnt_clear) begin
            count_q <= {CNT_W{1'b0}};
          end else if (cnt_event_q[gi]) begin
            count_q <= count_q + 1'b1;
          end
        end

        assign cnt_value[gi*CNT_W+:CNT_W] = count_q;
      end else begin : g_unused
        assign cnt_value[gi*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end
    end
  endgenerate

  // Read mux
  always @(*) begin
    read_data = {TX_APB_DATA_W{1'b0}};
    if (hit_id) read_data = TX_ID_VALUE;
    if (hit_ctrl) begin
      read_data[TX_CTRL_TX_EN] = ctrl_tx_en_q;
      read_data[TX_CTRL_PRE_EN] = ctrl_pre_en_q;
      read_data[TX_CTRL_VERIFY_DIS] = ctrl_verify_dis_q;
      read_data[TX_CTRL_ADD_FRAG_LSB+:TX_CTRL_ADD_FRAG_W] = ctrl_add_frag_q;
    end
    if (hit_verify_time) read_data[VERIFY_TIME_W-1:0] = verify_time_q;
    if (hit_verify_limit) read_data[VERIFY_LIMIT_W-1:0] = verify_limit_q;
    if (hit_start_words) begin
      read_data[TX_START_EXP_LSB+:TXQ_START_W] = start_exp_q;
      read_data[TX_START_PRE_LSB+:TXQ_START_W] = start_pre_q;
    end
    if (hit_status) begin
      read_data[TX_STATUS_VSTAT_LSB+:VSTAT_W] = vfy_status;
      read_data[TX_STATUS_P_ACTIVE] = vfy_p_active;
      read_data[TX_STATUS_HOLD] = gcl_hold;
      read_data[TX_STATUS_LINK_UP] = link_up;
      read_data[TX_STATUS_PENDING] = gcl_pending;
      read_data[TX_STATUS_CONFIG_ERR] = config_err_q;
      read_data[TX_STATUS_OPER_BANK] = gcl_oper_bank;
      read_data[TX_STATUS_ENTRY_LSB+:GCL_INDEX_W] = gcl_entry;
      read_data[TX_STATUS_COPY_BUSY] = gcl_copy_busy;
      read_data[TX_STATUS_RESTART] = gcl_restart;
    end
    if (hit_hold_advance) read_data[7:0] = merge_hold_advance;
    if (hit_release_advance) read_data[7:0] = merge_release_advance;
    if (hit_gate_ctrl) begin
      read_data[TX_GATE_EN] = gate_en_q;
      read_data[TX_GATE_ADMIN_STATES_LSB+:GATES_W] = admin_states_q;
    end
    if (hit_base_ns) read_data[NS_W-1:0] = admin_base_ns_q;
    if (hit_base_sec) read_data = admin_base_sec_q;
    if (hit_cycle) read_data[NS_W-1:0] = admin_cycle_q;
    if (hit_len) read_data[GCL_LEN_W-1:0] = admin_len_q;
    if (hit_oper_base_ns) read_data = gcl_oper_base[31:0];
    if (hit_oper_base_sec) read_data = gcl_oper_base[63:32];
    if (hit_oper_cycle) read_data[NS_W-1:0] = gcl_oper_cycle;
    if (hit_oper_len) read_data[GCL_LEN_W-1:0] = gcl_oper_len;
    if (hit_cnt) read_data = cnt_value[cnt_index*CNT_W+:CNT_W];
    if (hit_list && !list_word) begin
      read_data[TX_LIST_STATES_LSB+:GATES_W] = gcl_list_rd_data[LIST_ENTRY_STATES_LSB+:GATES_W];
      read_data[TX_LIST_OP_LSB+:GCL_OP_W] = gcl_list_rd_data[LIST_ENTRY_OP_LSB+:GCL_OP_W];
    end
    if (hit_list && list_word) read_data = gcl_list_rd_data[GCL_INTERVAL_W-1:0];
  end

endmodule
