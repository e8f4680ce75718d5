dv/checkers/mms_frer_id_checker.sv
dv/checkers/mms_frer_in_checker.sv
dv/checkers/mms_frer_rcvy_checker.sv
dv/checkers/mms_frer_elim_checker.sv
dv/checkers/mms_frer_gen_checker.sv
dv/checkers/mms_frer_rep_checker.sv
dv/checkers/mms_frer_send_checker.sv
dv/checkers/mms_frer_regs_checker.sv
