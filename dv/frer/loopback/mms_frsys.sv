// Replication through real line ports: each path is a transmitter, a 10 Gb/s line and a receiver
`timescale 1ns / 1ps

module mms_frsys;
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned edge_no;
  always #1.6 clk = ~clk;
  always @(posedge clk) edge_no <= edge_no + 1;

  `include "mms_tx_regmap.vh"
  `include "mms_regmap.vh"

  // ptp_time runs at 3.2 ns a cycle
  logic [63:0] ptp_time;
  longint unsigned ptp_start;
  always @(negedge clk) begin
    longint unsigned ns;
    ns = (edge_no + 1) * 16 / 5 + ptp_start;
    ptp_time = {32'(ns / 1_000_000_000), 32'(ns % 1_000_000_000)};
  end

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


  // Path A: transmitter, line and receiver
  logic a_exp_tready;
  logic [31:0] a_txd, a_rxd;
  logic [3:0] a_txc, a_rxc;
  logic a_pre_tvalid, a_pre_tlast, a_out_pre_tready;
  logic [31:0] a_pre_tdata;
  logic [ 3:0] a_pre_tkeep;
  logic [71:0] a_pre_tuser;
  logic a_tx_pre_tready, a_verify_rcvd, a_respond_rcvd;
  logic [7:0] a_gate_states;
  logic a_tx_psel, a_tx_penable, a_tx_pwrite, a_tx_pready, a_tx_pslverr;
  logic [11:0] a_tx_paddr;
  logic [31:0] a_tx_pwdata, a_tx_prdata;
  logic a_rx_psel, a_rx_penable, a_rx_pwrite, a_rx_pready, a_rx_pslverr;
  logic [11:0] a_rx_paddr;
  logic [31:0] a_rx_pwdata, a_rx_prdata;

  mms_tx u_tx_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_exp_tvalid   (a_tvalid),
      .s_exp_tready   (a_tready),
      .s_exp_tdata    (a_tdata),
      .s_exp_tkeep    (a_tkeep),
      .s_exp_tlast    (a_tlast),
      .s_exp_tuser    (a_tuser),
      .s_pre_tvalid   (1'b0),
      .s_pre_tready   (a_tx_pre_tready),
      .s_pre_tdata    (32'd0),
      .s_pre_tkeep    (4'd0),
      .s_pre_tlast    (1'b0),
      .s_pre_tuser    (16'd0),
      .xgmii_txd      (a_txd),
      .xgmii_txc      (a_txc),
      .xgmii_tx_dv    (1'b1),
      .ptp_time       (ptp_time),
      .link_up        (1'b1),
      .vr_verify_rcvd (1'b0),
      .vr_respond_rcvd(1'b0),
      .gate_states    (a_gate_states),
      .psel           (a_tx_psel),
      .penable        (a_tx_penable),
      .pwrite         (a_tx_pwrite),
      .paddr          (a_tx_paddr),
      .pwdata         (a_tx_pwdata),
      .prdata         (a_tx_prdata),
      .pready         (a_tx_pready),
      .pslverr        (a_tx_pslverr)
  );

  mms_frsys_line #(
      .PORT(PORT_A)
  ) u_line_a (
      .clk  (clk),
      .rst_n(rst_n),
      .txd  (a_txd),
      .txc  (a_txc),
      .rxd  (a_rxd),
      .rxc  (a_rxc)
  );

  mms_rx u_rx_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .xgmii_rxd      (a_rxd),
      .xgmii_rxc      (a_rxc),
      .xgmii_rx_dv    (1'b1),
      .ptp_time       (ptp_time),
      .m_exp_tvalid   (fa_tvalid),
      .m_exp_tready   (fa_tready),
      .m_exp_tdata    (fa_tdata),
      .m_exp_tkeep    (fa_tkeep),
      .m_exp_tlast    (fa_tlast),
      .m_exp_tuser    (fa_tuser),
      .m_pre_tvalid   (a_pre_tvalid),
      .m_pre_tready   (1'b1),
      .m_pre_tdata    (a_pre_tdata),
      .m_pre_tkeep    (a_pre_tkeep),
      .m_pre_tlast    (a_pre_tlast),
      .m_pre_tuser    (a_pre_tuser),
      .psel           (a_rx_psel),
      .penable        (a_rx_penable),
      .pwrite         (a_rx_pwrite),
      .paddr          (a_rx_paddr),
      .pwdata         (a_rx_pwdata),
      .prdata         (a_rx_prdata),
      .pready         (a_rx_pready),
      .pslverr        (a_rx_pslverr),
      .vr_verify_rcvd (a_verify_rcvd),
      .vr_respond_rcvd(a_respond_rcvd)
  );

  mms_tb_apb u_tx_a_apb (
      .clk    (clk),
      .psel   (a_tx_psel),
      .penable(a_tx_penable),
      .pwrite (a_tx_pwrite),
      .paddr  (a_tx_paddr),
      .pwdata (a_tx_pwdata),
      .prdata (a_tx_prdata),
      .pready (a_tx_pready),
      .pslverr(a_tx_pslverr)
  );

  mms_tb_apb u_rx_a_apb (
      .clk    (clk),
      .psel   (a_rx_psel),
      .penable(a_rx_penable),
      .pwrite (a_rx_pwrite),
      .paddr  (a_rx_paddr),
      .pwdata (a_rx_pwdata),
      .prdata (a_rx_prdata),
      .pready (a_rx_pready),
      .pslverr(a_rx_pslverr)
  );

  // Path B: transmitter, line and receiver
  logic b_exp_tready;
  logic [31:0] b_txd, b_rxd;
  logic [3:0] b_txc, b_rxc;
  logic b_pre_tvalid, b_pre_tlast, b_out_pre_tready;
  logic [31:0] b_pre_tdata;
  logic [ 3:0] b_pre_tkeep;
  logic [71:0] b_pre_tuser;
  logic b_tx_pre_tready, b_verify_rcvd, b_respond_rcvd;
  logic [7:0] b_gate_states;
  logic b_tx_psel, b_tx_penable, b_tx_pwrite, b_tx_pready, b_tx_pslverr;
  logic [11:0] b_tx_paddr;
  logic [31:0] b_tx_pwdata, b_tx_prdata;
  logic b_rx_psel, b_rx_penable, b_rx_pwrite, b_rx_pready, b_rx_pslverr;
  logic [11:0] b_rx_paddr;
  logic [31:0] b_rx_pwdata, b_rx_prdata;

  mms_tx u_tx_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_exp_tvalid   (b_tvalid),
      .s_exp_tready   (b_tready),
      .s_exp_tdata    (b_tdata),
      .s_exp_tkeep    (b_tkeep),
      .s_exp_tlast    (b_tlast),
      .s_exp_tuser    (b_tuser),
      .s_pre_tvalid   (1'b0),
      .s_pre_tready   (b_tx_pre_tready),
      .s_pre_tdata    (32'd0),
      .s_pre_tkeep    (4'd0),
      .s_pre_tlast    (1'b0),
      .s_pre_tuser    (16'd0),
      .xgmii_txd      (b_txd),
      .xgmii_txc      (b_txc),
      .xgmii_tx_dv    (1'b1),
      .ptp_time       (ptp_time),
      .link_up        (1'b1),
      .vr_verify_rcvd (1'b0),
      .vr_respond_rcvd(1'b0),
      .gate_states    (b_gate_states),
      .psel           (b_tx_psel),
      .penable        (b_tx_penable),
      .pwrite         (b_tx_pwrite),
      .paddr          (b_tx_paddr),
      .pwdata         (b_tx_pwdata),
      .prdata         (b_tx_prdata),
      .pready         (b_tx_pready),
      .pslverr        (b_tx_pslverr)
  );

  mms_frsys_line #(
      .PORT(PORT_B)
  ) u_line_b (
      .clk  (clk),
      .rst_n(rst_n),
      .txd  (b_txd),
      .txc  (b_txc),
      .rxd  (b_rxd),
      .rxc  (b_rxc)
  );

  mms_rx u_rx_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .xgmii_rxd      (b_rxd),
      .xgmii_rxc      (b_rxc),
      .xgmii_rx_dv    (1'b1),
      .ptp_time       (ptp_time),
      .m_exp_tvalid   (fb_tvalid),
      .m_exp_tready   (fb_tready),
      .m_exp_tdata    (fb_tdata),
      .m_exp_tkeep    (fb_tkeep),
      .m_exp_tlast    (fb_tlast),
      .m_exp_tuser    (fb_tuser),
      .m_pre_tvalid   (b_pre_tvalid),
      .m_pre_tready   (1'b1),
      .m_pre_tdata    (b_pre_tdata),
      .m_pre_tkeep    (b_pre_tkeep),
      .m_pre_tlast    (b_pre_tlast),
      .m_pre_tuser    (b_pre_tuser),
      .psel           (b_rx_psel),
      .penable        (b_rx_penable),
      .pwrite         (b_rx_pwrite),
      .paddr          (b_rx_paddr),
      .pwdata         (b_rx_pwdata),
      .prdata         (b_rx_prdata),
      .pready         (b_rx_pready),
      .pslverr        (b_rx_pslverr),
      .vr_verify_rcvd (b_verify_rcvd),
      .vr_respond_rcvd(b_respond_rcvd)
  );

  mms_tb_apb u_tx_b_apb (
      .clk    (clk),
      .psel   (b_tx_psel),
      .penable(b_tx_penable),
      .pwrite (b_tx_pwrite),
      .paddr  (b_tx_paddr),
      .pwdata (b_tx_pwdata),
      .prdata (b_tx_prdata),
      .pready (b_tx_pready),
      .pslverr(b_tx_pslverr)
  );

  mms_tb_apb u_rx_b_apb (
      .clk    (clk),
      .psel   (b_rx_psel),
      .penable(b_rx_penable),
      .pwrite (b_rx_pwrite),
      .paddr  (b_rx_paddr),
      .pwdata (b_rx_pwdata),
      .prdata (b_rx_prdata),
      .pready (b_rx_pready),
      .pslverr(b_rx_pslverr)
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
    if (rst_n && (near_rcv_tvalid !== 1'b0 || far_a_tvalid !== 1'b0 || far_b_tvalid !== 1'b0
                  || a_pre_tvalid !== 1'b0 || b_pre_tvalid !== 1'b0))
      idle_port_beats++;

  // Monitors to the scoreboard; at one edge port A's close comes first
  always @(negedge clk) begin
    mms_frlb_pkg::now_edge = edge_no;
    while (tapped[PORT_A].size() > 0) board.egress_frame(PORT_A, tapped[PORT_A].pop_front());
    while (tapped[PORT_B].size() > 0) board.egress_frame(PORT_B, tapped[PORT_B].pop_front());
    while (closed[PORT_A].size() > 0) board.far_close(PORT_A, closed[PORT_A].pop_front());
    while (closed[PORT_B].size() > 0) board.far_close(PORT_B, closed[PORT_B].pop_front());
    while (received.size() > 0) board.rcv_frame(received.pop_front());
  end

  task automatic port_write(bit port_b, bit tx, bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    case ({
      port_b, tx
    })
      2'b00:   u_rx_a_apb.access(1, addr, data, unused, error);
      2'b01:   u_tx_a_apb.access(1, addr, data, unused, error);
      2'b10:   u_rx_b_apb.access(1, addr, data, unused, error);
      default: u_tx_b_apb.access(1, addr, data, unused, error);
    endcase
    check(!error, $sformatf(
          "path %s %s write 0x%03x without pslverr",
          port_b ? "B" : "A",
          tx ? "transmit" : "receive",
          addr
          ));
  endtask

  task automatic port_read(bit port_b, bit tx, bit [11:0] addr, output bit [31:0] data);
    bit error;
    case ({
      port_b, tx
    })
      2'b00:   u_rx_a_apb.access(0, addr, 0, data, error);
      2'b01:   u_tx_a_apb.access(0, addr, 0, data, error);
      2'b10:   u_rx_b_apb.access(0, addr, 0, data, error);
      default: u_tx_b_apb.access(0, addr, 0, data, error);
    endcase
    check(!error, $sformatf(
          "path %s %s read 0x%03x without pslverr",
          port_b ? "B" : "A",
          tx ? "transmit" : "receive",
          addr
          ));
  endtask

  // Express counters of each receiver against what its line did
  task automatic check_paths();
    for (int port = 0; port < 2; port++) begin
      bit [31:0] value;
      int lost = port ? u_line_b.lost : u_line_a.lost;
      int damaged = port ? u_line_b.damaged : u_line_a.damaged;
      string p = port ? "B" : "A";
      port_read(port, 1, TX_REG_CNT_BASE + 4 * TX_CNT_EXP_FRAMES, value);
      check(value == board.egress_seen[port], $sformatf(
            "path %s: transmitter EXP_FRAMES %0d, %0d frames left the egress",
            p,
            value,
            board.egress_seen[port]
            ));
      port_read(port, 1, TX_REG_CNT_BASE + 4 * TX_CNT_EXP_UNDERRUN, value);
      check(value == 0, $sformatf("path %s: transmitter EXP_UNDERRUN %0d", p, value));
      port_read(port, 0, REG_CNT_BASE + 4 * CNT_EXP_GOOD, value);
      check(value == board.egress_seen[port] - lost - damaged, $sformatf(
            "path %s: receiver EXP_GOOD %0d, %0d sent, %0d lost and %0d damaged on the line",
            p,
            value,
            board.egress_seen[port],
            lost,
            damaged
            ));
      port_read(port, 0, REG_CNT_BASE + 4 * CNT_EXP_FCS_ERR, value);
      check(value == damaged, $sformatf(
            "path %s: receiver EXP_FCS_ERR %0d, %0d damaged", p, value, damaged));
      for (int i = CNT_EXP_RUNT; i <= CNT_EXP_DROP; i++) begin
        port_read(port, 0, REG_CNT_BASE + 12'(4 * i), value);
        check(value == 0, $sformatf("path %s: receiver counter %0d is %0d", p, i, value));
      end
    end
  endtask

  initial begin
    automatic int ready = 100;
    automatic int delay_a = 4;
    automatic int delay_b = 4;
    board = new();
    run_name = "frer-system";
    min_length = 60;
    unmatched_min_length = 60;
    common_plusargs();
    void'($value$plusargs("ready=%d", ready));
    void'($value$plusargs("delay_a=%d", delay_a));
    void'($value$plusargs("delay_b=%d", delay_b));
    if ($test$plusargs("strict")) board.strict_order = 1;
    u_line_a.delay = delay_a;
    u_line_b.delay = delay_b;
    u_sink.ready_percent = ready;
    u_tap_a.name = "m_a";
    u_tap_b.name = "m_b";
    u_watch_a.name = "far s_a";
    u_watch_b.name = "far s_b";
    ptp_start = longint'(rnd()) * 1_000_000_000 + rnd_range(0, 999_999_999);

    #0.5 rst_n = 1'b0;
    repeat (rnd_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Express only, and receivers that take tagged 2,000-octet frames with their FCS
    fork
      port_write(0, 1, TX_REG_CTRL, 32'd1 << TX_CTRL_TX_EN);
      port_write(1, 1, TX_REG_CTRL, 32'd1 << TX_CTRL_TX_EN);
      port_write(0, 0, REG_MAX_LEN, 32'd2004);
      port_write(1, 0, REG_MAX_LEN, 32'd2004);
    join
    expect_reg(0, FR_REG_ID, FR_ID_VALUE, "ID");
    draw_streams(host_stream_count);
    install_streams();
    queue_host_traffic(host_frames);
    wait_delivered(20_000);

    board.finish();
    check_counters();
    check_paths();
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
          "%0d cycles with tvalid on an unused stream", idle_port_beats));
    check(u_near_apb.unknown_reads + u_far_apb.unknown_reads == 0, "APB read data known");
    $display("line A: %0d express mPackets, %0d lost, %0d damaged; line B: %0d, %0d, %0d",
             u_line_a.express_packets, u_line_a.lost, u_line_a.damaged, u_line_b.express_packets,
             u_line_b.lost, u_line_b.damaged);
    close_test();
  end

endmodule
