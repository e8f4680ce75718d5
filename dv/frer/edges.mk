# Edge cases of the send buffer, of stream identification and of configuration writes
$(eval $(call frtb_test,gen-full,gen_full,461,))
$(eval $(call frtb_test,short-unmatched,short_unmatched,462,))
$(eval $(call frtb_test,gen-descriptors,gen_descriptors,463,))
$(eval $(call frtb_test,hist-lowered,hist_lowered,464,))
$(eval $(call frtb_test,hist-lowered-clear,hist_lowered_clear,465,))
$(eval $(call frtb_test,stall-write-larger,stall_write_larger,466,))
$(eval $(call frtb_test,stall-write-zero,stall_write_zero,467,))
