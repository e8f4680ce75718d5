# Directed tests for cover points of the replication and elimination block
$(eval $(call frtb_test,cov-enables,cov_enables,471,))
$(eval $(call frtb_test,cov-delta-sweep,cov_delta_sweep,472,))
$(eval $(call frtb_test,cov-discard-both,cov_discard_both,473,))
$(eval $(call frtb_test,cov-order-full,cov_order_full,474,))
$(eval $(call frtb_test,cov-skip-walk,cov_skip_walk,475,))
