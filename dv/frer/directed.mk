# Directed tests of the replication and elimination block, on its top-level testbench

# Receive errors and buffer limits
$(eval $(call frtb_test,bad-status,bad_status,401,))
$(eval $(call frtb_test,no-room-a,no_room_a,402,))
$(eval $(call frtb_test,no-room-b,no_room_b,403,))
$(eval $(call frtb_test,no-room-both,no_room_both,404,))
$(eval $(call frtb_test,oversize,oversize,405,))
$(eval $(call frtb_test,enc-error,enc_error,406,))
$(eval $(call frtb_test,untagged,untagged,407,))
$(eval $(call frtb_test,strip-change,strip_change,428,))
$(eval $(call frtb_test,output-lanes,output_lanes,439,))

# Sequence recovery
$(eval $(call frtb_test,rogue-dup,rogue_dup,408,))
$(eval $(call frtb_test,seq-wrap,seq_wrap,409,))
$(eval $(call frtb_test,history,history,411,))
$(eval $(call frtb_test,restart,restart,412,))
$(eval $(call frtb_test,cmd-meet,cmd_meet,416,))
$(eval $(call frtb_test,onebeat-reads,onebeat_reads,422,))

# Installs in the middle of a frame and at the edges of the rule
$(eval $(call frtb_test,install-mid-a,install_mid_a,413,))
$(eval $(call frtb_test,install-mid-b,install_mid_b,414,))
$(eval $(call frtb_test,install-mid-gen,install_mid_gen,415,))
$(eval $(call frtb_test,install-edges-a,install_edges_a,425,))
$(eval $(call frtb_test,install-edges-b,install_edges_b,426,))
$(eval $(call frtb_test,install-edges-gen,install_edges_gen,427,))

# Send side
$(eval $(call frtb_test,gen-wrap,gen_wrap,410,+watchdog=3000000))
$(eval $(call frtb_test,gen-abort,gen_abort,417,))
$(eval $(call frtb_test,gen-length,gen_length,418,))
$(eval $(call frtb_test,gen-short,gen_short,419,))
$(eval $(call frtb_test,discard-a,discard_a,420,))
$(eval $(call frtb_test,discard-b,discard_b,421,))
$(eval $(call frtb_test,discard-last-a,discard_last_a,423,))
$(eval $(call frtb_test,discard-last-b,discard_last_b,424,))

# Discard mode left soon after it is entered: frames that commit after edge x are sent
$(eval $(call frtb_test,discard-exit-a,discard_exit,441,+port=0 +route=0))
$(eval $(call frtb_test,discard-exit-b,discard_exit,442,+port=1 +route=0))
$(eval $(call frtb_test,discard-exit-mask-a,discard_exit,443,+port=0 +route=2))
$(eval $(call frtb_test,discard-exit-mask-b,discard_exit,444,+port=1 +route=2))
$(eval $(call frtb_test,discard-exit-a-other-random,discard_exit,445,+port=0 +route=1 +other=1))
$(eval $(call frtb_test,discard-exit-b-other-random,discard_exit,446,+port=1 +route=3 +other=1))
$(eval $(call frtb_test,discard-exit-a-other-low,discard_exit,447,+port=0 +route=3 +other=2))
$(eval $(call frtb_test,discard-exit-b-other-low,discard_exit,448,+port=1 +route=1 +other=2))

# Counterexamples of the recovery pipeline's protocol model
$(eval $(call frtb_test,install-reload,install_reload,429,))
$(eval $(call frtb_test,epoch-wrap,epoch_wrap,430,))
$(eval $(call frtb_test,pipeline-wait,pipeline_wait,431,))
$(eval $(call frtb_test,expiry-recheck,expiry_recheck,432,))
$(eval $(call frtb_test,busy-stream-cmd,busy_stream_cmd,433,))
$(eval $(call frtb_test,copies-apart,copies_apart,440,))

# Counterexamples of the buffer ownership model
$(eval $(call frtb_test,release-wrap,release_wrap,434,))
$(eval $(call frtb_test,loser-port,loser_port,435,))
$(eval $(call frtb_test,pop-reads,pop_reads,436,))
$(eval $(call frtb_test,gen-one-reader,gen_one_reader,437,))
$(eval $(call frtb_test,discard-mixed,discard_mixed,438,))
