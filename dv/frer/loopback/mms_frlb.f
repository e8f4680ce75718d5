+incdir+dv/tb
+incdir+dv/frer/loopback
-f rtl/mms_frer.f
-f dv/checkers/frer_checkers.f
dv/models/fakeregfile_128x64.v
dv/common/mms_tb_random_pkg.sv
dv/tb/mms_tb_pkg.sv
dv/common/mms_tb_apb.sv
dv/tx/loopback/mms_txlb_source.sv
dv/frer/loopback/mms_frlb_pkg.sv
dv/frer/loopback/mms_frlb_tap.sv
dv/frer/loopback/mms_frlb_watch.sv
dv/frer/loopback/mms_frlb_path.sv
dv/frer/loopback/mms_frlb_sink.sv
dv/frer/loopback/mms_frlb.sv
