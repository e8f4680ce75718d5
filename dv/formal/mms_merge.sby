[tasks]
merge_words pdr
txq_order pdr
merge_fragment induction
merge_order induction
merge_once induction
merge_delay induction

[options]
pdr: mode prove
induction: mode prove
induction: depth 3

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla

[script]
merge_words: read_slang -I. mms_merge_full.v mms_merge_words_formal.sv --top mms_merge_words_formal
merge_words: prep -top mms_merge_words_formal
txq_order: read_slang -I. mms_ram_1r1w.v mms_txq.v mms_txq_formal.sv --top mms_txq_formal
txq_order: prep -top mms_txq_formal
merge_fragment: read_slang -I. -DLEMMAS -DCHECK_FRAGMENT mms_ram_1r1w.v mms_txq.v mms_merge.v mms_merge_formal.sv --top mms_merge_formal
merge_order: read_slang -I. -DLEMMAS -DCHECK_ORDER mms_ram_1r1w.v mms_txq.v mms_merge.v mms_merge_formal.sv --top mms_merge_formal
merge_once: read_slang -I. -DLEMMAS -DCHECK_ONCE mms_ram_1r1w.v mms_txq.v mms_merge.v mms_merge_formal.sv --top mms_merge_formal
merge_delay: read_slang -I. -DEXPRESS_DELAY -DLEMMAS -DCHECK_DELAY mms_ram_1r1w.v mms_txq.v mms_merge.v mms_merge_formal.sv --top mms_merge_formal
induction: prep -top mms_merge_formal
induction: memory_map
induction: opt_clean

[files]
rtl/lib/mms_ram_1r1w.v
rtl/mms_txq.v
rtl/include/mms_c99_defs.vh
build/formal/tx/mms_tx_defs.vh
build/formal/tx/mms_merge.v
mms_merge_full.v rtl/mms_merge.v
dv/formal/mms_merge_words_formal.sv
dv/formal/mms_txq_formal.sv
dv/formal/mms_merge_formal.sv
