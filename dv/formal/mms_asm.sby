[tasks]
hold pdr
close pdr
order induction
once induction
good induction
drain induction
pending induction
expiry induction
wrap reach
expiry_reach reach
pending_bmc bmc
expiry_bmc bmc

[options]
pdr: mode prove
induction: mode prove
induction: depth 3
reach: mode cover
reach: depth 40
bmc: mode bmc
bmc: depth 30

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla
reach: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
hold: read_slang -I. -DCHECK_HOLD mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
close: read_slang -I. -DCHECK_CLOSE mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
order: read_slang -I. -DLEMMAS -DCHECK_ORDER mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
once: read_slang -I. -DLEMMAS -DCHECK_ONCE mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
good: read_slang -I. -DLEMMAS -DCHECK_GOOD mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
drain: read_slang -I. -DLEMMAS -DCHECK_DRAIN mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
pending: read_slang -I. -DLEMMAS -DCHECK_PENDING mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
expiry: read_slang -I. -DLEMMAS -DCHECK_EXPIRY mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
wrap: read_slang -I. -DCOVER_WRAP mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
expiry_reach: read_slang -I. -DCOVER_EXPIRY mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
pending_bmc: read_slang -I. -DCHECK_PENDING mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
expiry_bmc: read_slang -I. -DCHECK_EXPIRY mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
prep -top mms_asm_formal

[files]
rtl/mms_asm_pack.v
rtl/mms_asm.v
rtl/include/mms_rx_defs.vh
rtl/include/mms_regmap.vh
build/formal/include/mms_c99_defs.vh
dv/formal/mms_asm_formal.sv
