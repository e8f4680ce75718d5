+incdir+rtl/include
rtl/mms_crc.v
dv/checkers/mms_crc_checker.sv
dv/unit/crc/tb_mms_crc.sv
