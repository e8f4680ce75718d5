+incdir+dv/tx
-f rtl/mms_tx.f
-f dv/checkers/tx_checkers.f
dv/common/mms_tb_random_pkg.sv
dv/tx/mms_txtb_pkg.sv
dv/tx/model/mms_txtb_model.sv
dv/tx/mms_txtb_source.sv
dv/common/mms_tb_apb.sv
dv/tx/mms_txtb_monitor.sv
dv/tx/mms_txtb.sv
