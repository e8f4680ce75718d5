+incdir+rtl/include
rtl/mms_crc.v
dv/checkers/mms_crc_checker.sv
dv/mutants/tests/tb_mms_crc_stale.sv
