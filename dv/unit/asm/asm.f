+incdir+rtl/include
rtl/mms_asm_pack.v
rtl/mms_asm.v
dv/checkers/mms_asm_checker.sv
dv/unit/asm/tb_mms_asm.sv
