[tasks]
gcl_events bmc
gcl_reach reach

[options]
bmc: mode bmc
bmc: depth 30
reach: mode cover
reach: depth 30

[engines]
smtbmc bitwuzla

[script]
gcl_events: read_slang -I. -DCHECK_EVENTS mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
gcl_reach: read_slang -I. -DCOVER_EVENTS mms_ram_1r1w.v mms_gcl_time_add.v mms_gcl_start_time.v mms_gcl.v mms_gcl_formal.sv --top mms_gcl_formal
prep -top mms_gcl_formal

[files]
rtl/lib/mms_ram_1r1w.v
rtl/mms_gcl_time_add.v
rtl/mms_gcl_start_time.v
rtl/mms_gcl.v
rtl/include/mms_tx_regmap.vh
build/formal/tx/mms_tx_defs.vh
dv/formal/mms_gcl_formal.sv
