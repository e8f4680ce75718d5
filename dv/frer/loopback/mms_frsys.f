+incdir+dv/tb
+incdir+dv/frer/loopback
-f rtl/mms_frer.f
-f dv/checkers/frer_checkers.f
-f rtl/mms_tx.f
-f rtl/mms_rx.f
-f dv/checkers/tx_checkers.f
-f dv/checkers/checkers.f
dv/models/fakeregfile_128x64.v
dv/common/mms_tb_random_pkg.sv
dv/tb/mms_tb_pkg.sv
dv/common/mms_tb_apb.sv
dv/tx/loopback/mms_txlb_source.sv
dv/frer/loopback/mms_frlb_pkg.sv
dv/frer/loopback/mms_frlb_tap.sv
dv/frer/loopback/mms_frlb_watch.sv
dv/frer/loopback/mms_frlb_sink.sv
dv/frer/loopback/mms_frsys_line.sv
dv/frer/loopback/mms_frsys.sv
