-f rtl/mms_rx.f
dv/mutants/tests/tb_mms_rx_edges.sv
