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
