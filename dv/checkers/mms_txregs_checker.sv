// Bound assertions for mms_txregs

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_txregs_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         regs_tx_en,
    input logic         regs_pre_en,
    input logic         regs_verify_dis,
    input logic [  1:0] regs_add_frag,
    input logic [ 25:0] regs_verify_time,
    input logic [  7:0] regs_verify_limit,
    input logic [  4:0] regs_start_exp,
    input logic [  4:0] regs_start_pre,
    input logic         regs_gate_en,
    input logic [  7:0] regs_admin_states,
    input logic [ 63:0] regs_admin_base,
    input logic [ 29:0] regs_admin_cycle,
    input logic [  5:0] regs_admin_len,
    input logic         regs_commit,
    input logic         regs_list_wr_en,
    input logic [  4:0] regs_list_wr_index,
    input logic         regs_list_wr_word,
    input logic [ 31:0] regs_list_wr_data,
    input logic [ 41:0] gcl_list_rd_data,
    input logic         gcl_hold,
    input logic         gcl_pending,
    input logic         gcl_copy_busy,
    input logic         merge_cnt_exp_frame,
    input logic         merge_cnt_pre_whole,
    input logic         merge_cnt_pre_preempted,
    input logic         merge_cnt_frag,
    input logic         merge_cnt_verify,
    input logic         merge_cnt_respond,
    input logic [  1:0] merge_cnt_underrun,
    input logic [  1:0] merge_cnt_len_err,
    input logic [  1:0] merge_cnt_abort,
    input logic         merge_cnt_abandoned,
    input logic         gcl_cnt_time_jump,
    input logic [511:0] cnt_value,
    input logic         config_err_q
);

  // The shared includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_tx_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CNT_W = 32;
  localparam int CNT_SLOTS = 16;

  // Access decode, from the register map and the access-phase pins
  logic access;
  logic wr;
  logic rd;
  logic [11:0] word_addr;
  int cnt_index;
  int list_index;
  logic is_cnt;
  logic is_list;
  logic is_admin;
  logic is_writable;
  logic is_read_only;
  logic value_bad;
  logic admin_busy;
  logic commit_blocked;
  logic commit_write;
  logic write_refused;
  logic read_refused;
  logic cnt_clear;
  logic refused_commit;
  logic [5:0] ctrl_now;
  logic [TX_CNT_NUM-1:0] cnt_event;

  function automatic logic interval_ok(logic [31:0] value);
    return value >= GCL_MIN_INTERVAL && value <= GCL_MAX_INTERVAL;
  endfunction

  assign access = psel && penable && pready;
  assign wr = access && pwrite;
  assign rd = access && !pwrite;
  assign word_addr = {paddr[11:2], 2'b00};
  assign cnt_index = (int'(word_addr) - int'(TX_REG_CNT_BASE)) / 4;
  assign list_index = (int'(word_addr) - int'(TX_REG_LIST_BASE)) / 8;
  assign is_cnt = word_addr >= TX_REG_CNT_BASE && cnt_index < TX_CNT_NUM;
  assign is_list = word_addr >= TX_REG_LIST_BASE && list_index < GCL_DEPTH;
  assign is_admin = is_list || word_addr inside {TX_REG_ADMIN_BASE_NS, TX_REG_ADMIN_BASE_SEC,
      TX_REG_ADMIN_CYCLE_TIME, TX_REG_ADMIN_LIST_LEN};
  assign is_writable = is_admin || word_addr inside {TX_REG_CTRL, TX_REG_CMD,
      TX_REG_VERIFY_TIME, TX_REG_VERIFY_LIMIT, TX_REG_START_WORDS, TX_REG_STATUS,
      TX_REG_GATE_CTRL};
  assign is_read_only = is_cnt || word_addr inside {TX_REG_ID, TX_REG_HOLD_ADVANCE,
      TX_REG_RELEASE_ADVANCE, TX_REG_OPER_BASE_NS, TX_REG_OPER_BASE_SEC, TX_REG_OPER_CYCLE_TIME,
      TX_REG_OPER_LIST_LEN};

  always_comb begin
    value_bad = 1'b0;
    case (word_addr)
      TX_REG_START_WORDS: value_bad = pwdata[4:0] == 0 || pwdata[12:8] == 0;
      TX_REG_ADMIN_BASE_NS: value_bad = pwdata >= TX_NS_PER_SEC;
      TX_REG_ADMIN_CYCLE_TIME: value_bad = !interval_ok(pwdata);
      TX_REG_ADMIN_LIST_LEN: value_bad = pwdata == 0 || pwdata > GCL_DEPTH;
      default: ;
    endcase
    if (is_list && word_addr[2]) value_bad = !interval_ok(pwdata);
    if (is_list && !word_addr[2]) value_bad = pwdata[9:8] == 2'd3;
  end

  assign admin_busy = gcl_pending || gcl_copy_busy;
  assign commit_blocked = !regs_gate_en || admin_busy;
  assign commit_write = word_addr == TX_REG_CMD && pwdata[TX_CMD_COMMIT];
  assign write_refused = !is_writable || value_bad || (is_admin && admin_busy) ||
      (commit_write && commit_blocked);
  assign read_refused = !(is_writable || is_read_only) || (is_list && gcl_copy_busy);
  assign cnt_clear = wr && !pslverr && word_addr == TX_REG_CMD && pwdata[TX_CMD_CNT_CLEAR];
  assign refused_commit = wr && commit_write && commit_blocked;
  assign ctrl_now = {regs_add_frag, 1'b0, regs_verify_dis, regs_pre_en, regs_tx_en};

  // APB3 slave timing
  a_pready_is_reset :
  assert property (@(posedge clk) pready == rst_n);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pslverr && prdata == '0);

  a_slverr_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !rd |-> prdata == '0);

  // APB3 master rules this slave relies on
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata}
  ));

  // Responses
  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) wr |-> pslverr == write_refused);

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) rd |-> pslverr == read_refused);

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rd && pslverr |-> prdata == '0);

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == TX_REG_ID |-> prdata == TX_ID_VALUE);

  a_read_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) rd && word_addr == TX_REG_CMD |-> prdata == '0);

  a_read_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == TX_REG_CTRL |-> prdata == 32'(ctrl_now));

  a_read_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_cnt |-> prdata == cnt_value[cnt_index*CNT_W+:CNT_W]);

  a_read_list_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_list && !word_addr[2] && !gcl_copy_busy |-> prdata == 32'(gcl_list_rd_data[41:32]));

  a_read_list_word1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_list && word_addr[2] && !gcl_copy_busy |-> prdata == gcl_list_rd_data[31:0]);

  // Configuration changes by its own accepted write alone
  logic [158:0] config_now;
  assign config_now = {
    ctrl_now,
    regs_verify_time,
    regs_verify_limit,
    regs_start_exp,
    regs_start_pre,
    regs_gate_en,
    regs_admin_states,
    regs_admin_base,
    regs_admin_cycle,
    regs_admin_len
  };

  a_config_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr && !pslverr && is_writable) |=> $stable(
      config_now
  ));

  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == TX_REG_CTRL |=> ctrl_now == ($past(
      pwdata[5:0]
  ) & 6'b110111));

  a_start_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == TX_REG_START_WORDS && !pslverr |=>
      {regs_start_pre, regs_start_exp} == {$past(
      pwdata[12:8]
  ), $past(
      pwdata[4:0]
  )});

  a_cycle_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == TX_REG_ADMIN_CYCLE_TIME && !pslverr |=> 32'(regs_admin_cycle) == $past(
      pwdata
  ));

  a_base_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == TX_REG_ADMIN_BASE_NS && !pslverr |=> regs_admin_base[31:0] == $past(
      pwdata
  ));

  // Commit and list writes, one cycle after an accepted write
  a_commit :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit == $past(
      wr && !pslverr && commit_write
  ));

  a_commit_refused_error :
  assert property (@(posedge clk) disable iff (!rst_n) refused_commit |=> config_err_q);

  a_list_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_list_wr_en == $past(
      wr && is_list && !pslverr
  ));

  a_list_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && is_list && !pslverr |=> regs_list_wr_index == $past(
      list_index[4:0]
  ) && regs_list_wr_word == $past(
      word_addr[2]
  ) && regs_list_wr_data == $past(
      pwdata
  ));

  a_config_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_err_q && !(wr && word_addr == TX_REG_STATUS && pwdata[TX_STATUS_CONFIG_ERR])
      |=> config_err_q);

  a_config_err_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == TX_REG_STATUS && pwdata[TX_STATUS_CONFIG_ERR] |=> !config_err_q);

  a_config_err_set_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n) !config_err_q && !refused_commit |=> !config_err_q);

  // Reset values
  a_reset_config :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> ctrl_now == TX_CTRL_RESET[5:0] && regs_verify_time == TX_VERIFY_TIME_RESET &&
      regs_verify_limit == TX_VERIFY_LIMIT_RESET && regs_start_exp == TX_START_EXP_RESET &&
      regs_start_pre == TX_START_PRE_RESET && !regs_gate_en &&
      regs_admin_states == TX_GATE_ADMIN_STATES_RESET && regs_admin_base == '0 &&
      regs_admin_cycle == TX_ADMIN_CYCLE_TIME_RESET && regs_admin_len == TX_ADMIN_LIST_LEN_RESET &&
      !regs_commit && !regs_list_wr_en && !config_err_q);

  // Counters change only by an event or a clear, against a shadow of the next
  // value. An event counts at the edge after its cycle, and a clear drops the
  // events of the cycle before it, which came before the clear.
  logic hold_prev;
  logic [TX_CNT_NUM-1:0] event_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_prev  <= 1'b0;
      event_prev <= '0;
    end else begin
      hold_prev  <= gcl_hold;
      event_prev <= cnt_event;
    end
  end

  assign cnt_event = {
    gcl_cnt_time_jump,
    merge_cnt_abandoned,
    refused_commit,
    merge_cnt_abort[TX_CLASS_PRE],
    merge_cnt_abort[TX_CLASS_EXP],
    merge_cnt_len_err[TX_CLASS_PRE],
    merge_cnt_len_err[TX_CLASS_EXP],
    merge_cnt_underrun[TX_CLASS_PRE],
    merge_cnt_underrun[TX_CLASS_EXP],
    merge_cnt_respond,
    merge_cnt_verify,
    gcl_hold && !hold_prev,
    merge_cnt_frag,
    merge_cnt_pre_preempted,
    merge_cnt_pre_whole,
    merge_cnt_exp_frame
  };

  for (genvar i = 0; i < CNT_SLOTS; i++) begin : g_cnt
    if (i < TX_CNT_NUM) begin : g_used
      logic [CNT_W-1:0] count;
      logic [CNT_W-1:0] next_q;

      assign count = cnt_value[i*CNT_W+:CNT_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) next_q <= '0;
        else if (cnt_clear) next_q <= '0;
        else next_q <= count + CNT_W'(event_prev[i]);
      end

      a_count_next :
      assert property (@(posedge clk) disable iff (!rst_n) count == next_q);

      a_count_reset :
      assert property (@(posedge clk) $rose(rst_n) |-> count == '0);

      c_count_event :
      cover property (@(posedge clk) disable iff (!rst_n) cnt_event[i]);
    end else begin : g_unused
      a_slot_zero :
      assert property (@(posedge clk) cnt_value[i*CNT_W+:CNT_W] == '0);
    end
  end

  c_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_clear && event_prev != '0);
  c_refused_commit :
  cover property (@(posedge clk) disable iff (!rst_n) refused_commit);
  c_list_busy :
  cover property (@(posedge clk) disable iff (!rst_n) access && is_list && gcl_copy_busy);

endmodule

bind mms_txregs mms_txregs_checker u_txregs_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .paddr                  (paddr),
    .pwdata                 (pwdata),
    .prdata                 (prdata),
    .pready                 (pready),
    .pslverr                (pslverr),
    .regs_tx_en             (regs_tx_en),
    .regs_pre_en            (regs_pre_en),
    .regs_verify_dis        (regs_verify_dis),
    .regs_add_frag          (regs_add_frag),
    .regs_verify_time       (regs_verify_time),
    .regs_verify_limit      (regs_verify_limit),
    .regs_start_exp         (regs_start_exp),
    .regs_start_pre         (regs_start_pre),
    .regs_gate_en           (regs_gate_en),
    .regs_admin_states      (regs_admin_states),
    .regs_admin_base        (regs_admin_base),
    .regs_admin_cycle       (regs_admin_cycle),
    .regs_admin_len         (regs_admin_len),
    .regs_commit            (regs_commit),
    .regs_list_wr_en        (regs_list_wr_en),
    .regs_list_wr_index     (regs_list_wr_index),
    .regs_list_wr_word      (regs_list_wr_word),
    .regs_list_wr_data      (regs_list_wr_data),
    .gcl_list_rd_data       (gcl_list_rd_data),
    .gcl_hold               (gcl_hold),
    .gcl_pending            (gcl_pending),
    .gcl_copy_busy          (gcl_copy_busy),
    .merge_cnt_exp_frame    (merge_cnt_exp_frame),
    .merge_cnt_pre_whole    (merge_cnt_pre_whole),
    .merge_cnt_pre_preempted(merge_cnt_pre_preempted),
    .merge_cnt_frag         (merge_cnt_frag),
    .merge_cnt_verify       (merge_cnt_verify),
    .merge_cnt_respond      (merge_cnt_respond),
    .merge_cnt_underrun     (merge_cnt_underrun),
    .merge_cnt_len_err      (merge_cnt_len_err),
    .merge_cnt_abort        (merge_cnt_abort),
    .merge_cnt_abandoned    (merge_cnt_abandoned),
    .gcl_cnt_time_jump      (gcl_cnt_time_jump),
    .cnt_value              (cnt_value),
    .config_err_q           (config_err_q)
);
