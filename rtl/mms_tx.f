+incdir+rtl/include
rtl/lib/mms_reset_sync.v
rtl/lib/mms_ram_1r1w.v
rtl/mms_txq.v
rtl/mms_verify.v
rtl/mms_gcl_time_add.v
rtl/mms_gcl_start_time.v
rtl/mms_gcl.v
rtl/mms_merge.v
rtl/mms_txcrc.v
rtl/mms_txenc.v
rtl/mms_txregs.v
rtl/mms_tx.v
