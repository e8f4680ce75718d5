// APB3 register slave with the configuration, the status bits and the event
// counters. Every access completes in its access phase without wait states, and
// the address decode and read mux are combinational in that phase. Counters
// add their cnt_inc field every cycle and a CMD write clears them at the edge
// that completes the write, with that cycle's events added after the clear.
module mms_regs (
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
    // events and status
    input  wire [57:0] cnt_inc,
    input  wire        rxin_local_fault,
    input  wire        rxin_remote_fault,
    input  wire        vr_verify_rcvd,
    input  wire        vr_respond_rcvd,
    // configuration
    output wire        regs_rx_en,
    output wire        regs_pre_en,
    output wire        regs_vr_en,
    output wire [13:0] regs_max_len,
    output wire [31:0] regs_ts_offset,
    output wire [23:0] regs_confirm_wait,
    output wire [23:0] regs_resume_timeout
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_ADDR_W = APB_ADDR_W - 2;
  localparam integer CNT_W = 32;
  localparam integer CNT_INDEX_W = 5;
  localparam integer CNT_SLOTS = 1 << CNT_INDEX_W;
  localparam integer CTRL_W = 3;
  localparam integer STICKY_W = 4;
  localparam integer STATUS_STICKY_LSB = STATUS_LF_STICKY;

  localparam [WORD_ADDR_W-1:0] WADDR_ID = REG_ID[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CTRL = REG_CTRL[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CMD = REG_CMD[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_MAX_LEN = REG_MAX_LEN[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_TS_OFFSET = REG_TS_OFFSET[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CONFIRM_WAIT = REG_CONFIRM_WAIT[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_RESUME_TIMEOUT = REG_RESUME_TIMEOUT[APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_STATUS = REG_STATUS[APB_ADDR_W-1:2];

  // Counter window, 32 word slots of which the first CNT_NUM are mapped
  localparam integer CNT_PAGE_W = WORD_ADDR_W - CNT_INDEX_W;
  localparam [CNT_PAGE_W-1:0] CNT_PAGE = REG_CNT_BASE[APB_ADDR_W-1:CNT_INDEX_W+2];
  localparam integer CNT_LAST_INDEX = CNT_NUM - 1;
  localparam [CNT_INDEX_W-1:0] CNT_LAST = CNT_LAST_INDEX[CNT_INDEX_W-1:0];

  wire [    WORD_ADDR_W-1:0] apb_waddr;
  wire                       apb_access;
  wire                       apb_write;
  wire                       apb_read;

  wire                       hit_id;
  wire                       hit_ctrl;
  wire                       hit_cmd;
  wire                       hit_max_len;
  wire                       hit_ts_offset;
  wire                       hit_confirm_wait;
  wire                       hit_resume_timeout;
  wire                       hit_status;
  wire                       hit_cnt;
  wire [    CNT_INDEX_W-1:0] cnt_index;
  wire                       hit_writable;
  wire                       hit_any;

  reg  [         CTRL_W-1:0] ctrl_q;
  reg  [      MAX_LEN_W-1:0] max_len_q;
  reg  [               31:0] ts_offset_q;
  reg  [         WAIT_W-1:0] confirm_wait_q;
  reg  [         WAIT_W-1:0] resume_timeout_q;
  reg  [       STICKY_W-1:0] status_sticky_q;

  wire [       STICKY_W-1:0] sticky_set;
  wire [       STICKY_W-1:0] sticky_clear;
  wire                       cnt_clear;

  wire [CNT_SLOTS*CNT_W-1:0] cnt_value;
  reg  [     APB_DATA_W-1:0] read_data;

  // Decode
  assign apb_waddr = paddr[APB_ADDR_W-1:2];
  assign apb_access = psel & penable;
  assign apb_write = apb_access & pwrite;
  assign apb_read = apb_access & ~pwrite;

  assign hit_id = apb_waddr == WADDR_ID;
  assign hit_ctrl = apb_waddr == WADDR_CTRL;
  assign hit_cmd = apb_waddr == WADDR_CMD;
  assign hit_max_len = apb_waddr == WADDR_MAX_LEN;
  assign hit_ts_offset = apb_waddr == WADDR_TS_OFFSET;
  assign hit_confirm_wait = apb_waddr == WADDR_CONFIRM_WAIT;
  assign hit_resume_timeout = apb_waddr == WADDR_RESUME_TIMEOUT;
  assign hit_status = apb_waddr == WADDR_STATUS;
  assign cnt_index = apb_waddr[CNT_INDEX_W-1:0];
  assign hit_cnt = (apb_waddr[WORD_ADDR_W-1:CNT_INDEX_W] == CNT_PAGE) && (cnt_index <= CNT_LAST);

  assign hit_writable = hit_ctrl | hit_cmd | hit_max_len | hit_ts_offset | hit_confirm_wait |
      hit_resume_timeout | hit_status;
  assign hit_any = hit_writable | hit_id | hit_cnt;

  // APB response
  assign pready = rst_n;
  assign pslverr = apb_access & pready & (pwrite ? ~hit_writable : ~hit_any);
  assign prdata = apb_read ? read_data : {APB_DATA_W{1'b0}};

  // Configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET[CTRL_W-1:0];
      max_len_q <= MAX_LEN_RESET;
      ts_offset_q <= TS_OFFSET_RESET;
      confirm_wait_q <= CONFIRM_WAIT_RESET;
      resume_timeout_q <= RESUME_TIMEOUT_RESET;
    end else if (apb_write) begin
      if (hit_ctrl) ctrl_q <= pwdata[CTRL_W-1:0];
      if (hit_max_len) max_len_q <= pwdata[MAX_LEN_W-1:0];
      if (hit_ts_offset) ts_offset_q <= pwdata;
      if (hit_confirm_wait) confirm_wait_q <= pwdata[WAIT_W-1:0];
      if (hit_resume_timeout) resume_timeout_q <= pwdata[WAIT_W-1:0];
    end
  end

  assign regs_rx_en = ctrl_q[CTRL_RX_EN];
  assign regs_pre_en = ctrl_q[CTRL_PRE_EN];
  assign regs_vr_en = ctrl_q[CTRL_VR_EN];
  assign regs_max_len = max_len_q;
  assign regs_ts_offset = ts_offset_q;
  assign regs_confirm_wait = confirm_wait_q;
  assign regs_resume_timeout = resume_timeout_q;

  // Sticky status, a set wins over a clear in the same cycle
  assign sticky_set = {vr_respond_rcvd, vr_verify_rcvd, rxin_remote_fault, rxin_local_fault};
  assign sticky_clear = (apb_write && hit_status) ?
      pwdata[STATUS_STICKY_LSB+:STICKY_W] : {STICKY_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_sticky_q <= {STICKY_W{1'b0}};
    end else begin
      status_sticky_q <= (status_sticky_q & ~sticky_clear) | sticky_set;
    end
  end

  // Counters
  //
  // The clear is decoded in the setup phase and registered, because any APB
  // pin in the access phase ends up in front of every counter's carry chain.
  // APB3 always follows a setup with its access, and pready has no wait state,
  // so the registered flag alone falls on the edge that completes the write.
  reg cnt_clear_setup_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_clear_setup_q <= 1'b0;
    end else begin
      cnt_clear_setup_q <= psel & ~penable & pwrite & hit_cmd & pwdata[CMD_CNT_CLEAR];
    end
  end

  assign cnt_clear = cnt_clear_setup_q;

  genvar gi;
  generate
    for (gi = 0; gi < CNT_SLOTS; gi = gi + 1) begin : g_cnt
      if (gi < CNT_NUM) begin : g_used
        wire [CNT_INC_W-1:0] inc = cnt_inc[gi*CNT_INC_W+:CNT_INC_W];
        reg  [    CNT_W-1:0] count_q;

        // The clear selects the bare increment so that this cycle's events count after it
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {CNT_W{1'b0}};
          end else if (cnt_clear) begin
            count_q <= {{(CNT_W - CNT_INC_W) {1'b0}}, inc};
          end else begin
            count_q <= count_q + {{(CNT_W - CNT_INC_W) {1'b0}}, inc};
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
    read_data = {APB_DATA_W{1'b0}};
    if (hit_id) read_data = ID_VALUE;
    if (hit_ctrl) read_data[CTRL_W-1:0] = ctrl_q;
    if (hit_max_len) read_data[MAX_LEN_W-1:0] = max_len_q;
    if (hit_ts_offset) read_data = ts_offset_q;
    if (hit_confirm_wait) read_data[WAIT_W-1:0] = confirm_wait_q;
    if (hit_resume_timeout) read_data[WAIT_W-1:0] = resume_timeout_q;
    if (hit_status) begin
      read_data[STATUS_LF_NOW] = rxin_local_fault;
      read_data[STATUS_RF_NOW] = rxin_remote_fault;
      read_data[STATUS_STICKY_LSB+:STICKY_W] = status_sticky_q;
    end
    if (hit_cnt) read_data = cnt_value[cnt_index*CNT_W+:CNT_W];
  end

endmodule
