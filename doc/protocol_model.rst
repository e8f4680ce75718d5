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
