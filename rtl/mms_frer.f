+incdir+rtl/include
rtl/lib/mms_reset_sync.v
rtl/lib/mms_ram_1r1w.v
rtl/lib/mms_ram_1r1w_sync.v
rtl/lib/mms_regfile.v
rtl/mms_frer_id.v
rtl/mms_frer_in.v
rtl/mms_frer_rcvy_issue.v
rtl/mms_frer_rcvy_timer.v
rtl/mms_frer_rcvy.v
rtl/mms_frer_elim.v
rtl/mms_frer_gen.v
rtl/mms_frer_rep.v
rtl/mms_frer_regs.v
rtl/mms_frer.v
