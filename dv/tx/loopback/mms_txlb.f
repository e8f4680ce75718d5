+incdir+dv/tb
-f rtl/mms_tx.f
-f rtl/mms_rx.f
-f dv/checkers/tx_checkers.f
-f dv/checkers/checkers.f
dv/common/mms_tb_random_pkg.sv
dv/tb/mms_tb_pkg.sv
dv/tb/mms_tb_axis_sink.sv
dv/common/mms_tb_apb.sv
dv/tx/loopback/mms_txlb_source.sv
dv/tx/loopback/mms_txlb_line.sv
dv/tx/loopback/mms_txlb_port.sv
dv/tx/loopback/mms_txlb.sv
