# Counter clears and reads under traffic
$(eval $(call frtb_test,counter-clear-1,counter_clear,491,))
$(eval $(call frtb_test,counter-clear-2,counter_clear,492,+frames=800 +gap_max=60))
$(eval $(call frtb_test,counter-clear-discard,counter_clear,493,+discard))
$(eval $(call frtb_test,gen-read-edges,gen_read_edges,494,))
