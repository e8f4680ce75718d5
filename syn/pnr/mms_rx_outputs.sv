// Control outputs of mms_rx for the gate-level test

bind mms_rx mms_outputs_known #(
    .WIDTH(8)
) u_outputs_known (
    .clk(clk),
    .rst_n(rst_n),
    .outputs({
      m_exp_tvalid,
      m_exp_tlast,
      m_pre_tvalid,
      m_pre_tlast,
      pready,
      pslverr,
      vr_verify_rcvd,
      vr_respond_rcvd
    })
);
