[tasks]
hold pdr
close pdr
order induction
once induction
good induction
drain induction
pending induction
wrap reach

[options]
pdr: mode prove
induction: mode prove
induction: depth 6
reach: mode cover
reach: depth 40

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
hold: read_slang -I. -DSTEP_FREE -DCHECK_HOLD mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
close: read_slang -I. -DSTEP_FREE -DCHECK_CLOSE mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
order: read_slang -I. -DSTEP_FREE -DLEMMAS -DCHECK_ORDER mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
once: read_slang -I. -DSTEP_FREE -DLEMMAS -DCHECK_ONCE mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
good: read_slang -I. -DSTEP_FREE -DLEMMAS -DCHECK_GOOD mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
drain: read_slang -I. -DSTEP_FREE -DLEMMAS -DCHECK_DRAIN mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
pending: read_slang -I. -DLEMMAS -DCHECK_PENDING mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
wrap: read_slang -I. -DSTEP_FREE -DCOVER_WRAP mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
prep -top mms_asm_formal

[files]
rtl/mms_asm_pack.v
rtl/mms_asm.v
rtl/include/mms_rx_defs.vh
rtl/include/mms_regmap.vh
build/formal/include/mms_c99_defs.vh
dv/formal/mms_asm_formal.sv
