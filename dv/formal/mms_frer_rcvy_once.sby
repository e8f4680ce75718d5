[tasks]
rcvy_once

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I. -DLEMMAS mms_frer_rcvy_once_formal.sv --top mms_frer_rcvy_once_formal
prep -top mms_frer_rcvy_once_formal
flatten
setundef -anyseq

[files]
rtl/include/mms_frer_defs.vh
dv/formal/mms_frer_rcvy_recover.svh
dv/formal/mms_frer_rcvy_once_formal.sv
