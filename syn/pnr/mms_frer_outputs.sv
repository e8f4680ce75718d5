// Control outputs of mms_frer for the gate-level test

bind mms_frer mms_outputs_known #(
    .WIDTH(8)
) u_outputs_known (
    .clk(clk),
    .rst_n(rst_n),
    .outputs({
      s_a_tready, s_b_tready, s_gen_tready, m_rcv_tvalid, m_a_tvalid, m_b_tvalid, pready, pslverr
    })
);
