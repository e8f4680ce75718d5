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
model-cex`` on an 8-thread machine, where ``make model`` takes about 75 s in
all.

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
