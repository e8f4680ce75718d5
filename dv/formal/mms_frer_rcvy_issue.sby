[tasks]
rcvy_sw_bound
rcvy_exp_bound

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
rcvy_sw_bound: read_slang -I. --unroll-limit=20000 -DLEMMAS -DCHECK_SW_BOUND mms_frer_rcvy_issue.v mms_frer_rcvy_issue_formal.sv --top mms_frer_rcvy_issue_formal
rcvy_exp_bound: read_slang -I. --unroll-limit=20000 -DLEMMAS -DCHECK_EXP_BOUND mms_frer_rcvy_issue.v mms_frer_rcvy_issue_formal.sv --top mms_frer_rcvy_issue_formal
prep -top mms_frer_rcvy_issue_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/mms_frer_rcvy_issue.v
rtl/include/mms_frer_defs.vh
dv/formal/mms_frer_rcvy_issue_formal.sv
