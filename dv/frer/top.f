+incdir+dv/frer
-f rtl/mms_frer.f
-f dv/checkers/frer_checkers.f
dv/models/fakeregfile_128x64.v
dv/common/mms_tb_random_pkg.sv
dv/frer/mms_frtb_pkg.sv
dv/frer/model/mms_frtb_model.sv
dv/frer/mms_frtb_source.sv
dv/frer/mms_frtb_sink.sv
dv/common/mms_tb_apb.sv
dv/frer/mms_frtb.sv
