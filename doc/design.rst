Halloysite-MMS receive block: design notes
##########################################

These notes describe how mms_rx is built inside: the pipeline, the words and
events passed between units, and the timing each unit must meet. What is seen
at the ports is specified in the interface specification.

Pipeline
========

The line word passes three register stages before it is released.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - stage
     - unit
     - contents
   * - s1
     - mms_rxin
     - the captured word with its per-lane decode
   * - s2
     - mms_rxin
     - the lookahead word with its tags (in mPacket, first, last, byte count, error)
   * - s3
     - mms_crc
     - the holdback word, where the release decision is made
   * - s4
     - mms_obuf
     - the AXI4-Stream output register (express); mms_asm sits in front of it on the preemptable side

s1 and s2 shift at the edge that takes a line word (``xgmii_rx_dv`` high).
The release decision for the s3 word is made in the next cycle, flagged by
``rxin_step``, which is the strobe registered. s3 and mms_smd's class
registers load at the edge that ends each decision cycle, which is the same
edge at 10 Gb/s, so s3 always holds the word that s2 held before it. At
10 Gb/s ``rxin_step`` is always high. In a decision cycle s1 holds the newest
word, so its lane-0 flag, s2's tags and the s3 word together tell whether s3 is
a data word, the last data word (and with how many octets), or part of the
trailer or header. The decision goes through mms_crc, mms_exp and mms_obuf to
the output register in the same cycle. That path sets the clock, so nothing on
it may wait for a value that could have been computed a cycle earlier.

A start word sampled at edge c sits in s1 from edge c. The first data word W2
is sampled at edge c + 2P, moves into s3 at edge c + 3P + 1, stays there
while W4 enters s1 at edge c + 4P, is decided in the cycle ending at edge
c + 4P + 1 and is in the output
register after that edge. It is therefore valid in cycle c + 4P + 2.

Signals between units
=====================

Every signal below is valid in a cycle in which ``rxin_step`` is high and is
ignored otherwise. Signals named ``*_s2`` come from registers of mms_rxin (with
at most the s1 lane-0 flag gated in); signals named ``*_s3`` are either
registers of s3 or the combinational decision made from them.

mms_rxin to mms_smd, mms_crc and mms_exp
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``rxin_step``
     - a word was taken at the previous edge; s1 to s3 hold new contents
   * - ``rxin_data_s2[31:0]``
     - the s2 word, lane n in bits 8n+7..8n
   * - ``rxin_in_s2``
     - the s2 word belongs to an mPacket
   * - ``rxin_first_s2``
     - the s2 word is W0 (also to mms_asm, which latches the waits there and holds timed closes until the header is classified)
   * - ``rxin_last_s2``
     - the s2 word is the last word of its mPacket (its own terminate or error in lanes 1 to 3, or s1's lane-0 flag)
   * - ``rxin_bytes_s2[2:0]``
     - octets of the mPacket in the s2 word, 1 to 4; below 4 only on the last word
   * - ``rxin_err_s2``
     - with ``rxin_last_s2``: the mPacket ended with the error tag
   * - ``rxin_line_err_s2``
     - the s2 word is a line error in the sense of the specification: outside any mPacket, not all idle, or ignored after an alignment error (to mms_asm)
   * - ``rxin_sof_time[63:0]``
     - ``ptp_time`` sampled at the edge that took the most recent start word; it holds until the next one
   * - ``rxin_local_fault``, ``rxin_remote_fault``
     - current fault status, to mms_regs
   * - ``rxin_cnt_*``
     - one-cycle counter events: alignment error, code error (one per error-tagged mPacket), link fault

mms_smd to mms_crc and mms_asm
------------------------------

mms_smd looks at W0 and W1 as they pass s2 and registers the class at the shift
that moves W1 into s3. The class stays valid until the next mPacket's W1 moves
into s3, which is after the previous mPacket's last decision.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``smd_hdr_s3``
     - the s3 word is W1 of an mPacket, so the class below is new in this decision cycle
   * - ``smd_class_s3[2:0]``
     - ``CLASS_*`` from the header alone (express, start, continuation, verify, respond, reject); shortness is added by mms_crc
   * - ``smd_reason_s3[2:0]``
     - ``REASON_*`` for a header reject: preamble, unknown SMD, unknown frag count, disabled
   * - ``smd_frame_s3[1:0]``, ``smd_frag_s3[1:0]``
     - frame number and frag count for SMD-S and SMD-C

mms_smd also takes the end event from mms_crc to judge verify and respond, to
drive ``vr_verify_rcvd`` and ``vr_respond_rcvd`` (registered), and to raise the
reject counters (``SHORT``, ``BAD_PREAMBLE`` and its share of ``SMD_ERR``).

mms_crc to mms_exp, mms_asm and mms_smd
---------------------------------------

mms_crc releases data words and one end event per mPacket. Both are
combinational from s3, s2 and the s1 lane-0 flag in a decision cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``crc_word_s3``
     - a data word is released (express, SMD-S or SMD-C class only; never a header, trailer, verify, respond or reject octet)
   * - ``crc_data_s3[31:0]``, ``crc_keep_s3[3:0]``
     - the word and its valid lanes from lane 0 (0xF except on the last data word)
   * - ``crc_first_s3``, ``crc_last_s3``
     - first and last data word of the mPacket
   * - ``crc_end_s3``
     - the mPacket ends here: one event per mPacket of every class. With data it falls on the last data word; without data it stands alone
   * - ``crc_class_s3``, ``crc_frame_s3``, ``crc_frag_s3``
     - the class, frame number and frag count, valid with words and the end event. At the end a short mPacket reads ``CLASS_REJECT``
   * - ``crc_reason_s3``
     - with ``CLASS_REJECT`` at the end, the reason (``REASON_SHORT`` first)
   * - ``crc_verdict_s3``
     - at the end, ``VERDICT_FINAL``, ``VERDICT_NONFINAL`` or ``VERDICT_BAD`` (bad for short and rejected mPackets)
   * - ``crc_err_s3``
     - at the end, the error tag
   * - ``crc_len_s3[15:0]``
     - at the end, the data length in octets, saturating

The end event of an mPacket that ends in W0 or W1 comes in the decision in
which s3 holds that word, and every other end event in the decision in which
s2 holds the last word. Shortness is therefore always known by the W1
decision, so a short mPacket's ``CLASS_REJECT`` end falls in the same cycle as
its ``smd_hdr_s3``, and mms_asm must let that reject override the header class.

A decision cycle can hold the end event of one mPacket and no word of another,
because the next mPacket's W0 can only reach s3 after the previous mPacket's
last word has left it.

mms_exp to mms_obuf and mms_asm
-------------------------------

``exp_obuf_*`` is the express write port of the output buffer, combinational
from the crc signals in the decision cycle: valid, data, keep, last and tuser
(``{timestamp, status}``, status zero except on the last beat). ``exp_ts_s3``
is the timestamp of the mPacket whose words are in s3, valid from its first
data word to its end, and is what mms_asm stores for an SMD-S. The timestamp is
computed from ``rxin_sof_time`` and the offset while W0 and W1 pass s2 and s3.

mms_asm to mms_obuf
-------------------

``asm_obuf_*`` has the same format as the express write port. mms_asm registers
the crc signals before using them and writes at most one beat per cycle.

Counter events to mms_regs
--------------------------

Each unit raises one-cycle strobes named ``<unit>_cnt_<counter>``. mms_rx sums
them into ``cnt_inc``, two bits per counter, in the order of the counter index.

Units
=====

mms_rxin
--------

Decodes each lane, frames mPackets, applies the alignment rule and fault
status, and builds the s2 tags with the s1 lane-0 flag as lookahead.

mms_smd
-------

Checks the preamble and classifies the SMD and frag-count octets. Samples
``PRE_EN`` and ``VR_EN`` at the mPacket start. Judges verify and respond from
the end event.

mms_crc
-------

Holds the local and preemptable CRC-32 states and the s3 word. The next-state
logic is one GF(2) matrix per count of valid lanes, each a function that
synthesis flattens into an XOR tree. This is the matrix form of parallel
syndrome computation, S = r·H^T, from "Ultra-Fast-Scalable BCH Decoder with
Efficient-Extended Fast Chien Search", section II.A, applied to CRC-32: the
state after n octets is a fixed linear map of the old state and the n octets.
The four candidates for 1 to 4 lanes and their FCS and mCRC compares are
computed in parallel and selected by the trailer position.

mms_exp
-------

Applies the express checks, with the length flags for each possible byte count
prepared a cycle ahead, and computes every mPacket's timestamp.

mms_asm
-------

The assembly state of the interface specification, a packer that realigns
fragments with up to three residual octets, and a hold of up to two beats so
that the last beat of an open frame is never written before the frame's fate is
known.

mms_obuf
--------

A 32-beat buffer behind mms_ram_1r1w with an output register. The write side
never stalls. An empty buffer writes straight into the output register. Any
other beat waits a cycle in a staging register before the RAM, so the late
write data of the decision cycle drives two registers only. The wrapper's flop
array reads combinationally, which a RAM macro would not do, so a deeper buffer
built from a macro would need one more read stage in front of the output
register.

mms_regs
--------

APB3 slave, configuration registers, status and the 29 counters.

Halloysite-MMS transmit block: design notes
###########################################

mms_tx keeps the client's frames in two input buffers and builds the line from
them one word per PHY step. A single controller, mms_merge, chooses every line
word as a *line command* and does all the sequencing. The stages after it only
add the CRC, merge the trailer and hold the word on the pins. The gate engine
and the verify process sit beside the word path and reach it only through hold,
p_active and the verify and respond requests. What is seen at the ports and
registers is specified in the interface specification, transmit part.

.. code-block:: text

    s_exp --> mms_txq (express) -----+
                                     |   heads, offers
    s_pre --> mms_txq (preemptable) -+      ^
                                     |      | pop, flush
                                     v      |
                               +-------------+  hold  +---------+
                               | mms_merge   |<-------| mms_gcl |<-- ptp_time
                               |  t1         |        +---------+--> gate_states
                               |             |<-- p_active, requests -- mms_verify <-- link_up, vr_*_rcvd
                               +-------------+
                                     | line command
                                     v
                               +-------------+  command, trailer  +-------------+
                               | mms_txcrc   |------------------->| mms_txenc   |--> xgmii_txd, xgmii_txc
                               |  t2         |                    |  t3, t4     |
                               +-------------+                    +-------------+
                          t1 to t4 advance only when xgmii_tx_dv is high

    APB3 <--> mms_txregs: configuration, admin gate list window, status, 16 counters

.. list-table:: Units
   :header-rows: 1
   :widths: 16 10 74

   * - unit
     - stage
     - job
   * - mms_txq (two)
     - before t1
     - 32-beat input buffer with a registered head, the start rule, the length checks and the flush
   * - mms_merge
     - t1
     - boundary choice, SMD and counts, break rule, padding, gap, error ends, link loss, counter events
   * - mms_txcrc
     - t2
     - the local and the preemptable CRC-32 runs and the trailer of each mPacket
   * - mms_txenc
     - t3, t4
     - XGMII word from each command, trailer merge, abort and error ends, output register
   * - mms_verify
     - beside t1
     - verify status, wait timer, verify and respond requests, p_active
   * - mms_gcl
     - beside t1
     - two gate list banks, commit and switch time, events, time jumps and restarts, ``gate_states`` and hold
   * - mms_txregs
     - APB
     - registers, refusals, counters

Step pipeline
=============

A *step* is a cycle in which ``xgmii_tx_dv`` is high. The four word registers
load only in steps, so at 5, 2.5 and 1 Gb/s the whole word path simply stands
still between steps, and the PHY takes the word that t4 held.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - stage
     - register
     - contents
   * - t1
     - ``merge_*_t1``
     - the line command chosen in this step (kind, data, bytes, last, end kind, CRC run and restart)
   * - t2
     - ``txcrc_*_t2``
     - the command once more, and the 32-bit trailer, loaded with the last data word and held through the end command
   * - t3
     - ``txenc_txd_t3``
     - the XGMII word with its control bits
   * - t4
     - ``txenc_txd_t4``
     - a copy of t3 on ``xgmii_txd`` and ``xgmii_txc``, so the pins come straight from flops with nothing in front but the step enable

mms_merge decides in every step from the buffer heads and offers, the verify
requests and p_active, hold, ``link_up`` and the configuration, all of them
registers except ``link_up``. Its
strobes to the rest of the block (``merge_*_pop``, ``merge_*_flush``, the verify
and respond starts and the counter events) are gated with the step, so the
buffers, the verify process and the counters see one event per word whatever
the rate. The buffers, mms_verify, mms_gcl and mms_txregs run in every cycle.
``link_up`` and hold are read in the step itself, so at a lower rate a change
between two steps is seen at the next step.

A word chosen in step s is in t1 after that step, in t4 after the third step
that follows, and taken by the PHY at the fourth step after s. At 10 Gb/s this
is four cycles. The figures below are read from the RTL and are at 10 Gb/s,
where every cycle is a step.

.. list-table:: Latencies at 10 Gb/s
   :header-rows: 1
   :widths: 42 14 44

   * - from
     - cycles
     - made up of
   * - client beat taken at edge e, to the head register and the offer flag
     - 2
     - RAM write at edge e, head and offer registers at edge e + 1
   * - decision in cycle s, to the pins
     - 4
     - t1, t2, t3, t4
   * - beat that completes the start rule, to express W0 on the pins (quiet line)
     - 6
     - the two rows above
   * - ``ptp_time`` at an event in cycle t, to ``gate_states`` and hold
     - 3
     - time sample, registered compare, gate register
   * - counted decision in cycle c, to the counter value
     - 3
     - merge event register, mms_txregs event register, counter
   * - ``link_up``, ``vr_respond_rcvd`` or a ``CTRL`` bit, to p_active at mms_merge
     - 1 or 2
     - p_active register, after the ``CTRL`` register for a write

Line commands
=============

mms_merge emits one command per step, and each command becomes one line
word. The command carries everything the later stages need, so
neither mms_txcrc nor mms_txenc keeps any state about the mPacket beyond the
CRC runs, the trailer and the byte count of the last data word.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - kind
     - fields used
     - line word
   * - ``CMD_IDLE``
     - none
     - idle in every lane
   * - ``CMD_HDR0``
     - none
     - W0, start and preamble
   * - ``CMD_HDR1``
     - data (the whole W1, formed by mms_merge)
     - preamble and SMD, or SMD-C and frag count
   * - ``CMD_DATA``
     - data, bytes (1 to 4), last, end kind on the last word, CRC run (``crc_pre``), restart (``crc_init``)
     - data, and on the last word 4 - k trailer octets behind its k data octets
   * - ``CMD_END``
     - end kind
     - the rest of the trailer and the terminate, or the error word for ``END_ERROR``
   * - ``CMD_TERM``
     - none
     - terminate in lane 0 after a full last data word

The end kind is ``END_FCS``, ``END_MCRC``, ``END_ABORT`` or ``END_ERROR``. The
first three come on the last data command and again on the end command.
``END_ERROR`` has no last data command in front of it and stands alone, so an
error end can follow W0, W1 or any full data word. A byte count below 4 only
occurs on a last data word. Commands other than data words carry a byte count
of 0, which is also the reset value of the t2 register.

For example, an express frame of 61 octets is HDR0, HDR1, 16 data commands
(the last with 1 byte and ``END_FCS``), one end command with the terminate in
lane 1, and then two or three idle commands for the gap. A 60-octet frame is
HDR0, HDR1, 15 data commands (the last full), an end command carrying the four
FCS octets, a terminate command and two idles, which is the 21 words per
minimum frame that give line rate.

Units
=====

mms_txq
-------

Each buffer is a RAM of 32 entries behind mms_ram_1r1w and a head register in
front of it. An entry is ``{len, first, last, abort, len_err, bytes, data}``
(53 bits). A beat is written at the edge that takes it. The head register loads
one edge later straight from the flop array, whose read is combinational, so
mms_merge sees a registered first-word-fall-through head and can pop it in
every step. A held head always prefetches its successor (read address
``rd_ptr + head_valid``), so a pop never steers the read address. ``tready`` is
a register, set at each edge from the level that remains after it.

The start rule needs two facts: whether a whole frame is stored, and how many
beats are. The level is the pointer difference. For the first, a second small
RAM (the *ends RAM*, 32 x 6 bits) holds the position of every stored last
entry, oldest first, so ``ends_stored`` is a pointer compare rather than a
search. Every stored beat writes its position into the free slot after the
newest end, and only a last entry moves the ends write pointer past it. That
keeps the length checks off the write enable of the ends RAM. The slot is
never in use when a beat is stored, because 32 stored ends mean a full buffer.
A head that is a first entry is offered when an end is stored or the level
reaches ``START_WORDS``. The offer flag is registered together with the head.
It is evaluated on the level that remains after this edge's pop or flush but
before its write, which is why a beat written at edge e counts from cycle
e + 2.

The length checks run on the write side, once per beat. We keep the number of
octets still due in a register, loaded from ``tuser`` on a first beat, so the
check of a beat compares ``tkeep`` with a pattern and tests the upper bits of
the count for zero. There is no adder between the client pins and the error
flag. A last beat must carry exactly the octets still due, and any other beat
must be full with more than four due. A failing beat is stored as the frame's
last entry with ``len_err`` set and the abort bit cleared, and the client's
later beats of that frame are taken and dropped (``txq_drop_q``).

A flush comes from mms_merge on an underrun and on link loss, and always
removes the rest of the head frame in one edge.

* When the frame's last entry is stored, the head jumps to the entry after it,
  read through the ends RAM, and the next frame's head loads at the same edge.
* When it is not stored, the client is still writing that frame. Everything
  stored goes, and the client's beats are dropped from this edge on up to and
  including its last beat. The beat taken at the flush edge itself is still
  written and the pointers step over it, which keeps the late flush off the
  RAM write enables.

A flush that comes with the pop of the frame's last entry has nothing left to
discard and is ignored. Flush and pop then both want the entry after the
frame's last one, so the raw flush input can select the read address without
waiting for the pop.

mms_merge
---------

The sequencer has six states. A format register tells the kind of mPacket
(express, whole preemptable, SMD-S fragment, continuation, verify, respond)
and selects the buffer whose head the data words come from.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - state
     - step
   * - ``ST_IDLE``
     - counts the gap down. Once it is over, this step is a boundary and may emit HDR0
   * - ``ST_HDR1``
     - emits W1 with the SMD chosen at the boundary, or an error end on link loss
   * - ``ST_DATA``
     - one data word per step from the head, padding, an error end, or the break
   * - ``ST_VR``
     - the 15 zero data words of a verify or respond mPacket, the last with ``END_MCRC``
   * - ``ST_END``
     - the end command
   * - ``ST_TERM``
     - the terminate command after a full last word

At a boundary the order is an express frame, a respond, a verify, the
continuation of a preempted frame and a new preemptable frame, as the
specification lists them under Boundaries and priority. An express or
preemptable frame whose first entry already has ``len_err`` is popped there
without a line word. A continuation also needs its next beat in the head
register, and hold bars the last four. The frame count advances at every SMD-S,
and the frag count at every continuation. Without p_active, or with
``link_up`` low, a new preemptable frame goes out with SMD-E and the local CRC
run, and is never broken.

**Break rule.** Two of the rule's three conditions need a 14-bit octet count
and a word count. We keep both counts out of the step decision by computing
the two conditions for the next word while the current one is decided, and
keeping them in two flags:

* ``merge_rest`` holds the octets of the frame from the current data word on.
  It is loaded with the length at SMD-S, goes down by 4 with every preemptable
  data word and is left alone by an express frame in between. With each word
  we set ``merge_tail_ok`` to ``merge_rest >= 68``, which says that at least
  60 octets follow the next word.
* ``merge_min_left`` counts the words the fragment still needs, from
  15 + 16 x ``ADD_FRAG`` at the fragment's start, and ``merge_min_ok`` is set
  with the word before the first one that completes the minimum.

The break itself is then an AND of registered bits: a breakable fragment
(``merge_breakable``, p_active at its start), an express offer or hold, and the
two flags. For ``ADD_FRAG`` = 0 and a frame of 130 octets, ``merge_min_ok`` is
first set at data word 15 and ``merge_tail_ok`` last set at word 17, so the
break can fall on word 15, 16 or 17, as in the example of the specification.
The break word is always full, so a non-final fragment ends on a word boundary
and its mCRC needs no shift. The rule counts the client's length and not the
padded one, which gives the same answer because a frame below 60 octets is
far too short to break.

**Padding.** A frame shorter than 60 octets is flagged at its start and always
has 15 data words. The lanes of the client's last beat beyond its
``tkeep`` go out as zero, the words after it are zero words that need no beat,
and word 15 is the last, full, with the FCS or abort end. The abort bit of the
client's last beat is kept until then.

**Gap and deficit.** The gap is counted in idle steps after the word with the
terminate. A terminate in lane 0 (the terminate command) is always followed by
two idle words. A terminate in lane p = 1 to 3 (the end command after a short
last word, or an error end with p = 1) adds p to the 2-bit deficit idle count
and takes three idle words instead of two when the count wraps. This is
the Clause 46 rule of the specification's gap table with one 3-bit add.

**Error ends.** A data step with no valid head is an underrun. The step sends
the error end and flushes the buffer. A head entry with ``len_err`` is popped
and sends the error end in the word it would have filled, and the buffer
already drops the client's later beats. Either ends a continuation's frame too,
so the preempted flag is cleared.

**Link loss.** ``link_up`` is taken in the step itself. A fragment in
``ST_HDR1`` or ``ST_DATA`` is abandoned with an error end in place of its next
word, and its buffer is flushed, except when padding has already taken the
frame's last beat. A preempted frame that is not on the line, between its
fragments or after its break word, is flushed in any step and counted once.
Express, SMD-E, verify and respond mPackets are not affected.

**Hold.** Hold is read directly from the mms_gcl register, so it acts in the
step in which it rises. It bars continuations and new preemptable frames at a
boundary, counts as a break request inside a breakable fragment, and bars
verify and respond. mms_verify already masks its requests with hold, and
mms_merge checks it again at the boundary.

**Verify and respond.** These mPackets are HDR0, HDR1 with SMD-V or SMD-R, 15
zero data words on the local run (restarted at the first) and an mCRC end, so
their last word is full and a terminate command follows. mms_merge pulses
``merge_verify_start`` or ``merge_respond_start`` in the step that emits HDR0.

**Counters.** Frame events are raised in the step of the frame's last data
word or error end, continuations at their HDR0, and verify and respond at
theirs. An abandoned frame counts in ``PRE_ABANDONED`` and in ``PRE_WHOLE`` or
``PRE_PREEMPTED``. Every event is gated with the step and registered before it
leaves mms_merge.

**HOLD_ADVANCE and RELEASE_ADVANCE.** Both values are constants of the rules
above and are formed in mms_merge from ``ADD_FRAG`` alone. The worst case
after hold rises is a remainder of 119 + 64 x ``ADD_FRAG`` octets, which the
break rule cannot split, whose W0 was chosen in the step before hold was seen.
In the steps after that come W1 (step 0), 30 + 16 x ``ADD_FRAG`` data words
(steps 1 to 30 + 16 x ``ADD_FRAG``, the last with 3 octets) and the end word
with T1 to T3 (step 31 + 16 x ``ADD_FRAG``). That word is taken by the PHY
four steps later, so ``HOLD_ADVANCE`` = 35 + 16 x ``ADD_FRAG``, the base 35
being ``HOLD_ADVANCE_BASE``. Release waits for nothing on the line, because the
line holds no preemptable octet, so a waiting mPacket is chosen in the first
step in which hold is low and its W0 is taken four steps later, which gives
``RELEASE_ADVANCE`` = 4.

mms_txcrc
---------

mms_txcrc keeps two CRC-32 states in the zlib register form. The local run
serves express frames, SMD-E frames from the preemptable stream, verify and
respond mPackets, and restarts at each of them. The preemptable run restarts at
the first data word of an SMD-S fragment and then runs on across every
continuation of the frame, whatever comes in between, so each mCRC and the
final FCS cover the frame from its first octet. The command's ``crc_pre`` bit
picks the run and ``crc_init`` replaces its state with the initial value.

The next-state logic is that of mms_crc in the receive block, from the same
include file (``mms_crc_next.vh``), with one matrix per count of valid lanes.
All four candidates are computed from the t1 word in parallel and the byte
count picks one, so the byte count is not on the XOR trees. On the last data
word the trailer is formed from the new state, complemented for the FCS and
further XORed with 0xFFFF0000 for the mCRC, and loaded into a trailer register
that holds through the end command. An abort sends the FCS, and the encoder
replaces its last octet.

mms_txenc
---------

mms_txenc turns each t2 command into one word in t3. W0, the terminate word
and the error word (0xFE, 0xFD, then idles) are constants, W1 is the command's
data, and a data word passes through. A last data word of k octets is followed
by the first 4 - k trailer octets. The end command sends the remaining k octets
with the terminate behind them, in lane k, and for k = 4 all four trailer
octets with the terminate in the following terminate command. The encoder keeps
k from the last data word in ``txenc_tail_bytes`` for the end word. For an
abort, the last trailer octet, which is always in the end word, is replaced by
the error character with its control bit set.

mms_verify
----------

The verify status register follows the states of the specification (disabled,
initial, verifying, succeeded, failed). Disabled and initial take priority, so
clearing ``PRE_EN``, setting ``VERIFY_DIS`` or losing the link restarts the
process and drops the request, the wait and the verify count. Initial moves to
verifying, with the link up, and raises the verify request in the next cycle.
A respond pulse in verifying makes it succeeded at any point, even before the
first verify has gone out.

The wait is a 26-bit down counter loaded with ``VERIFY_TIME`` at the verify
start and counting on its own run flag. The expiry test looks at the run flag
and the upper 25 bits only, so a time of 0 and of 1 both expire in the first
cycle after the start, and the status decode never waits for the counter's
borrow chain. At an expiry the 8-bit count of verifies sent is compared with
``VERIFY_LIMIT``, which either raises the request again or ends in failed.

The respond request is one flag. Every ``vr_verify_rcvd`` pulse taken with
``PRE_EN`` and ``link_up`` sets it, and only a respond start clears it, so
pulses that arrive while it is set merge into one respond, and a pulse in the
start step itself sets it again. Both requests leave the unit masked with hold.
p_active is a register fed from the next status, so a cause sampled at edge n
reaches mms_merge in cycle n + 1, well inside the three cycles that the
specification allows.

mms_gcl
-------

The gate engine runs the operating list against ``ptp_time`` and keeps the
admin list for software. It is built so that every time compare is made
against values already computed and settled, and every addition takes two
pipelined stages (mms_gcl_time_add, which forms the nanosecond sum first and
then wraps it at 10^9 into the seconds).

**Banks.** The two lists are two banks of 32 x 42 bits, ``{op, states,
interval}``, each behind mms_ram_1r1w. ``gcl_oper_bank`` selects the operating
bank, and the other is the admin bank. The operating bank's read port belongs
to the engine, which fetches the entry after the current one, and to the
copy-back in the cycles the engine leaves free. The admin bank's read port
serves, in order of priority, a list write, a commit (entry 0) and the APB
read of the list window.

**Read-modify-write.** The list window has two 32-bit words per entry, and the
RAM has no write mask. mms_txregs registers an accepted list write and presents
it one cycle after the APB access. In that cycle the admin read port is pointed
at the written entry, the other word is merged in, and the whole entry is
written at the next edge. No APB read can need the port in that cycle, because
the next transfer is then in its setup phase.

**Commit.** A commit freezes the admin cycle time and length, reads entry 0
and starts mms_gcl_start_time. That unit adds the 2,000 ns margin to the time
sampled at the commit and compares the base with it. A base that lies ahead is
the switch time. Otherwise the elapsed time from the base is formed in
nanoseconds by a shift-add multiply of its seconds by 10^9, two bits per cycle,
and divided by the cycle time with a one-bit shift-subtract over 62 bits, which
leaves the remainder. The switch time is then the margin point plus the cycle
time minus the remainder. A last add gives the end of entry 0 from the switch
time. There is no divide operator, and the unit's own header counts 91 cycles
for a commit, or 9 when the base lies ahead.

The same unit computes the restart time after a time jump. A restart request
(``start_any``) takes the operating base, cycle time and entry 0 interval and
the jump's sample, and it never keeps a base that lies ahead. For a base ahead
of the margin point the unit swaps the base and margin point registers in one
extra state and forms the differences again, so the distance runs from the
margin point to the base, and it steps forward from the margin point by the
remainder, or by a whole cycle time when the remainder is 0. The swap keeps the
subtractors fed straight from registers, as they are for a commit. For example,
with the base at {100 s, 300,250,000 ns}, a cycle time of 250,000 ns and a
margin point of {100 s, 300,002,500 ns}, the distance is 247,500 ns, its
remainder is the same, and the restart time is the base itself. Such a restart
takes 94 cycles. A new request or an abort drops a request in progress, so a
second jump or a gate disable during that time starts the unit afresh or stops
it. The unit reports when it is busy, and mms_gcl holds a commit back until it
is free (see Time jumps).

**Candidate events.** The engine keeps three candidates, each with the
time at which it falls:

* the end of the current entry, that is the start of the next one, while there
  is a next entry in the list;
* the next cycle start, followed by the end of its entry 0, from two adds on
  one adder, or after a time jump the restart time with the end of entry 0;
* with a commit pending, the switch time with the end of its entry 0.

The compares of ``ptp_time`` (the first time sample) against each candidate,
and of the candidates against each other, are registered. A candidate counts
only once it is *settled*, that is, when it was not written at the edge that
loaded its compare. A candidate fires when it is reached and is earlier than
every settled candidate that would end its list cycle or its list. So an entry
cut short by the cycle end, or a switch just after an old event, fires in time
order, at most one event per cycle. When an entry fires, the next entry is
fetched and its end computed. A cycle start or switch loads entry 0's end,
which was computed ahead, and restarts the cycle adder. A switch or restart
clears hold before entry 0's operation applies, so a SetGateStates entry 0
leaves hold low there, while at an ordinary cycle start it keeps hold as it was.

Each compare takes the seconds modulo 2^32. With equal seconds the
nanoseconds decide, and otherwise the sign bit of the 32-bit seconds
difference does. Times less than 2^31 s apart are then in order across the
wrap of the seconds, so a list cycle that starts at {0 s, 500 ns} comes after
{4,294,967,295 s, 999,999,000 ns}. The start-time unit compares the base with
the margin point in the same way.

**Event latency.** ``ptp_time`` reaching an event in cycle t is in the first
time sample in cycle t + 1, its compare is registered at edge t + 1, the event
fires in cycle t + 2 and ``gate_states`` and hold are registered at edge t + 2,
so they change in cycle t + 3 (``GCL_EVENT_LATENCY``). A new candidate is
settled five cycles after the event that started it. The 64 ns minimum for
intervals and cycle times (20 cycles) keeps every candidate being computed
well ahead of its time.

**Copy-back.** The switch of a commit toggles ``gcl_oper_bank``, loads the
``OPER_*`` values and starts the copy of all 32 entries of the new operating
bank into the new admin bank, one entry in each cycle without an engine fetch.
``gcl_copy_busy`` makes mms_txregs refuse admin writes, list reads and commits
until it falls. A restart loads only ``OPER_BASE`` and starts no copy, and a
copy that is running goes on through it.

**Time steps.** Each time sample is compared with the one before it. A step
of at most 12 ns forward, also across a second, is normal time. Because every
candidate being computed lies at least 64 ns after the event that started it,
such a step can never reach an unsettled one. Any other step of up to 1,000 ns
either way is a small step. After it the engine fires only while every
candidate is settled, and keeps doing so until it has caught up and nothing is
due. A small step back leaves every candidate in the future, so the engine
waits. A small step forward fires the passed events one after another in time
order.

**Time jumps.** A step of more than 1,000 ns (``GCL_SMALL_STEP_MAX``) is a
time jump. The test reuses the two sums of the 12 ns test, which stage 2
already forms from registers: the nanosecond difference of the two samples,
and the new nanoseconds plus the registered 10^9 minus the old ones. Each sum
is compared with a constant and ANDed with a seconds compare, and the only
new register beside the sample is the seconds minus one. A step is small when
the seconds are equal and the difference lies within -1,000 to 1,000, when
the seconds are one more and the second sum is at most 1,000, or when the
seconds are one less and the difference is at least 10^9 - 1,000. For
example, a step from {7 s, 999,999,600 ns} to {8 s, 400 ns} is 800 ns forward:
the seconds match the registered 7 + 1, and 400 + (10^9 - 999,999,600) = 800
is not above 1,000. A version that formed the four bounds in stage 1, so that
stage 2 compared only registers, loaded the stage 1 time register with five
more adders and left the existing sum 10^9 minus the nanoseconds as the worst
path of the block, so the compares stay on the sums.

The jump flag sits in stage 2 next to the sample that jumped, so it reaches
the engine in the cycle in which that sample's events would fire, cycle
j + 2. In that cycle nothing fires, the list stops, the entry and cycle adders
are cancelled and the gate register loads ``ADMIN_GATE_STATES`` with hold low,
which shows from cycle j + 3. Then:

* With a list operating or already restarting, the engine asks
  mms_gcl_start_time for the restart time, from the jump's sample and the
  operating base, cycle time and entry 0, and sets ``gcl_restart``. The result
  is written as the next cycle start of the stopped list, with its entry 0
  end. While ``gcl_restart`` is set the cycle start is the only list
  candidate, and when it fires it is the restart. It works as any cycle start
  (entry 0, entry 1 fetched, the cycle adder started), loads ``OPER_BASE``
  with its time and sets the list running again, but the bank, the other
  ``OPER_*`` values and the admin bank stay as they were.
* With a commit pending, its switch time is computed again by the commit
  rule, from the pending cycle time and entry 0 and the admin base, which is
  frozen while the commit is pending. It waits in ``gcl_commit_wait`` until
  the restart time is known, and ``gcl_again_now`` keeps the time it starts
  from. That is the jump's sample, except for a commit that arrived in cycle
  j + 1 or j + 2, which took its own sample at or after the jump and keeps it.
  With no restart to compute, the request is made at once.

The restart and the switch then meet as any cycle start and switch do. The
restart fires only while it is strictly earlier than a settled switch time, so
a switch at or before the restart time fires first, clears ``gcl_restart`` and
loads its own cycle start over the restart. Until the switch time is known
after a jump, the engine stays in its catch-up mode and fires nothing that
could lie after it. The restart time lies at least 2,000 ns (625 cycles) after
the jump, so normally both are known long before it. Only when ``ptp_time`` passes the
restart time through further small steps does the restart wait for the switch
time, up to cycle j + 188.

A commit accepted while the unit computes a restart is held in
``gcl_commit_wait`` too, with its own sample. ``gcl_restart``
(``STATUS.RESTART``) is set at the end of cycle j + 2 only when a list was
operating or restarting, and is cleared when the restart or a switch fires, or
by a gate disable. A commit during the wait leaves it set.
``gcl_cnt_time_jump`` pulses once for every jump seen with the gate enabled. A
result of the start time unit that arrives in the cycle of a new jump is
dropped, since the jump asks for it again.

**Disable.** The enable and ``ADMIN_GATE_STATES`` pass through the same two
sample stages as the time before they reach the gate register. While disabled,
the engine stops, a pending commit is dropped, ``gate_states`` is
``ADMIN_GATE_STATES`` and hold is low.

mms_txregs
----------

APB3 holds address, direction and write data from the setup phase through the
access, so we register them in every cycle, without reset, and decode the
access phase from those registers. Only ``psel`` and ``penable`` come from the
pins in the access phase. ``pslverr`` comes from the decode, from limit checks
on the written value (interval, cycle time, base nanoseconds, list length,
``START_WORDS`` and the op field), and from the gate engine's state while a
commit is pending or the copy is busy. A refused write changes nothing, but a
refused commit sets ``CONFIG_ERR`` and counts.

Accepted commits and list writes leave the unit as registered one-cycle
pulses, so mms_gcl sees them one cycle after the access.

The 15 counters are 32 bits each. Their events arrive late in the cycle from
mms_merge and from the APB decode, so mms_txregs registers them once more and
the increment has the whole period. The counter clear is decoded from the pins
in the setup phase and registered, so no access-phase pin reaches the clear
select of the 480 counter bits. A clear zeroes every counter at the edge that
completes the write, dropping the registered events of the cycle before it,
and the events of the clear cycle itself count one edge later. A refused
commit in the same write cancels the clear.

Reset
=====

``rst_n`` is synchronized by mms_reset_sync (two stages) and the synchronized
reset goes to every unit. The logic leaves reset after edge r + 1, where edge r
is the first one that samples ``rst_n`` high. ``tready`` of both buffers is a
register that is reset low and set from the level at edge r + 2, so the first
beat is taken at edge r + 3, and no beat can be taken while the logic behind
the slave is in reset. ``pready`` is the synchronized reset itself and every
APB access is qualified with it, so the first access to complete has its
access phase sampled at edge r + 2. The APB sample registers have no reset,
which is safe because an access always follows the setup cycle that loaded
them, across a reset as well.

Every control register is reset. The RAM arrays, the time and entry registers
of the gate engine and the data registers of its adders and start-time unit are
not, because a valid bit or a state guards each of them. The admin list is
therefore undefined after reset. With the reset ``CTRL`` and ``link_up`` high,
mms_verify goes from initial to verifying in the first cycle out of reset, so
the first mPacket is a verify unless an express frame is offered by then.

Storage
=======

Every RAM uses mms_ram_1r1w, which builds flops below 4,096 bits and stops
elaboration at or above that size. All figures are from the parameters in the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 32 14 14 14 26

   * - array
     - entries
     - bits each
     - bits
     - instances
   * - mms_txq entry RAM
     - 32
     - 53
     - 1,696
     - 2
   * - mms_txq ends RAM
     - 32
     - 6
     - 192
     - 2
   * - mms_gcl bank
     - 32
     - 42
     - 1,344
     - 2

The largest array, the entry RAM, is at 41% of the limit. Its 14-bit length
field is written with every entry, although mms_merge reads it only from a
first entry. The counters (480 bits) are plain registers.

Timing
======

The clock is 3.2 ns at the ASAP7 slow corner, and the constraints give the
neighbouring blocks 30% of the period on every port, so a path from an input
has about 2.2 ns. The slacks below are from one run of ``make synth`` with
``SYN_TOP=mms_tx`` before the last changes to mms_gcl and mms_merge. It met
timing with a worst setup slack of 72.4 ps, and 19.0 ps in its estimate with
wires, clock tree and port buffers. A path that is not among the 40 worst
endpoints that the run lists had at least 157.3 ps. On the current RTL the
routed design of ``make pnr SYN_TOP=mms_tx`` has +829.1 ps at the slow corner,
so none of these paths limits the block after layout.

With the time jump logic, synthesis aimed at the full period met its own
estimate in each of four runs on successive versions of the change, but the
reported worst slack landed between -120.0 and +33.9 ps, on paths that moved
from run to run (the input buffer's RAM write, ``link_up`` into the buffer
head, the stage 1 time sums). Synthesis of this block therefore aims at 94% of
the period. At 96% the report still swung with changes elsewhere in the block,
to -44.9 ps on the length-error bit of the express buffer's write data with
+142.0 ps in the estimate. On the current RTL ``make synth SYN_TOP=mms_tx``
gives +99.6 ps (194.0 ps in its estimate with wires, clock tree and port
buffers), with 32,063 cells and 4,909.7 um2, and the worst path is ``link_up``
into the preemptable buffer head.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - path
     - what was done
     - slack
   * - client ``tkeep``, ``tlast`` and ``tuser`` to the length-error bit in the entry RAM write data
     - the octets still due are kept in a register, so the check is a pattern compare and a zero test with no adder. The result still fans out to the write data of all 32 entries
     - 72.4 ps, the worst path of the block
   * - ``link_up`` through the mms_merge decision, pop and flush to the buffer read address and head register
     - a held head prefetches its successor, so only the raw flush selects the read address. ``link_up`` is taken in the step without a register, as the specification requires
     - 156.6 ps
   * - client ``tvalid`` to ``tready`` and the pointers
     - the ends RAM is written on every stored beat, and the flush beat is written and skipped, so neither the length checks nor a flush reaches a write enable
     - 157.3 ps or more
   * - mms_merge decision to t1
     - the break conditions are flags computed one word ahead, so the decision compares no counts
     - 157.3 ps or more
   * - t1 command through the CRC XOR trees to the runs and the trailer
     - four candidates in parallel and a select by byte count, from a registered command
     - 157.3 ps or more
   * - gate engine compares and adds on 64-bit times
     - the compares are registered and used only once settled, the adds take two stages, and the commit's elapsed time and remainder are computed bit-serially. The 1,000 ns jump compares reuse the two step sums of the 12 ns test
     - 136.4 ps, the seconds difference in the start-time unit
   * - APB access phase to ``pslverr``, ``prdata`` and the counters
     - decode from registers loaded in the setup phase, the counter clear decoded in the setup phase, counter events registered
     - 157.3 ps or more
   * - verify wait to the status
     - the counter runs on its own run flag and the expiry test skips its lowest bit
     - 157.3 ps or more

Halloysite-MMS frame replication and elimination block: design notes
####################################################################

mms_frer keeps every frame in a buffer until it is complete, so that nothing
is decided on a frame whose status is still unknown. On the receive side two
copies of mms_frer_in store the frames of the two line ports, and each kept
frame becomes one event for the recovery engine, mms_frer_rcvy. The engine
answers pass or discard, and mms_frer_elim sends the passed frames to the host
in decision order. On the send side mms_frer_gen stores the host's frames and
numbers them, and two copies of mms_frer_rep read the same buffer and send a
tagged copy on each line port. mms_frer_id holds both stream tables, and
mms_frer_regs is the APB slave. What is seen at the ports and registers is
specified in the interface specification, frame replication and elimination
part.

.. code-block:: text

    s_a --> mms_frer_in (A) ---buffer A (8 macros)---+
               |      ^                              +--> mms_frer_elim --> m_rcv
    s_b --> mms_frer_in (B) ---buffer B (8 macros)---+          ^
               |      ^                                         | pass decisions
               |      | lookups A, B                            |
               |      +-------- mms_frer_id                     |
               |                (recovery table,                |
               |                 generation table)              |
               |  events                                        |
               +---------------> mms_frer_rcvy -----------------+
                                 issue, stages 1 to 3, timers
                                     ^  decisions also back to each mms_frer_in
                                     |  counter reads and stream commands
    APB3 <--> mms_frer_regs ---------+  control, staging and installs, settings, counters

    s_gen --> mms_frer_gen ---gen buffer (4 macros)---+--> mms_frer_rep (A) --> m_a
              lookup G, commit, 32 descriptors        +--> mms_frer_rep (B) --> m_b
                                           read slots A, B in turn

.. list-table:: Units
   :header-rows: 1
   :widths: 20 80

   * - unit
     - job
   * - mms_frer_in (two)
     - receive buffer of 1,024 rows, key and R-TAG parse, lookup request, the drop rules, 32 descriptors, events in close order, decisions, the head descriptor and the buffer read port for mms_frer_elim
   * - mms_frer_id
     - recovery and generation tables of 16 entries each with their 2-bit epochs, three lookup ports and the installs
   * - mms_frer_rcvy
     - the 16 recovery records and the three-stage pipeline, with mms_frer_rcvy_issue (close-order queue, waiting list, reserved slot, interlock) and mms_frer_rcvy_timer (prescaler, RemainingTicks and armed bits)
   * - mms_frer_elim
     - order queue of passed frames, release of discarded heads, the row reader, beat and frame queues, R-TAG strip and the ``m_rcv`` output register
   * - mms_frer_gen
     - gen buffer of 512 rows, length checks, lookup, commit with the sequence number and mask, 32 descriptors, ``s_gen_tready`` and the read slots
   * - mms_frer_rep (two)
     - descriptor prefetch, row fetch in its own read slots, R-TAG insertion, discard mode and the output register
   * - mms_frer_regs
     - registers, refusals, table staging and install strobes, engine accesses and the port and sent counters

Receive frames
==============

Every beat on ``s_a`` is written into buffer A at the edge that takes it.
A row holds two beats, and frames are packed one after another, so frame
k + 1 starts in the half row after frame k's last beat. Writes are masked by
half row, which needs no read-modify-write. ``s_a_tready`` is a register that
stays high out of reset.

While the first beats pass, mms_frer_in keeps DA, the VLAN tag and the words
where the R-TAG can sit. The lookup request goes to mms_frer_id in the cycle
after beat 3 (octets 12 to 15) is taken, and the answer (hit, stream, epoch)
is registered one cycle later. A frame under 14 octets is never looked up
and is unmatched.

The edge that takes the last beat decides whether the frame is kept. Oversize
wins over bad status, which wins over no room, and a full descriptor queue
counts as no room. A dropped frame rewinds the write pointer to its first
beat and writes no descriptor, so only frames that may leave hold space, and
space returns strictly in order from the head of the descriptor queue. The
cycle after the last beat is the close stage. It writes the descriptor
(start beat, length, timestamp, tagged, VLAN) and the event, and pulses
``event_push``. A lookup answer that arrives after the close stage completes the
event one cycle later.

The event register holds the oldest complete event that has not issued, and
``event_valid`` rises in the cycle after the close stage. The engine takes the
event at the edge where it raises ``event_ready``. Its decision comes back four
cycles later and marks the descriptor it belongs to, because decisions of a
port return in the order of its events. The head register shows the oldest
descriptor with its decided, pass and matched flags. A decision for the head
is also shown in its own cycle, which saves mms_frer_elim a cycle on an idle
egress. An undecided head is always the next one decided, so no slot compare
sits in that path.

mms_frer_elim appends the port of every pass decision to a 64-entry order
queue. A pass that meets an empty queue is its front at once. The reader
waits until the head descriptor of the port at the front is decided pass, reads its rows one per cycle into an 8-beat queue and pops
the descriptor with the frame's last row read. It starts a frame only while
the beat queue has room for it and at most four frames are in flight, and it
reads at most one row per cycle over both ports. A discarded head of either
port is popped in the cycle it is seen, whoever the reader serves. The output
stage sees the beat queue followed by the row landing in that cycle, so the
first beat of a frame on an idle egress is taken straight from the landing
row. It skips the R-TAG of a stripped frame and builds each later beat from
two octets of two queue entries. Each frame queue entry holds the output
length and beat counts both plain and stripped, and STRIP picks one when the
frame's first beat enters the output stage. A STRIP write therefore misses at
most the two frames already in the output and skid registers. The lanes past the keep
of a last beat are zeroed, because a packed row holds the next frame's octets
there. ``m_rcv_tready`` steers only the output and skid registers.

.. list-table:: A receive frame alone, egress idle, last beat taken at edge t
   :header-rows: 1
   :widths: 16 84

   * - cycle
     - step
   * - t + 1
     - close stage, descriptor and event written, ``event_push``
   * - t + 2
     - ``event_valid``, the event issues at edge t + 2
   * - t + 3 to t + 5
     - pipeline stages 1 to 3, record and timer written at edge t + 5
   * - t + 6
     - ``decision_valid``, the head shows the pass, and the first row read is issued
   * - t + 7
     - the row lands and its first beat goes into the output register at edge t + 7
   * - t + 8
     - first beat valid on ``m_rcv``

A frame of 14 to 16 octets completes its key with the last beat, so its event
is a cycle later and its first beat is valid in cycle t + 9. Every cycle the
event waits to issue adds one. The interface specification gives the bound.

Recovery engine
===============

One event issues per cycle into three stages. An event issued at edge e is
in stage 1 in cycle e + 1, and its decision or software answer is a register
valid in cycle e + 4.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - issue
     - the choice below, with the close-order queue of port bits (64 entries, A pushed before B at one edge)
   * - 1
     - reads the record, the settings and the table epoch of the stream, compares the event's epoch, and forms seq - RecovSeqNum with its window compares against the history length
   * - 2
     - shifts the history, counts the unset bits that leave the window, chooses the outcome (an expiry checks that its stream is still armed with 0 remaining) and copies the seven counters into registers
   * - 3
     - adds the counters and writes the record at edge e + 3, reloads or disarms the timer, and registers the decision

The issue order in a cycle is:

#. In every fourth cycle (a free-running 2-bit counter at 3) the oldest
   waiting non-frame event. If it is interlocked then, it keeps first place
   in every later cycle until it issues, and the other events issue below it
   meanwhile.
#. The frame event of the port at the head of the close-order queue.
#. A stream command (RESET or CLEAR).
#. The oldest waiting expiry.
#. The counter read.

Below the reserved slot an interlocked candidate is passed over, and the next
one in the list may issue.

An event of stream s does not issue while an earlier event of s is in stage
1 or 2, so every stage-1 read sees all earlier writes and there is no bypass.
A second event of a stream therefore issues three edges after the first at
the earliest.
Frames without a hit and encoding errors carry no stream and never wait for
the interlock. Non-frame events are aged by an age matrix from the cycle they
start waiting, which is the cycle after they appear. An APB event is taken
into registers first, so the issue choice never starts from the register
slave's pins. Expiries that start waiting together are ordered by stream
index, and the APB event comes after them.

Host frames
===========

mms_frer_gen checks every beat against the length on ``tuser`` as the
transmit block does. The octets due come from ``tuser`` on a first beat and
from a register after it. The beat is written into the gen buffer one edge
after it is taken, packed as on the receive side. The key is taken from
beat 3 and looked up on the generation port of mms_frer_id.

Drops are decided at the edge of the last beat (abort, then length error,
which includes over 2,000 octets and over 1,994 on a matched stream), and a
dropped frame rewinds the write pointer. A frame whose entry is installed at
the edge of its last beat counts as unmatched for the 1,994-octet rule, as it
will at its commit. A kept frame is committed two edges
after its last beat, because a frame of 14 or 15 octets asks for its lookup in
the cycle after its last beat. The commit writes the descriptor (start beat,
length, sequence number, tag, VLAN, mask) and advances ``desc_tail``. A
matched frame takes GenSeqNum of its stream and its mask from the entry,
and an unmatched one takes ``DEFAULT_PORTS`` and no tag. GenSeqNum increments
one edge after the commit, which keeps the lookup answer off its carry chain.

``s_gen_tready`` is a register. It falls when the buffer has no room for
another beat or 32 descriptors are in use, counting the descriptors of up to
two frames whose last beat was taken but that are not committed yet. The next
value is selected among full flags computed beside the beat checks. A frame's
space returns from the queue head once both egresses' descriptor pointers are
past it.

Each mms_frer_rep walks the descriptor queue with its own pointer, one
descriptor per cycle, and keeps the next two frames of its mask. The buffer's
one read port belongs to A and B in turn, cycle by cycle, by a free-running
toggle (``rd_slot``). Each read returns a row of two beats, so every egress
can send one beat per cycle. A frame that ends in the low half
of a row shares the row with the next frame, and the egress takes that next
frame's first beat from it. A frame whose first beat is in a high half waits
for the read of its next row, so no gap opens after its first beat. The
formatter sends beats 0 to 2 (3 with a VLAN tag), then the R-TAG's first
word, then the sequence number with two octets of the next input beat, and
from there two carried octets and two new ones per beat.

.. list-table:: A host frame alone, egress idle, last beat taken at edge e
   :header-rows: 1
   :widths: 18 82

   * - cycle
     - step
   * - e + 1
     - last beat written into the gen buffer
   * - e + 2
     - commit, descriptor and ``desc_tail``
   * - e + 3
     - the egress prefetch takes the descriptor
   * - e + 4 or e + 5
     - first row read, in the egress's slot
   * - e + 6 to e + 8
     - first beat valid on ``m_a`` or ``m_b``

The figure is 6 + s + o cycles. s is 0 when the cycle of the last beat is the
egress's own read slot and 1 otherwise, and o is 1 for a frame of more than
one beat whose first beat is in a high half. Every tagged frame has at least
four beats, so o is 1 for every tagged frame with an odd start.

When frames for A only and for B only alternate, an egress reads rows that
hold only one of its own beats at each end of a frame. One read every two
cycles then cannot keep up with short frames, and the egress idles about one
cycle per frame. This comes from the one shared read port. The line-rate
target holds for frames of one mask.

Discard mode starts at the edge that ends the ``STALL_CYCLES``-th cycle in a
row with a beat held. From then on nothing is read, and in each cycle one
fetched beat is drained and the queue head is skipped. The frame cut by
discard mode counts as skipped, like those after it. A drained first beat
counts its frame too, so the skip waits for a cycle while one is drained, to
keep to one ``SKIPPED`` strobe per cycle.

The egress leaves at edge x, the end of the first cycle after the held and
closing beats have been taken in which tready is high, and ``STATUS`` falls
then. The exit looks only at the output register and tready. After a short
discard mode the drain may not be done by x. In the shortest case the held
beat is taken in the first cycle of discard mode and the closing beat in the
next, so x comes three edges after the entry, and a fetched beat and the cut
frame's entry can still be waiting then. The egress therefore flushes after
x, with nothing read or sent. It drains what is left and skips up to the tail
as it stands in the cycle after x. Every frame committed at edge x or earlier
is skipped. A frame that commits at edge x + 1 shows in the tail only from
cycle x + 2, after the end has been taken, and is sent. The flush takes at
most 33 cycles.

The formatter's word also passes a lane mask from its keep, so the lanes past
a last beat leave as zero.

Signals between units
=====================

Events, mms_frer_in to mms_frer_rcvy
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``event_push``
     - one pulse per kept frame, in the close stage, so the engine learns the close order
   * - ``event_valid``, ``event_ready``
     - the oldest event that has not issued is complete. It issues at the edge where both are high
   * - ``event_data``
     - ``{hit, stream, epoch, tagged, encoding_err, seq}``, bit positions ``FR_EVENT_*``

Decisions, mms_frer_rcvy to the ports, mms_frer_elim and mms_frer_regs
----------------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``decision_valid``, ``decision_port``
     - one cycle per frame event, four cycles after its issue. The top gates ``decision_valid`` by port for each mms_frer_in
   * - ``decision_pass``
     - pass, or discard
   * - ``decision_matched``
     - hit, and the event's epoch equal to the table's in stage 1
   * - ``decision_encoding_err``
     - an encoding error of a matched stream, counted by mms_frer_regs

Head descriptor, mms_frer_in to mms_frer_elim
---------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``head_valid``
     - the port holds a kept frame that has not been popped
   * - ``head_decided``, ``head_pass``, ``head_matched``
     - the decision of that frame, from the cycle in which ``decision_valid`` brings it
   * - ``head_start``, ``head_len``, ``head_ts``, ``head_tagged``, ``head_vlan``
     - first beat in the buffer, length in octets, timestamp, R-TAG present, VLAN tag present
   * - ``head_pop``
     - releases the head frame and its beats. The next descriptor is in the head register one edge later
   * - ``rd_en``, ``rd_addr``, ``rd_data``
     - the buffer's read port, data in the cycle after the read

Gen descriptors and reads, mms_frer_gen to mms_frer_rep
--------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``desc_tail``
     - the committed tail of the descriptor queue, with a wrap bit
   * - ``a_desc_ptr``, ``b_desc_ptr``
     - each egress's next descriptor. A frame's space returns when both are past it
   * - ``*_desc_rd_idx``, ``*_desc_rd_data``
     - a combinational read of the descriptor flops, ``{start beat, length, seq, tag, vlan, mask}``, bit positions ``FR_GEN_DESC_*``
   * - ``rd_slot``
     - 0 when this cycle's read belongs to A, 1 when it belongs to B
   * - ``*_rd_en``, ``*_rd_addr``, ``rd_data``
     - the egress's read request in its slot, and the row in the next cycle for the egress whose slot that was

Installs
========

An install strobe from mms_frer_regs is high in the access cycle of the
``*_INSTALL`` write, so the entry changes at the edge that completes it.
The same edge advances the entry's 2-bit epoch. A lookup carries the epoch
with its hit, and the receive event carries it on to the engine. In stage 1
the engine compares it with the table's epoch of the stream, and a frame that
was looked up before an install of its entry is handled as unmatched.

The recovery install strobe also resets the stream's record in its own edge
(TakeAny set, RecovSeqNum 0, history 0, the seven counters 0) and disarms its
timer. An event of that stream in stage 2 or 3 at that edge has read the
table before the install. Stage 3 compares the table's epoch in its own cycle
with the one stage 1 read and drops the record write and the timer reload or
disarm when they differ. An install in the same edge as a stage-3 write wins.
Without that check the old stream's last pass would arm the new stream's
timer, and a stream that never received a frame would reset. At the ports
this gives the same outcome as applying the install in issue order.

We did not keep an epoch in each record and reset the record lazily when it
differed from the table's. A 2-bit epoch matches the table again after four
installs with no event of the stream between them, and the old history and
counters would then come back. The stage-3 compare does not have this
problem, because an APB write takes two cycles, so at most one install of an
entry falls between an event's stage 1 and its stage 3.

On the send side the commit is matched only when the lookup's epoch equals
the table's epoch two edges after the last beat. A generation install resets
GenSeqNum of its stream, and an install in the commit edge or the edge after
it wins over that frame's increment, so the frame keeps the old stream's
number. mms_frer_regs drops the frame's sent strobe with the install for the
same reason.

Reset
=====

``rst_n`` is synchronized by mms_reset_sync and the synchronized reset goes
to every unit. The three tready outputs are registers reset low, and the
first beats after a reset are taken at edge r + 3, where edge r is the first
to sample ``rst_n`` high. Records are reset to TakeAny with everything else
0, timers are disarmed and the tables are empty. Every control register is
reset. The buffers, the descriptor and event stores, the gen descriptor flops
and the data entries of the elim queues and the rep FIFOs are not, because a
pointer or a flag guards every entry. The APB sample registers have no reset
either, as in the transmit block.

Storage
=======

The three frame buffers go through mms_ram_1r1w_sync, which tiles an array
over 4,096 bits from 128 x 64 register files (``fakeregfile_128x64``). The
receive descriptors go through mms_ram_1r1w in flops, the receive event stores
and the gen descriptor queue through mms_regfile, a flop array with several
combinational read ports, and everything else is plain registers. The bit counts come from the parameters in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 12 10 24

   * - array
     - entries
     - bits each
     - bits
     - copies
     - built from
   * - receive buffer
     - 1,024
     - 64
     - 65,536
     - 2
     - 8 macros each
   * - gen buffer
     - 512
     - 64
     - 32,768
     - 1
     - 4 macros
   * - receive descriptor store
     - 32
     - 88
     - 2,816
     - 2
     - flops
   * - receive event store
     - 32
     - 25
     - 800
     - 2
     - flops
   * - gen descriptor queue
     - 32
     - 41
     - 1,312
     - 1
     - flops
   * - recovery records
     - 16
     - 273
     - 4,368
     - 1
     - flops
   * - reset timers
     - 16
     - 18
     - 288
     - 1
     - flops
   * - recovery table with epochs
     - 16
     - 64
     - 1,024
     - 1
     - flops
   * - generation table with masks and epochs
     - 16
     - 66
     - 1,056
     - 1
     - flops
   * - close-order queue and order queue
     - 64
     - 1
     - 64
     - 2
     - flops
   * - elim beat queue
     - 8
     - 32
     - 256
     - 1
     - flops
   * - elim frame queue
     - 4
     - 106
     - 424
     - 1
     - flops
   * - rep beat FIFO
     - 4
     - 63
     - 252
     - 2
     - flops
   * - rep prefetch queue
     - 2
     - 55
     - 110
     - 2
     - flops
   * - GenSeqNum
     - 16
     - 16
     - 256
     - 1
     - flops
   * - per-stream recovery settings
     - 16
     - 23
     - 368
     - 1
     - flops
   * - port counters and sent counts
     - 36
     - 32
     - 1,152
     - 1
     - flops

That makes twenty 128 x 64 register files, 163,840 bits in all. The records
are the largest flop array at 4,368 bits. Synthesis counts 21,818 registers
in the whole block.

Timing
======

The clock is 3.2 ns at the ASAP7 slow corner, and the block's constraints
give the neighbouring blocks 30% of the period on every port. On the current
RTL ``make synth SYN_TOP=mms_frer`` meets timing with a worst setup slack of
+347.3 ps and no negative endpoint, with 75,715 cells, 21,818 registers and
17,510.6 um2 (7,409.0 um2 sequential), and +339 ps in its own estimate with
wires. Its worst path is the carry chain of a 32-bit ``GEN_SENT`` count in the
register file. The table below comes from an earlier run of the same target, made
before the latest changes to mms_frer_in, mms_frer_elim and mms_frer_rep, which
met with +151.0 ps and 75,485 cells. The timing report's wire load is taken from the whole
area, which is almost four times that of the transmit block, so high fan-out
nets that the estimate passed failed in the report in the first runs.
Synthesis of this block therefore aims at 90% of the period (``tools/``),
while the constraints and the report still time 3.2 ns.

.. list-table:: Worst path ending in each unit, same run
   :header-rows: 1
   :widths: 22 58 20

   * - unit
     - path
     - slack
   * - mms_frer_rcvy
     - stage-2 shifted history to the stage-3 lost count
     - +151.0 ps
   * - mms_frer_elim
     - the output stage's R-TAG flag to the beat queue
     - +202.5 ps
   * - mms_frer_regs
     - registered counter event to its counter
     - +400.0 ps
   * - mms_frer_gen
     - ``penable`` through the install strobe to GenSeqNum
     - +424.6 ps
   * - mms_frer_in (A)
     - ``s_a_tvalid`` to the write pointer
     - +511.8 ps
   * - block ports
     - ``penable`` to ``prdata``
     - +535.8 ps
   * - mms_frer_in (B)
     - ``s_b_tvalid`` to the descriptor pointer
     - +610.9 ps
   * - mms_frer_rep (A)
     - ``m_a_tready`` to the prefetch queue
     - +712.7 ps
   * - mms_frer_rep (B)
     - from ``m_b_tready``
     - +770.5 ps
   * - mms_frer_id
     - lookup key to the registered hit
     - +991.3 ps

The engine failed first, by 433 ps, from the registered difference through a
wide decode and an adder chain into the lost count. We moved the 16-bit
subtract and the window compares into stage 1, which leaves stage 2 with the
shift and the count of unset bits, and we copy the seven counters from the
record into registers in stage 2, so that stage 3 is only the adds and the
write. A unit run of the engine alone then met with +331.6 ps from register to
register.

The receive path first had combinational head and event outputs, and the two
ports with mms_frer_elim failed by 1.1 ns across the boundary. The head
descriptor and the event are now registers with the same cycle timing at the
ports. In mms_frer_elim the order queue keeps its head port and a not-empty
flag in registers, the start conditions are formed per port and selected
last, the output stage counts beats down instead of comparing with the head,
and ``m_rcv_tready`` reaches only the output and skid registers.

On the send side the choice of ``s_gen_tready`` is a select among full flags
computed beside the beat checks, and GenSeqNum increments one edge after the
commit. The path from ``s_gen_tvalid`` to the commit stage, with about 100
loads on the pin, failed by 180 ps in the report before synthesis aimed at
90% of the period, and it has met since without an RTL change.

In an earlier run the worst path was in port B, from the close stage's length
through the tag parse into the event register, on nets with a fan-out of 35
left on low-drive cells. If this path needs more room, the close stage's length
compares can be computed a cycle earlier, or the event write split across the
32 slots.
