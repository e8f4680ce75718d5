dv/checkers/mms_rxin_checker.sv
dv/checkers/mms_smd_checker.sv
dv/checkers/mms_crc_checker.sv
dv/checkers/mms_exp_checker.sv
dv/checkers/mms_obuf_checker.sv
dv/checkers/mms_asm_checker.sv
dv/checkers/mms_regs_checker.sv
