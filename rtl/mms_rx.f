+incdir+rtl/include
rtl/lib/mms_reset_sync.v
rtl/lib/mms_ram_1r1w.v
rtl/mms_rxin.v
rtl/mms_smd.v
rtl/mms_crc.v
rtl/mms_exp.v
rtl/mms_asm_pack.v
rtl/mms_asm.v
rtl/mms_obuf.v
rtl/mms_regs.v
rtl/mms_rx.v
