Fragment protocol model
#######################

Before the reassembly state machine was written, we checked the fragment
protocol as a Murphi model with rumur. The model holds a link-partner
transmitter, a channel that loses and damages mPackets, the preemptable CRC run
of mms_crc, and the assembly state exactly as the interface specification gives
it under "Preemptable frames". It answers one question: can any sequence of
transmitter choices, channel faults and wait expiries make the assembly state
deliver a damaged frame with good status, deliver a frame twice or out of order,
start a frame on the stream before the previous one closed, or get stuck?

The model is ``dv/murphi/mms_frag_protocol.m``. ``make model`` checks it
outside CI and ``make model-cex`` reproduces the counterexamples below.

What the model contains
=======================

Transmitter
-----------

The link partner sends ``FRAMES`` preemptable frames in order. Frame k uses
frame number k modulo 4, so with five frames the last one reuses the first
one's number. Before each fragment it chooses whether the fragment is the
final one, up to ``MAX_FRAGS`` = 6 fragments, so one frame can carry SMD-S and
continuations with frag counts 0, 1, 2, 3 and 0 again. Express, verify and
respond mPackets can be sent between any two fragments, in any number.

Channel
-------

Each mPacket is either delivered intact or hit by one fault from this list,
up to ``MAX_FAULTS`` faults in one run.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - fault
     - effect at the receiver
   * - lost
     - the mPacket is not seen, but its words leave a line error (a damaged start leaves data, error or terminate characters outside any mPacket)
   * - silent
     - the mPacket is not seen and leaves no trace (only in the ``silent_loss`` run)
   * - reject
     - the mPacket is rejected (damaged header, bad preamble, or truncated to a short mPacket)
   * - damage
     - the data is damaged or the mPacket is truncated after its header, so the CRC run breaks and the verdict is bad
   * - trailer
     - only the trailer is damaged, so the verdict is bad and the CRC run stays intact
   * - burst
     - the 16-bit burst on the last two trailer octets, which turns an mCRC into the FCS and the FCS into an mCRC

Express, verify and respond mPackets can be lost, silently lost or rejected.
Damage to them does not matter to the assembly state, which sees their class
only.

CRC run
-------

We model the FCS as "the fragments received are exactly the fragments sent, in
order". mms_crc's preemptable run restarts at every SMD-S and continues at
every SMD-C that is not rejected, whatever the assembly state does with it. The
run is intact as long as it holds fragments 0 to j of one frame without damage.
An intact run gives the final verdict when fragment j is the frame's last and
the non-final verdict otherwise. A broken run gives a bad verdict until the
next SMD-S. The burst then swaps final and non-final.

Assembly state
--------------

The receiver follows the assembly rules table of the interface specification
row by row, line errors included: idle, open, pending and discarding, with the
frame number x, the frag count f, the appended length and the latched maximum.
A fragment end that no state expects is an error in the model. An SMD-S or
SMD-C mPacket is handled in one step (header, then data, then verdict),
because the wait counter does not advance inside a non-express mPacket and
``PRE_EN`` is left out.

The maximum length is counted in fragments. At each SMD-S the model chooses
either no cut or a maximum of 2 fragments, so the third fragment of that frame
is cut with oversize status and the rest is discarded.

The two waits are nondeterministic expiries, allowed only where the
specification allows them. At the start the model chooses whether
``CONFIRM_WAIT`` is below ``RESUME_TIMEOUT``.

* The confirm wait can expire at any time in pending (its value can be
  anything down to 0).
* The resume timeout can expire in open, pending and discarding, but not while
  the link partner is between two fragments of the receiver's frame, because
  the specification sets it longer than the partner's longest hold. It can
  expire there once a fragment of that frame was lost, because the gap then
  grows by a fragment and another hold.

No pipeline model
-----------------

mms_asm reads and writes the assembly state at one point in stream order, and
the start of each mPacket sees the verdict of the one before (design notes,
"Signals between units"). No stage reads the state and writes it back later,
so the model of the messages is the whole protocol and no cycle-level model of
a pipeline is needed.

What it checks
==============

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - how it is checked
   * - good frames are exactly the sent frames, in order and once each
     - at every close with good status, the frame holds every fragment of one sent frame, in order, with no foreign or damaged fragment, the final fragment has been sent, and its frame index is above the last good one
   * - no good status on a damaged frame
     - the same assertion, for every fault sequence within the budget
   * - an open frame closes before the next frame starts on the stream
     - the first data of a frame asserts that the previous frame has closed, and an invariant ties the open stream to the open and pending states
   * - no false aborts
     - a frame with no fault on any mPacket while it is open or pending closes good, unconfirmed or oversize
   * - no deadlock
     - every state has a successor (rumur's stuck deadlock check), and from every state the transmitter can finish and the assembly state can return to idle (a liveness property)
   * - unexpected messages
     - an end of fragment in pending, or in idle for a fragment that was not dropped, or in open for one that was not appended, is an error
   * - reachability
     - cover points for pending, discarding, a frame whose count wrapped past 3, and the last frame delivered good; an unreached cover point fails the run

Runs
====

The constants in the model file give the specification as it stands, at the
smallest size where two frames meet, with up to two faults. The make fragment
runs copies with other constants, and each counterexample run changes one
rule or adds one kind of fault. Figures are from ``make model`` and ``make
model-cex`` on an 8-thread machine, where the receive runs of ``make model``
take about 75 s in all.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 30 14 16

   * - run
     - frames
     - faults
     - change
     - states
     - result
   * - ``spec``
     - 2
     - 2
     - none
     - 7,694
     - holds, under 1 s
   * - ``spec_faults4``
     - 3
     - 4
     - none
     - 174,608
     - holds, 3 s
   * - ``spec_frames5``
     - 5
     - 2
     - none
     - 4,005,194
     - holds, 58 to 66 s
   * - ``no_line_error``
     - 2
     - 2
     - no line-error row
     - stops early
     - counterexample 1
   * - ``silent_loss``
     - 2
     - 2
     - losses without a trace
     - stops early
     - counterexample 2
   * - ``lane0_end``
     - 2
     - 2
     - terminate word read as a line error
     - stops early
     - counterexample 3

Five frames with three faults also held (6,978,566 states, 94 s), but that run
is not in ``make model``, to keep each run under five minutes on a two-core
machine.

Counterexamples
===============

1. False close, then a lost continuation
----------------------------------------

Without the line-error rows of the assembly rules, two faults deliver a
truncated frame good.

1. SMD-S0 carries fragment 0 of frame 0, a non-final fragment. The 16-bit burst
   turns its mCRC into the FCS, so the frame goes to pending.
2. The link partner sends SMD-C0 with frag count 0, and the channel loses it
   (its start character is damaged, so its words arrive outside any mPacket).
3. Either the next SMD-S arrives, or (with ``CONFIRM_WAIT`` not below
   ``RESUME_TIMEOUT``, as at reset) the resume timeout expires, and the frame
   is released good with fragment 0 alone.

No receiver can tell this frame from a real one-fragment frame by the mPackets
it sees, but the lost continuation leaves a line error. The specification
therefore closes a pending frame with assembly error on a line error
("Preemptable frames", "Events"). With that rule the model holds for up to four
faults (``spec_faults4``) and for five frames with two faults
(``spec_frames5``). The rule costs a good frame only when the line itself was
damaged while that frame was pending.

2. False close, then a silent loss
----------------------------------

If an mPacket can vanish without any trace, the same sequence delivers the
truncated frame good even with the line-error rule. This is a limit of the
protocol, because nothing the receiver sees differs from a real short frame.
On XGMII a lost mPacket leaves data, error or terminate characters, so a silent
loss is outside the link's fault model. The specification states this limit
under "Preemptable frames".

3. The terminate word after a lane-0 end
----------------------------------------

A fragment whose last trailer octet falls in lane 3 ends with a terminate in
lane 0 of the next word, and that word is outside the mPacket (the mPacket
ended after the previous word). Read literally, the definition of a line error
("an accepted word outside any mPacket that holds anything but idle characters
and a start in lane 0") includes this word. Then a fault-free one-fragment
frame goes to pending on its final verdict and is closed with assembly error by
its own terminate word.

Fix needed in the interface specification, under "Preemptable frames", after
the definition of a line error: "The word whose lane-0 terminate, error or other
control character ends an mPacket belongs to that mPacket's end and is not a
line error." The line decode already treats it so.

Rules the model shows to be needed
----------------------------------

Each of these rules was changed in a copy of the model, and each change gave a
counterexample. ``make model`` does not repeat these runs.

* If a rejected mPacket left a pending frame unchanged, a burst on a non-final
  trailer followed by a continuation with a damaged frag count delivers the
  truncated frame good at the next SMD-S (two faults).
* If the confirm wait released a pending frame good instead of unconfirmed, a
  burst on a non-final trailer followed by a hold longer than the confirm wait
  delivers it good (one fault).
* If f started at 1 at SMD-S, the first continuation of every frame aborts it
  (no fault).
* If an SMD-S in open opened the new frame without closing the old one, the
  new frame starts on the stream while the old one is still open (one fault).

Decisions the model forced
==========================

Writing every (state, event) pair forced these choices, and the interface
specification now states each of them:

* In idle, an express, verify, respond or rejected mPacket and a line error
  change nothing.
* The verdict of an SMD-C mPacket that was dropped is ignored.
* In discarding, the end of the fragment that was cut, which may be the SMD-S
  mPacket itself, follows the discarding rows.
* The error tag wins over a final or non-final verdict. (The model treats the
  error tag as a bad verdict.)

Two more follow from the specification as it stands, and the tests should know
them:

* The resume timeout can release a pending frame good only because
  ``RESUME_TIMEOUT`` is set longer than the link partner's longest hold. At the
  reset values (``CONFIRM_WAIT`` 0xFFFFFF, ``RESUME_TIMEOUT`` 0x00FFFF) this is
  how every pending frame ends when no SMD-S follows.
* A pending frame followed by an SMD-C of another frame number closes with
  assembly error, although that SMD-C shows that the pending frame was
  complete. Releasing it good would also hold against two faults with the
  line-error rule, but the stricter rule still covers a burst followed by a
  silently lost continuation and then the continuation after it.

What the model leaves out
=========================

* Octets, beats, the realigner and the two held beats. A fragment is one unit
  of data, and every fragment carries data, so frames without data and runts
  are not modelled.
* Line errors at word level. A lost mPacket gives one line-error event, and
  line errors without a lost mPacket are not modelled.
* Header damage that turns one valid SMD or frag-count code into another. The
  codes are 4 bits apart, and the mCRC does not cover the header, so such a
  fault (for example SMD-E turned into SMD-S) is outside the model.
* CRC collisions. The run is either exactly right or broken, so patterns beyond
  CRC-32's guarantee belong to the error campaign.
* ``PRE_EN``, ``RX_EN``, the counters, status bits other than good, and the
  exact wait counter values.
* Reset. The model starts once from idle.
* More than five frames, six fragments per frame, and (with five frames) more
  than two faults.

Directed tests from the model
=============================

Each counterexample and each rule above becomes a directed test of the
preemptable path.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - test
     - line sequence
     - expected
   * - M1
     - SMD-S0 non-final fragment with the 16-bit burst on its mCRC, then SMD-C0 count 0 with its start character replaced by an error character, then SMD-S1 with a one-fragment frame
     - frame 0 closes with assembly error at the damaged words; frame 1 good
   * - M2
     - as M1 with the reset values of the waits and no SMD-S afterwards, idles until past ``RESUME_TIMEOUT``
     - frame 0 closes with assembly error, never good
   * - M3
     - SMD-S0 with the burst, the continuation omitted entirely (idles only), then SMD-S1
     - frame 0 released good, the limit the specification states; frame 1 good
   * - M4
     - SMD-S0 with the burst, then SMD-C0 with a damaged frag-count octet, then SMD-S1
     - frame 0 assembly error, frame 1 good
   * - M5
     - ``CONFIRM_WAIT`` below ``RESUME_TIMEOUT``, SMD-S0 with the burst, a hold longer than ``CONFIRM_WAIT`` with express frames, then SMD-C0
     - frame 0 unconfirmed, SMD-C0 counted in ``SMD_ERR``
   * - M6
     - a six-fragment frame with frag counts 0, 1, 2, 3, 0 and no fault
     - good, ``ASM_OK`` 1 and ``FRAG_RX`` 5
   * - M7
     - the final fragment with the burst on its FCS (it reads as non-final), then SMD-S1
     - frame 0 assembly error before any beat of frame 1; frame 1 good
   * - M8
     - a six-fragment frame whose four middle continuations (counts 0 to 3) are rejected, so the last one's count 0 matches again
     - FCS error, because the CRC run misses four fragments
   * - M9
     - a one-fragment frame whose terminate falls in lane 0 of the word after its trailer, then idles past ``RESUME_TIMEOUT``, then SMD-S1
     - frame 0 good, not assembly error

Transmit protocol models
########################

Before mms_merge was written, we checked its choices against the assembly
rules of the receiver in ``dv/murphi/mms_merge_protocol.m``. The model holds
the merge's boundary choice, its break rule word by word, the frame and frag
counts, and the receiver's assembly state from the interface specification
("Preemptable frames"), with no faults on the line. Its question: can any
sequence of express offers, hold and release, p_active changes, addFragSize
writes, transmit enable changes, verify or respond requests and link_up falls
make the receiver abort or mis-assemble a frame, accept a fragment below the
minimum, or leave a preempted frame unfinished?

Merge model
===========

Merge
-----

The merge sends ``PRE_FRAMES`` preemptable frames, each of a length chosen
when it starts, from ``TAIL_WORDS`` to ``MAX_WORDS`` words. At a boundary it
picks in the order of the design: an express frame, a verify or respond
mPacket (only while hold is low), the continuation of a preempted frame (only
while hold is low), a new preemptable frame (only while hold is low and no
frame is preempted). Nothing starts while the transmit enable is low. A new
frame starts with SMD-S and the frame count when p_active is high, and
otherwise with SMD-E, sent whole. A continuation carries SMD-C with the same
frame number and the frag count, 0 for the first continuation. Each fragment
latches p_active (breakable or not) and addFragSize when it starts.

Express, verify and respond mPackets are single steps, since nothing breaks
them. A preemptable fragment is sent one word per step, and after each word
the break rule is applied: the fragment is broken when it is breakable, an
express frame is offered or hold is asserted, it has carried at least
``MIN_FRAG_WORDS + ADD_WORDS * addFragSize`` words with this one, and at
least ``TAIL_WORDS`` words of the frame follow this one.

Sizes are counted in words, scaled down as below. One word of the model stands
for the 60 octets of a tail and for the 64 octets of one addFragSize step, so
the real break points (on word boundaries, with octet counts) are not
modelled.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - constant
     - value
     - stands for
   * - ``TAIL_WORDS``
     - 2
     - 60 octets after the break, and the padded minimum frame
   * - ``MIN_FRAG_WORDS``
     - 2
     - 60 data octets of the smallest fragment
   * - ``ADD_WORDS``
     - 1
     - 64 octets per addFragSize step, with addFragSize 0 or 1
   * - ``MAX_WORDS``
     - 6
     - the longest frame, long enough for three fragments
   * - ``EXP_FRAMES``, ``VR_PACKETS``, ``LINK_DROPS``
     - 2, 1, 1
     - express frames, verify or respond mPackets and link_up falls in one run

link_up falling sets p_active low and abandons a frame that started with SMD-S
and is not finished. A fragment on the line then ends with the error tag, and
the receiver closes the frame with PHY error. A frame that waits for its
continuation is closed by the receiver's resume timeout or by the next SMD-S,
both with assembly error.

Receiver
--------

The receiver follows the assembly rules row by row, with the PRE_EN bit set
and no line errors. A message that its state does not expect is an error in
the model: an SMD-C in idle or pending, an SMD-C with another frame number or
frag count, a verdict outside open, and an SMD-S in open for a frame that the
merge did not abandon. A pending frame is released by either wait at any
time, or by the next SMD-S. The resume timeout closes an open frame only after
the merge abandoned it, because the specification sets it longer than the
longest hold.

What it checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - how it is checked
   * - no abort or mis-assembly
     - every close other than good or unconfirmed is of an abandoned frame, and every SMD-C matches the receiver's frame number and frag count
   * - octets once and in order
     - each preemptable word reaching the receiver is the next word of the open frame, and a final verdict comes after the frame's last word
   * - fragment sizes
     - a non-final fragment carries at least the minimum for the addFragSize it started with, and the final fragment of a preempted frame at least ``TAIL_WORDS``
   * - completion
     - an invariant ties a preempted frame to an open frame at the receiver, and from every state the merge can finish every frame and the receiver can return to idle (liveness)
   * - hold and express bounds
     - after hold is asserted, and while an express frame is offered, at most ``MIN_FRAG_WORDS + ADD_WORDS * a + TAIL_WORDS - 1`` preemptable words follow, for a fragment that started with p_active and addFragSize a
   * - reachability
     - cover points for a preempted frame, a frame broken twice, a continuation broken by hold, a frame sent whole, an abandoned frame, the last frame delivered good, and (in ``merge_wrap``) a frag count that wraps past 3

Verify and respond model
========================

``dv/murphi/mms_verify_protocol.m`` holds two ends, each with the verify
process and the merge's choice between respond and verify, and a channel in
each direction. Every verify or respond mPacket has a start (the header leaves
the merge) and an end (the mPacket has left). The channel holds up to two
mPackets in order and can lose any of them, up to ``LOSSES`` in a run. A full
channel delays the end of the next mPacket, which stands for a faster link.

Each end goes from initial to verifying when link_up is high, requests a verify
mPacket, starts its timer at the verify's start and on expiry retries while
fewer than ``VERIFY_LIMIT`` verifies were sent, else fails. A respond
received while verifying ends in succeeded. A verify received sets the
respond request, and the respond's start clears it. Both requests wait while
that end's hold is asserted, and respond goes ahead of verify.

The timer can expire at any time after the verify's start, which covers every
``VERIFY_TIME`` and every delay of the partner, hold included. link_up falls
at most ``LINK_DROPS`` times. It restarts that end from initial, empties both
channels, and loses every mPacket on the line while the link is down. The
respond request survives it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - how it is checked
   * - verification ends
     - from every state both ends can reach succeeded or failed with nothing owed and the channels empty (liveness), and failed comes only after ``VERIFY_LIMIT`` verifies
   * - respond requests merge
     - a respond starts only when a verify arrived since the previous respond start, so verifies that arrive before the respond goes out give one respond
   * - no respond is lost
     - a verify that arrived since the last respond start always leaves the request set (invariant), so a verify arriving while a respond is on the line gets a respond of its own
   * - deadlock
     - every state has a successor, and the liveness property above
   * - reachability
     - both ends succeed, one end fails, a verify arrives while its end's respond is on the line, both succeed after link_up fell

No pipeline model
=================

mms_merge reads and writes its protocol state (frame count, frag count, the
preempted frame, the break counts and the deficit idle count) in the same step
cycle, and the stages after it only carry commands forward. mms_txcrc reads
and writes its preemptable CRC run in t2, in command order. No stage reads the
protocol state and writes it back later, so we wrote no cycle-level model of
the pipeline. The one request that crosses units is the respond request, which
mms_verify sets and merge_respond_start clears. The verify model keeps the
respond's start and end apart to cover it.

Runs
====

Figures are from ``make model`` and ``make model-cex`` on an 8-thread machine.

.. list-table::
   :header-rows: 1
   :widths: 22 40 14 24

   * - run
     - constants changed
     - states
     - result
   * - ``merge_spec``
     - none (2 preemptable frames, 2 express frames, addFragSize 0 or 1)
     - 1,995,840
     - holds, 25 s
   * - ``merge_frames5``
     - 5 preemptable frames (the frame count reuses 0), 1 express frame, addFragSize 0, no verify or respond
     - 2,564,240
     - holds, 26 s
   * - ``merge_wrap``
     - 1 frame of up to 7 words, minimum fragment and tail of 1 word, so the frag count wraps past 3
     - 152,880
     - holds, 1 s
   * - ``verify_spec``
     - none (``VERIFY_LIMIT`` 2, 2 losses, 1 link_up fall)
     - 155,276
     - holds, 3 s
   * - ``verify_limit3``
     - ``VERIFY_LIMIT`` 3, 3 losses, 2 link_up falls
     - 2,717,132
     - holds, 55 s
   * - ``merge_no_tail``
     - the break rule does not look at the tail
     - stops early
     - counterexample T1
   * - ``merge_tail_with_word``
     - the tail counts the current word
     - stops early
     - counterexample T1
   * - ``merge_new_first``
     - a new frame may go ahead of the continuation
     - stops early
     - counterexample T2
   * - ``merge_hold_continues``
     - hold does not bar a continuation
     - stops early
     - counterexample T3
   * - ``merge_without_p_active``
     - the bounds are also checked for fragments started without p_active
     - stops early
     - counterexample T4
   * - ``merge_add_lowered``
     - the bounds are checked against addFragSize as written now
     - stops early
     - counterexample T5
   * - ``verify_clear_at_end``
     - the respond request is cleared when the respond ends
     - stops early
     - counterexample T6
   * - ``verify_stale_respond``
     - a respond that answers a verify from before link_up fell is an error
     - stops early
     - counterexample T7

With the rules as the design has them, every run holds. Each counterexample
run changes one rule or adds one check, and each trace is the shortest one,
because the search runs on one thread.

Transmit counterexamples
========================

T1. A short final fragment
--------------------------

A 3-word frame starts with SMD-S. After its first word an express frame is
offered, and after its second word the fragment has carried the minimum. If
the break rule ignores the tail, or counts the current word as part of it, the
fragment breaks there and the continuation carries a single word, below the
60 octets a final fragment must carry. The design counts the tail from the
frame length and after the current word, so the frame is sent whole.

T2. A new frame ahead of the continuation
-----------------------------------------

A 4-word frame is broken for an express frame. If, after the express frame, a
new preemptable frame may go ahead of the continuation, its SMD-S finds the
receiver open and the first frame closes with assembly error. The design
sends the continuation before any new preemptable frame, and it does so
whatever p_active, the transmit enable or hold do in the meantime.

T3. A continuation under hold
-----------------------------

Hold is asserted right after a 4-word frame started. It breaks after two
words. If hold did not bar the continuation, two more preemptable words would
follow, past the bound. The design starts neither a continuation nor a new
preemptable frame while hold is asserted.

T4. A fragment that started without p_active
--------------------------------------------

p_active is low when a 4-word frame starts, so it goes out whole with SMD-E.
An express frame offered after its start waits for all four words, past the
bound of three. The same holds for a continuation that starts while p_active
is low, because the design breaks only fragments that started with p_active.
The hold and express bounds therefore hold only while p_active is high from
the fragment's start on. Without p_active an express frame can wait for a
whole preemptable frame, up to the maximum length.

T5. addFragSize lowered during a fragment
-----------------------------------------

addFragSize is 1 when a 4-word frame starts, so the fragment may break only
after three words. It is lowered to 0 during the fragment, and the bound for
0 is three words, but four go out. The design keeps the value a fragment
started with, so the bounds for the old value apply until that fragment has
ended.

T6. A respond request cleared at the respond's end
--------------------------------------------------

End 0 sends two verifies (the first timer expires). End 1 starts its respond
to the first, and the second verify arrives while that respond is on the line.
If the request were cleared when the respond ends, the second verify would get
no respond. The design clears it at the respond's start, and a verify pulse in
the cycle of the start sets it again.

T7. A respond from before link_up fell
--------------------------------------

End 0 sends a verify, end 1 receives it and sets its respond request, and
link_up falls and rises at end 0 before end 1 sends the respond. End 0 is
verifying again, and the respond completes verification before end 0 has sent
any verify of its own. The respond request survives link_up falling, and a
respond counts whenever the status is verifying. We keep that rule, because
the respond can only come from the partner on the same link, and that partner
did receive a verify from this end.

Decisions the models forced
===========================

* A fragment latches p_active and addFragSize when it starts. A break needs
  the fragment to have started with p_active (T4), and the minimum size comes
  from the latched addFragSize (T5).
* A preempted frame waits for its continuation whatever happens to p_active,
  the transmit enable or hold. Only link_up falling abandons it.
* A fragment that is being sent when link_up falls ends with the error tag
  right away, and a frame waiting for its continuation is dropped in the same
  step. In both cases the receiver closes it with PHY error or assembly
  error. The model allows no other close in error.
* The receiver's resume timeout must be longer than the longest hold plus the
  express traffic during it. The transmitter has no bound of its own on a
  hold, so the gate schedule and the partner's ``RESUME_TIMEOUT`` must agree.
* A verify timer that expires while the respond is delayed by the partner's
  hold causes a retry, and a hold longer than ``VERIFY_TIME`` times
  ``VERIFY_LIMIT`` makes verification fail. The model lets the timer expire
  at any time after the verify started, so it covers this.

What the transmit models leave out
==================================

* Octets and partial words. The break rule is counted in whole words, with one
  word for 60 octets, so the word-boundary rounding of the real rule is left to
  the testbench and the formal proofs.
* The pipeline after mms_merge, the gap and the deficit idle count, and the
  exact cycle of a decision. Express, verify and respond mPackets are single
  steps.
* Underrun, length errors and client aborts, which end an mPacket with an error
  or an abort character and do not change the frame or frag counts.
* Line faults. The merge model's line is perfect. The verify model loses whole
  mPackets only.
* The PRE_EN and verification enable bits, the disabled status, and the
  counters.
* More than five preemptable frames, six words per frame, addFragSize above 1
  and (in the verify model) more than three losses and two link_up falls.

Directed tests from the transmit models
=======================================

Each counterexample becomes a directed top-level test. The expected results
use the figures of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - test
     - stimulus
     - expected
   * - MT1
     - preemptable frames of every length from 116 to 136 octets, addFragSize 0, an express frame offered in each step of the first fragment
     - a break only where at least 60 octets follow the current word, and no final fragment below 60 data octets
   * - MT2
     - a long preemptable frame broken for an express frame, with a second preemptable frame already offered
     - SMD-C of the first frame before SMD-S of the second, and both frames good at the receiver
   * - MT3
     - hold asserted right after a long preemptable frame starts, and released later
     - one break, no preemptable word between the break and the release, then the continuation
   * - MT4
     - p_active low (verification running) while a 300-octet preemptable frame starts, and an express frame offered after it
     - the frame goes whole with SMD-E, and the express frame waits for its end
   * - MT5
     - a preemptable frame started with addFragSize 1, then addFragSize written to 0 and an express frame offered at once
     - the fragment breaks no earlier than 124 data octets
   * - MT6
     - a verify pulse in the cycle of merge_respond_start, and another while the respond is on the line
     - two respond mPackets, each after the pulse it answers
   * - MT7
     - link_up falls and rises while the partner holds a respond request, then the respond arrives before the first verify of the new verifying status
     - the status goes to succeeded

Replication and elimination protocol models
###########################################

mms_frer has two protocols whose order and ownership rules are its main job.
The recovery engine reads a stream's record in stage 1 and writes it in stage
3, so a second event of the same stream must not see the record before the
first one has written it. The frame buffers hand space between a writer, the
recovery decisions, the release of discarded frames and one or two readers.
We checked both as Murphi models with rumur while mms_frer_rcvy and the
buffer units were being written, so the findings reached that RTL as it was
written rather than before it. ``dv/murphi/mms_frer_rcvy_protocol.m`` holds the
engine cycle by cycle, and ``dv/murphi/mms_frer_buffer_protocol.m`` holds the
buffers as messages. ``make model`` checks both outside CI and ``make
model-cex`` reproduces the counterexamples below.

Recovery pipeline model
=======================

Engine
------

Each step of the model is one clock edge, in which the engine does what the
interface specification gives under "Engine order and access bound":

* Frame events enter a close-order queue. A frame can close on either port
  between any two edges, and several can close between two edges in either
  port order, so every backlog and every tie order is covered. A frame is
  tagged with a sequence number, untagged, an encoding error, or without a
  hit. It carries the epoch and stream of its lookup.
* Software sends one event at a time (a RESET or CLEAR command or a counter
  read), and a table install can come only while no engine access is in
  progress, as on APB.
* Issue follows the priority of the specification. A free-running 2-bit slot
  counter gives every fourth cycle to the oldest waiting non-frame event
  (command, read or expiry). If that event is interlocked, it keeps the first
  place in the following cycles until it issues, and other events may issue
  meanwhile. Expiries issue from the head of their queue.
* The interlock holds an event of stream s while an earlier event of s is in
  stage 1 or 2. Frames without a hit and encoding errors neither wait for it
  nor hold it for others.
* Stage 1 compares the event's epoch with the table and reads the record,
  taking it as reset when the stream's stale flag is set. An install sets
  the flag, and the next record write made under the current epoch clears
  it. Stage 2
  computes (an expiry checks here that its stream is still armed with 0
  remaining). Stage 3 writes the record and the epoch it was read under, and
  reloads the timer only if the table's epoch still equals the one stage 1
  compared against. There is no bypass.
* The timer of a stream is armed and loaded with R + 1 by a reloading pass in
  stage 3, counts down at each tick while armed, and raises an expiry request
  once at 0. The request is cleared when its expiry event leaves stage 3. A
  tick may fall on any edge, which covers every prescaler phase and is faster
  than any real prescaler. An install disarms the stream's timer at its edge
  and wins over a reload in the same edge.

The sizes are small: one or two streams, a sequence space of 4 or 8 with a
history length of 2 or 3, up to three frame events and four installs in a
run, R = 1 (a reload of 2 ticks), and the install epoch of two bits. Counters are bounded by the
number of frames in the run. Counter reads are of ``PASSED`` and of the state
word, because every counter takes the same path.

Reference
---------

The model keeps a shadow record per stream and applies each event to it
atomically, in issue order, with vector recovery as the interface
specification gives it under "Decisions". Frame events, commands and reads
are applied in the cycle they spend in stage 1, which is when the design
compares their epoch with the table. Expiries are applied in the cycle they
spend in stage 2, which is when the design checks the timer. An install is
applied at its edge, after the events that compared their epoch before it.
It resets the shadow record, stops the shadow timer, and cancels the timer
effect of every event of that stream that had already made its table
compare. The shadow timer counts ticks since the reloading pass wrote it.

The design and the reference share the vector recovery procedure, so the
model checks the pipeline and not the algorithm itself. The algorithm is
left to the window checker below and to the testbench's reference model.

What it checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - how it is checked
   * - decisions
     - every frame event leaves stage 3 with the pass or discard and the matched flag of the reference, and every counter read returns the reference value
   * - records and counters
     - for every stream with no event in the pipeline, the record as stage 1 would read it (after the lazy install reset) equals the shadow record, every counter included
   * - timers
     - in every state each stream's armed bit equals the reference's, and its remaining count equals R + 1 less the ticks the reference counted
   * - exactly once within the history
     - a separate checker keeps, per stream, the sequence numbers passed since the last reset or TakeAny pass that lie within the history length of the highest one. A tagged frame that passes must not be among them, nor beyond or behind the history
   * - every event gets its decision, in order
     - decisions of each port come out in the order its frames closed, the head frame event of the close-order queue spends at most 3 cycles there without issuing, counted from the last non-frame event of its stream that went ahead of it, and an expiry request is always queued or in the pipeline
   * - the non-frame bound
     - the oldest waiting non-frame event issues within 6 cycles of becoming the oldest (at most 5 cycles without issuing), whatever frames do
   * - deadlock
     - the clock rule is always enabled, and the two wait bounds above hold in every state
   * - reachability
     - cover points for a frame held by the interlock, a sticky reserved slot, an expiry that finds the timer reloaded, a frame looked up before an install that passes unmatched, a reset by the timer, and a lost, a duplicate and an out-of-order frame

Both wait bounds are exact at these sizes. ``frer_rcvy_wait_bound`` and
``frer_rcvy_frame_bound`` lower each by one and find a counterexample. The
model has at most three non-frame events waiting at once. That an event
behind others waits at most 6 cycles for each of them, as with 16 expiries at
once, follows from the bound of the oldest event by reasoning, not from a
run.

Buffer model
============

Receive side
------------

Each port writes its frames beat by beat into a ring buffer of
``BUF_BEATS`` beats with packed frames. A beat that would overfill the buffer
drops the frame, and so do bad status and a full descriptor queue at the last
beat. A drop rewinds the write pointer to the frame's first beat and writes
no descriptor. A kept frame gets a descriptor and an event in a close-order
queue common to both ports. Decisions come back in event order, each pass or
discard at the model's choice, and a pass appends the port to the order
queue. In one of three start states port A or port B never passes a frame,
which stands for a path whose copies always lose.

A discarded frame at the head of either descriptor queue is released at any
time, whatever the egress does. The egress takes the port at the order queue
head, waits until that port's head frame is decided pass, latches its
descriptor, reads its beats one by one, and pops the descriptor after the
last read. A released or dropped beat holds no data in the model, so reading
it is an error at once.

Send side
---------

The host writes frames into the gen ring buffer and waits while it is full or
no descriptor is free. A frame aborted at its last beat is dropped by the same
rewind. A committed frame has an egress mask (none, A, B or both). Each reader
walks the descriptors in order, skips frames outside its mask, and reads the
beats of the others. The space of a frame returns once both readers are past
it. An egress can die (tready low for good) or stall past the limit once per
run (``STALLS``). Either enters discard mode, which cuts the frame being sent
and skips every frame after it. A live egress leaves discard mode at a frame
boundary.

What it checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - property
     - how it is checked
   * - ownership
     - a beat is never written over a beat that a kept frame still holds, and the held count always equals the lengths of the frames with descriptors
   * - data
     - every beat a reader reads is the beat of the frame and position it expects, and was not released or rewritten
   * - order and once
     - the host egress starts exactly the frame whose pass is next in the order queue, each frame leaves once, in decision order, and a dropped or discarded frame never reaches a reader. Each gen reader takes descriptors in commit order, never one that was released or rewritten, and sends each frame once
   * - deadlock
     - every state but the end has a successor, and from every state all frames can be sent or released and every queue can empty (liveness), which includes the start states where one port always loses and the states where one egress is dead
   * - reachability
     - cover points for a discarded frame released while the egress serves the other port, both receive buffers holding two frames, a drop for lack of room, the host waiting on a full gen buffer, a dead egress skipping a frame, and the last host frame sent on both ports

Runs
====

Figures are from ``make model`` and ``make model-cex`` on an 8-thread machine
that other jobs were loading at the time (load average 20 to 40). On the same
machine with little load ``frer_rcvy_spec`` took 46 s. Each run that holds
also reaches every cover point.

.. list-table::
   :header-rows: 1
   :widths: 26 44 12 18

   * - run
     - constants changed
     - states
     - result
   * - ``frer_rcvy_spec``
     - none: one stream, sequence space 4, history 2, 3 frame events, 1 software event, 1 install
     - 6,675,742
     - holds, 144 s
   * - ``frer_rcvy_streams2``
     - 2 streams, 2 frame events, no install
     - 974,600
     - holds, 21 s
   * - ``frer_rcvy_install2``
     - 2 installs, no software event
     - 1,025,232
     - holds, 11 s
   * - ``frer_rcvy_install4``
     - 4 installs within the epoch limit, no software event
     - 2,920,624
     - holds, 79 s
   * - ``frer_rcvy_seq8``
     - sequence space 8, history 3, no software event
     - 3,033,068
     - holds, 92 s
   * - ``frer_rcvy_other``
     - 2 of the frame events may be untagged, encoding errors or without a hit, TakeNoSequence clear, no software event
     - 1,329,079
     - holds, 28 s
   * - ``frer_rcvy_take_no_seq``
     - as ``frer_rcvy_other`` with TakeNoSequence set
     - 1,329,079
     - holds, 17 s
   * - ``frer_buf_rx``
     - receive side: 2 frames per port, 2 descriptors, 3 beats of buffer, frames of 1 or 2 beats
     - 138,018
     - holds, 5 s
   * - ``frer_buf_rx_desc1``
     - as ``frer_buf_rx`` with 1 descriptor, so a full descriptor queue drops frames
     - 106,151
     - holds, 3 s
   * - ``frer_buf_gen``
     - send side: 3 host frames, 2 descriptors, 4 beats of buffer, 1 stall or death
     - 1,310,613
     - holds, 28 s
   * - ``frer_buf_gen_stalls2``
     - as ``frer_buf_gen`` with 2 stalls, one of them may be a death
     - 3,053,709
     - holds, 55 s
   * - ``frer_rcvy_no_interlock``
     - no interlock
     - 86,619
     - counterexample FR1
   * - ``frer_rcvy_no_epoch_check``
     - the event's epoch is not compared
     - 21,964
     - counterexample FR2
   * - ``frer_rcvy_expiry_anytime``
     - an expiry acts without checking its timer
     - 933,845
     - counterexample FR3
   * - ``frer_rcvy_no_sticky``
     - the reserved slot is lost when its event is interlocked
     - 332,383
     - counterexample FR4
   * - ``frer_rcvy_reload_after_install``
     - stage 3 reloads the timer whatever the table's epoch
     - 22,513
     - counterexample FR5
   * - ``frer_rcvy_record_epoch``
     - 4 installs within the epoch limit, the record's stored epoch without the stale flag
     - 53,570
     - counterexample FR6
   * - ``frer_rcvy_epoch_limit``
     - 4 installs past the epoch limit
     - 465,326
     - counterexample FR6
   * - ``frer_rcvy_wait_bound``
     - non-frame bound lowered to 4 cycles without issuing
     - 574,063
     - counterexample FR7
   * - ``frer_rcvy_frame_bound``
     - frame bound lowered to 2 cycles without issuing, 2 streams
     - 149,014
     - counterexample FR7
   * - ``frer_buf_release_behind_head``
     - a discarded frame behind the head may be released, 3 frames per port
     - 50,945
     - counterexample FB1
   * - ``frer_buf_release_by_egress``
     - discarded frames are released only while the egress serves their port
     - 44,673
     - counterexample FB2
   * - ``frer_buf_pop_first``
     - the egress pops the descriptor when it starts the frame
     - 1,225
     - counterexample FB3
   * - ``frer_buf_gen_one_reader``
     - gen space returns once either reader is past
     - 2,324
     - counterexample FB4
   * - ``frer_buf_no_discard``
     - no discard mode
     - 119,309
     - counterexample FB5

The counterexample runs search on one thread, so each trace is a shortest one,
and the state counts are those explored until the error. With the rules as
the design has them every run holds. Under that load ``make model`` took
16 min 39 s for all 19 runs and ``make model-cex`` 6 min 11 s for all 25,
much of it compiling the generated C. The largest run, ``frer_rcvy_spec``,
should take about three minutes on an idle two-core machine, which was not
measured. Three larger runs were stopped
unfinished and left out, to keep each run under five minutes on two cores:
the pipeline with two streams, three frame events and a software event
(stopped after 217 s on eight threads), a sequence space of 8 with history 3
and a software event (223 s), and a send side with four host frames, still in
its liveness check after 154 s.

Replication and elimination counterexamples
============================================

Each of these runs removes one rule of the design and ends on the named
assertion. ``frer_rcvy_epoch_limit`` instead goes past a limit that the
interface specification states, and the two bound runs lower a bound.

FR1. No interlock
-----------------

Two copies of sequence number 0 of one stream close back to back. Without the
interlock the second issues one cycle after the first and reads the record
before the first has written it. Both see TakeAny and both pass, where the
second is a duplicate ("a decision differs from the reference"). In a copy
of the model with the comparisons against the reference taken out, which is
not a make target, the same change ends on the window checker ("a sequence
number passes twice within the history"), so that checker fails on its own
too.

FR2. No epoch compare
---------------------

A frame of stream 0 closes, and its entry is installed at the edge that takes
its event into stage 1. Without the epoch compare the frame is applied to the
new stream, passes under TakeAny and starts its history with the old
stream's sequence number ("matched differs from the reference").

FR3. An expiry that does not check its timer again
--------------------------------------------------

A frame passes and arms the timer. The next frame of the stream is in the
pipeline when two ticks run the count out, so the expiry is queued, and the
frame then passes and reloads the timer in stage 3. If the expiry then acted
without
checking that the stream is still armed with 0 remaining, it would reset a
stream that had just passed a frame, and a late copy of that frame would pass
again ("a record differs from the reference").

FR4. A reserved slot that is not sticky
---------------------------------------

A RESET command for stream 0 waits while frames of stream 0 issue every
three cycles. At the slot the command is interlocked by the frame issued just
before, and without the sticky priority it loses the slot. The next frame
takes the cycle when the interlock ends, and the command waits past the bound
("a non-frame event waits past the bound"). With enough frames it would wait
for good.

FR5. A reload after an install
------------------------------

A frame of stream 0 passes its table compare, and the entry is installed at
the next edge while the frame is in stage 2. The install stops the timer, but
if stage 3 reloaded it anyway the new stream's timer would run with no frame
of its own and reset the stream after R + 1 ticks, so ``RESETS`` of a
stream that never received a frame reads 1 ("a timer differs from the
reference"). The design reloads only if the table's epoch in stage 3 still
equals the one stage 1 compared against.

FR6. Four installs bring an old record back
-------------------------------------------

A frame of stream 0 passes its table compare, and the entry is installed at
each of the next four edges. The frame writes the record under the epoch it
compared against, and after four installs the two-bit epoch has that value
again. If the record were taken as reset only when its stored epoch differs
from the table's, the new stream would start with the old history and
counters ("a record differs from the reference", run
``frer_rcvy_record_epoch``). The same happens when four installs follow with
no frame at all. The model keeps a stale flag per stream instead, and
``frer_rcvy_install4`` holds with four installs. The design reaches the same
result another way: the install resets the record at its own edge, and stage 3
drops the writes of events that read the record before it.

A frame event that waits through four installs of its entry is a different
matter. Its epoch compares equal again, and it is applied to the new stream
("matched differs from the reference", run ``frer_rcvy_epoch_limit``). The
interface specification states this limit under "Installs", and
``frer_rcvy_install4`` keeps to it.

FR7. The bounds are exact
-------------------------

``frer_rcvy_wait_bound`` and ``frer_rcvy_frame_bound`` lower the wait bounds
by one and find traces in which the oldest non-frame event waits 6 cycles
and a frame event 4 cycles.

FB1. Release behind the head
----------------------------

Port A holds frames 0 and 1, one beat each, both discarded, and frame 2 is
arriving. If frame 1 could be released before frame 0, its space count would
return but the ring could not reuse the hole, and frame 2's beats would run
into frame 0, which still holds its space ("a beat is written over a frame that still holds its
space").

FB2. Release only through the egress
------------------------------------

Port A's frame is discarded and nothing passes afterwards. If discarded heads
were released only while the egress serves their port, nothing would ever
release it, and the port's buffer stays held ("deadlock"). With a path whose
copies always lose, that port would drop every frame.

FB3. Pop before the reads
-------------------------

If the egress popped the descriptor when it started a frame, the space would
return while the frame is still being read, and the writer could reuse it
("the egress reads a beat whose space was released").

FB4. Gen space returned after one reader
----------------------------------------

If the gen buffer returned a frame's space once either reader was past it,
the slower reader would take a released descriptor or read rewritten beats
("a reader takes a descriptor that was released").

FB5. No discard mode
--------------------

A frame for egress A only is being sent when A dies. Without discard mode A
never gets past it, the gen buffer and its descriptors fill, and the host and
egress B stop for good ("deadlock").

Decisions the replication and elimination models forced
========================================================

Writing the engine cycle by cycle forced these choices. The interface
specification states those seen at the ports.

* Stage 3 reloads the timer only if the stream's table epoch still equals
  the one stage 1 compared against, and an install wins over a reload in the
  same edge (FR5). The specification says so under "Installs".
* An install must reset the record whatever its stored epoch (FR6). The
  epoch stored with the record is not enough. The model does it with a stale
  flag per stream, and the design by resetting the record at the install edge
  and dropping the stage-3 writes of events that read it before.
* An expiry acts only if the stream is still armed with 0 remaining when it
  is in stage 2 (FR3). A frame applied after the count ran out but before the
  expiry is judged against the old history and reloads the timer, so the
  expiry does nothing.
* A stream's expiry request is raised once. It is cleared when its expiry
  event leaves stage 3, so a stream never has two expiries queued or in the
  pipeline.
* An expiry that does not act writes nothing back.
* Non-frame events are aged from the first cycle they wait: a command or read
  from the cycle ``sw_valid`` is seen, an expiry from the cycle after its
  request is registered. Two of them therefore never tie.
* The head frame event can wait for the interlock and one reserved slot, 3
  cycles, plus up to 3 cycles for every non-frame event of its stream that
  goes ahead of it, because the model's bound restarts at each of them. The
  latency bounds of the specification must count these.
* On the buffers, the egress latches the descriptor when it starts a frame,
  and releases and pops change only the head of a descriptor queue.

What the replication and elimination models leave out
=======================================================

* The algorithm's correctness against IEEE 802.1CB-2017, 7.4.3.4 beyond the
  window checker. Sequence spaces above 8, history lengths above 3, more than
  two streams and three frame events in one run, and counters beyond small
  values.
* The prescaler and real tick spacing. Ticks may come on any edge, which is
  faster than any real setting, so a few traces (a second expiry of a stream
  within a few cycles) cannot happen in the design.
* The APB timing of installs, which the model lets come on consecutive edges,
  and the ``sw_done`` and ``sw_rdata`` handshake.
* More than one install per run, except in ``frer_rcvy_install2`` and
  ``frer_rcvy_install4``, and more than one software event per run.
* Rows and the shared row of two beats, the synchronous read latency,
  prefetching of the next frame, the gen read slots and the RAM behaviour of
  a read and a write to one row in the same cycle. The buffer model moves one
  beat per step and reads atomically.
* Frame contents, the R-TAG, stripping and insertion, lengths beyond two
  beats, more than two (receive) or three (send) frames in one run, and
  receive and send side in one run (they share nothing).
* The counters of the ports and of the egresses, and the abort beat that
  closes a cut frame.

Directed tests from the replication and elimination models
==========================================================

Each counterexample and each decision becomes a directed top-level test.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - test
     - stimulus
     - expected
   * - MF1
     - tagged frames of one stream with sequence number 0 on ``s_a`` and ``s_b`` whose last beats are taken at the same edge, and again with a backlog of other streams' events so that the two copies issue in consecutive cycles
     - the first copy passes and the second is discarded, ``PASSED`` 1 and ``DISCARDED`` 1, one copy on ``m_rcv``
   * - MF2
     - a long tagged frame of stream s on ``s_a``, with ``RCV_INSTALL`` of entry s completing after its beat 3 and before its last beat, then a frame of the new stream
     - the first frame passes unmatched (not stripped, ``A_UNMATCHED`` + 1) and the stream's counters stay 0, the second passes under TakeAny
   * - MF3
     - stream s passes sequence number 0, and the event of sequence number 1 is applied in the cycles where the (R + 1)-th tick after the first pass runs the count out, then a copy of 1 arrives on the other port
     - 1 passes, ``RESETS`` stays 0, and the late copy is discarded as a duplicate
   * - MF4
     - frames of stream s on both ports so that an event of s issues every third cycle, with a ``STREAM_CMD`` RESET of s and then a counter read of s during them
     - each access completes within the bound of "Engine order and access bound", and ``RESETS`` reads 1
   * - MF5
     - stream s passes frames, and ``RCV_INSTALL`` of entry s completes at every edge from the last beat of a passed frame to 12 edges after it, one test per edge, with no frame of s afterwards and a wait of three reset times
     - ``RESETS`` of s reads 0 and its state reads TakeAny in every case
   * - MF6
     - stream s passes sequence number 7, entry s is installed four times with no frame of s between, the seven counters and the state are read, and sequence number 3 follows
     - as "Installs" states, the counters read 0, the state reads TakeAny, and 3 passes with ``PASSED`` 1
   * - MF7
     - one-beat frames of other streams on both ports every cycle, frames of stream s, all 16 timers expiring at one tick, and counter reads
     - every read within the stated bound and every frame decided
   * - MF8
     - the receive engine passes none of port A's first two frames while ``m_rcv_tready`` is low, so that buffer A wraps, then more frames on both ports
     - every frame on ``m_rcv`` equals its input beat for beat
   * - MF9
     - every copy on ``s_a`` loses for 100 frames while ``s_b`` passes all of them, then ``s_b`` goes silent and ``s_a`` carries new sequence numbers
     - port A never counts ``NO_ROOM``, and its frames pass once ``s_b`` is silent
   * - MF10
     - back-to-back passed frames on ``s_a`` with ``m_rcv_tready`` toggling and the buffer nearly full, so that new frames land in space just freed
     - every frame on ``m_rcv`` intact
   * - MF11
     - ``s_gen`` frames for both egresses, ``m_b_tready`` low for less than ``STALL_CYCLES`` while ``m_a`` sends and the host sends until ``s_gen_tready`` falls
     - ``m_b`` sends every frame intact and in order once its tready rises
   * - MF12
     - ``m_a_tready`` held low for good in the middle of a frame for A only, with ``STALL_CYCLES`` 64, while the host sends frames with every mask
     - A enters discard mode and counts its frames skipped, B sends all of its frames, and ``s_gen`` does not stop for good
   * - MF13
     - stream s silent until its count runs out, and a tagged frame of s with the next sequence number closing in the cycle the count reaches 0
     - the frame passes, and ``RESETS`` reads 0 or 1 (the frame is applied before or after the expiry) and never 2
