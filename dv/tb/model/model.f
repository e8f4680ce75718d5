dv/tb/model/mms_model_pkg.sv
dv/tb/model/mms_tb_checker.sv
