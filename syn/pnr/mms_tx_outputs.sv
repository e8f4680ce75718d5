// Control outputs of mms_tx for the gate-level test

bind mms_tx mms_outputs_known #(
    .WIDTH(48)
) u_outputs_known (
    .clk    (clk),
    .rst_n  (rst_n),
    .outputs({xgmii_txd, xgmii_txc, s_exp_tready, s_pre_tready, gate_states, pready, pslverr})
);
