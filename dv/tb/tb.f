+incdir+dv/tb
dv/common/mms_tb_random_pkg.sv
dv/tb/mms_tb_pkg.sv
dv/tb/mms_tb_phy.sv
dv/tb/mms_tb_axis_sink.sv
dv/common/mms_tb_apb.sv
dv/tb/mms_tb.sv
