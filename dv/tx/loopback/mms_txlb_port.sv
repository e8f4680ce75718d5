// One port of the loopback: a transmitter, the receiver beside it, their clients and APB masters
module mms_txlb_port (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        edge_no,
    input  logic            [63:0] ptp_time,
    input  logic                   link_up,
    input  logic                   tx_pace,
    input  logic                   rx_pace,
    output logic            [31:0] xgmii_txd,
    output logic            [ 3:0] xgmii_txc,
    input  logic            [31:0] xgmii_rxd,
    input  logic            [ 3:0] xgmii_rxc
);

  // Transmit clients
  logic s_exp_tvalid, s_exp_tready, s_exp_tlast;
  logic [31:0] s_exp_tdata;
  logic [ 3:0] s_exp_tkeep;
  logic [15:0] s_exp_tuser;
  logic s_pre_tvalid, s_pre_tready, s_pre_tlast;
  logic [31:0] s_pre_tdata;
  logic [ 3:0] s_pre_tkeep;
  logic [15:0] s_pre_tuser;

  // Receive clients
  logic m_exp_tvalid, m_exp_tready, m_exp_tlast;
  logic [31:0] m_exp_tdata;
  logic [ 3:0] m_exp_tkeep;
  logic [71:0] m_exp_tuser;
  logic m_pre_tvalid, m_pre_tready, m_pre_tlast;
  logic [31:0] m_pre_tdata;
  logic [ 3:0] m_pre_tkeep;
  logic [71:0] m_pre_tuser;

  // Registers of both blocks
  logic tx_psel, tx_penable, tx_pwrite, tx_pready, tx_pslverr;
  logic [11:0] tx_paddr;
  logic [31:0] tx_pwdata, tx_prdata;
  logic rx_psel, rx_penable, rx_pwrite, rx_pready, rx_pslverr;
  logic [11:0] rx_paddr;
  logic [31:0] rx_pwdata, rx_prdata;

  // Pulses of the local receiver
  logic vr_verify_rcvd, vr_respond_rcvd;
  logic [7:0] gate_states;

  mms_tx u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_exp_tvalid   (s_exp_tvalid),
      .s_exp_tready   (s_exp_tready),
      .s_exp_tdata    (s_exp_tdata),
      .s_exp_tkeep    (s_exp_tkeep),
      .s_exp_tlast    (s_exp_tlast),
      .s_exp_tuser    (s_exp_tuser),
      .s_pre_tvalid   (s_pre_tvalid),
      .s_pre_tready   (s_pre_tready),
      .s_pre_tdata    (s_pre_tdata),
      .s_pre_tkeep    (s_pre_tkeep),
      .s_pre_tlast    (s_pre_tlast),
      .s_pre_tuser    (s_pre_tuser),
      .xgmii_txd      (xgmii_txd),
      .xgmii_txc      (xgmii_txc),
      .xgmii_tx_dv    (tx_pace),
      .ptp_time       (ptp_time),
      .link_up        (link_up),
      .vr_verify_rcvd (vr_verify_rcvd),
      .vr_respond_rcvd(vr_respond_rcvd),
      .gate_states    (gate_states),
      .psel           (tx_psel),
      .penable        (tx_penable),
      .pwrite         (tx_pwrite),
      .paddr          (tx_paddr),
      .pwdata         (tx_pwdata),
      .prdata         (tx_prdata),
      .pready         (tx_pready),
      .pslverr        (tx_pslverr)
  );

  mms_rx u_rx (
      .clk            (clk),
      .rst_n          (rst_n),
      .xgmii_rxd      (xgmii_rxd),
      .xgmii_rxc      (xgmii_rxc),
      .xgmii_rx_dv    (rx_pace),
      .ptp_time       (ptp_time),
      .m_exp_tvalid   (m_exp_tvalid),
      .m_exp_tready   (m_exp_tready),
      .m_exp_tdata    (m_exp_tdata),
      .m_exp_tkeep    (m_exp_tkeep),
      .m_exp_tlast    (m_exp_tlast),
      .m_exp_tuser    (m_exp_tuser),
      .m_pre_tvalid   (m_pre_tvalid),
      .m_pre_tready   (m_pre_tready),
      .m_pre_tdata    (m_pre_tdata),
      .m_pre_tkeep    (m_pre_tkeep),
      .m_pre_tlast    (m_pre_tlast),
      .m_pre_tuser    (m_pre_tuser),
      .psel           (rx_psel),
      .penable        (rx_penable),
      .pwrite         (rx_pwrite),
      .paddr          (rx_paddr),
      .pwdata         (rx_pwdata),
      .prdata         (rx_prdata),
      .pready         (rx_pready),
      .pslverr        (rx_pslverr),
      .vr_verify_rcvd (vr_verify_rcvd),
      .vr_respond_rcvd(vr_respond_rcvd)
  );

  mms_txlb_source u_exp_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_exp_tvalid),
      .tready(s_exp_tready),
      .tdata (s_exp_tdata),
      .tkeep (s_exp_tkeep),
      .tlast (s_exp_tlast),
      .tuser (s_exp_tuser)
  );

  mms_txlb_source u_pre_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_pre_tvalid),
      .tready(s_pre_tready),
      .tdata (s_pre_tdata),
      .tkeep (s_pre_tkeep),
      .tlast (s_pre_tlast),
      .tuser (s_pre_tuser)
  );

  mms_tb_axis_sink u_exp_sink (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (m_exp_tvalid),
      .tready (m_exp_tready),
      .tdata  (m_exp_tdata),
      .tkeep  (m_exp_tkeep),
      .tlast  (m_exp_tlast),
      .tuser  (m_exp_tuser)
  );

  mms_tb_axis_sink u_pre_sink (
      .clk    (clk),
      .rst_n  (rst_n),
      .edge_no(edge_no),
      .tvalid (m_pre_tvalid),
      .tready (m_pre_tready),
      .tdata  (m_pre_tdata),
      .tkeep  (m_pre_tkeep),
      .tlast  (m_pre_tlast),
      .tuser  (m_pre_tuser)
  );

  mms_tb_apb u_tx_apb (
      .clk    (clk),
      .psel   (tx_psel),
      .penable(tx_penable),
      .pwrite (tx_pwrite),
      .paddr  (tx_paddr),
      .pwdata (tx_pwdata),
      .prdata (tx_prdata),
      .pready (tx_pready),
      .pslverr(tx_pslverr)
  );

  mms_tb_apb u_rx_apb (
      .clk    (clk),
      .psel   (rx_psel),
      .penable(rx_penable),
      .pwrite (rx_pwrite),
      .paddr  (rx_paddr),
      .pwdata (rx_pwdata),
      .prdata (rx_prdata),
      .pready (rx_pready),
      .pslverr(rx_pslverr)
  );

  mms_txlb_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .pace       (tx_pace),
      .txd        (xgmii_txd),
      .txc        (xgmii_txc),
      .gate_states(gate_states)
  );

  // Verify and respond pulses. A verify pulse sampled while link_up is low
  // requests no respond, so the far transmitter verifies again after its wait.
  // Pulses in reset are left out, because a receiver started from random values
  // can show one before its reset takes effect.
  int verify_pulses;
  int respond_pulses;
  int verify_pulses_link_down;
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (vr_verify_rcvd === 1'b1) verify_pulses++;
      if (vr_verify_rcvd === 1'b1 && link_up !== 1'b1) verify_pulses_link_down++;
      if (vr_respond_rcvd === 1'b1) respond_pulses++;
    end
  end

endmodule
