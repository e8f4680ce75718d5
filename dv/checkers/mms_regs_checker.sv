// Bound checker of mms_regs
module mms_regs_checker (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    cnt_inc,
    rxin_local_fault,
    rxin_remote_fault,
    vr_verify_rcvd,
    vr_respond_rcvd,
    regs_rx_en,
    regs_pre_en,
    regs_vr_en,
    regs_max_len,
    regs_ts_offset,
    regs_confirm_wait,
    regs_resume_timeout,
    cnt_value,
    status_sticky_q
);

  `include "mms_rx_defs.vh"
  `include "mms_regmap.vh"

  localparam int CNT_W = 32;
  localparam int CNT_SLOTS = 32;
  localparam int STICKY_W = 4;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic [CNT_NUM*CNT_INC_W-1:0] cnt_inc;
  input logic rxin_local_fault;
  input logic rxin_remote_fault;
  input logic vr_verify_rcvd;
  input logic vr_respond_rcvd;
  input logic regs_rx_en;
  input logic regs_pre_en;
  input logic regs_vr_en;
  input logic [MAX_LEN_W-1:0] regs_max_len;
  input logic [31:0] regs_ts_offset;
  input logic [WAIT_W-1:0] regs_confirm_wait;
  input logic [WAIT_W-1:0] regs_resume_timeout;
  input logic [CNT_SLOTS*CNT_W-1:0] cnt_value;
  input logic [STICKY_W-1:0] status_sticky_q;

  // Access decode, from the register map alone
  logic access;
  logic wr;
  logic rd;
  logic [APB_ADDR_W-1:0] word_addr;
  logic is_cnt;
  int cnt_index;
  logic is_writable;
  logic is_mapped;
  logic cnt_clear;
  logic [STICKY_W-1:0] sticky_set;
  logic [STICKY_W-1:0] sticky_clear;
  logic [2:0] ctrl_now;

  assign access = psel && penable && pready;
  assign wr = access && pwrite;
  assign rd = access && !pwrite;
  assign word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign cnt_index = int'(paddr[APB_ADDR_W-1:2]) - int'(REG_CNT_BASE[APB_ADDR_W-1:2]);
  assign is_cnt = word_addr >= REG_CNT_BASE && cnt_index < CNT_NUM;
  assign is_writable = word_addr inside {REG_CTRL, REG_CMD, REG_MAX_LEN, REG_TS_OFFSET,
      REG_CONFIRM_WAIT, REG_RESUME_TIMEOUT, REG_STATUS};
  assign is_mapped = is_writable || word_addr == REG_ID || is_cnt;
  assign cnt_clear = wr && word_addr == REG_CMD && pwdata[CMD_CNT_CLEAR];
  assign sticky_set = {vr_respond_rcvd, vr_verify_rcvd, rxin_remote_fault, rxin_local_fault};
  assign sticky_clear = (wr && word_addr == REG_STATUS) ? pwdata[STATUS_LF_STICKY+:STICKY_W] : '0;
  assign ctrl_now = {regs_vr_en, regs_pre_en, regs_rx_en};

  // APB3 slave timing
  a_pready_is_reset :
  assert property (@(posedge clk) pready == rst_n);

  a_slverr_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready);

  // APB3 master rules this slave relies on
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |=> !penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Responses
  a_unmapped_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && !is_mapped |-> pslverr && prdata == '0);

  a_mapped_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd && is_mapped |-> !pslverr);

  a_refused_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr && !is_writable |-> pslverr);

  a_accepted_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr && is_writable |-> !pslverr);

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_ID |-> prdata == ID_VALUE);

  a_read_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) rd && word_addr == REG_CMD |-> prdata == '0);

  a_read_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_CTRL |-> prdata == APB_DATA_W'(ctrl_now));

  a_read_max_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_MAX_LEN |-> prdata == APB_DATA_W'(regs_max_len));

  a_read_ts_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_TS_OFFSET |-> prdata == regs_ts_offset);

  a_read_confirm_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_CONFIRM_WAIT |-> prdata == APB_DATA_W'(regs_confirm_wait));

  a_read_resume_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_RESUME_TIMEOUT |-> prdata == APB_DATA_W'(regs_resume_timeout));

  a_read_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == REG_STATUS |->
      prdata == APB_DATA_W'({status_sticky_q, rxin_remote_fault, rxin_local_fault}));

  a_read_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_cnt |-> prdata == cnt_value[cnt_index*CNT_W+:CNT_W]);

  // Configuration changes only by its own write
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == REG_CTRL |=> ctrl_now == $past(
      pwdata[2:0]
  ));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr && word_addr == REG_CTRL) |=> $stable(
      ctrl_now
  ));

  a_max_len_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == REG_MAX_LEN |=> regs_max_len == $past(
      pwdata[MAX_LEN_W-1:0]
  ));

  a_max_len_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr && word_addr == REG_MAX_LEN) |=> $stable(
      regs_max_len
  ));

  a_ts_offset_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == REG_TS_OFFSET |=> regs_ts_offset == $past(
      pwdata
  ));

  a_ts_offset_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr && word_addr == REG_TS_OFFSET) |=> $stable(
      regs_ts_offset
  ));

  a_confirm_wait_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == REG_CONFIRM_WAIT |=> regs_confirm_wait == $past(
      pwdata[WAIT_W-1:0]
  ));

  a_confirm_wait_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr && word_addr == REG_CONFIRM_WAIT) |=> $stable(
      regs_confirm_wait
  ));

  a_resume_timeout_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == REG_RESUME_TIMEOUT |=> regs_resume_timeout == $past(
      pwdata[WAIT_W-1:0]
  ));

  a_resume_timeout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr && word_addr == REG_RESUME_TIMEOUT) |=> $stable(
      regs_resume_timeout
  ));

  // Reset values, seen in the first cycle out of reset
  a_reset_config :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> ctrl_now == CTRL_RESET[2:0] && regs_max_len == MAX_LEN_RESET &&
      regs_ts_offset == TS_OFFSET_RESET && regs_confirm_wait == CONFIRM_WAIT_RESET &&
      regs_resume_timeout == RESUME_TIMEOUT_RESET);

  a_reset_status :
  assert property (@(posedge clk) $rose(rst_n) |-> status_sticky_q == '0);

  // Sticky bits, a set wins over a clear
  for (genvar k = 0; k < STICKY_W; k++) begin : g_sticky
    a_sticky_set :
    assert property (@(posedge clk) disable iff (!rst_n) sticky_set[k] |=> status_sticky_q[k]);

    a_sticky_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_sticky_q[k] && !sticky_clear[k] |=> status_sticky_q[k]);

    a_sticky_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        sticky_clear[k] && !sticky_set[k] |=> !status_sticky_q[k]);

    a_sticky_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !status_sticky_q[k] && !sticky_set[k] |=> !status_sticky_q[k]);
  end

  // Counter arithmetic and clear, against a shadow of the next value
  for (genvar i = 0; i < CNT_SLOTS; i++) begin : g_cnt
    if (i < CNT_NUM) begin : g_used
      logic [CNT_W-1:0] count;
      logic [CNT_W-1:0] inc;
      logic [CNT_W-1:0] next_q;

      assign count = cnt_value[i*CNT_W+:CNT_W];
      assign inc   = CNT_W'(cnt_inc[i*CNT_INC_W+:CNT_INC_W]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) next_q <= '0;
        else if (cnt_clear) next_q <= inc;
        else next_q <= count + inc;
      end

      a_count_next :
      assert property (@(posedge clk) disable iff (!rst_n) count == next_q);

      a_count_reset :
      assert property (@(posedge clk) $rose(rst_n) |-> count == '0);
    end else begin : g_unused
      a_slot_zero :
      assert property (@(posedge clk) cnt_value[i*CNT_W+:CNT_W] == '0);
    end
  end

endmodule

bind mms_regs mms_regs_checker u_regs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .cnt_inc            (cnt_inc),
    .rxin_local_fault   (rxin_local_fault),
    .rxin_remote_fault  (rxin_remote_fault),
    .vr_verify_rcvd     (vr_verify_rcvd),
    .vr_respond_rcvd    (vr_respond_rcvd),
    .regs_rx_en         (regs_rx_en),
    .regs_pre_en        (regs_pre_en),
    .regs_vr_en         (regs_vr_en),
    .regs_max_len       (regs_max_len),
    .regs_ts_offset     (regs_ts_offset),
    .regs_confirm_wait  (regs_confirm_wait),
    .regs_resume_timeout(regs_resume_timeout),
    .cnt_value          (cnt_value),
    .status_sticky_q    (status_sticky_q)
);
