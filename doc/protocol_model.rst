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
     - the mPacket is not seen, but its words leave a trace outside any mPacket (a damaged start leaves data, error or terminate characters on the line)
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
row by row: idle, open, pending and discarding, with the frame number x, the
frag count f, the appended length and the latched maximum. A fragment end that
no state expects is an error in the model, and the few events the table does
not list are handled as described under "Decisions the specification left
open". An SMD-S or SMD-C mPacket is handled in one step
(header, then data, then verdict), because the wait counter does not advance
inside a non-express mPacket and ``PRE_EN`` is left out.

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

The constants in the model file give the specification as written, at the
smallest size where two frames meet. The make fragment runs copies with other
constants. Figures are from ``make model`` and ``make model-cex`` on an 8-thread
machine, where ``make model`` takes about 95 s in all. Each counterexample run
stops within a second at its first violation.

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 14 14 30

   * - run
     - frames
     - faults
     - trace rule
     - states
     - result
   * - ``spec``
     - 2
     - 1
     - no
     - 3,584
     - holds, under 1 s
   * - ``spec_frames5``
     - 5
     - 1
     - no
     - 1,752,176
     - holds, 18 s
   * - ``trace_faults4``
     - 3
     - 4
     - yes
     - 174,608
     - holds, 2 s
   * - ``trace_frames5``
     - 5
     - 2
     - yes
     - 4,005,194
     - holds, 57 s
   * - ``two_faults``
     - 2
     - 2
     - no
     - 391 at the stop
     - counterexample 1
   * - ``silent_loss``
     - 2
     - 2
     - yes, with silent loss
     - 391 at the stop
     - counterexample 2

Five frames with three faults and the trace rule also holds (6,978,566 states,
94 s), but it was left out of ``make model`` to keep each run under five
minutes on a two-core machine.

Counterexamples
===============

1. False close, then a lost continuation
----------------------------------------

With two faults the specification as written delivers a truncated frame good.

1. SMD-S0 carries fragment 0 of frame 0, a non-final fragment. The 16-bit burst
   turns its mCRC into the FCS, so the frame goes to pending.
2. The link partner sends SMD-C0 with frag count 0, and the channel loses it
   (its start character is damaged, so its words arrive outside any mPacket).
3. Either the next SMD-S arrives, or (with ``CONFIRM_WAIT`` not below
   ``RESUME_TIMEOUT``, as at reset) the resume timeout expires. The
   specification releases the frame good, with fragment 0 alone.

No receiver can tell this frame from a real one-fragment frame by the mPackets
it sees. The lost continuation does leave a trace on the line, though, which
the specification discards ("Outside an mPacket, data words, idle, terminate
and error characters are ignored").

Fix proposed for the interface specification, under "Preemptable frames",
as a new row of the assembly rules and a sentence under "Line input":

* pending, *line error*: the frame closes with assembly error; idle.
* A *line error* is an accepted word outside an mPacket that holds anything
  other than idle characters and a start in lane 0 (a data octet, an error,
  terminate or sequence character, or a start in lane 1, 2 or 3), and every
  word ignored after an alignment error. In open, discarding and idle a line
  error changes nothing.

With this rule the model holds for up to four faults (``trace_faults4``) and
for five frames with two faults (``trace_frames5``). The rule costs a good
frame only when the line itself was damaged while that frame was pending.

2. False close, then a silent loss
----------------------------------

If an mPacket can vanish without any trace, the same sequence as above delivers
the truncated frame good even with the trace rule. This is a limit of the
protocol, because no mPacket the receiver sees differs from a real short frame.
On XGMII a lost mPacket normally leaves error or data characters, so we treat a
silent loss as outside the link's fault model. The specification should state
this limit in its known issues.

Rules that only two faults need
-------------------------------

Two rules of the specification matter only when a second fault follows the
burst. We checked this by editing a copy of the model, which ``make model``
does not repeat.

* If a rejected mPacket left a pending frame unchanged, a burst on a non-final
  trailer followed by a continuation with a damaged frag count delivers the
  truncated frame good at the next SMD-S.
* If the confirm wait released a pending frame good instead of unconfirmed, a
  burst on a non-final trailer followed by a hold longer than the confirm wait
  delivers it good with one fault.
* If f started at 1 at SMD-S, the first continuation of every fault-free frame
  aborts it.

Decisions the specification left open
=====================================

Writing every (state, event) pair forced these choices. Each one follows the
plain reading of the specification, and each should be added to the assembly
rules table.

* In idle, an express, verify, respond or rejected mPacket changes nothing.
* The verdict of an SMD-C mPacket that was dropped (in idle, on a mismatch in
  open or discarding, or in pending) is ignored.
* In discarding, the rule "a final, bad or error-tagged end goes to idle"
  also covers the end of the fragment that was cut, which may be the SMD-S
  mPacket itself.
* An mPacket with the error tag and a final verdict closes the frame. The error
  tag wins over the verdict. (The model treats the error tag as a bad verdict.)
* The resume timeout can release a pending frame good only because the
  specification sets ``RESUME_TIMEOUT`` longer than the link partner's longest
  hold. At the reset values (``CONFIRM_WAIT`` 0xFFFFFF, ``RESUME_TIMEOUT``
  0x00FFFF) this is the path every pending frame without a following SMD-S
  takes.
* A pending frame followed by an SMD-C of another frame number is closed with
  assembly error, as the table says, even though the SMD-C shows that the
  pending frame was complete. Releasing it good would also be safe against one
  fault, and with the trace rule against two, but the stricter rule still
  covers a burst followed by a silently lost continuation and then the
  continuation after it.

What the model leaves out
=========================

* Octets, beats, the realigner and the two held beats. A fragment is one unit
  of data, and every fragment carries data, so frames without data and runts
  are not modelled.
* Header damage that turns one valid SMD or frag-count code into another. The
  codes are 4 bits apart, and the mCRC does not cover the header, so such a
  fault (for example SMD-E turned into SMD-S) is outside the model.
* CRC collisions. The run is either exactly right or broken, so patterns beyond
  CRC-32's guarantee belong to the error campaign, not to this model.
* ``PRE_EN``, ``RX_EN``, the counters, status bits other than good, and the
  exact wait counter values.
* Reset. The model starts once from idle.
* More than five frames, six fragments per frame, and (with five frames) more
  than two faults.

Directed tests from the model
=============================

Each counterexample and each rule above becomes a directed test of the
preemptable path. The first two expect the trace rule and fail until the
specification and mms_asm take it.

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
     - as M1 with reset values of the waits and no SMD-S afterwards, idles until past ``RESUME_TIMEOUT``
     - frame 0 closes with assembly error, never good
   * - M3
     - SMD-S0 with the burst, the continuation omitted entirely (idles only), then SMD-S1
     - released good, as the specification states for this limit (known issue)
   * - M4
     - SMD-S0 with the burst, then SMD-C0 with a damaged frag-count octet, then SMD-S1
     - frame 0 assembly error, frame 1 good
   * - M5
     - ``CONFIRM_WAIT`` below ``RESUME_TIMEOUT``, SMD-S0 with the burst, a hold longer than ``CONFIRM_WAIT`` with express frames, then SMD-C0
     - frame 0 unconfirmed, SMD-C0 counted in ``SMD_ERR``
   * - M6
     - a six-fragment frame with frag counts 0, 1, 2, 3, 0 and no fault
     - good, ``ASM_OK`` and ``FRAG_RX`` of 5
   * - M7
     - the final fragment with the burst on its FCS (it reads as non-final), then SMD-S1
     - frame 0 assembly error before any beat of frame 1; frame 1 good
   * - M8
     - a six-fragment frame whose four middle continuations (counts 0 to 3) are rejected, so the last one's count 0 matches again
     - FCS error, because the CRC run misses four fragments
