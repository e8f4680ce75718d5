Design review results
#####################

The architecture was reviewed before design work began, against the
requirements and the plan alone, and a second review of the plan followed.
The fragment protocol model added three findings of its own. Each row below is
a case that broke the plan as it then stood, with the fix that went into the
specification or the design and the test or run that now covers it. Test
names are make targets (``test-top-*`` run the top-level testbench, ``test-asm``
and ``test-crc`` the unit testbenches, and a name in parentheses is a case
inside that target).

Review of the architecture
==========================

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - SMD-S0 fragment ends non-final and SMD-C0 with frag count 0 follows. With the expected count advanced at the SMD-S verdict, every first continuation mismatched, and a false close on the SMD-S fragment was checked against the wrong count.
     - high
     - f is the frag count the next SMD-C must carry. SMD-S sets it to 0 and each accepted SMD-C advances it modulo 4. Open and pending both compare against f.
     - ``test-asm`` (first_continuation, count_wrap, false_close), ``test-top-preemption``
   * - A frame is pending and the next continuation arrives with a damaged frag-count octet, so it is rejected. mms_asm saw only preemptable words and released the cut frame good at the next SMD-S.
     - high
     - mms_asm receives one event per mPacket of every class, rejects included, and a reject while pending closes the frame with assembly error.
     - ``test-asm`` (pending_events, pending_rules), ``test-top-preemption``
   * - A 16-bit burst on the last two mCRC octets makes a valid FCS, and the link partner resumes after a hold longer than the single resume timeout, which released the frame good. One register could not be both short and long.
     - high
     - Two registers. The confirm wait releases a pending frame as unconfirmed, never good. The resume timeout aborts an open frame and has a large reset value.
     - ``test-top-campaign``, ``test-top-waits``, ``test-asm`` (waits)
   * - A link fault ordered set, /E/ or /S/ in lane 0 in mid-fragment. The lookahead knew only a lane-0 terminate, so the word before was not tagged last and an express frame merged with the next one.
     - high
     - The s1 flag is "lane 0 ends the mPacket" for any control character there. Only a terminate ends it without the error tag.
     - ``test-top-line-errors`` (each control character in lane 0 after a full word, both classes), ``test-top-preemption`` (link fault mid-fragment, then the next SMD-C)
   * - Fragment 0 leaves 3 residual octets and the final fragment's last word holds 2. The held beat, a full beat and a 1-octet last beat fell in one cycle with one hold register and one write per cycle.
     - medium
     - mms_asm holds up to two beats and writes at most one per cycle, draining in the data-free words after each fragment. A bound assertion checks one write per cycle.
     - ``test-asm`` (min_gap), ``test-top-preemption`` (residual and last-word octets of 5, 6 and 7 at the minimum gap), mms_asm bound checker
   * - rst_n pulses while a client has taken part of a frame, and the client joined the cut frame to the next one. A start word in the first cycle after reset met logic still held by the synchronizer.
     - high
     - rst_n also resets both AXI4-Stream clients and the APB master. The specification states that the logic leaves reset after edge r + 1.
     - ``test-top-reset`` (reset in mid-traffic on each class, then a start word and an APB access at edge r + 2)
   * - MAX_LEN is lowered between two fragments of a frame already longer than the new value. An equality cut never fired and the frame left good.
     - medium
     - A frame latches the maximum at its start and is cut when its length exceeds it.
     - ``test-asm`` (max_len), ``test-top-frame-errors`` (maximum lowered and raised between fragments and in mid-frame on express)
   * - An express mPacket with 2 octets after the SMD. The trailer rule took two header octets as data.
     - low
     - An mPacket that ends before its four trailer octets are complete is rejected as short. A header word is never released.
     - ``test-top-frame-errors`` (every length from 0 to 8 octets after the header for every class), ``test-crc``
   * - A client stalls and mms_obuf turns a beat into the truncated last beat. The timestamp was only on the writer's last beat.
     - low
     - The timestamp is driven on every beat of a frame.
     - ``test-top-buffer-full`` (truncation on each class with the timestamp checked)

Second review of the plan
=========================

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A burst turns frame 2's first mCRC into an FCS, the continuation with count 0 is lost with its start character, and SMD-C2 with count 1 arrives. It did not equal f, so as "another SMD-C" it released the cut frame good. A verify or respond between fragments did the same after the burst alone.
     - high
     - In pending, any SMD-C closes the frame with assembly error. Verify and respond leave it pending, like express. Only an SMD-S releases it.
     - ``test-asm`` (pending_rules), ``test-top-preemption`` (pending followed by an SMD-C and by a verify exchange)
   * - Both waits counted from the mPacket's start, so a 1,200-octet fragment followed by a legal 1,000-word hold was aborted by a resume timeout of 1,100, and a 1,518-octet frame was released unconfirmed by a confirm wait of 200 although the next SMD-S followed at minimum gap.
     - high
     - One wait counter restarts at the end of each non-express mPacket and holds while one is received.
     - ``test-asm`` (waits), ``test-top-waits`` (long first fragment followed by a long legal hold)
   * - A single undamaged frame on a quiet line could never leave good, because the confirm wait released it unconfirmed.
     - medium
     - A pending frame is released good when the counter reaches the resume timeout and the confirm wait is not below it. Unconfirmed remains for a shorter confirm wait.
     - ``test-asm`` (waits), ``test-top-waits``

Protocol model
==============

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A non-final fragment's mCRC is turned into the FCS and its continuation is lost with a damaged start character. The next SMD-S, or the resume timeout, released the cut frame good.
     - high
     - A line error (any word between mPackets that is not all idle) closes a pending frame with assembly error. mms_rxin tags such words and mms_asm acts on them.
     - ``make model``, ``test-asm`` (model_cases), ``test-top-line-error-frames``, ``test-top-campaign-lost-start``
   * - The same with a continuation that vanishes without any trace.
     - low
     - None possible, because the receiver sees exactly what a real one-fragment frame looks like. The specification states the limit.
     - ``make model-cex``, ``test-asm`` (model_cases)
   * - Read literally, the line-error rule counted the terminate word after an mPacket that ends in lane 0, which closed a fault-free pending frame.
     - medium
     - The word whose lane-0 character ends an mPacket belongs to that ending.
     - ``make model-cex``, ``test-top-line-error-frames``

Review of the transmit block's plan
===================================

The plan of mms_tx was reviewed against the requirements, that plan and the
receive block's plan before its RTL was written. The reviewer also recomputed,
and found to hold, line rate for back-to-back minimum frames, the gap choices
of 9 to 15 octets under a deficit idle count of 0 to 3, the express delay bound
of about 36 words at addFragSize 0, verify and respond inside that bound, the
buffer and gate bank sizes and the 26-bit ``VERIFY_TIME``. Test names are make
targets of the transmit testbench (``test-tx-*``).

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A frame of 124 data octets with 64 carried and word 17 in t1. A lookahead of "60 octets from the head on" counted the word being sent, allowed a break and left a final fragment of 56 octets. With that fixed, a few one-cycle ``tvalid`` gaps early in a 1,500-octet frame lowered the buffer level for good, so no break was ever allowed and an express frame waited about 260 words.
     - high
     - Both slaves carry the frame length on the first beat, and the break rule counts the octets after the current word from it. A last beat earlier or later than the length is a length error. Start thresholds are registers per class.
     - ``test-tx-break-rule-a0``, ``test-tx-break-rule-a1`` (breaks at every word position around 60 octets before the end), ``test-tx-express-delay-gaps``, ``test-tx-length-error``, ``test-tx-mt1``
   * - Hold asserted ``HOLD_ADVANCE`` ahead of an express window, and the local receiver pulses ``vr_verify_rcvd`` two words before the window. A respond outranked everything but express and ran 21 words into the window. A verify retry did the same.
     - medium
     - Verify and respond mPackets wait while hold is asserted.
     - ``test-tx-verify-hold`` (a verify received and a retry expiring during hold, line quiet at the window start)
   * - A list committed into bank B and installed, then a commit of a new base time alone. The admin bank was still the old bank A, so the stale list was installed. A read-modify-write of one entry did the same.
     - medium
     - After each switch the engine copies the operating bank back into the admin bank, and admin writes get ``pslverr`` until the copy is done.
     - ``test-tx-gate-copyback``
   * - Base time 0 and cycle time 250,000 ns committed at 1.7 x 10^9 s to align ports to the epoch was refused, where IEEE 802.1Qbv starts the list at the first base + N x cycle time in the future.
     - medium
     - A base time in the past is moved forward by whole cycle times, with a bit-serial remainder and no divide operator.
     - ``test-tx-gate-epoch``, ``test-tx-gate-commits`` (base far in the past, just behind now, exactly now plus the margin, in the future)
   * - A 990 ns entry then a 100 ns entry in a 1,000 ns cycle: the second was cut to 10 ns, shorter than the engine's pipeline, so the next cycle's events fired twice or late. A switch time just after an old event did the same, and an interval of 1.2 x 10^9 ns wrapped and fired 100 ms early.
     - medium
     - Intervals and cycle times are below one second and at least the engine's minimum, else ``pslverr``. Every candidate event is computed ahead and the earliest fires.
     - ``test-tx-gate-close-events``, ``test-tx-gate-limits``

Review of the frame replication and elimination block's plan
=============================================================

The plan of mms_frer was read by one reviewer who had only the requirements,
that plan and the two other blocks' plans, and who also ran a cycle-level
model of the buffer rules. The reviewer also recomputed, and found to hold,
line rate on ``s_a`` and ``s_b``, the engine's load of at most two frame
events per 21 cycles, the order queue of 64 entries against two queues of
32 descriptors, the read ports, the storage in 128 x 64 macros, the tick of
312,500 cycles for 1 ms and the decision rules against IEEE 802.1CB-2017,
7.4.3.4. Test names are make targets of the block's testbench
(``test-frer-*``).

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix
     - covered by
   * - The host sends back-to-back 60-octet frames of a matched stream while the line drains one tagged frame per 22.5 cycles. After about 1,500 cycles all 32 gen descriptors were in use with half the buffer free, tready stayed high, and about one host frame in three was taken and dropped.
     - high
     - ``s_gen_tready`` also falls while no descriptor is free. Only aborted, wrong-length and oversize frames are dropped on the send side.
     - ``test-frer-gen-throughput`` (matched frames at line pace, tready falls and every frame leaves both egresses), ``test-frer-gen-one-reader``
   * - Reset time of 2 ticks. A frame passed one cycle before a prescaler tick, the count reached 0 a tick and a cycle later, and a copy arriving 1.5 ticks after the first passed as a duplicate.
     - medium
     - RemainingTicks is reloaded with R + 1, so the reset falls between R and R + 1 ticks after the last pass.
     - ``test-frer-recovery-reset``, ``test-frer-recovery-reset-odd`` (a pass at every prescaler phase, copies just inside and just outside the window), ``test-frer-restart``
   * - Stream Y is installed in entry 3 while a frame of the old stream X, looked up as handle 3, is still arriving. Its event passed under TakeAny with X's number, and every frame of Y was rogue for a reset time. On the send side an old frame took Y's first number.
     - medium
     - Each entry has an install epoch, carried from the lookup to the engine or the commit. A frame looked up before an install of its entry is handled as unmatched.
     - ``test-frer-install-mid-a``, ``-b`` and ``-gen``, ``test-frer-install-edges-a``, ``-b`` and ``-gen``
   * - A matched host frame of 1,995 to 2,000 octets gained its R-TAG, went out longer than 2,000 octets and was dropped by every receiver, so it was lost on both paths.
     - medium
     - Matched host frames over 1,994 octets are length errors. The system test sets the receivers' maximum frame length for tagged 2,000-octet frames.
     - ``test-frer-gen-length`` (1,994 and 1,995 octets matched), ``test-frer-loopback-full-long``, ``test-frer-system-long``
   * - Both paths carry back-to-back 2,000-octet frames with path B 300 cycles behind. Path A loses a frame, B's late copy passes, A's frames queue behind it, and a buffer of 512 rows overflowed on every third frame.
     - medium
     - Receive buffers hold 8,192 octets (1,024 rows). The reviewer's model showed no drop at that size.
     - ``test-frer-long-frames`` (no ``NO_ROOM`` and every frame passed), ``test-frer-loopback-full-long``, ``test-frer-loser-port``
   * - A winning copy waited behind the other port's duplicate or an APB read, and the send side's alternating read slot added a cycle, so the latencies that the plan called fixed varied.
     - low
     - Both latencies are bounds in the specification, with the conditions under which each holds.
     - ``test-frer-latency`` (maximum against the bounds, minimum as a figure), ``test-frer-pipeline-wait`` (the bound with other streams' events busy)
   * - History length 1 made a delta of +1 rogue, so one frame passed per reset time.
     - low
     - The history length is 2 to 32 and a write outside that range is refused.
     - ``test-frer-history`` (lengths 2 and 32, refused writes of 0, 1, 33, 34 and 63)
   * - Untagged 15-beat frames started on fresh rows needed 8 row reads in alternate cycles, leaving an idle cycle per frame on each egress.
     - low
     - Beats are packed across frame boundaries in every buffer.
     - ``test-frer-gen-throughput`` (every length modulo 8 beats on ``m_a`` and ``m_b``), ``test-frer-rcv-throughput`` (minimum frames on ``m_rcv``), the gap assertions of the elim and rep checkers
   * - The receive descriptor held a timestamp or a sequence number, but a queued frame needs both.
     - low
     - Receive descriptors hold the timestamp, and the event store beside them holds the sequence number.
     - ``test-frer-timestamp``, and the timestamp compare on every beat of every passed frame
   * - With one-beat frames on both ports every cycle, frame events took every issue slot and counter reads never completed.
     - low
     - Every fourth issue slot goes to the oldest waiting non-frame event, so reads and commands have a stated bound.
     - ``test-frer-onebeat-reads`` (longest access against the bound), ``test-frer-busy-stream-cmd``

Protocol models of the replication and elimination block
=========================================================

The recovery pipeline and the buffer ownership were model-checked while
mms_frer_rcvy and the buffer units were being written (``make model``), so
the findings reached that RTL as it was written. Each
counterexample removes one rule of the design and shows what happens
without it, and each has a directed test. Two of the rules were changes to
the plan, and the table says so.

.. list-table::
   :header-rows: 1
   :widths: 38 36 26

   * - counterexample
     - rule shown necessary
     - covered by
   * - Two copies of one sequence number close back to back, and the second reads the record before the first has written it. Both pass.
     - The interlock keeps an event of a stream out of stages 1 and 2 while an earlier one of that stream is there.
     - ``make model-cex``, ``test-frer-rogue-dup`` (copies at one edge), ``test-frer-copies-apart`` (copies 0 to 4 edges apart), ``test-frer-cmd-meet``
   * - A frame's entry is installed at the edge its event enters stage 1, and the frame is applied to the new stream under TakeAny.
     - Stage 1 compares the event's epoch with the table's, and a stale frame is unmatched.
     - ``make model-cex``, ``test-frer-install-mid-a``, ``-b``
   * - A frame in the pipeline passes and reloads the timer after its count ran out and the expiry was queued. The expiry then reset a stream that had just passed a frame, and a late copy passed again.
     - An expiry acts only if its stream is still armed with 0 remaining when it is in stage 2.
     - ``make model-cex``, ``test-frer-expiry-recheck`` (the copy closing from 14 edges before to 6 after the tick)
   * - A RESET waits while frames of its stream issue every third cycle. It is interlocked at its slot, loses it, and waits past the bound.
     - A reserved-slot event that is interlocked keeps first place until it issues.
     - ``make model-cex``, ``test-frer-busy-stream-cmd``
   * - A frame passes its epoch compare and the entry is installed while the frame is in stage 2. Its stage-3 reload arms the new stream's timer, and a stream that never received a frame resets.
     - Stage 3 writes the record and the timer only if the table's epoch still equals the one stage 1 read, and an install in the same edge wins. The plan reloaded the timer unconditionally.
     - ``make model-cex``, ``test-frer-install-reload`` (install 0 to 12 edges after the close)
   * - Four installs of one entry with no frame between bring a 2-bit epoch stored in the record back to its old value, and the new stream starts with the old history and counters.
     - The install resets the record at its own edge, and the record stores no epoch. This replaced the plan's lazy reset. The limit for frames looked up before four installs is stated in the specification.
     - ``make model-cex``, ``test-frer-epoch-wrap`` (4 and 8 installs of receive and generation entries)
   * - With each wait bound lowered by one, the oldest non-frame event waits 6 cycles and the head frame event 4.
     - The specification's access bound counts these waits. Its ``m_rcv`` latency bound excludes a command, read or expiry of the frame's own stream around the close.
     - ``make model-cex``, ``test-frer-onebeat-reads``, ``test-frer-pipeline-wait``
   * - Two discarded frames at the head of port A, the second released first. The ring could not reuse the hole, and the next frame ran into the first, which still held its space.
     - Releases and pops change only the head of a descriptor queue.
     - ``make model-cex``, ``test-frer-release-wrap``
   * - A port whose copies always lose, with discarded heads released only while the egress serves that port. Nothing released them and the port dropped every frame.
     - Discarded heads of either port are released at once, whatever the egress serves.
     - ``make model-cex``, ``test-frer-loser-port``
   * - The egress popped a descriptor when it started the frame, and the writer reused space still being read.
     - The egress pops the descriptor after the frame's last row read is issued.
     - ``make model-cex``, ``test-frer-pop-reads``
   * - The gen buffer returned a frame's space once either reader was past it, and the slower reader read rewritten beats.
     - Space returns once both egresses are past the frame.
     - ``make model-cex``, ``test-frer-gen-one-reader``
   * - Egress A dies in the middle of a frame for A only. The gen buffer and its descriptors fill, and the host and egress B stop for good.
     - Discard mode after ``STALL_CYCLES``, which skips frames and lets B and the host go on.
     - ``make model-cex``, ``test-frer-discard-mixed``, ``test-frer-discard-a``, ``-b``

Changes made to the plan during the design
===========================================

These changes came up while the units were written. Each keeps the plan's
behaviour at the ports, or is stated in the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - change
     - reason
     - covered by
   * - Frame events issue in the order their frames closed, A before B at one edge, from a 64-entry queue of port bits, in place of alternation between the ports.
     - Alternation made the order of ``m_rcv`` and of every outcome depend on the engine's timing. Close order can be predicted from the ports, so the model and the specification state it.
     - every ``test-frer-*`` target through the model, ``test-frer-rogue-dup`` (copies at one edge), the close-order assertion of the engine's checker
   * - A dropped frame, on either side, rewinds the write pointer and never takes a descriptor.
     - Only frames that may leave hold space, so space returns strictly in order from the head of the descriptor queue, and a drop cannot leave a hole behind a kept frame.
     - ``test-frer-descriptors-b-drops``, ``test-frer-oversize``, ``test-frer-no-room-a``, ``-b``, ``test-frer-gen-abort``
   * - The install strobe resets the stream's record at its own edge, and stage 3 drops the writes of events that read the table before it. The record keeps no epoch.
     - A 2-bit epoch stored in the record matches the table again after four installs with no event between, and the old record would come back.
     - ``test-frer-epoch-wrap``, ``test-frer-install-reload``
   * - The send side commits a frame two cycles after its last beat, and samples the table's epoch and ``DEFAULT_PORTS`` then.
     - A frame of 14 or 15 octets asks for its lookup in the cycle after its last beat, so its answer is there only two edges after it.
     - ``test-frer-install-edges-gen``, ``test-frer-gen-short``
   * - After an egress leaves discard mode it goes on skipping, with nothing read or sent, every frame committed up to the exit edge, for at most 33 cycles.
     - Frames committed before discard mode began could still wait in the descriptor queue at the exit and were sent, however long before they had ended. The rule is now exact at the exit edge.
     - ``test-frer-discard-a``, ``-b``, ``test-frer-discard-commit``, ``-0``, ``test-frer-random-discard-1``, ``-2``, the rep checker's bound on the walk

Review of the changes
=====================

The five changes above were read by one reviewer who had only the
requirements, the plan and the changes, and who worked cases through them by
hand. Five findings came back. The design already met three of them, because
the units had settled the case while they were written, and the table says
how. The other two are limits that the specification states.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix or reason for none
     - covered by
   * - With 31 send descriptors in use and m_a stalled, one-beat host frames close at four edges in a row. A registered tready computed from descriptors in use lets all four in, because the first one commits two edges after its last beat, and three find no descriptor.
     - high
     - None needed. ``s_gen_tready`` counts the frames that have closed but are not committed yet with those in use, so it falls after the frame that takes the last descriptor.
     - ``test-frer-gen-descriptors`` (40 one-beat frames with m_a stalled, tready checked in every cycle against the descriptors and beats left), ``test-frer-gen-throughput``
   * - A host frame of 5,000 octets arrives on an empty send buffer. If a frame already known to be dropped went on being stored, the buffer would fill at beat 1,024, tready would fall, and no descriptor would ever release space.
     - high
     - None needed. A frame being dropped stops being stored, as the specification states, and is rewound at its last beat.
     - ``test-frer-gen-length`` (a 6,000-octet host frame), ``test-frer-oversize`` (an 8,000-octet frame on s_a behind three kept frames)
   * - Four installs of one entry within eight cycles while a 2,000-octet frame looked up before them is still arriving. Its epoch matches again, and the frame is applied to the new stream, moving RecovSeqNum so that the new stream's frames are rogue until a reset.
     - medium
     - Not fixed. The two-bit epoch is a stated limit of the specification (Installs) and a known issue.
     - ``test-frer-epoch-wrap`` (the record reset by every install), ``make model`` run ``frer_rcvy_epoch_limit``
   * - A timer expiry waits for its slot when an install of its stream completes, and then resets the fresh stream because its count is still 0.
     - low
     - None needed. The install disarms the stream's timer, and an expiry acts only if its stream is armed with 0 remaining when it is in stage 2.
     - ``test-frer-install-reload`` (installs 0 to 12 edges after a pass), ``test-frer-expiry-recheck``, ``make model`` (installs and expiries in the recovery model's runs)
   * - A send commit and an install of its stream at the same edge, with GenSeqNum written by both.
     - low
     - None needed. The install wins and the committing frame keeps the old stream's number, as the specification states.
     - ``test-frer-registers`` (installs at and after a commit), ``test-frer-install-edges-gen``

Review of the transmit block's time jumps
=========================================

The transmit block's gate engine used to freeze after a step of ``ptp_time``
back and to replay every passed event after a step forward, one at least every
20 cycles. A grandmaster change that steps time by 1 s would have held the
gates for 1 s or replayed 32,000 stale events of a 250 us cycle over about
2 ms. The change makes a step of more than 1,000 ns a time jump, which stops
the list and restarts it at the first base + N x cycle time past the new time
plus 2,000 ns, the way a commit of the same configuration would. The change
was read, with the requirements and the transmit plan only, by a reviewer who
had no part in it, and who recomputed the restart bound, the example, the
jump back past the base (N negative) and the seconds boundary and found them
to hold. Twelve findings came back. The first version of the change restarted
the list only when no commit was pending, and finding 1 changed that.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - failing case
     - severity
     - fix or reason for none
     - covered by
   * - A list runs and a commit is pending with a base time 5 s ahead. Time steps forward by 1,500 ns. With no restart while a commit was pending, the gates stood at ``ADMIN_GATE_STATES`` with hold low for 5 s, where the old replay cost one event.
     - high
     - The operating list always restarts at S after a jump, and a pending commit's switch time is computed again after it. The restarted list runs until the switch, and a switch at or before S ends the wait.
     - ``test-tx-gate-jump-pending`` (a base 1 ms ahead and jumps of 1,500 ns back and forward in the wait), ``test-tx-gate-jump-commit``, ``test-tx-gate-jump-random-commits``, ``-2``
   * - A commit that completes at edge j + 1 or j + 2, after the jump but before ``RESTART`` reads 1, was covered by neither "pending at the jump" nor "accepted while ``RESTART`` is 1".
     - medium
     - With the fix above the two readings give the same outcome: the list restarts at S and the commit switches at its own time, computed from its own sample.
     - ``test-tx-gate-jump-commit-computing`` (commits at every cycle from j to j + 100)
   * - After a small step forward of 1,000 ns on a list of two 64 ns entries in a 65 ns cycle, the passed events come one every 20 cycles while new ones fall due every 10.2 cycles, so the engine never catches up.
     - medium
     - Not fixed. The catch-up rate of the event engine is unchanged, and the case is in the known issues. It needs a list at the minimum interval and a step of ptp_time.
     - ``test-tx-gate-jumps`` (small steps on ordinary lists)
   * - Every jump, even one of 1,001 ns, leaves the gates at ``ADMIN_GATE_STATES`` until S, up to 2,000 ns plus one cycle time later, and up to 1 s with the longest cycle time allowed.
     - medium
     - Not fixed. The specification states the outage and its bound, and it is a known issue. Resuming inside the running list cycle would need the entry offsets as prefix sums, which the engine does not keep.
     - ``test-tx-gate-jump-limit``, ``test-tx-gate-jump-back-short`` (the bound checked)
   * - A switch due in cycle j - 1 that would appear at j + 3, after an old event at j + 2, had no stated cut-off, so the bank, ``PENDING`` and ``COPY_BUSY`` could read two ways.
     - low
     - The switch obeys the same cut-off as an event. The commit stays pending and its switch time is computed again.
     - ``test-tx-gate-jump-event``
   * - ``RESTART`` had no stated value after ``GATE_EN`` was cleared during the wait.
     - low
     - Clearing ``GATE_EN`` drops the restart and ``RESTART`` reads 0 from cycle w + 3.
     - ``test-tx-gate-jump-disable``
   * - ``STATUS.ENTRY`` had no stated value while the list is stopped.
     - low
     - ``ENTRY`` keeps its value until the restart.
     - every restart of the ``test-tx-gate-jump-*`` targets (``STATUS`` read in the wait)
   * - Further small steps forward can pass the restart time before the engine knows it, and "no later than cycle j + 99" could mean two cycles 3 apart.
     - low
     - The text gives the cycle by which the outputs show entry 0 (j + 99), and, with a commit pending, the earlier of the restart and the switch (j + 190), the later following in time order.
     - ``test-tx-gate-jump-late``
   * - The rollover of the 32-bit seconds could read as a jump back of 4.29 x 10^18 ns.
     - low
     - The step is taken modulo 2^32 x 10^9 ns, so the rollover is a normal step.
     - ``test-tx-gate-jump-wrap``
   * - The example named the time before the step now_j.
     - low
     - Reworded, with a second example of a jump back past the base.
     - ``test-tx-gate-jump-back``
   * - A counter clear within 16 cycles after a jump could find ``TIME_JUMPS`` counted or not.
     - low
     - The order is free, as stated in "Where requests meet".
     - ``test-tx-counter-clear`` (clear and events in one cycle)
   * - Hold is low through entry 0 after a restart, so a hold window that spans the list cycle end loses its first part.
     - low
     - Not changed. Hold starts low at a restart as at any switch, and the specification says so. A list that needs hold at its cycle start sets it in entry 0.
     - ``test-tx-gate-jump-back`` (hold after the restart)
