[tasks]
gcl_events bmc
gcl_jump jump yices
gcl_step step
gcl_reach reach
gcl_jump_reach jump_reach yices

[options]
bmc: mode bmc
bmc: depth 30
reach: mode cover
reach: depth 30
step: mode prove
step: depth 8
jump: mode bmc
jump: depth 22
jump_reach: mode cover
jump_reach: depth 22

[engines]
~yices: smtbmc bitwuzla
yices: smtbmc yices

[script]
gcl_events: read_slang -I. -DCHECK_EVENTS mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
gcl_jump: read_slang -I. -DJUMPS -DCHECK_JUMP mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
gcl_step: read_slang -I. -DCHECK_STEP mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
gcl_reach: read_slang -I. -DCOVER_EVENTS mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
gcl_jump_reach: read_slang -I. -DJUMPS -DCOVER_JUMP mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
prep -top mms_gcl_formal

[files]
rtl/lib/mms_ram_1r1w.v
rtl/mms_gcl_time_add.v
rtl/mms_gcl_start_time.v
rtl/mms_gcl.v
rtl/include/mms_tx_regmap.vh
build/formal/tx/mms_tx_defs.vh
dv/formal/mms_gcl_formal.sv
