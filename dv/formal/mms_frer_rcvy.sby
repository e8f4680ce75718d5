[tasks]
rcvy_record induction
rcvy_timing pdr
rcvy_interlock pdr
rcvy_reach reach
rcvy_once_bmc bmc

[options]
induction: mode prove
induction: depth 5
pdr: mode prove
reach: mode cover
bmc: mode bmc
bmc: depth 16
reach: depth 14

[engines]
induction: smtbmc bitwuzla
pdr: abc pdr
reach: smtbmc bitwuzla
bmc: smtbmc yices

[script]
rcvy_record: read_slang -I. -DLEMMAS -DCHECK_RECORD mms_frer_rcvy_timer.v mms_frer_rcvy_issue.v mms_frer_rcvy.v mms_frer_rcvy_formal.sv --top mms_frer_rcvy_formal
rcvy_timing: read_slang -I. -DCHECK_TIMING mms_frer_rcvy_timer.v mms_frer_rcvy_issue.v mms_frer_rcvy.v mms_frer_rcvy_formal.sv --top mms_frer_rcvy_formal
rcvy_interlock: read_slang -I. -DCHECK_INTERLOCK mms_frer_rcvy_timer.v mms_frer_rcvy_issue.v mms_frer_rcvy.v mms_frer_rcvy_formal.sv --top mms_frer_rcvy_formal
rcvy_once_bmc: read_slang -I. -DCHECK_ONCE mms_frer_rcvy_timer.v mms_frer_rcvy_issue.v mms_frer_rcvy.v mms_frer_rcvy_formal.sv --top mms_frer_rcvy_formal
rcvy_reach: read_slang -I. -DCOVER_RECORD mms_frer_rcvy_timer.v mms_frer_rcvy_issue.v mms_frer_rcvy.v mms_frer_rcvy_formal.sv --top mms_frer_rcvy_formal
prep -top mms_frer_rcvy_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/mms_frer_rcvy_timer.v
rtl/mms_frer_rcvy_issue.v
rtl/mms_frer_rcvy.v
rtl/include/mms_frer_defs.vh
dv/formal/mms_frer_rcvy_recover.svh
dv/formal/mms_frer_rcvy_formal.sv
