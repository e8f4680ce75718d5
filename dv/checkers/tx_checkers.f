dv/checkers/mms_txq_checker.sv
dv/checkers/mms_verify_checker.sv
dv/checkers/mms_gcl_checker.sv
dv/checkers/mms_merge_checker.sv
dv/checkers/mms_txcrc_checker.sv
dv/checkers/mms_txenc_checker.sv
dv/checkers/mms_txregs_checker.sv
