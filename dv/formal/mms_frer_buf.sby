[tasks]
rxbuf_owner rx induction
rxbuf_order rx induction
rxbuf_owner_b rx induction
rxbuf_order_b rx induction
txbuf_owner tx induction
txbuf_order tx induction
txbuf_discard tx induction
txbuf_egress tx bmc
rxbuf_reach rx cover
txbuf_reach tx cover
txbuf_discard_reach tx cover
txbuf_order_bmc tx bmc
rxbuf_owner_bmc rx bmc
rxbuf_order_bmc rx bmc
rxbuf_order_b_bmc rx bmc
txbuf_owner_bmc tx bmc
txbuf_discard_bmc tx bmc

[options]
induction: mode prove
induction: depth 3
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 15
rxbuf_owner_bmc: depth 20
rxbuf_order_bmc: depth 20
rxbuf_order_b_bmc: depth 20
txbuf_owner_bmc: depth 20
txbuf_order_bmc: depth 20
txbuf_discard_bmc: depth 20

[engines]
induction: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
rxbuf_owner: read_slang -I. -DLEMMAS -DCHECK_OWNER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
rxbuf_order: read_slang -I. -DLEMMAS -DCHECK_ORDER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
rxbuf_owner_b: read_slang -I. -DTRACK_B -DLEMMAS -DCHECK_OWNER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
rxbuf_order_b: read_slang -I. -DTRACK_B -DLEMMAS -DCHECK_ORDER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
txbuf_owner: read_slang -I. -DLEMMAS -DCHECK_OWNER mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep_reader.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
txbuf_egress: read_slang -I. -DCHECK_EGRESS mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
rxbuf_reach: read_slang -I. -DCOVER_BUFFER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
txbuf_reach: read_slang -I. -DCOVER_BUFFER mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
txbuf_discard_reach: read_slang -I. -DCOVER_BUFFER -DDISCARD mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
rxbuf_owner_bmc: read_slang -I. -DCHECK_OWNER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
rxbuf_order_bmc: read_slang -I. -DCHECK_ORDER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
rxbuf_order_b_bmc: read_slang -I. -DTRACK_B -DCHECK_ORDER mms_frer_ram_formal.v mms_ram_1r1w.v mms_regfile.v mms_frer_in.v mms_frer_elim_reader.v mms_frer_buf_shared.sv mms_frer_rxbuf_formal.sv --top mms_frer_rxbuf_formal
txbuf_order: read_slang -I. -DLEMMAS -DCHECK_ORDER mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
txbuf_discard: read_slang -I. -DLEMMAS -DCHECK_ORDER -DDISCARD mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
txbuf_order_bmc: read_slang -I. -DCHECK_ORDER mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
txbuf_discard_bmc: read_slang -I. -DCHECK_ORDER -DDISCARD mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
txbuf_owner_bmc: read_slang -I. -DCHECK_OWNER mms_frer_ram_formal.v mms_regfile.v mms_frer_gen.v mms_frer_rep_reader.v mms_frer_buf_shared.sv mms_frer_buf_egress.sv mms_frer_txbuf_formal.sv --top mms_frer_txbuf_formal
rx: prep -top mms_frer_rxbuf_formal
tx: prep -top mms_frer_txbuf_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/lib/mms_ram_1r1w.v
rtl/lib/mms_regfile.v
build/formal/frer/mms_frer_defs.vh
build/formal/frer/mms_frer_in.v
build/formal/frer/mms_frer_elim_reader.v
build/formal/frer/mms_frer_gen.v
build/formal/frer/mms_frer_rep.v
build/formal/frer/mms_frer_rep_reader.v
dv/formal/mms_frer_ram_formal.v
dv/formal/mms_frer_buf_shared.sv
dv/formal/mms_frer_buf_egress.sv
dv/formal/mms_frer_rxbuf_formal.sv
dv/formal/mms_frer_txbuf_formal.sv
