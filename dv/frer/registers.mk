# Register test of the replication and elimination block
$(eval $(call frtb_test,registers,registers,451,))
