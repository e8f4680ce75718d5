// APB3 register slave of the frame replication and elimination block. Accesses
// complete in their access phase, except a STREAM_CMD write and a read of the
// recovery counters, which go to the recovery engine as a software event and
// hold pready low until the engine answers. Port counters and the per-stream
// sent counts are kept here and count registered strobes of the units.
module mms_frer_regs (
    input  wire          clk,
    input  wire          rst_n,
    // APB3
    input  wire          psel,
    input  wire          penable,
    input  wire          pwrite,
    // paddr[1:0] is ignored, every register is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  31:0] pwdata,
    output wire [  31:0] prdata,
    output wire          pready,
    output wire          pslverr,
    // configuration
    output wire          cfg_rcv_en,
    output wire          cfg_gen_en,
    output wire          cfg_strip,
    output wire [   1:0] cfg_default_ports,
    output wire [  19:0] cfg_tick_cycles,
    output wire          cfg_tick_restart,
    output wire [  19:0] cfg_stall_cycles,
    output wire [  95:0] cfg_hist_len,
    output wire [ 255:0] cfg_reset_ticks,
    output wire [  15:0] cfg_take_no_seq,
    // table installs
    output wire          rcv_install,
    output wire          gen_install,
    output wire [   3:0] inst_index,
    output wire          inst_valid,
    output wire [  60:0] inst_key,
    output wire [   1:0] inst_mask,
    input  wire [1023:0] rcv_table,
    input  wire [1023:0] gen_table,
    input  wire [  31:0] rcv_epochs,
    input  wire [  31:0] gen_epochs,
    // software events to the recovery engine
    output wire          sw_valid,
    output wire [   1:0] sw_op,
    output wire [   3:0] sw_stream,
    output wire [   2:0] sw_index,
    input  wire          sw_done,
    input  wire [  31:0] sw_rdata,
    // generation state and status
    input  wire [ 255:0] gen_seq,
    input  wire [   1:0] discard_mode,
    // counter strobes
    input  wire          a_cnt_frame,
    input  wire          a_cnt_bad,
    input  wire          a_cnt_no_room,
    input  wire          a_cnt_oversize,
    input  wire          b_cnt_frame,
    input  wire          b_cnt_bad,
    input  wire          b_cnt_no_room,
    input  wire          b_cnt_oversize,
    input  wire          decision_valid,
    input  wire          decision_port,
    input  wire          decision_pass,
    input  wire          decision_matched,
    input  wire          decision_encoding_err,
    input  wire          gen_cnt_frame,
    input  wire          gen_cnt_abort,
    input  wire          gen_cnt_len_err,
    input  wire          gen_cnt_unmatched,
    input  wire          gen_cnt_sent_valid,
    input  wire [   3:0] gen_cnt_sent_stream,
    input  wire          a_cnt_sent,
    input  wire          a_cnt_skipped,
    input  wire          b_cnt_sent,
    input  wire          b_cnt_skipped
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  `include "mms_frer_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port widths are written out above and must follow the header
  generate
    if ((FR_APB_ADDR_W != 12) || (FR_APB_DATA_W != 32) || (FR_MASK_W != 2) ||
        (FR_TICK_CYCLES_W != 20) || (FR_STALL_W != 20) || (FR_STREAMS * FR_HIST_LEN_W != 96) ||
        (FR_STREAMS * FR_TICKS_W != 256) || (FR_STREAMS != 16) || (FR_STREAM_W != 4) ||
        (FR_KEY_W != 61) || (FR_STREAMS * FR_ENTRY_W != 1024) || (FR_STREAMS * FR_EPOCH_W != 32) ||
        (FR_SW_OP_W != 2) || (FR_RC_INDEX_W != 3) || (FR_CNT_W != 32) ||
        (FR_STREAMS * FR_SEQ_W != 256)) begin : g_width_check
      $error("mms_frer_regs: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

  localparam integer WORD_ADDR_W = FR_APB_ADDR_W - 2;
  localparam integer DATA_W = FR_APB_DATA_W;
  // Word offset inside the widest window, eight words for each of 16 streams
  localparam integer OFFSET_W = FR_STREAM_W + FR_RC_INDEX_W;

  localparam [WORD_ADDR_W-1:0] WADDR_ID = FR_REG_ID[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CTRL = FR_REG_CTRL[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_CMD = FR_REG_CMD[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_TICK_CYCLES = FR_REG_TICK_CYCLES[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_STALL_CYCLES = FR_REG_STALL_CYCLES[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_STATUS = FR_REG_STATUS[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_STREAM_CMD = FR_REG_STREAM_CMD[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_RCV_DA_HI = FR_REG_RCV_DA_HI[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_RCV_DA_LO = FR_REG_RCV_DA_LO[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_RCV_VLAN = FR_REG_RCV_VLAN[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_RCV_INSTALL = FR_REG_RCV_INSTALL[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_GEN_DA_HI = FR_REG_GEN_DA_HI[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_GEN_DA_LO = FR_REG_GEN_DA_LO[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_GEN_VLAN = FR_REG_GEN_VLAN[FR_APB_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WADDR_GEN_INSTALL = FR_REG_GEN_INSTALL[FR_APB_ADDR_W-1:2];

  // Port counter window of 32 word slots, the first FR_CNT_NUM mapped
  localparam integer CNT_INDEX_W = 5;
  localparam integer CNT_SLOTS = 1 << CNT_INDEX_W;
  localparam integer CNT_WINDOW_W = WORD_ADDR_W - CNT_INDEX_W;
  localparam [CNT_WINDOW_W-1:0] CNT_WINDOW = FR_REG_CNT_BASE[FR_APB_ADDR_W-1:CNT_INDEX_W+2];
  localparam integer CNT_LAST_INDEX = FR_CNT_NUM - 1;
  localparam [CNT_INDEX_W-1:0] CNT_LAST = CNT_LAST_INDEX[CNT_INDEX_W-1:0];

  // Pages of 64 words: tables and per-stream words, four words per stream
  localparam integer PAGE_W = 4;
  localparam integer SLOT_W = 2;
  localparam [PAGE_W-1:0] RCV_TABLE_PAGE = FR_REG_RCV_TABLE[FR_APB_ADDR_W-1:FR_APB_ADDR_W-PAGE_W];
  localparam [PAGE_W-1:0] GEN_TABLE_PAGE = FR_REG_GEN_TABLE[FR_APB_ADDR_W-1:FR_APB_ADDR_W-PAGE_W];
  localparam [PAGE_W-1:0] STREAM_PAGE = FR_REG_STREAM[FR_APB_ADDR_W-1:FR_APB_ADDR_W-PAGE_W];
  localparam [SLOT_W-1:0] SLOT_DA_HI = 2'd0;
  localparam [SLOT_W-1:0] SLOT_DA_LO = 2'd1;
  localparam [SLOT_W-1:0] SLOT_VLAN = 2'd2;
  localparam [SLOT_W-1:0] SLOT_UNUSED = 2'd3;
  localparam [SLOT_W-1:0] SLOT_RCVY_CFG = 2'd0;
  localparam [SLOT_W-1:0] SLOT_RESET_TICKS = 2'd1;
  localparam [SLOT_W-1:0] SLOT_GEN_SEQ = 2'd2;
  localparam [SLOT_W-1:0] SLOT_GEN_SENT = 2'd3;

  // Recovery counter window of 128 words, eight per stream
  localparam integer RCVY_WINDOW_W = 3;
  localparam [RCVY_WINDOW_W-1:0] RCVY_WINDOW =
      FR_REG_RCVY_CNT[FR_APB_ADDR_W-1:FR_APB_ADDR_W-RCVY_WINDOW_W];

  // Staging field widths
  localparam integer DA_HI_W = 16;
  localparam integer DA_LO_W = 32;
  localparam integer VLAN_W = FR_VID_W + 1;

  localparam [FR_TICK_CYCLES_W-1:0] TICK_ZERO = {FR_TICK_CYCLES_W{1'b0}};

  // Bus sample and address decode, loaded in every cycle. APB3 holds the
  // address from setup to access, so the access phase reads a registered
  // decode. The sample needs no reset because an access always follows the
  // setup cycle that loaded it, also across a reset.
  wire [WORD_ADDR_W-1:0] bus_waddr = paddr[FR_APB_ADDR_W-1:2];
  wire [PAGE_W-1:0] bus_page = bus_waddr[WORD_ADDR_W-1:WORD_ADDR_W-PAGE_W];
  wire [SLOT_W-1:0] bus_slot = bus_waddr[SLOT_W-1:0];
  wire bus_stream = bus_page == STREAM_PAGE;
  wire bus_rcvy_cnt = bus_waddr[WORD_ADDR_W-1:WORD_ADDR_W-RCVY_WINDOW_W] == RCVY_WINDOW;
  wire bus_staging = (bus_waddr == WADDR_RCV_DA_HI) || (bus_waddr == WADDR_RCV_DA_LO) ||
      (bus_waddr == WADDR_RCV_VLAN) || (bus_waddr == WADDR_GEN_DA_HI) ||
      (bus_waddr == WADDR_GEN_DA_LO) || (bus_waddr == WADDR_GEN_VLAN);
  wire bus_writable = (bus_waddr == WADDR_CTRL) || (bus_waddr == WADDR_CMD) ||
      (bus_waddr == WADDR_TICK_CYCLES) || (bus_waddr == WADDR_STALL_CYCLES) ||
      (bus_waddr == WADDR_STREAM_CMD) || bus_staging || (bus_waddr == WADDR_RCV_INSTALL) ||
      (bus_waddr == WADDR_GEN_INSTALL) ||
      (bus_stream && ((bus_slot == SLOT_RCVY_CFG) || (bus_slot == SLOT_RESET_TICKS)));

  reg [OFFSET_W-1:0] apb_offset_q;
  reg apb_write_q;
  reg [DATA_W-1:0] apb_wdata_q;
  reg hit_id_q;
  reg hit_ctrl_q;
  reg hit_cmd_q;
  reg hit_tick_cycles_q;
  reg hit_stall_cycles_q;
  reg hit_status_q;
  reg hit_stream_cmd_q;
  reg hit_rcv_da_hi_q;
  reg hit_rcv_da_lo_q;
  reg hit_rcv_vlan_q;
  reg hit_rcv_install_q;
  reg hit_gen_da_hi_q;
  reg hit_gen_da_lo_q;
  reg hit_gen_vlan_q;
  reg hit_gen_install_q;
  reg hit_cnt_q;
  reg hit_rcv_table_q;
  reg hit_gen_table_q;
  reg hit_stream_q;
  reg hit_rcvy_cfg_q;
  reg hit_reset_ticks_q;
  reg hit_rcvy_cnt_q;
  reg hit_writable_q;

  always @(posedge clk) begin
    apb_offset_q <= bus_waddr[OFFSET_W-1:0];
    apb_write_q <= pwrite;
    apb_wdata_q <= pwdata;
    hit_id_q <= bus_waddr == WADDR_ID;
    hit_ctrl_q <= bus_waddr == WADDR_CTRL;
    hit_cmd_q <= bus_waddr == WADDR_CMD;
    hit_tick_cycles_q <= bus_waddr == WADDR_TICK_CYCLES;
    hit_stall_cycles_q <= bus_waddr == WADDR_STALL_CYCLES;
    hit_status_q <= bus_waddr == WADDR_STATUS;
    hit_stream_cmd_q <= bus_waddr == WADDR_STREAM_CMD;
    hit_rcv_da_hi_q <= bus_waddr == WADDR_RCV_DA_HI;
    hit_rcv_da_lo_q <= bus_waddr == WADDR_RCV_DA_LO;
    hit_rcv_vlan_q <= bus_waddr == WADDR_RCV_VLAN;
    hit_rcv_install_q <= bus_waddr == WADDR_RCV_INSTALL;
    hit_gen_da_hi_q <= bus_waddr == WADDR_GEN_DA_HI;
    hit_gen_da_lo_q <= bus_waddr == WADDR_GEN_DA_LO;
    hit_gen_vlan_q <= bus_waddr == WADDR_GEN_VLAN;
    hit_gen_install_q <= bus_waddr == WADDR_GEN_INSTALL;
    hit_cnt_q          <= (bus_waddr[WORD_ADDR_W-1:CNT_INDEX_W] == CNT_WINDOW) &&
        (bus_waddr[CNT_INDEX_W-1:0] <= CNT_LAST);
    hit_rcv_table_q <= (bus_page == RCV_TABLE_PAGE) && (bus_slot != SLOT_UNUSED);
    hit_gen_table_q <= (bus_page == GEN_TABLE_PAGE) && (bus_slot != SLOT_UNUSED);
    hit_stream_q <= bus_stream;
    hit_rcvy_cfg_q <= bus_stream && (bus_slot == SLOT_RCVY_CFG);
    hit_reset_ticks_q <= bus_stream && (bus_slot == SLOT_RESET_TICKS);
    hit_rcvy_cnt_q <= bus_rcvy_cnt;
    hit_writable_q <= bus_writable;
  end

  wire apb_access = psel && penable && rst_n;
  wire [CNT_INDEX_W-1:0] cnt_index = apb_offset_q[CNT_INDEX_W-1:0];
  wire [FR_STREAM_W-1:0] page_stream = apb_offset_q[SLOT_W+:FR_STREAM_W];
  wire [SLOT_W-1:0] page_slot = apb_offset_q[SLOT_W-1:0];
  wire [FR_STREAM_W-1:0] rcvy_stream = apb_offset_q[FR_RC_INDEX_W+:FR_STREAM_W];
  wire [FR_RC_INDEX_W-1:0] rcvy_index = apb_offset_q[FR_RC_INDEX_W-1:0];

  // Value limits
  wire [FR_HIST_LEN_W-1:0] wdata_hist_len = apb_wdata_q[FR_RCFG_HIST_LSB+:FR_HIST_LEN_W];
  wire hist_len_bad = (wdata_hist_len < FR_HIST_LEN_MIN) || (wdata_hist_len > FR_HIST_LEN_MAX);
  wire tick_cycles_bad = apb_wdata_q[FR_TICK_CYCLES_W-1:0] == TICK_ZERO;
  wire stream_cmd_bad = apb_wdata_q[FR_SCMD_RESET] == apb_wdata_q[FR_SCMD_CLEAR];
  wire value_bad = (hit_rcvy_cfg_q && hist_len_bad) || (hit_tick_cycles_q && tick_cycles_bad) ||
      (hit_stream_cmd_q && stream_cmd_bad);
  wire write_bad = !hit_writable_q || value_bad;

  wire apb_write = apb_access && apb_write_q;
  wire apb_read = apb_access && !apb_write_q;
  wire write_ok = apb_write && !write_bad;

  // Engine accesses
  //
  // The request is decoded from the pins in the setup phase, so sw_valid comes
  // from a register from the first access cycle on. An access whose setup
  // phase fell in reset is requested from the access phase instead, one cycle
  // later.
  wire setup_stream_cmd = pwrite && (bus_waddr == WADDR_STREAM_CMD) &&
      (pwdata[FR_SCMD_RESET] != pwdata[FR_SCMD_CLEAR]);
  wire setup_rcvy_read = !pwrite && bus_rcvy_cnt;
  wire setup_engine = psel && !penable && (setup_stream_cmd || setup_rcvy_read);
  wire engine_access = apb_write_q ? (hit_stream_cmd_q && !stream_cmd_bad) : hit_rcvy_cnt_q;

  reg sw_request_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_request_q <= 1'b0;
    end else if (sw_done) begin
      sw_request_q <= 1'b0;
    end else if (setup_engine || (apb_access && engine_access)) begin
      sw_request_q <= 1'b1;
    end
  end

  assign sw_valid = sw_request_q;
  assign sw_op = !apb_write_q ? FR_SW_READ : apb_wdata_q[FR_SCMD_RESET] ? FR_SW_RESET : FR_SW_CLEAR;
  assign sw_stream = apb_write_q ? apb_wdata_q[FR_SCMD_STREAM_LSB+:FR_STREAM_W] : rcvy_stream;
  assign sw_index = rcvy_index;

  // APB response
  wire              access_ready = !engine_access || !penable || (sw_request_q && sw_done);
  reg  [DATA_W-1:0] read_data;

  assign pready  = rst_n && access_ready;
  assign pslverr = apb_write && write_bad;
  assign prdata  = (apb_read && access_ready) ? read_data : {DATA_W{1'b0}};

  // Control and timing registers
  reg                        ctrl_rcv_en_q;
  reg                        ctrl_gen_en_q;
  reg                        ctrl_strip_q;
  reg [       FR_MASK_W-1:0] ctrl_default_q;
  reg [FR_TICK_CYCLES_W-1:0] tick_cycles_q;
  reg                        tick_restart_q;
  reg [      FR_STALL_W-1:0] stall_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_rcv_en_q  <= FR_CTRL_RESET[FR_CTRL_RCV_EN];
      ctrl_gen_en_q  <= FR_CTRL_RESET[FR_CTRL_GEN_EN];
      ctrl_strip_q   <= FR_CTRL_RESET[FR_CTRL_STRIP];
      ctrl_default_q <= FR_CTRL_RESET[FR_CTRL_DEFAULT_LSB+:FR_MASK_W];
      tick_cycles_q  <= FR_TICK_CYCLES_RESET;
      stall_cycles_q <= FR_STALL_CYCLES_RESET;
    end else if (write_ok) begin
      if (hit_ctrl_q) begin
        ctrl_rcv_en_q  <= apb_wdata_q[FR_CTRL_RCV_EN];
        ctrl_gen_en_q  <= apb_wdata_q[FR_CTRL_GEN_EN];
        ctrl_strip_q   <= apb_wdata_q[FR_CTRL_STRIP];
        ctrl_default_q <= apb_wdata_q[FR_CTRL_DEFAULT_LSB+:FR_MASK_W];
      end
      if (hit_tick_cycles_q) tick_cycles_q <= apb_wdata_q[FR_TICK_CYCLES_W-1:0];
      if (hit_stall_cycles_q) stall_cycles_q <= apb_wdata_q[FR_STALL_W-1:0];
    end
  end

  // The prescaler restarts in the cycle the new period shows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_restart_q <= 1'b0;
    end else begin
      tick_restart_q <= write_ok && hit_tick_cycles_q;
    end
  end

  assign cfg_rcv_en        = ctrl_rcv_en_q;
  assign cfg_gen_en        = ctrl_gen_en_q;
  assign cfg_strip         = ctrl_strip_q;
  assign cfg_default_ports = ctrl_default_q;
  assign cfg_tick_cycles   = tick_cycles_q;
  assign cfg_tick_restart  = tick_restart_q;
  assign cfg_stall_cycles  = stall_cycles_q;

  // Staging registers of both tables
  reg [DA_HI_W-1:0] rcv_da_hi_q;
  reg [DA_LO_W-1:0] rcv_da_lo_q;
  reg [VLAN_W-1:0] rcv_vlan_q;
  reg [DA_HI_W-1:0] gen_da_hi_q;
  reg [DA_LO_W-1:0] gen_da_lo_q;
  reg [VLAN_W-1:0] gen_vlan_q;
  reg [FR_MASK_W-1:0] gen_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_da_hi_q <= {DA_HI_W{1'b0}};
      rcv_da_lo_q <= {DA_LO_W{1'b0}};
      rcv_vlan_q  <= {VLAN_W{1'b0}};
      gen_da_hi_q <= {DA_HI_W{1'b0}};
      gen_da_lo_q <= {DA_LO_W{1'b0}};
      gen_vlan_q  <= {VLAN_W{1'b0}};
      gen_mask_q  <= {FR_MASK_W{1'b0}};
    end else if (write_ok) begin
      if (hit_rcv_da_hi_q) rcv_da_hi_q <= apb_wdata_q[DA_HI_W-1:0];
      if (hit_rcv_da_lo_q) rcv_da_lo_q <= apb_wdata_q[DA_LO_W-1:0];
      if (hit_rcv_vlan_q) rcv_vlan_q <= apb_wdata_q[FR_VLAN_VID_LSB+:VLAN_W];
      if (hit_gen_da_hi_q) gen_da_hi_q <= apb_wdata_q[DA_HI_W-1:0];
      if (hit_gen_da_lo_q) gen_da_lo_q <= apb_wdata_q[DA_LO_W-1:0];
      if (hit_gen_vlan_q) begin
        gen_vlan_q <= apb_wdata_q[FR_VLAN_VID_LSB+:VLAN_W];
        gen_mask_q <= apb_wdata_q[FR_VLAN_MASK_LSB+:FR_MASK_W];
      end
    end
  end

  // Installs
  //
  // The strobe is high in the access cycle, so the entry changes at the edge
  // that completes the INSTALL write. An entry without a VLAN tag is
  // installed with VID 0, which is what its frames' keys carry.
  wire [VLAN_W-1:0] inst_vlan = hit_gen_install_q ? gen_vlan_q : rcv_vlan_q;
  wire inst_vlan_present = inst_vlan[FR_VLAN_PRESENT-FR_VLAN_VID_LSB];

  assign rcv_install = write_ok && hit_rcv_install_q;
  assign gen_install = write_ok && hit_gen_install_q;
  assign inst_index = apb_wdata_q[FR_INSTALL_INDEX_LSB+:FR_STREAM_W];
  assign inst_valid = apb_wdata_q[FR_INSTALL_VALID];
  assign inst_key[FR_KEY_DA_LSB+:FR_DA_W] = hit_gen_install_q ? {gen_da_hi_q, gen_da_lo_q} :
      {rcv_da_hi_q, rcv_da_lo_q};
  assign inst_key[FR_KEY_VLAN] = inst_vlan_present;
  assign inst_key[FR_KEY_VID_LSB+:FR_VID_W] = inst_vlan_present ? inst_vlan[FR_VID_W-1:0] :
      {FR_VID_W{1'b0}};
  assign inst_mask = hit_gen_install_q ? gen_mask_q : {FR_MASK_W{1'b0}};

  // Per-stream settings
  genvar gi;
  generate
    for (gi = 0; gi < FR_STREAMS; gi = gi + 1) begin : g_stream
      reg  [FR_HIST_LEN_W-1:0] hist_len_q;
      reg                      take_no_seq_q;
      reg  [   FR_TICKS_W-1:0] reset_ticks_q;
      wire                     write_stream = write_ok && (page_stream == gi);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_len_q    <= FR_HIST_LEN_RESET;
          take_no_seq_q <= 1'b0;
          reset_ticks_q <= FR_RESET_TICKS_RESET;
        end else begin
          if (write_stream && hit_rcvy_cfg_q) begin
            hist_len_q    <= wdata_hist_len;
            take_no_seq_q <= apb_wdata_q[FR_RCFG_TAKE_NO_SEQ];
          end
          if (write_stream && hit_reset_ticks_q) begin
            reset_ticks_q <= apb_wdata_q[FR_TICKS_W-1:0];
          end
        end
      end

      assign cfg_hist_len[gi*FR_HIST_LEN_W+:FR_HIST_LEN_W] = hist_len_q;
      assign cfg_take_no_seq[gi] = take_no_seq_q;
      assign cfg_reset_ticks[gi*FR_TICKS_W+:FR_TICKS_W] = reset_ticks_q;
    end
  endgenerate

  // Counter clear, at the edge that completes the CMD write
  wire cnt_clear = write_ok && hit_cmd_q && apb_wdata_q[FR_CMD_CNT_CLEAR];

  // Counter events, registered before they count so that each increment has
  // the whole cycle. The strobes of the clear's cycle and of the cycle before
  // still count after the clear.
  wire [FR_CNT_NUM-1:0] cnt_event;
  reg [FR_CNT_NUM-1:0] cnt_event_q;
  wire decision_a = decision_valid && !decision_port;
  wire decision_b = decision_valid && decision_port;
  wire decision_unmatched = decision_pass && !decision_matched;

  assign cnt_event[FR_CNT_A_FRAMES] = a_cnt_frame;
  assign cnt_event[FR_CNT_A_BAD] = a_cnt_bad;
  assign cnt_event[FR_CNT_A_NO_ROOM] = a_cnt_no_room;
  assign cnt_event[FR_CNT_A_OVERSIZE] = a_cnt_oversize;
  assign cnt_event[FR_CNT_A_ENC_ERR] = decision_a && decision_encoding_err;
  assign cnt_event[FR_CNT_A_UNMATCHED] = decision_a && decision_unmatched;
  assign cnt_event[FR_CNT_B_FRAMES] = b_cnt_frame;
  assign cnt_event[FR_CNT_B_BAD] = b_cnt_bad;
  assign cnt_event[FR_CNT_B_NO_ROOM] = b_cnt_no_room;
  assign cnt_event[FR_CNT_B_OVERSIZE] = b_cnt_oversize;
  assign cnt_event[FR_CNT_B_ENC_ERR] = decision_b && decision_encoding_err;
  assign cnt_event[FR_CNT_B_UNMATCHED] = decision_b && decision_unmatched;
  assign cnt_event[FR_CNT_GEN_FRAMES] = gen_cnt_frame;
  assign cnt_event[FR_CNT_GEN_ABORT] = gen_cnt_abort;
  assign cnt_event[FR_CNT_GEN_LEN_ERR] = gen_cnt_len_err;
  assign cnt_event[FR_CNT_GEN_UNMATCHED] = gen_cnt_unmatched;
  assign cnt_event[FR_CNT_A_SENT] = a_cnt_sent;
  assign cnt_event[FR_CNT_A_SKIPPED] = a_cnt_skipped;
  assign cnt_event[FR_CNT_B_SENT] = b_cnt_sent;
  assign cnt_event[FR_CNT_B_SKIPPED] = b_cnt_skipped;

  // The sent strobe follows the commit by one cycle, and the sequence
  // generator gives a frame committed at its stream's install edge or the edge
  // before to the old stream. Its strobe, in the install cycle or the one
  // after, is dropped with the count.
  reg  [FR_STREAMS-1:0] sent_event_q;
  reg  [FR_STREAMS-1:0] sent_reset_q;
  wire [FR_STREAMS-1:0] sent_event;
  wire [FR_STREAMS-1:0] sent_reset;

  generate
    for (gi = 0; gi < FR_STREAMS; gi = gi + 1) begin : g_sent_event
      assign sent_reset[gi] = gen_install && (inst_index == gi);
      assign sent_event[gi] = gen_cnt_sent_valid && (gen_cnt_sent_stream == gi) &&
          !sent_reset[gi] && !sent_reset_q[gi];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event_q  <= {FR_CNT_NUM{1'b0}};
      sent_event_q <= {FR_STREAMS{1'b0}};
      sent_reset_q <= {FR_STREAMS{1'b0}};
    end else begin
      cnt_event_q  <= cnt_event;
      sent_event_q <= sent_event;
      sent_reset_q <= sent_reset;
    end
  end

  // Port counters
  wire [CNT_SLOTS*FR_CNT_W-1:0] cnt_value;

  generate
    for (gi = 0; gi < CNT_SLOTS; gi = gi + 1) begin : g_cnt
      if (gi < FR_CNT_NUM) begin : g_used
        reg [FR_CNT_W-1:0] count_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {FR_CNT_W{1'b0}};
          end else if (cnt_clear) begin
            count_q <= {{(FR_CNT_W - 1) {1'b0}}, cnt_event_q[gi]};
          end else if (cnt_event_q[gi]) begin
            count_q <= count_q + 1'b1;
          end
        end

        assign cnt_value[gi*FR_CNT_W+:FR_CNT_W] = count_q;
      end else begin : g_unused
        assign cnt_value[gi*FR_CNT_W+:FR_CNT_W] = {FR_CNT_W{1'b0}};
      end
    end
  endgenerate

  // Sent frames per generation stream
  wire [FR_STREAMS*FR_CNT_W-1:0] sent_value;

  generate
    for (gi = 0; gi < FR_STREAMS; gi = gi + 1) begin : g_sent
      reg [FR_CNT_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {FR_CNT_W{1'b0}};
        end else if (sent_reset[gi]) begin
          count_q <= {FR_CNT_W{1'b0}};
        end else if (cnt_clear) begin
          count_q <= {{(FR_CNT_W - 1) {1'b0}}, sent_event_q[gi]};
        end else if (sent_event_q[gi]) begin
          count_q <= count_q + 1'b1;
        end
      end

      assign sent_value[gi*FR_CNT_W+:FR_CNT_W] = count_q;
    end
  endgenerate

  // Table read-back
  wire [FR_ENTRY_W-1:0] rcv_entry = rcv_table[page_stream*FR_ENTRY_W+:FR_ENTRY_W];
  wire [FR_ENTRY_W-1:0] gen_entry = gen_table[page_stream*FR_ENTRY_W+:FR_ENTRY_W];
  wire [FR_EPOCH_W-1:0] rcv_epoch = rcv_epochs[page_stream*FR_EPOCH_W+:FR_EPOCH_W];
  wire [FR_EPOCH_W-1:0] gen_epoch = gen_epochs[page_stream*FR_EPOCH_W+:FR_EPOCH_W];
  wire [FR_ENTRY_W-1:0] table_entry = hit_gen_table_q ? gen_entry : rcv_entry;
  wire [FR_EPOCH_W-1:0] table_epoch = hit_gen_table_q ? gen_epoch : rcv_epoch;
  wire [FR_KEY_W-1:0] table_key = table_entry[FR_ENTRY_KEY_LSB+:FR_KEY_W];
  reg [DATA_W-1:0] table_data;

  always @(*) begin
    table_data = {DATA_W{1'b0}};
    case (page_slot)
      SLOT_DA_HI: begin
        table_data[DA_HI_W-1:0] = table_key[FR_KEY_DA_LSB+DA_LO_W+:DA_HI_W];
        table_data[FR_TABLE_EPOCH_LSB+:FR_EPOCH_W] = table_epoch;
        table_data[FR_TABLE_VALID] = table_entry[FR_ENTRY_VALID];
      end
      SLOT_DA_LO: table_data = table_key[FR_KEY_DA_LSB+:DA_LO_W];
      SLOT_VLAN: begin
        table_data[FR_VLAN_VID_LSB+:FR_VID_W] = table_key[FR_KEY_VID_LSB+:FR_VID_W];
        table_data[FR_VLAN_PRESENT] = table_key[FR_KEY_VLAN];
        table_data[FR_VLAN_MASK_LSB+:FR_MASK_W] = table_entry[FR_ENTRY_MASK_LSB+:FR_MASK_W];
      end
      default: ;
    endcase
  end

  // Per-stream words
  reg [DATA_W-1:0] stream_data;

  always @(*) begin
    stream_data = {DATA_W{1'b0}};
    case (page_slot)
      SLOT_RCVY_CFG: begin
        stream_data[FR_RCFG_HIST_LSB+:FR_HIST_LEN_W] =
            cfg_hist_len[page_stream*FR_HIST_LEN_W+:FR_HIST_LEN_W];
        stream_data[FR_RCFG_TAKE_NO_SEQ] = cfg_take_no_seq[page_stream];
      end
      SLOT_RESET_TICKS: begin
        stream_data[FR_TICKS_W-1:0] = cfg_reset_ticks[page_stream*FR_TICKS_W+:FR_TICKS_W];
      end
      SLOT_GEN_SEQ: stream_data[FR_SEQ_W-1:0] = gen_seq[page_stream*FR_SEQ_W+:FR_SEQ_W];
      SLOT_GEN_SENT: stream_data = sent_value[page_stream*FR_CNT_W+:FR_CNT_W];
      default: ;
    endcase
  end

  // Read mux
  always @(*) begin
    read_data = {DATA_W{1'b0}};
    if (hit_id_q) read_data = FR_ID_VALUE;
    if (hit_ctrl_q) begin
      read_data[FR_CTRL_RCV_EN] = ctrl_rcv_en_q;
      read_data[FR_CTRL_GEN_EN] = ctrl_gen_en_q;
      read_data[FR_CTRL_STRIP] = ctrl_strip_q;
      read_data[FR_CTRL_DEFAULT_LSB+:FR_MASK_W] = ctrl_default_q;
    end
    if (hit_tick_cycles_q) read_data[FR_TICK_CYCLES_W-1:0] = tick_cycles_q;
    if (hit_stall_cycles_q) read_data[FR_STALL_W-1:0] = stall_cycles_q;
    if (hit_status_q) begin
      read_data[FR_STATUS_DISCARD_A] = discard_mode[FR_MASK_A];
      read_data[FR_STATUS_DISCARD_B] = discard_mode[FR_MASK_B];
    end
    if (hit_rcv_da_hi_q) read_data[DA_HI_W-1:0] = rcv_da_hi_q;
    if (hit_rcv_da_lo_q) read_data = rcv_da_lo_q;
    if (hit_rcv_vlan_q) read_data[FR_VLAN_VID_LSB+:VLAN_W] = rcv_vlan_q;
    if (hit_gen_da_hi_q) read_data[DA_HI_W-1:0] = gen_da_hi_q;
    if (hit_gen_da_lo_q) read_data = gen_da_lo_q;
    if (hit_gen_vlan_q) begin
      read_data[FR_VLAN_VID_LSB+:VLAN_W] = gen_vlan_q;
      read_data[FR_VLAN_MASK_LSB+:FR_MASK_W] = gen_mask_q;
    end
    if (hit_cnt_q) read_data = cnt_value[cnt_index*FR_CNT_W+:FR_CNT_W];
    if (hit_rcv_table_q || hit_gen_table_q) read_data = table_data;
    if (hit_stream_q) read_data = stream_data;
    if (hit_rcvy_cnt_q) read_data = sw_rdata;
  end

endmodule
