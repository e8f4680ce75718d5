[tasks]
hold unbounded
close unbounded
order bounded
once bounded
good bounded
drain bounded
pending progress

[options]
unbounded: mode prove
bounded: mode bmc
bounded: depth 22
progress: mode bmc
progress: depth 32

[engines]
unbounded: abc pdr
bounded: smtbmc bitwuzla
progress: smtbmc bitwuzla

[script]
hold: read_slang -I. -DSTEP_FREE -DCHECK_HOLD mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
close: read_slang -I. -DSTEP_FREE -DCHECK_CLOSE mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
order: read_slang -I. -DCHECK_ORDER mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
once: read_slang -I. -DCHECK_ONCE mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
good: read_slang -I. -DCHECK_GOOD mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
drain: read_slang -I. -DCHECK_DRAIN mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
pending: read_slang -I. -DCHECK_PENDING mms_asm_pack.v mms_asm.v mms_asm_formal.sv --top mms_asm_formal
prep -top mms_asm_formal

[files]
rtl/mms_asm_pack.v
rtl/mms_asm.v
rtl/include/mms_rx_defs.vh
rtl/include/mms_regmap.vh
build/formal/include/mms_c99_defs.vh
dv/formal/mms_asm_formal.sv
