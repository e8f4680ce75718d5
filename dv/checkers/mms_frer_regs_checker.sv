// Bound assertions for mms_frer_regs

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_regs_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          psel,
    input logic          penable,
    input logic          pwrite,
    input logic [  11:0] paddr,
    input logic [  31:0] pwdata,
    input logic [  31:0] prdata,
    input logic          pready,
    input logic          pslverr,
    input logic          cfg_rcv_en,
    input logic          cfg_gen_en,
    input logic          cfg_strip,
    input logic [   1:0] cfg_default_ports,
    input logic [  19:0] cfg_tick_cycles,
    input logic          cfg_tick_restart,
    input logic [  19:0] cfg_stall_cycles,
    input logic [  95:0] cfg_hist_len,
    input logic [ 255:0] cfg_reset_ticks,
    input logic [  15:0] cfg_take_no_seq,
    input logic          rcv_install,
    input logic          gen_install,
    input logic [   3:0] inst_index,
    input logic          inst_valid,
    input logic [  60:0] inst_key,
    input logic [   1:0] inst_mask,
    input logic [1023:0] rcv_table,
    input logic [1023:0] gen_table,
    input logic [  31:0] rcv_epochs,
    input logic [  31:0] gen_epochs,
    input logic [ 255:0] gen_seq,
    input logic [   1:0] discard_mode,
    input logic          sw_valid,
    input logic [   1:0] sw_op,
    input logic [   3:0] sw_stream,
    input logic [   2:0] sw_index,
    input logic          sw_done,
    input logic [  31:0] sw_rdata,
    input logic          a_cnt_frame,
    input logic          a_cnt_bad,
    input logic          a_cnt_no_room,
    input logic          a_cnt_oversize,
    input logic          b_cnt_frame,
    input logic          b_cnt_bad,
    input logic          b_cnt_no_room,
    input logic          b_cnt_oversize,
    input logic          decision_valid,
    input logic          decision_port,
    input logic          decision_pass,
    input logic          decision_matched,
    input logic          decision_encoding_err,
    input logic          gen_cnt_frame,
    input logic          gen_cnt_abort,
    input logic          gen_cnt_len_err,
    input logic          gen_cnt_unmatched,
    input logic          gen_cnt_sent_valid,
    input logic [   3:0] gen_cnt_sent_stream,
    input logic          a_cnt_sent,
    input logic          a_cnt_skipped,
    input logic          b_cnt_sent,
    input logic          b_cnt_skipped,
    input logic [1023:0] cnt_value,
    input logic [ 511:0] sent_value
);

  // The shared includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  `include "mms_frer_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Longest engine access, the specification's bound from the first access
  // cycle to pready. The engine's own worst case, with one-beat frames on both
  // ports in every cycle and all 16 timer expiries waiting ahead, is 74.
  localparam int ENGINE_ACCESS_MAX = 96;

  // Access decode, from the register map and the access-phase pins
  logic access;
  logic done;
  logic wr;
  logic rd;
  logic [11:0] word_addr;
  int stream;
  int slot;
  logic is_cnt;
  logic is_rcv_table;
  logic is_gen_table;
  logic is_stream;
  logic is_rcvy_cnt;
  logic is_writable;
  logic value_bad;
  logic write_refused;
  logic engine_access;
  logic cnt_clear;
  logic [5:0] hist_value;

  assign access = psel && penable;
  assign done = access && pready;
  assign wr = done && pwrite;
  assign rd = done && !pwrite;
  assign word_addr = {paddr[11:2], 2'b00};
  assign stream = int'(word_addr[7:4]);
  assign slot = int'(word_addr[3:2]);
  assign is_cnt = int'(word_addr) >= int'(FR_REG_CNT_BASE) &&
      int'(word_addr) < int'(FR_REG_CNT_BASE) + 4 * FR_CNT_NUM;
  assign is_rcv_table = word_addr[11:8] == FR_REG_RCV_TABLE[11:8] && slot != 3;
  assign is_gen_table = word_addr[11:8] == FR_REG_GEN_TABLE[11:8] && slot != 3;
  assign is_stream = word_addr[11:8] == FR_REG_STREAM[11:8];
  assign is_rcvy_cnt = word_addr >= FR_REG_RCVY_CNT && word_addr < FR_REG_RCVY_CNT + 12'h200;
  assign is_writable = (is_stream && slot < 2) || word_addr inside {FR_REG_CTRL, FR_REG_CMD,
      FR_REG_TICK_CYCLES, FR_REG_STALL_CYCLES, FR_REG_STREAM_CMD, FR_REG_RCV_DA_HI,
      FR_REG_RCV_DA_LO, FR_REG_RCV_VLAN, FR_REG_RCV_INSTALL, FR_REG_GEN_DA_HI, FR_REG_GEN_DA_LO,
      FR_REG_GEN_VLAN, FR_REG_GEN_INSTALL};
  assign hist_value = pwdata[5:0];

  always_comb begin
    value_bad = 1'b0;
    if (word_addr == FR_REG_TICK_CYCLES) value_bad = pwdata[19:0] == '0;
    if (word_addr == FR_REG_STREAM_CMD) value_bad = pwdata[FR_SCMD_RESET] == pwdata[FR_SCMD_CLEAR];
    if (is_stream && slot == 0) value_bad = hist_value < 2 || hist_value > 32;
  end

  assign write_refused = !is_writable || value_bad;
  assign engine_access = pwrite ? (word_addr == FR_REG_STREAM_CMD && !value_bad) : is_rcvy_cnt;
  assign cnt_clear = wr && !pslverr && word_addr == FR_REG_CMD && pwdata[FR_CMD_CNT_CLEAR];

  // APB3 slave timing
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0);

  a_slverr_in_access :
  assert property (@(posedge clk) pslverr |-> done);

  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !rd |-> prdata == '0);

  a_ready_outside_access :
  assert property (@(posedge clk) !access |-> pready == rst_n);

  a_ready_without_engine :
  assert property (@(posedge clk) disable iff (!rst_n) access && !engine_access |-> pready);

  a_engine_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |-> ##[1:ENGINE_ACCESS_MAX] pready);

  // APB3 master rules this slave relies on
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      {paddr, pwrite, pwdata}
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata}
  ));

  // Responses
  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) wr |-> pslverr == write_refused);

  a_read_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) rd |-> !pslverr);

  a_read_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == FR_REG_ID |-> prdata == FR_ID_VALUE);

  a_read_write_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr inside {FR_REG_CMD, FR_REG_STREAM_CMD, FR_REG_RCV_INSTALL, FR_REG_GEN_INSTALL}
      |-> prdata == '0);

  a_read_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && !is_writable && !is_cnt && !is_rcv_table && !is_gen_table && !is_stream &&
      !is_rcvy_cnt && !(word_addr inside {FR_REG_ID, FR_REG_STATUS}) |-> prdata == '0);

  a_read_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == FR_REG_CTRL |-> prdata == {
    26'd0, cfg_default_ports, 1'b0, cfg_strip, cfg_gen_en, cfg_rcv_en
  });

  a_read_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_cnt |-> prdata == cnt_value[(word_addr-FR_REG_CNT_BASE)*8+:32]);

  a_read_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_stream && slot == 3 |-> prdata == sent_value[stream*32+:32]);

  // Table read-back, from the installed entry {valid, mask, key} and its epoch
  logic [63:0] entry;
  logic [ 1:0] epoch;
  logic [31:0] table_word;

  assign entry = is_gen_table ? gen_table[stream*64+:64] : rcv_table[stream*64+:64];
  assign epoch = is_gen_table ? gen_epochs[stream*2+:2] : rcv_epochs[stream*2+:2];

  always_comb begin
    case (slot)
      0: table_word = {entry[FR_ENTRY_VALID], 5'd0, epoch, 8'd0, entry[60:45]};
      1: table_word = entry[44:13];
      default: table_word = {14'd0, entry[FR_ENTRY_MASK_LSB+:2], 3'd0, entry[12:0]};
    endcase
  end

  a_read_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && (is_rcv_table || is_gen_table) |-> prdata == table_word);

  a_read_stream_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && is_stream && slot < 3 |-> prdata == (slot == 0 ? {
    23'd0, cfg_take_no_seq[stream], 2'd0, cfg_hist_len[stream*6+:6]
  } : slot == 1 ? {
    16'd0, cfg_reset_ticks[stream*16+:16]
  } : {
    16'd0, gen_seq[stream*16+:16]
  }));

  a_read_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr == FR_REG_STATUS |-> prdata == {30'd0, discard_mode});

  a_read_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd && word_addr inside {FR_REG_TICK_CYCLES, FR_REG_STALL_CYCLES} |->
      prdata == {12'd0, (word_addr == FR_REG_TICK_CYCLES) ? cfg_tick_cycles : cfg_stall_cycles});

  a_read_engine :
  assert property (@(posedge clk) disable iff (!rst_n) rd && is_rcvy_cnt |-> prdata == sw_rdata);

  // Software events: held until done, dropped after, fields from the access
  a_sw_only_in_engine_access :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid |-> access && engine_access);

  a_sw_held :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid && !sw_done |=> sw_valid && $stable(
      {sw_op, sw_stream, sw_index}
  ));

  a_sw_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid && sw_done |-> pready);

  a_sw_request_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && engine_access && !sw_valid && $past(
      rst_n
  ) |=> sw_valid);

  a_sw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid |->
      (pwrite ? (sw_op == (pwdata[FR_SCMD_RESET] ? FR_SW_RESET : FR_SW_CLEAR) &&
                 sw_stream == pwdata[3:0]) :
                (sw_op == FR_SW_READ && sw_stream == paddr[8:5] && sw_index == paddr[4:2])));

  // Installs, at the edge that completes the INSTALL write
  a_rcv_install :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_install == (wr && word_addr == FR_REG_RCV_INSTALL));

  a_gen_install :
  assert property (@(posedge clk) disable iff (!rst_n) gen_install == (wr && word_addr == FR_REG_GEN_INSTALL));

  a_install_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_install || gen_install |-> inst_index == pwdata[3:0] && inst_valid == pwdata[FR_INSTALL_VALID] &&
      (inst_key[FR_KEY_VLAN] || inst_key[FR_VID_W-1:0] == '0) && (gen_install || inst_mask == '0));

  // Configuration
  logic [412:0] settings_now;
  assign settings_now = {
    cfg_rcv_en,
    cfg_gen_en,
    cfg_strip,
    cfg_default_ports,
    cfg_tick_cycles,
    cfg_stall_cycles,
    cfg_hist_len,
    cfg_take_no_seq,
    cfg_reset_ticks
  };

  a_settings_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr && !pslverr && is_writable) |=> $stable(
      settings_now
  ));

  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == FR_REG_CTRL |=> {cfg_default_ports, cfg_strip, cfg_gen_en, cfg_rcv_en} ==
      {$past(
      pwdata[5:4]
  ), $past(
      pwdata[2:0]
  )});

  a_tick_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && word_addr == FR_REG_TICK_CYCLES && !pslverr |=> cfg_tick_cycles == $past(
      pwdata[19:0]
  ) && cfg_tick_restart);

  a_tick_restart_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr && word_addr == FR_REG_TICK_CYCLES && !pslverr) |=> !cfg_tick_restart);

  a_hist_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && is_stream && slot == 0 && !pslverr |=> cfg_hist_len[$past(
      stream
  )*6+:6] == $past(
      hist_value
  ) && cfg_take_no_seq[$past(
      stream
  )] == $past(
      pwdata[FR_RCFG_TAKE_NO_SEQ]
  ));

  for (genvar i = 0; i < FR_STREAMS; i++) begin : g_hist
    a_hist_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_hist_len[i*6+:6] >= 2 && cfg_hist_len[i*6+:6] <= 32);
  end

  a_reset_ticks_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && is_stream && slot == 1 |=> cfg_reset_ticks[$past(
      stream
  )*16+:16] == $past(
      pwdata[15:0]
  ));

  a_reset_values :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> {cfg_default_ports, cfg_strip, cfg_gen_en, cfg_rcv_en} ==
      {FR_CTRL_RESET[5:4], FR_CTRL_RESET[2:0]} && cfg_tick_cycles == FR_TICK_CYCLES_RESET &&
      cfg_stall_cycles == FR_STALL_CYCLES_RESET && cfg_hist_len == {16{FR_HIST_LEN_RESET}} &&
      cfg_reset_ticks == {16{FR_RESET_TICKS_RESET}} && cfg_take_no_seq == '0 && !sw_valid &&
      !cfg_tick_restart);

  // Counters against a shadow of the next value. Events count at the edge
  // after their cycle, so a clear keeps the event registered at its edge. A
  // sent count restarts at an install of its stream, which drops the sent
  // strobes of the install cycle and the cycle after.
  logic [FR_CNT_NUM-1:0] cnt_event;
  logic [FR_CNT_NUM-1:0] cnt_event_q;
  logic [FR_STREAMS-1:0] sent_event_q;
  logic [FR_STREAMS-1:0] sent_restart;
  logic [FR_STREAMS-1:0] sent_restart_q;
  logic decision_a;
  logic decision_b;

  assign decision_a = decision_valid && !decision_port;
  assign decision_b = decision_valid && decision_port;
  assign cnt_event = {
    b_cnt_skipped,
    b_cnt_sent,
    a_cnt_skipped,
    a_cnt_sent,
    gen_cnt_unmatched,
    gen_cnt_len_err,
    gen_cnt_abort,
    gen_cnt_frame,
    decision_b && decision_pass && !decision_matched,
    decision_b && decision_encoding_err,
    b_cnt_oversize,
    b_cnt_no_room,
    b_cnt_bad,
    b_cnt_frame,
    decision_a && decision_pass && !decision_matched,
    decision_a && decision_encoding_err,
    a_cnt_oversize,
    a_cnt_no_room,
    a_cnt_bad,
    a_cnt_frame
  };

  for (genvar i = 0; i < FR_STREAMS; i++) begin : g_sent_restart
    assign sent_restart[i] = gen_install && inst_index == 4'(i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event_q <= '0;
      sent_event_q <= '0;
      sent_restart_q <= '0;
    end else begin
      cnt_event_q <= cnt_event;
      sent_restart_q <= sent_restart;
      for (int i = 0; i < FR_STREAMS; i++) begin
        sent_event_q[i] <= gen_cnt_sent_valid && gen_cnt_sent_stream == 4'(i) &&
            !sent_restart[i] && !sent_restart_q[i];
      end
    end
  end

  for (genvar i = 0; i < 32; i++) begin : g_cnt
    logic [31:0] count;

    assign count = cnt_value[i*32+:32];

    if (i < FR_CNT_NUM) begin : g_used
      logic [31:0] next_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) next_q <= '0;
        else if (cnt_clear) next_q <= 32'(cnt_event_q[i]);
        else next_q <= count + 32'(cnt_event_q[i]);
      end

      a_count_next :
      assert property (@(posedge clk) disable iff (!rst_n) count == next_q);

      a_count_wraps :
      assert property (@(posedge clk) disable iff (!rst_n)
          count == '1 && cnt_event_q[i] && !cnt_clear |=> count == '0);

      c_count_event :
      cover property (@(posedge clk) disable iff (!rst_n) cnt_event[i]);
    end else begin : g_unused
      a_slot_zero :
      assert property (@(posedge clk) count == '0);
    end
  end

  for (genvar i = 0; i < FR_STREAMS; i++) begin : g_sent
    logic [31:0] count;
    logic [31:0] next_q;

    assign count = sent_value[i*32+:32];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) next_q <= '0;
      else if (sent_restart[i]) next_q <= '0;
      else if (cnt_clear) next_q <= 32'(sent_event_q[i]);
      else next_q <= count + 32'(sent_event_q[i]);
    end

    a_sent_next :
    assert property (@(posedge clk) disable iff (!rst_n) count == next_q);

    a_sent_wraps :
    assert property (@(posedge clk) disable iff (!rst_n)
        count == '1 && sent_event_q[i] && !cnt_clear && !sent_restart[i] |=> count == '0);
  end

  // Coverage
  c_engine_read :
  cover property (@(posedge clk) disable iff (!rst_n) rd && is_rcvy_cnt);
  c_stream_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) wr && word_addr == FR_REG_STREAM_CMD && !pslverr);
  c_refused_hist :
  cover property (@(posedge clk) disable iff (!rst_n) wr && is_stream && slot == 0 && pslverr);
  c_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_clear && cnt_event_q != '0);
  c_install_with_sent :
  cover property (@(posedge clk) disable iff (!rst_n) gen_install && gen_cnt_sent_valid);

endmodule

bind mms_frer_regs mms_frer_regs_checker u_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .cfg_rcv_en           (cfg_rcv_en),
    .cfg_gen_en           (cfg_gen_en),
    .cfg_strip            (cfg_strip),
    .cfg_default_ports    (cfg_default_ports),
    .cfg_tick_cycles      (cfg_tick_cycles),
    .cfg_tick_restart     (cfg_tick_restart),
    .cfg_stall_cycles     (cfg_stall_cycles),
    .cfg_hist_len         (cfg_hist_len),
    .cfg_reset_ticks      (cfg_reset_ticks),
    .cfg_take_no_seq      (cfg_take_no_seq),
    .rcv_install          (rcv_install),
    .gen_install          (gen_install),
    .inst_index           (inst_index),
    .inst_valid           (inst_valid),
    .inst_key             (inst_key),
    .inst_mask            (inst_mask),
    .rcv_table            (rcv_table),
    .gen_table            (gen_table),
    .rcv_epochs           (rcv_epochs),
    .gen_epochs           (gen_epochs),
    .gen_seq              (gen_seq),
    .discard_mode         (discard_mode),
    .sw_valid             (sw_valid),
    .sw_op                (sw_op),
    .sw_stream            (sw_stream),
    .sw_index             (sw_index),
    .sw_done              (sw_done),
    .sw_rdata             (sw_rdata),
    .a_cnt_frame          (a_cnt_frame),
    .a_cnt_bad            (a_cnt_bad),
    .a_cnt_no_room        (a_cnt_no_room),
    .a_cnt_oversize       (a_cnt_oversize),
    .b_cnt_frame          (b_cnt_frame),
    .b_cnt_bad            (b_cnt_bad),
    .b_cnt_no_room        (b_cnt_no_room),
    .b_cnt_oversize       (b_cnt_oversize),
    .decision_valid       (decision_valid),
    .decision_port        (decision_port),
    .decision_pass        (decision_pass),
    .decision_matched     (decision_matched),
    .decision_encoding_err(decision_encoding_err),
    .gen_cnt_frame        (gen_cnt_frame),
    .gen_cnt_abort        (gen_cnt_abort),
    .gen_cnt_len_err      (gen_cnt_len_err),
    .gen_cnt_unmatched    (gen_cnt_unmatched),
    .gen_cnt_sent_valid   (gen_cnt_sent_valid),
    .gen_cnt_sent_stream  (gen_cnt_sent_stream),
    .a_cnt_sent           (a_cnt_sent),
    .a_cnt_skipped        (a_cnt_skipped),
    .b_cnt_sent           (b_cnt_sent),
    .b_cnt_skipped        (b_cnt_skipped),
    .cnt_value            (cnt_value),
    .sent_value           (sent_value)
);
