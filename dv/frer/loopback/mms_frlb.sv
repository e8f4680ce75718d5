// Two replication blocks joined by two line paths: the near one replicates host frames, the far one eliminates
`timescale 1ns / 1ps

module mms_frlb;
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned edge_no;
  always #1.6 clk = ~clk;
  always @(posedge clk) edge_no <= edge_no + 1;

  // Host to the near block
  logic gen_tvalid, gen_tready, gen_tlast;
  logic [31:0] gen_tdata;
  logic [ 3:0] gen_tkeep;
  logic [15:0] gen_tuser;

  // Near egresses
  logic a_tvalid, a_tready, a_tlast, b_tvalid, b_tready, b_tlast;
  logic [31:0] a_tdata, b_tdata;
  logic [3:0] a_tkeep, b_tkeep;
  logic [15:0] a_tuser, b_tuser;

  // Far line ports
  logic fa_tvalid, fa_tready, fa_tlast, fb_tvalid, fb_tready, fb_tlast;
  logic [31:0] fa_tdata, fb_tdata;
  logic [3:0] fa_tkeep, fb_tkeep;
  logic [71:0] fa_tuser, fb_tuser;

  // Far block to the host
  logic rcv_tvalid, rcv_tready, rcv_tlast;
  logic [31:0] rcv_tdata;
  logic [ 3:0] rcv_tkeep;
  logic [79:0] rcv_tuser;

  // Ports left idle: near receive side, far send side
  logic near_rcv_tvalid, near_rcv_tlast, far_a_tvalid, far_a_tlast, far_b_tvalid, far_b_tlast;
  logic [31:0] near_rcv_tdata, far_a_tdata, far_b_tdata;
  logic [3:0] near_rcv_tkeep, far_a_tkeep, far_b_tkeep;
  logic [79:0] near_rcv_tuser;
  logic [15:0] far_a_tuser, far_b_tuser;
  logic near_sa_tready, near_sb_tready, far_gen_tready;

  // Registers
  logic n_psel, n_penable, n_pwrite, n_pready, n_pslverr;
  logic [11:0] n_paddr;
  logic [31:0] n_pwdata, n_prdata;
  logic f_psel, f_penable, f_pwrite, f_pready, f_pslverr;
  logic [11:0] f_paddr;
  logic [31:0] f_pwdata, f_prdata;

  mms_frer u_near (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_a_tvalid  (1'b0),
      .s_a_tready  (near_sa_tready),
      .s_a_tdata   (32'd0),
      .s_a_tkeep   (4'd0),
      .s_a_tlast   (1'b0),
      .s_a_tuser   (72'd0),
      .s_b_tvalid  (1'b0),
      .s_b_tready  (near_sb_tready),
      .s_b_tdata   (32'd0),
      .s_b_tkeep   (4'd0),
      .s_b_tlast   (1'b0),
      .s_b_tuser   (72'd0),
      .m_rcv_tvalid(near_rcv_tvalid),
      .m_rcv_tready(1'b1),
      .m_rcv_tdata (near_rcv_tdata),
      .m_rcv_tkeep (near_rcv_tkeep),
      .m_rcv_tlast (near_rcv_tlast),
      .m_rcv_tuser (near_rcv_tuser),
      .s_gen_tvalid(gen_tvalid),
      .s_gen_tready(gen_tready),
      .s_gen_tdata (gen_tdata),
      .s_gen_tkeep (gen_tkeep),
      .s_gen_tlast (gen_tlast),
      .s_gen_tuser (gen_tuser),
      .m_a_tvalid  (a_tvalid),
      .m_a_tready  (a_tready),
      .m_a_tdata   (a_tdata),
      .m_a_tkeep   (a_tkeep),
      .m_a_tlast   (a_tlast),
      .m_a_tuser   (a_tuser),
      .m_b_tvalid  (b_tvalid),
      .m_b_tready  (b_tready),
      .m_b_tdata   (b_tdata),
      .m_b_tkeep   (b_tkeep),
      .m_b_tlast   (b_tlast),
      .m_b_tuser   (b_tuser),
      .psel        (n_psel),
      .penable     (n_penable),
      .pwrite      (n_pwrite),
      .paddr       (n_paddr),
      .pwdata      (n_pwdata),
      .prdata      (n_prdata),
      .pready      (n_pready),
      .pslverr     (n_pslverr)
  );

  mms_frer u_far (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_a_tvalid  (fa_tvalid),
      .s_a_tready  (fa_tready),
      .s_a_tdata   (fa_tdata),
      .s_a_tkeep   (fa_tkeep),
      .s_a_tlast   (fa_tlast),
      .s_a_tuser   (fa_tuser),
      .s_b_tvalid  (fb_tvalid),
      .s_b_tready  (fb_tready),
      .s_b_tdata   (fb_tdata),
      .s_b_tkeep   (fb_tkeep),
      .s_b_tlast   (fb_tlast),
      .s_b_tuser   (fb_tuser),
      .m_rcv_tvalid(rcv_tvalid),
      .m_rcv_tready(rcv_tready),
      .m_rcv_tdata (rcv_tdata),
      .m_rcv_tkeep (rcv_tkeep),
      .m_rcv_tlast (rcv_tlast),
      .m_rcv_tuser (rcv_tuser),
      .s_gen_tvalid(1'b0),
      .s_gen_tready(far_gen_tready),
      .s_gen_tdata (32'd0),
      .s_gen_tkeep (4'd0),
      .s_gen_tlast (1'b0),
      .s_gen_tuser (16'd0),
      .m_a_tvalid  (far_a_tvalid),
      .m_a_tready  (1'b1),
      .m_a_tdata   (far_a_tdata),
      .m_a_tkeep   (far_a_tkeep),
      .m_a_tlast   (far_a_tlast),
      .m_a_tuser   (far_a_tuser),
      .m_b_tvalid  (far_b_tvalid),
      .m_b_tready  (1'b1),
      .m_b_tdata   (far_b_tdata),
      .m_b_tkeep   (far_b_tkeep),
      .m_b_tlast   (far_b_tlast),
      .m_b_tuser   (far_b_tuser),
      .psel        (f_psel),
      .penable     (f_penable),
      .pwrite      (f_pwrite),
      .paddr       (f_paddr),
      .pwdata      (f_pwdata),
      .prdata      (f_prdata),
      .pready      (f_pready),
      .pslverr     (f_pslverr)
  );

  mms_txlb_source u_host (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(gen_tvalid),
      .tready(gen_tready),
      .tdata (gen_tdata),
      .tkeep (gen_tkeep),
      .tlast (gen_tlast),
      .tuser (gen_tuser)
  );

  mms_frlb_tap #(
      .PORT(PORT_A)
  ) u_tap_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (a_tvalid),
      .tready (a_tready),
      .tdata  (a_tdata),
      .tkeep  (a_tkeep),
      .tlast  (a_tlast),
      .tuser  (a_tuser)
  );

  mms_frlb_tap #(
      .PORT(PORT_B)
  ) u_tap_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (b_tvalid),
      .tready (b_tready),
      .tdata  (b_tdata),
      .tkeep  (b_tkeep),
      .tlast  (b_tlast),
      .tuser  (b_tuser)
  );

  mms_frlb_path #(
      .PORT(PORT_A)
  ) u_path_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .edge_no (edge_no),
      .m_tready(a_tready),
      .s_tvalid(fa_tvalid),
      .s_tready(fa_tready),
      .s_tdata (fa_tdata),
      .s_tkeep (fa_tkeep),
      .s_tlast (fa_tlast),
      .s_tuser (fa_tuser)
  );

  mms_frlb_path #(
      .PORT(PORT_B)
  ) u_path_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .edge_no (edge_no),
      .m_tready(b_tready),
      .s_tvalid(fb_tvalid),
      .s_tready(fb_tready),
      .s_tdata (fb_tdata),
      .s_tkeep (fb_tkeep),
      .s_tlast (fb_tlast),
      .s_tuser (fb_tuser)
  );

  mms_frlb_watch #(
      .PORT(PORT_A)
  ) u_watch_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (fa_tvalid),
      .tready (fa_tready),
      .tdata  (fa_tdata),
      .tkeep  (fa_tkeep),
      .tlast  (fa_tlast),
      .tuser  (fa_tuser)
  );

  mms_frlb_watch #(
      .PORT(PORT_B)
  ) u_watch_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (fb_tvalid),
      .tready (fb_tready),
      .tdata  (fb_tdata),
      .tkeep  (fb_tkeep),
      .tlast  (fb_tlast),
      .tuser  (fb_tuser)
  );

  mms_frlb_sink u_sink (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (rcv_tvalid),
      .tready (rcv_tready),
      .tdata  (rcv_tdata),
      .tkeep  (rcv_tkeep),
      .tlast  (rcv_tlast),
      .tuser  (rcv_tuser)
  );

  mms_tb_apb u_near_apb (
      .clk    (clk),
      .psel   (n_psel),
      .penable(n_penable),
      .pwrite (n_pwrite),
      .paddr  (n_paddr),
      .pwdata (n_pwdata),
      .prdata (n_prdata),
      .pready (n_pready),
      .pslverr(n_pslverr)
  );

  mms_tb_apb u_far_apb (
      .clk    (clk),
      .psel   (f_psel),
      .penable(f_penable),
      .pwrite (f_pwrite),
      .paddr  (f_paddr),
      .pwdata (f_pwdata),
      .prdata (f_prdata),
      .pready (f_pready),
      .pslverr(f_pslverr)
  );

  `include "mms_frlb_common.svh"

  // Nothing leaves the ports that carry no traffic here
  int idle_port_beats;
  always @(posedge clk)
    if (rst_n && (near_rcv_tvalid !== 1'b0 || far_a_tvalid !== 1'b0 || far_b_tvalid !== 1'b0))
      idle_port_beats++;

  // Monitors to the scoreboard; at one edge port A's close comes first
  always @(negedge clk) begin
    frlb_frame f;
    mms_frlb_pkg::now_edge = edge_no;
    while (tapped[PORT_A].size() > 0) begin
      f = tapped[PORT_A].pop_front();
      board.egress_frame(PORT_A, f);
      if (f.host_index >= 0) u_path_a.accept(f, board.host_stream[f.host_index] >= 0);
    end
    while (tapped[PORT_B].size() > 0) begin
      f = tapped[PORT_B].pop_front();
      board.egress_frame(PORT_B, f);
      if (f.host_index >= 0) u_path_b.accept(f, board.host_stream[f.host_index] >= 0);
    end
    while (closed[PORT_A].size() > 0) board.far_close(PORT_A, closed[PORT_A].pop_front());
    while (closed[PORT_B].size() > 0) board.far_close(PORT_B, closed[PORT_B].pop_front());
    while (received.size() > 0) board.rcv_frame(received.pop_front());
  end

  function automatic void path_plusargs(string prefix, ref int low, ref int high);
    string text;
    if ($value$plusargs({prefix, "=%s"}, text)) begin
      int colon = -1;
      for (int i = 0; i < text.len(); i++) if (text[i] == ":") colon = i;
      if (colon < 0) begin
        low  = text.atoi();
        high = low;
      end else begin
        low  = text.substr(0, colon - 1).atoi();
        high = text.substr(colon + 1, text.len() - 1).atoi();
      end
    end
  endfunction

  initial begin
    automatic int reorder = 0;
    automatic int gap = 0;
    automatic int ready = 100;
    automatic int egress_ready = 100;
    board = new();
    common_plusargs();
    void'($value$plusargs("reorder=%d", reorder));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("ready=%d", ready));
    void'($value$plusargs("egress_ready=%d", egress_ready));
    if ($test$plusargs("strict")) board.strict_order = 1;
    path_plusargs("delay_a", u_path_a.delay_min, u_path_a.delay_max);
    path_plusargs("delay_b", u_path_b.delay_min, u_path_b.delay_max);
    u_path_a.reorder_percent = reorder;
    u_path_b.reorder_percent = reorder;
    u_path_a.gap_percent = gap;
    u_path_b.gap_percent = gap;
    u_path_a.ready_percent = egress_ready;
    u_path_b.ready_percent = egress_ready;
    u_sink.ready_percent = ready;
    u_tap_a.name = "m_a";
    u_tap_b.name = "m_b";
    u_watch_a.name = "far s_a";
    u_watch_b.name = "far s_b";

    #0.5 rst_n = 1'b0;
    repeat (rnd_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    expect_reg(0, FR_REG_ID, FR_ID_VALUE, "ID");
    draw_streams(host_stream_count);
    install_streams();
    queue_host_traffic(host_frames);
    wait_delivered(20_000);

    board.finish();
    check_counters();
    check(u_tap_a.violations + u_tap_b.violations + u_sink.violations == 0,
          "AXI4-Stream rules at m_a, m_b and m_rcv");
    check(u_sink.lane_faults == 0, $sformatf(
          "%0d last beats on m_rcv with a nonzero lane beyond tkeep", u_sink.lane_faults));
    check(u_tap_a.lane_faults + u_tap_b.lane_faults == 0, $sformatf(
          "%0d and %0d last beats on m_a and m_b with a nonzero lane beyond tkeep",
          u_tap_a.lane_faults,
          u_tap_b.lane_faults
          ));
    check(u_watch_a.stalled_cycles + u_watch_b.stalled_cycles == 0, $sformatf(
          "far s_a and s_b tready low in %0d and %0d cycles out of reset",
          u_watch_a.stalled_cycles,
          u_watch_b.stalled_cycles
          ));
    check(idle_port_beats == 0, $sformatf(
          "%0d cycles with tvalid on an unused egress", idle_port_beats));
    check(u_near_apb.unknown_reads + u_far_apb.unknown_reads == 0, "APB read data known");
    $display(
        "path A: %0d dropped, %0d damaged, %0d doubled, %0d swapped; path B: %0d, %0d, %0d, %0d",
        u_path_a.dropped, u_path_a.damaged, u_path_a.doubled, u_path_a.reordered, u_path_b.dropped,
        u_path_b.damaged, u_path_b.doubled, u_path_b.reordered);
    close_test();
  end

endmodule
