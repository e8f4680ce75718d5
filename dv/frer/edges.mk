# Edge cases of the send buffer and of stream identification
$(eval $(call frtb_test,gen-full,gen_full,461,))
$(eval $(call frtb_test,short-unmatched,short_unmatched,462,))
$(eval $(call frtb_test,gen-descriptors,gen_descriptors,463,))
