Verification plan
#################

The receive block is verified at the top level by one self-checking testbench
(``mms_tb``) that drives the line and the APB bus, takes both AXI4-Stream
outputs through client sinks, and hands every port to a passive checker
(``mms_tb_checker``). The checker holds the transaction-level reference model.
Every expected frame, status, timestamp, counter value and verify or respond
pulse comes from that model, which was written from the interface
specification alone, without reading the RTL. Where the model and the design
disagree, the interface specification decides which one is fixed.

Testbench
=========

Stimulus
--------

The link-partner model (``mms_tb_pkg``) builds mPackets octet by octet: express
frames, preempted frames cut at random legal points, verify and respond
exchanges, and raw mPackets for the malformed cases. Its FCS comes from zlib's
``crc32`` through DPI-C, and its mCRC is that value XOR 0xFFFF0000. The PHY
model (``mms_tb_phy``) puts the symbols on the 32-bit line, paces them with the
strobe at 10, 5, 2.5 or 1 Gb/s from a random phase, and fills the line with
random words out of reset. The two client sinks drive ``tready`` at random and
check the AXI4-Stream rules. The APB model (``mms_tb_apb``) makes single and
back-to-back transfers. It and the seeded xorshift generator
(``mms_tb_random_pkg``) sit in ``dv/common`` and serve the testbenches of all
three blocks. Each testbench mixes the seed with constants of its own
(``rng_seed`` in its package).

Reference model
---------------

``mms_model_pkg`` is the model. It sees the line exactly as the block does,
one accepted word at a time with the ``ptp_time`` of that cycle, and it sees
every completed APB write. From these it cuts mPackets, classifies them with
the rejects in their order of precedence, computes each verdict with zlib's
``crc32`` (the preemptable CRC run carried across fragments), and runs the
express checks, the assembly state (idle, open, pending, discarding) with the
wait counter, the timestamps, the verify and respond rules, the fault status,
the sticky status bits and all 29 counters. Its output is a queue of expected
frames per stream and a queue of owed pulses, each with its deadline.

The specification leaves a few outcomes open, and the model keeps every
allowed outcome alive rather than guess. It does this by holding more than one
copy of its state (a *hypothesis*) and dropping a copy as soon as the design
shows a result that the copy cannot explain. Copies whose state becomes equal
are merged. A new copy is made in these cases.

* A register write whose value changed completes between 3 cycles before a
  start word and 4P + 2 cycles after it. One copy gives the mPacket the old
  configuration and one the new. The wait registers are among those latched,
  and a late write can still reach them after a short mPacket has ended.
* A start word latches changed ``CONFIRM_WAIT`` or ``RESUME_TIMEOUT`` values
  while a wait expiry is inside its margin. One copy takes the expiry under
  the old values and one goes on with the new.
* An assembly event (the W1 word of a non-express mPacket, an mPacket that
  ends in its header, or a line error while a frame is pending) arrives while
  a wait expiry is inside its margin. One copy takes the expiry first and one
  does not. The margin runs from 2 accepted words before the register value
  to 18 after it, which covers the specification's 16 words late plus our own
  counting of where the count starts.
* ``PRE_EN`` is cleared while a wait expiry is inside its margin.

The checker reports how many of each it met and how many frames were matched
while more than one copy was alive.

Scoreboard
----------

Each stream's beats are collected into frames. Every beat must carry the
frame's timestamp, every beat but the last must have ``tkeep`` 0xF and zero
status, and the last beat's ``tkeep`` must be 0x1, 0x3, 0x7 or 0xF. A finished
frame is compared with the head of the expected queue for data, status and
timestamp. While one copy of the model is still building a frame that could
explain the delivered one (a truncated frame leaves before its frame has
closed), the comparison waits, so that no copy is ruled out too early. Besides
an exact match the specification allows two outcomes of backpressure, and the
scoreboard accepts exactly those:

* a frame truncated to a non-empty prefix of whole beats, with status
  truncated alone and the right timestamp, counted as a truncation.
* an expected frame that never appears, counted as a drop.

Both are accepted only if the buffer could have been full. Because a beat on
the port counts in the occupancy and the buffer is empty whenever ``tvalid`` is
low, the occupancy can be at most 1 plus the number of stalled cycles
(``tvalid`` high, ``tready`` low) since ``tvalid`` was last low. The
scoreboard therefore requires at least 29 such stalls in a row of busy cycles
around the frame. The inferred truncations and drops feed the model's
``*_TRUNC`` and ``*_DROP`` counters, so the counter reads check them against
the design.

An expected frame that has not appeared after the stream has been idle for 64
cycles, with no chance of a full buffer, is a missing frame. A frame that the
design delivers and no copy of the model expects is an error.

Registers and counters
----------------------

Every APB read is compared with the model and every access is checked for
``pslverr``. Configuration registers are compared exactly. Fault status bits
are compared once the fault state has been stable for 64 cycles and is not
near the 128-word clear, and the verify and respond bits once no pulse is owed.

A counter read is compared only when the model knows the value exactly: no
mPacket in progress or ended in the last 64 cycles, no output beat and no
counter event in the last 64 cycles, no expected frame outstanding, and no
wait inside its expiry margin. Other counter reads are counted as not
compared. A counter clear normally leaves a known value. Events in the 40
cycles before it may be counted on either side, since the block may count up
to 32 cycles late, and the model keeps that slack for each counter until a
read settles it. A clear while frames are still unmatched makes the buffer
counters unknown until the next clear or reset.

Verify and respond
------------------

Each good verify or respond mPacket owes one pulse on its output between the
cycle after the word that holds its terminate and 2P + 6 cycles after it,
where P is the strobe period measured on the line. A pulse that no copy owes,
and an owed pulse that misses its deadline, are errors. The model sets the
sticky status bit when it matches the pulse.

Reset
-----

While ``rst_n`` is low and up to edge r + 1, both ``tvalid`` outputs, ``pready``,
``pslverr`` and both pulses must be low. On ``rst_n`` falling the checker
drops the model state, every expected and partly delivered frame and every
owed pulse, and starts again from the reset values. The first word and APB
access taken are those sampled at edge r + 2.

The checker ends with a summary (``final_report``) of what it compared, the
ambiguities it met, and any frame or pulse still outstanding. A frame seen but
never matched counts as an error there. ``errors()`` returns the number of
mismatches, and every test fails when it is not zero.

Cover points
============

The covergroups sit in the checker. Most are sampled from the model's logs, so
they count what the line carried and what the block was expected to do.
Truncations and whole-frame drops are not events of the model. The checker
infers them when it matches a frame, and samples ``cg_buffer``, the
``*_TRUNC`` and ``*_DROP`` bins of ``cg_counter`` and the truncated status bit
of ``cg_status`` at that point. The covergroups use plain coverpoints and plain
crosses only, so the simulator and Verilator collect the same bins. Where a
pair of values cannot occur, the cross is replaced by one coverpoint per value
of the first item, guarded with ``iff``, and the pair becomes an ignored bin
there, because Verilator does not take ``binsof``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - covergroup
     - bins
   * - ``cg_mpacket``
     - class (express, SMD-S, SMD-C, verify, respond, reject), reject reason
       (short, bad preamble, disabled, unknown SMD, unknown frag count),
       end lane 0 to 3 and lane-0 start, verdict, error tag, and the crosses of
       class with end lane, verdict and error tag
   * - ``cg_assembly``
     - assembly state, event, and for each state the events that met it
       (SMD-S, matching and other SMD-C, final, non-final, bad or error tag,
       reject, verify or respond, wait expiry, ``PRE_EN`` cleared, line error)
   * - ``cg_status``
     - each status bit, and each status bit on each stream
   * - ``cg_counter``
     - an event on each of the 29 counters
   * - ``cg_rate``
     - strobe period 1, 2, 4 and 10 crossed with the mPacket class
   * - ``cg_buffer``
     - truncation and whole-frame drop on each stream
   * - ``cg_reset``
     - reset in each assembly state, inside and outside an mPacket

A verdict is logged in the state it meets. The verdict of a cut fragment
therefore counts in discarding, and that of a dropped SMD-C in idle, where the
interface specification says it is ignored. The bins below are left out of the
target, each with its reason beside it in the checker, and the coverage report
lists them with how often they were sampled.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - bin
     - reason
   * - idle, matching SMD-C
     - idle holds no frame number or frag count to match
   * - idle, wait expiry
     - no wait runs in idle
   * - idle, ``PRE_EN`` cleared
     - there is no frame to close
   * - pending, any verdict
     - the SMD-S or SMD-C header leaves pending before its own verdict
   * - reject, any verdict
     - a rejected mPacket has no CRC run and gets no verdict (the model records
       it as bad, so rejects are also kept out of the verdict bins)
   * - express, assembly error or unconfirmed
     - these status bits belong to the preemptable stream only. The scoreboard
       still fails a design that sets them on an express frame

Tests
=====

Each test is ``mms_tb`` run with ``+test=NAME`` on a fixed seed, with the
design started from a random register state, and each ends with the line
``top-TARGET: N passed, M failed``. The tests check their own expectations as
well as the checker's, and a test fails when either finds a mismatch. Every
target below is one of the targets that ``make test`` runs, and each can be
run alone (for example ``make test-top-preemption``).

.. list-table::
   :header-rows: 1
   :widths: 16 58 26

   * - test
     - what it checks
     - make targets
   * - ``smoke``
     - express and single-fragment preemptable frames end to end
     - ``test-top-smoke``
   * - ``latency``
     - first express beat 4P + 2 cycles after its start word, with
       preemptable traffic, holds and verify exchanges mixed in, and zero
       variation
     - ``test-top-latency-10g``, ``-5g``, ``-2g5``, ``-1g``
   * - ``throughput``
     - back-to-back minimum frames (64 to 67 octets, every terminate lane),
       minimum fragments and both classes interleaved at the minimum gap, one
       beat per accepted word with ``tready`` high
     - ``test-top-throughput-10g``, ``-5g``, ``-2g5``, ``-1g``
   * - ``line_errors``
     - start outside lane 0, control characters inside an mPacket, a start in
       lane 0 inside an mPacket, a terminate in every lane, and each control
       character in lane 0 after a full word on both classes
     - ``test-top-line-errors``
   * - ``frame_errors``
     - 0 to 8 octets after the header for every class, unknown SMD and frag
       count, bad preamble, FCS error, an mCRC trailer on express, runt,
       oversize, and ``MAX_LEN`` raised and lowered between fragments and
       changed mid-frame
     - ``test-top-frame-errors``
   * - ``buffer_full``
     - a full buffer at a frame start and mid-frame on each class, with the
       timestamp of the truncated beat
     - ``test-top-buffer-full``
   * - ``preemption``
     - mCRC across two words, counts wrapping past 3, SMD-C in idle and after
       a lost fragment, SMD-S while open, a link fault mid-fragment, false
       finals on the SMD-S and a later fragment, pending followed by a reject,
       a verify exchange, a mismatched SMD-C and express frames, residual
       bytes of 5, 6 and 7, and ``PRE_EN`` cleared between fragments
     - ``test-top-preemption``
   * - ``waits``
     - confirm wait and resume timeout with the 16-word margin on each side, a
       long first fragment followed by a long legal hold, the count restarted
       by a verify exchange and not by express traffic, false finals with the
       continuation before and after the confirm wait, and a lone frame
       released good when the confirm wait is not below the resume timeout
     - ``test-top-waits``
   * - ``verify``
     - good and bad verify and respond, an error-tagged verify, exchanges
       between fragments, and detection disabled
     - ``test-top-verify``
   * - ``registers``
     - reset values against the register header, back-to-back accesses,
       reserved bits, ignored ``paddr[1:0]``, ``pslverr`` cases, fault status
       and W1C, and counters driven by traffic and then cleared
     - ``test-top-registers``
   * - ``reset``
     - reset in mid-traffic on each class, then a start word and an APB access
       at edge r + 2
     - ``test-top-reset``
   * - ``enables``
     - ``RX_EN`` cleared outside and inside an mPacket, and ``PRE_EN`` cleared
       while open, pending and discarding and inside final and non-final
       fragments, with the write swept across the terminate word
     - ``test-top-enables``
   * - ``counter_events``
     - a counter clear swept from 4 cycles before an express frame's terminate
       word to 40 after it, and a reject followed by an SMD-C in idle at the
       minimum gap in every terminate lane (two ``SMD_ERR`` events close
       together)
     - ``test-top-counter-events``
   * - ``long_mpackets``
     - verify and respond mPackets of more than 65,535 data octets with their
       own mCRC counted as bad, and express and SMD-S mPackets of that size cut
       at ``MAX_LEN``
     - ``test-top-long-mpackets``
   * - ``oversize_fragment_end``
     - oversize cuts made by the partial beat at the end of a fragment (1 to 3
       octets, small middle fragments, the SMD-S mPacket itself, a final
       verdict), with the rest of the frame dropped, lost until the resume
       timeout or followed by the next SMD-S, and a residue that stays within
       the maximum and is carried on. Each case checks the cut frame's beats,
       last ``tkeep``, status and octets, the counters and the next frame
     - ``test-top-oversize-fragment-end-10g``, ``-2g5``
   * - ``expiry_line_errors``
     - the resume timeout of an open frame and the end of discarding reached
       inside a run of at least 370 line-error words (the rest of an express
       mPacket ended by an error character, data words, words ignored after an
       alignment error, error characters), with the continuation right after
       the run and a good frame after it
     - ``test-top-expiry-line-errors-10g``, ``-5g``
   * - ``random``
     - random traffic of every class with bursts, lost fragments, faults and
       random ``tready``, at three rates
     - ``test-top-random-10g``, ``-2g5``, ``-1g``
   * - ``random`` with stress
     - the same with short waits and register writes between bursts, and
       (``-window``) writes while traffic runs
     - ``test-top-random-stress-10g``, ``-2g5``, ``-1g``, ``-window``,
       ``-expiry``
   * - ``campaign``
     - 20,000 fragments with injected bursts, every burst of 32 bits or less
       detected, longer undetected patterns listed and never on a good status
     - ``test-top-campaign``

Readings of the specification
=============================

The model takes these readings where the interface specification leaves room.

* An express mPacket with no data octet is never oversize, only runt (with
  FCS and PHY error as its verdict and tag say).
* The partial beat left at the end of any fragment, final or not, is checked
  against ``MAX_LEN`` before the fragment's verdict acts. A cut there takes the
  frame to discarding and the verdict then follows the discarding rows, so a
  frame that closes later in another way never has a last beat past the
  maximum, and a bad or error-tagged fragment gives oversize status alone.
* A frame closed by the resume timeout counts in both ``PRE_TIMEOUT`` and
  ``ASM_ERR``, since the counters count frames by their status.
* The wait counter restarts at the word that ends a non-express mPacket, and it
  also counts the start and SMD words of the mPacket. The expiry margin covers
  the difference to any other reading.
* A wait register value that a start latches below the current count is
  taken as reached at that start, so its expiry falls within the margin after
  the start word.
* A line error and an alignment error are judged by the ``RX_EN`` value in the
  register when the word is taken.
* Runt on a released frame is checked on the data octets appended, and a
  frame that is released with no data octet is counted but not delivered.

Limits of the checker
=====================

* The full-buffer test for truncations and drops is a bound, not a model of
  the buffer. A design that truncated a frame early during a long stall would
  pass the frame comparison, though not the counter reads.
* Counters are not compared while traffic is in flight. Tests must read them
  after the line has been quiet for 64 cycles.
* The ``STATUS`` fault bits are not compared within 8 words of the 128-word
  clear, and ``LINK_FAULT`` assumes a fault set set again near that point is
  counted once.
* A ``PRE_EN`` write within 4 cycles of an SMD-S that releases a pending frame
  is not forked. Tests must keep that distance.

Unit testbenches
================

Two units have testbenches of their own, because their corner cases are hard
to reach from the line. ``test-crc`` drives mms_crc's inputs directly at strobe
periods 1 and 4 and compares every released word, keep, end event, verdict and
length with zlib's ``crc32``, for every data length from 0 to 70 and longer
random ones, every terminate lane, FCS, mCRC and damaged trailers, preempted
runs with other classes between fragments, short mPackets and back-to-back
mPackets. ``test-asm`` drives mms_asm with a fragmenter that splits random
frames at legal points, directed cases for every row of the rule table and
every review case, and a scoreboard whose model was written from the assembly
rules of the specification without reading the unit's RTL. It compares every
frame, status and timestamp and the totals of the unit's counter events, and a
seed fails when one of the rules it tracks is never exercised. Each directed
case also carries a hand-written list of the closes it expects.

Bound checkers
==============

Every unit has a checker module bound to it (``dv/checkers``), with concurrent
assertions on the words it sends, its handshakes, the output buffers'
occupancy and the AXI4-Stream rules, and the reassembly invariants. They are
compiled into every top-level and unit run in both simulators, so a failed
assertion fails the test.

Formal proofs
=============

``make formal`` runs ten SymbiYosys jobs on mms_asm, eleven on the transmit
block and seventeen on the replication and elimination block, each property also written as a concurrent assertion in the bound
checker. Every mms_asm property is proved without a bound. The k-induction jobs
share 39 strengthening lemmas, which are proved with them, and the packer's
lemmas are also assertions of the packer's
bound checker. The harness and its input assumptions are described beside it
(``dv/formal/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 14 56 16 14

   * - job
     - property
     - engine
     - depth
   * - hold
     - no overflow, at most two held beats, filled in order
     - abc pdr
     - unbounded
   * - close
     - a frame closes before the next frame's first beat, with one tlast
     - abc pdr
     - unbounded
   * - order
     - every octet leaves in its position with its value, only after it entered
     - k-induction
     - unbounded (induction depth 3)
   * - once
     - a good frame has exactly the octets its fragments brought
     - k-induction
     - unbounded (induction depth 3)
   * - good
     - good status only after a final verdict with no forbidding event, within the length limits
     - k-induction
     - unbounded (induction depth 3)
   * - drain
     - a frame closed on the input side has its last beat at the port within 3 cycles of the harness stage
     - k-induction
     - unbounded (induction depth 3)
   * - pending
     - a pending frame closes within the smaller wait plus the 16-word margin
     - k-induction
     - unbounded (induction depth 3)
   * - expiry
     - open and discarding end within the resume timeout plus the 16-word margin, line errors included
     - k-induction
     - unbounded (induction depth 3)
   * - wrap
     - covers: a good six-fragment frame whose count wraps past 3, a good frame with a paced word inside it, and a good frame released by the wait after a cycle without a word
     - smtbmc
     - reached at 28, 15 and 12 cycles
   * - expiry_reach
     - covers: a resume timeout in open and the end of discarding, each in a cycle with a line error
     - smtbmc
     - reached at 8 and 8 cycles

Every job leaves the word strobe free, so every rate is included.

The transmit jobs run on mms_merge, mms_txq and mms_gcl. Two of them are
proved without a bound and give the word-level order: what a buffer takes
reaches its head once and in order, and what merge pops from a head is the
next data command. The frame-level jobs run mms_merge with both buffers on
build copies scaled down (4-entry buffers, every 60-octet figure of the break
rule cut to 12 octets, 64 octets per addFragSize cut to 16, commit margin
120 ns). They are proved without a bound by k-induction at depth 3, with
strengthening lemmas that tie the buffer entries, the merge counters and the
harness's counts together. The fragment, order and once jobs take a step on
any cycle, so every rate is included, and the delay job runs at 10 Gb/s. The
lemmas, the scaling and the input assumptions are given beside the harnesses
(``dv/formal/README.rst``). Each property is also a concurrent assertion of
the bound checker of its unit.

.. list-table::
   :header-rows: 1
   :widths: 16 54 16 14

   * - job
     - property
     - engine
     - depth
   * - merge_words
     - a popped head word is the next data command, and no other data command carries data
     - abc pdr
     - unbounded
   * - txq_order
     - the buffer head is always the oldest beat taken and not yet popped
     - abc pdr
     - unbounded
   * - merge_fragment
     - a break leaves at least 12 + 16 x addFragSize octets before it and 12 after it (scaled from 60 + 64 x addFragSize and 60)
     - k-induction
     - unbounded (induction depth 3)
   * - merge_order
     - every octet of a tagged preemptable frame leaves at its position with its value, after it entered
     - k-induction
     - unbounded (induction depth 3)
   * - merge_once
     - a frame that ends normally has sent exactly its length
     - k-induction
     - unbounded (induction depth 3)
   * - merge_delay
     - an offered express frame's W0 is decided within 11 + 4 x addFragSize steps (scaled from 35 + 16 x addFragSize)
     - k-induction
     - unbounded (induction depth 3)
   * - gcl_events
     - gate_states and hold change only 3 cycles after ptp_time reached an event time of the operating list
     - smtbmc
     - 30 cycles
   * - gcl_reach
     - covers: hold rising at a switch, and a change at the second list cycle start
     - smtbmc
     - reached at 20 and 29 cycles

Coverage
========

``make coverage`` measures line and branch coverage of the RTL in Verilator,
together with the cover points of the testbenches. Each testbench is built with
``--coverage-line`` and ``--coverage-user``, every test target of the three
blocks runs with the seed and plusargs of its make target (one frer target is
left out, see below), and the runs are merged.
Verilator's random register reset, seeded with the test's seed, stands in for
the simulator's random start state.

The figures are kept per block, and each block must reach the target alone. A
point in a unit that several blocks use (the reset synchronizer, the RAM
wrappers and the CRC include) counts for the block whose instance holds it. In the
loopback testbench Verilator merges the instance names of the two blocks'
shared units, so those six points can't be placed. The report lists them and
leaves them out, and the same units count in each block's own testbench.

The target fails when a run fails, when the lines or branches of any block
fall below 90%, or when a reachable cover-point bin is not hit. A run that is a
listed known issue is reported and does not fail the target. Only passing runs
are merged. An ignored or illegal bin
without a reason on its line, and an illegal bin that is hit, fail the target
too. The exclusions, each with its reason, are in
``dv/coverage/exclusions.txt``. One is the matrix-building function of the CRC
include, which runs only at elaboration, and which the receive and transmit
blocks both include. Another is in the frer register file, and a checker cover
property that a range there covers is left out of the cover-point target and
listed with its reason (see below).

Receive block
-------------

The receive figures come from every top-level test of ``mms_tb``, both unit
testbenches and the two receivers of the loopback testbench.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - measure
     - target
     - measured (``make coverage``)
   * - RTL lines
     - 90%
     - 296 of 296 (100%)
   * - RTL branches
     - 90%
     - 266 of 266 (100%)
   * - cover-point bins
     - every reachable bin
     - 258 of 258, with 6 bins ignored

The two branches of mms_crc that saturate the length of an mPacket longer than
65,535 data octets are reached only by ``test-top-long-mpackets``. It sends a
verify mPacket of 65,596 data octets and a respond of 131,132, each with the
mCRC of its own data, which must count in ``VERIFY_BAD`` and ``RESPOND_BAD``
without a pulse because their data length is not 60, then an express mPacket of
65,592 octets and an SMD-S of 70,000 with a ``MAX_LEN`` of 16,383, which must
leave cut at that maximum with oversize status, and normal traffic after them.

Transmit block
--------------

The transmit figures come from every test of ``mms_txtb`` in
``dv/tx/rules.mk`` and ``dv/tx/gate.mk`` and from the two transmitters of the
loopback testbench. The covergroups are in ``dv/tx/mms_txtb_cover.sv``, which
binds itself into ``mms_txtb`` and is compiled only into the coverage build.
They count what the ports showed, as the testbench already decodes and predicts
it, and read no signal inside the block. The line monitor gives the mPackets,
words and terminates it took off ``xgmii_txd``, the client sources give the
length-error beats they handed over, the model gives what it held ready at each
boundary, each break and frame end it matched and its verify status, and the
gate model gives every event and commit. Hold is taken as the model derives it
from ``gate_states`` and the entry ops that the test gave the testbench. The
model queues its samples only while the coverage build reads them. The loopback
testbench has no such monitor or model, so it adds lines and branches but no
transmit bins. Like the receive covergroups they use plain crosses only.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - covergroup
     - bins
     - sampled from
   * - ``cg_tx_mpacket``
     - the mPacket started: express, preemptable frame sent whole (SMD-E),
       SMD-S, SMD-C, verify and respond
     - the monitor's header, and for SMD-E the client whose frame the model
       matched
   * - ``cg_tx_break``
     - a break at exactly the minimum fragment (60 + 64 x addFragSize
       octets) or later, at the last word that leaves 60 octets for the tail
       or earlier, and each addFragSize crossed with the two sizes
     - the model, at each fragment it matched with an mCRC end
   * - ``cg_tx_priority``
     - requests that meet at a boundary where an mPacket starts: express with
       respond, with verify, with a continuation and with a new preemptable
       frame, and respond with verify
     - the model, from what it held offered or requested in that decision step
   * - ``cg_tx_hold``
     - hold asserted and released, crossed with the word chosen in the first
       decision step at or after the edge: idle or W0, header (W1), data,
       verify or respond body, a word with trailer octets, and a word with only
       the terminate or the error end
     - hold from the model, the word from the monitor's step of each word
   * - ``cg_tx_verify``
     - each of the 12 status changes the verify process can make, disabled to
       verifying included
     - the model's verify status
   * - ``cg_tx_client``
     - underrun, a length error whose last beat comes before L octets
       (early), one that reaches L before its last beat or passes it there
       (late), a ``tkeep`` or zero-length error (form), and a client abort,
       each on both classes
     - underruns and aborts from the frame end that the model matched on the
       line, length errors from the client source as it hands the beat over
   * - ``cg_tx_abort``
     - a client abort on a frame of 1 to 56 octets (padding words follow its
       last beat), of 57 to 59 (its last beat's word is data word 15) and of 60
       or more, on both classes
     - the abort end that the model matched
   * - ``cg_tx_gate``
     - the operation of each gate event (SetGateStates, Set-And-Hold-MAC,
       Set-And-Release-MAC) crossed with its source (entry end, cycle start,
       list switch), a restart after a time jump, an entry cut by the cycle
       end, and a switch to a first list and over a running one
     - the gate model, as each event reached ``gate_states``
   * - ``cg_tx_base``
     - a commit with its base time ahead of now + 2,000 ns, and one with a
       past base time that is moved forward
     - the gate model, at each accepted commit
   * - ``cg_tx_terminate``
     - a terminate in each lane
     - the monitor
   * - ``cg_tx_deficit``
     - each deficit idle count value (0 to 3) at an mPacket start
     - the monitor's own deficit idle count

The cover properties of the transmit checkers (mms_txq, mms_txregs and
mms_verify) count as well. They are the one part of the figure taken inside the
block, on the units' own interfaces, and they stay because they show that those
checkers' assertions were exercised. No transmit bin is ignored, since every one
can be reached.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - measure
     - target
     - measured (``make coverage``)
   * - RTL lines
     - 90%
     - 573 of 573 (100%)
   * - RTL branches
     - 90%
     - 372 of 372 (100%)
   * - cover-point bins
     - every reachable bin
     - 134 of 134 (120 covergroup bins and the 14 checker cover properties), none ignored

Every line and branch is reached. Two branches of mms_merge are reached only by tests
written for them. ``test-tx-abandon-continuation-header`` (10 Gb/s) and
``test-tx-abandon-continuation-header-2g5`` break a 124-octet preemptable frame
for a 64-octet express frame and take ``link_up`` low in the decision step of
the continuation's W1, which then becomes the error end, and once in the step
of its W0, where no continuation may start. They check the error end 26 steps
after the express W0, the frame broken once and abandoned, ``PRE_ABANDONED``
and ``PRE_PREEMPTED``, no SMD-C header, and the next frame sent whole.
``test-tx-abort-padded`` sends aborted frames of 1, 20 and 56 to 61 octets on
both classes, as SMD-E and as SMD-S, stored whole and with beats that arrive
just in time, and checks every frame padded to 60 octets and ended with the
abort end, and both abort counters.

Some bins are reached only by short directed tests, which also check the line
and ``STATUS``. ``test-tx-release-sweep`` releases hold at each phase of an
express frame at 2.5 Gb/s, so the release falls in its header, trailer and
terminate steps, and ``test-tx-hold-sweep`` raises hold at each phase in the
same way. ``test-tx-release-in-verify`` holds for one 64 ns entry inside a
verify body at 5 Gb/s. In ``test-tx-respond-before-verify`` a respond and the
block's own verify both wait under hold, and the respond goes first after the
release. ``test-tx-verify-succeeded-link``, ``test-tx-verify-failed-link`` and
``test-tx-verify-failed-off`` move the status from succeeded and failed back to
initial by ``link_up``, and from failed to disabled by ``PRE_EN``.
``test-tx-verify-disabled-link`` sets ``PRE_EN``, and later clears
``VERIFY_DIS``, while ``link_up`` is low, so the status goes from disabled to
initial before it verifies.

With ``make -j8 coverage`` on the 8-core CI machine the target took about
400 s with every build out of date, of which 131 s were test runs and the rest
the five builds.

Replication and elimination block
---------------------------------

The replication and elimination figures come from the top-level testbench
``mms_frtb``. Every target of ``dv/frer/rules.mk``, ``directed.mk``,
``registers.mk``, ``edges.mk``, ``counters.mk``, ``review.mk`` and
``coverage.mk`` runs once but one. ``test-frer-gen-wrap`` passes, but its
65,556 host frames take about 350 CPU seconds, three times the next run, and
the runs merged without it reach exactly the same lines, branches and bins.
The loopback and system benches do not run, because the top-level bench alone
reaches every line and all but one branch, and their build would add several
minutes.

Every source and sink of the bench draws from a generator of its own, seeded
from the seed and its instance name, because processes that draw at the same
edge run in another order in Verilator than in the simulator. The runs
therefore draw the same stimulus in both, apart from
``test-frer-pipeline-wait`` and ``test-frer-release-wrap``, whose tests fork
two processes that draw at the same edge.

The bench builds in Verilator with loops kept rolled (``--unroll-count 4
--unroll-stmts 16``). The file that holds the test process is built at -O0,
like the receive bench's, because Verilator inlines every test into one C++
function, and the smaller files, which hold the monitors that run at every
edge, at -Os. The register-file model of the PDK's macro is not RTL and is not
measured. The runs of a minute or more start first.

The covergroups are in ``dv/frer/mms_frtb_cover.sv``, which binds itself into
mms_frtb and is compiled only into the coverage build. Nothing in them reads
the RTL. The model, the path models and the bench's monitors leave a note for
each event, and the cover module samples the notes after every edge. Where the
model follows more than one no-room outcome, only its first branch leaves notes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - covergroup
     - bins
   * - ``cg_frer_decision``
     - the decision of each receive frame event (unmatched, TakeAny pass, pass
       in order, pass ahead out of order, pass behind out of order, duplicate,
       rogue, untagged passed under TakeNoSequence, tagless, encoding error),
       crossed with the port
   * - ``cg_frer_delta``
     - delta of each tagged decision after TakeAny, in ten classes against the
       history length H (-32,768, at or below -H, -(H - 1), between -(H - 1)
       and 0, 0, 1, between 1 and H - 1, H - 1, H, above H), one coverpoint for
       each of H = 2, 3 to 31 and 32
   * - ``cg_frer_rx_drop``
     - each receive drop rule (``RCV_EN`` clear, oversize, bad, no room) on
       each port
   * - ``cg_frer_gen_drop``
     - each send drop rule (``GEN_EN`` clear, abort, and the length errors by
       the first that holds: L of 0, L above 2,000, ``tkeep`` of a middle beat,
       ``tkeep`` of the last beat, octet total not L, matched and L above 1,994)
   * - ``cg_frer_strip``
     - a stripped frame on ``m_rcv`` with and without a VLAN tag, crossed with
       its last-beat size of 1 to 4 octets
   * - ``cg_frer_whole``
     - a frame on ``m_rcv`` left whole, unmatched or untagged, and tagged with
       ``STRIP`` clear
   * - ``cg_frer_insert``
     - a matched frame on ``m_a`` and ``m_b`` with its R-TAG inserted, with and
       without a VLAN tag, crossed with its last-beat size
   * - ``cg_frer_ports``
     - the ports of each commit, by egress mask for matched frames and by
       ``DEFAULT_PORTS`` for unmatched ones, each of none, A, B and both
   * - ``cg_frer_reset``
     - a reset by the timer, a RESET command on a stream whose timer runs and
       on one that is TakeAny, and a CLEAR command
   * - ``cg_frer_install``
     - installs between frames and while a frame that hit the entry arrives,
       on ``s_a`` and ``s_b`` for the recovery table and on ``s_gen`` for the
       generation table
   * - ``cg_frer_discard``
     - discard mode entered with a frame cut, entered on a last beat and left,
       on each egress, and entered while the other egress is in discard mode
   * - ``cg_frer_path``
     - each outcome of each path model: delivered, lost, given bad status,
       reordered by 40 to 80 frames, reordered by up to 4, duplicated

The cover properties of the seven frer checkers count as well. Two delta bins
are ignored, each with its reason beside it. With H = 2 the window behind
RecovSeqNum holds delta -1 alone, which is its edge, and the window ahead holds
delta 1 alone, so no delta falls strictly inside either. The figures below come
from the frer part of ``make coverage`` (its build rule, and the runs and report
with the target's own arguments) run on its own in a separate folder.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - measure
     - target
     - measured (``make coverage``)
   * - RTL lines
     - 90%
     - 523 of 523 (100%)
   * - RTL branches
     - 90%
     - 505 of 506 (99.8%)
   * - cover-point bins
     - every reachable bin
     - 203 of 203 (166 covergroup bins and 37 checker cover properties), with
       2 bins ignored and ``c_close_order_full`` left out

The branch not reached is in mms_frer_rep, where the stall count stops at its
maximum. Reaching it takes an egress held with ``tready`` low for more than
1,048,575 cycles while ``STALL_CYCLES`` is 0, which no target does because it
would add minutes of simulation. The one frer exclusion is the default arm of
the read of the stream settings page, since every word of that page is mapped.

The cover property ``c_close_order_full`` of the recovery checker (the close-order
queue holding 64 events) is not hit. It needs all 64 receive descriptors of
both ports held by events that have not been applied, while a frame that has
been decided keeps its descriptor until its release a few cycles later.
``test-frer-cov-order-full`` fills the queue to 63, which ``c_close_order_nearly_full``
counts, but never to 64. Whether 64 can be reached at all has not been settled.
The property is left out of the target by an entry in
``dv/coverage/exclusions.txt`` that says so, and it is a known issue.

Five directed tests in ``dv/frer/coverage.mk`` reach the bins that the other
tests leave open, and each checks its own outcome as well as the model's.
``test-frer-cov-enables`` sends frames with ``RCV_EN`` and then ``GEN_EN``
clear and checks that only ``FRAMES`` and ``GEN_FRAMES`` count them and no
number is taken. ``test-frer-cov-delta-sweep`` sends, after a RESET command and
a first frame, one frame of every delta class for H = 2, 5 and 32, and checks
the state word after each. ``test-frer-cov-discard-both`` stalls both egresses
into discard mode and checks ``STATUS`` and that ``s_gen`` keeps taking frames.
``test-frer-cov-skip-walk`` lets ``m_a`` run again in the middle of a burst of
one-beat host frames, so frames committed before the exit are still skipped
after it. ``test-frer-cov-order-full`` floods both ports with untagged 14-octet
frames of one stream, with counter reads of that stream in between, and checks
that ``TAGLESS`` and ``NO_ROOM`` account for every frame.

Mutation testing
================

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL and runs the row's test against it. The rows are deliberate test bugs,
drawn across the units with ``shuf`` from a fixed random source and committed
before any run. The first draw had 30 rows. A later rename in mms_rxin,
mms_asm and mms_asm_pack removed the lines of nine of them, which left the
table, a second draw added ten rows from the renamed RTL, and a third drew six
more unit by unit so that every unit has at least three. Of the 37 rows, 35
are killed (row 54 by a case added for it to ``test-mutants-edges``) and two
are waived with their reasons (``dv/mutants/waivers.tsv``). Row 29 changes
``prdata`` outside a read transfer, which neither APB3 nor the specification
defines. Row 44 loads mms_crc's local-run flag for a short mPacket, which has no
data word for the flag to steer. eqy proves every partition of that mutant but
the local CRC state, which needs that invariant. A row whose line has moved is
applied where its text now stands, if that text occurs exactly once.
``dv/mutants/README.rst`` has the rows and results per unit.

The transmit rows are in ``dv/mutants/mutants_tx.tsv``: 30 rows drawn unit by
unit from the transmit RTL, four or five per unit and 15 in control logic, and
committed before any run. 24 were killed by their named tests at the first
run. Rows 2 and 4 (the input buffer's pointers after a flush) are killed by
``test-tx-abandon-flush``, written for them. Rows 10, 11, 17 and 26 are killed
by their named tests after cases were added to those tests: a base time at
exactly now plus the margin and one with its own nanoseconds in
``test-tx-gate-epoch``, frames of 61 to 63 octets in the line-rate tests, and
aborts at 62 and 63 octets in ``test-tx-abort``. No transmit row is waived,
and ``make mutants`` runs all 30.

Transmit testbench
==================

The transmit block has its own top-level testbench (``mms_txtb`` in
``dv/tx``), written from the specification without reading the transmit RTL.
Two client sources send frames of 1 to 1,518 octets with random ``tvalid`` gaps
between and inside frames, a link-partner model answers each verify on the line
with a ``vr_respond_rcvd`` pulse after a random delay (or never) and sends
verify pulses of its own, and a PTP time model advances ``ptp_time`` by 3 or
4 ns a cycle and can jump. The DUT starts from a random state, and every
transmit bound checker is compiled in.

An independent line monitor decodes every mPacket, checks the preamble, SMD,
frame and frag counts, the FCS or mCRC with zlib's ``crc32``, fragment sizes,
breaks on word boundaries, the gap and deficit idle count and the start in
lane 0, and reassembles preemptable frames. The transaction-level model
predicts from what the clients offered the express frames, the reassembled
preemptable frames with their ends, the verify and respond mPackets and the
counters. It checks the block's choice at every mPacket start in both
directions (every start was allowed, and nothing allowed was left waiting),
and the counters are read over APB at the end of each test. A separate gate
model (``dv/tx/model/mms_txgate_model.svh``) predicts every gate event of the
programmed lists cycle by cycle, including commits with past base times, cut
entries and switches, and the effect of every time step of ``ptp_time``.

The tests are make targets ``test-tx-*`` in ``dv/tx/rules.mk`` and
``dv/tx/gate.mk``: random traffic at the four rates, with resets and with hold;
line rate; the express start latency; the express delay bound for addFragSize
0 to 3, random and the directed worst case; hold and release; every client
error (underrun, length errors both ways, abort); preemption and verification
changes, link loss and transmit enable; the gate list (events, commits, copy-back,
limits, disable, time jumps, hold at a switch); registers and reset. ``test-tx-mt1`` to
``test-tx-mt7`` are the protocol models' counterexamples. The link-loss tests
include an abandon in the W1 step of a continuation, and the abort tests frames
of 57 to 59 octets (see Coverage).

``test-tx-link-<case>-<rate>`` (``dv/tx/link.mk``) take ``link_up`` low at each
point of a frame and of a preempted frame's fragments, at 10, 5, 2.5 and 1 Gb/s:
at its start, in the preamble and SMD, in data, in the mCRC, between fragments
while the continuation waits, in the continuation's header and data, in the
FCS, in express data, in a hold window and in the IPG. ``link-verify`` breaks a
verify and a respond mPacket, and ``link-flap`` flaps the link at random under
random traffic. Each is checked against the model cycle by cycle, the counters
are read before and after and their change checked, and verification must
restart once the link is back.

Time steps
----------

The gate model compares every sample of ``ptp_time`` with the one before. A
step back of up to 1,000 ns needs nothing special, since the next event simply
waits for its time. After a step forward of 13 to 1,000 ns the passed events
catch up, and because the specification asks only for one every 20 cycles, the
model leaves ``gate_states`` unchecked for 20 cycles per passed event, plus 7,
after such a step. The model takes the step with the seconds modulo 2^32 and
keeps its own time line unwrapped, so a list runs on across the seconds wrap. A
step of more than 1,000 ns in a cycle with ``GATE_EN`` set is a time jump. The
model counts it and lets an event or a switch take effect only when its cycle t
lies before the jump's cycle j and it would appear in cycle j + 2 or earlier. A
switch that would appear later is taken back, so its commit stays pending. An
operating list stops, shows ``ADMIN_GATE_STATES`` with hold low from cycle
j + 3, keeps ``ENTRY``, and restarts at the restart time. A pending commit gets
a new switch time by the commit rule, and when that comes at or before the
restart time the switch ends the wait and the restart is dropped.

Every jump target compares ``gate_states`` with the model in every cycle. It
compares each ``STATUS`` read (``HOLD``, ``ENTRY``, ``PENDING``, ``OPER_BANK``
and ``RESTART``) with the model wherever the model held those fields for the 8
cycles before the read, and it reads ``HOLD`` and ``TIME_JUMPS`` at the end
against the model's counts.
Hold is not a port, so we check it through these reads and, in
``test-tx-gate-jump-traffic``, on the line. For each restart the test also
counts the restart time out one cycle time at a time and compares it with the
model, finds the cycle in which the pins left ``ADMIN_GATE_STATES``, and
requires that cycle to be the model's t + 3 and no later than the first sample
at or past now_j + 2,000 ns + ``OPER_CYCLE_TIME``, plus 3 cycles. After the
restart ``RESTART`` must read 0, ``OPER_BASE_NS`` and ``OPER_BASE_SEC`` the
restart time, ``COPY_BUSY`` 0, and ``OPER_BANK``, ``OPER_CYCLE_TIME`` and
``OPER_LIST_LEN`` what they were before the jump.

The restart time is known at most 97 cycles after the jump, and a pending
commit's switch time 91 cycles after that. When small steps forward carry
``ptp_time`` past either before then, both take effect once both are known.
The model then leaves the cycles up to j + 99 unchecked (j + 190 with a commit
pending, plus 20 cycles for each event that follows in the catch-up), and
``test-tx-gate-jump-late`` requires the pins to leave ``ADMIN_GATE_STATES``
from 3 cycles after the sample that passes the restart time up to that cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 38 36

   * - target ``test-tx-``
     - stimulus
     - checked besides the above
   * - ``gate-jump-back``
     - The examples of the specification: 8 entries in 250,000 ns from {100 s, 0 ns}, a jump forward to {101 s, 299,997,500 ns}, then a step back by 1 s to {100 s, 300,000,500 ns}; then a list from {100 s, 0 ns} in 300,000 ns and a jump back to {99 s, 999,000,000 ns}.
     - Restart times {101 s, 300,000,000 ns}, {100 s, 300,250,000 ns} and {99 s, 999,100,000 ns} (N = -3). ``TIME_JUMPS`` is read at j + 16 after each jump, as in every restart check.
   * - ``gate-jump-back-short``
     - Steps back by 1,500, 17,000 and 39,999 ns in a cycle time of 40,000 ns.
     - Each restart.
   * - ``gate-jump-forward-far``
     - A step forward by 1 s over a list of 8 entries in 250,000 ns.
     - No event of the passed second on the pins or in the model, and the restart no more than 252,000 ns after the jump.
   * - ``gate-jump-forward-entry``
     - Steps forward of 1,001 to 12,000 ns that stay inside one entry of 20,000 ns.
     - Each restart.
   * - ``gate-jump-pending``
     - Jumps with a commit pending: a base still ahead (kept), a base 1 ms ahead with steps of 1,500 ns back and forward in the wait, a switch time passed by 1 s, a switch time at S and one 1 ns after it, a step back by 2 s past a near base followed by a jump to 6,000 ns before it, and jumps 0, 1, 2, 3, 5, 8 and 20 cycles after the commit.
     - The switch time by the commit rule from now_j (from the commit's own sample when the jump is in the commit's cycle) and the restart time, both counted out by hand. When the restart comes first, the old list is back at S + 3 cycles with ``RESTART`` 0 and ``PENDING`` 1 and ``OPER_BANK`` kept, and runs until the switch. When the switch comes first, ``gate_states`` holds from j + 3 up to it with ``RESTART`` 1. Then the bank toggle, ``COPY_BUSY`` and ``OPER_BASE``.
   * - ``gate-jump-copyback``
     - A step back by 4,000 ns 10 cycles into the copy-back.
     - ``COPY_BUSY`` falls within 64 cycles of the switch, the admin list reads back what was committed, and the restart makes no copy.
   * - ``gate-jump-twice``
     - A second jump 100 cycles after the first (back 3,000 ns then forward 2 s, and forward 5,000 ns then back 20,000 ns).
     - The restart follows the second jump's now_j.
   * - ``gate-jump-commit``
     - A commit while ``RESTART`` is 1, with its switch three cycle times after the restart time and 1 ns before it.
     - The commit goes pending with ``RESTART`` still 1. In the first case the list restarts at S and runs until the switch, in the second the pins keep ``ADMIN_GATE_STATES`` until the switch and the restart is dropped.
   * - ``gate-jump-disable``
     - ``GATE_EN`` cleared during the wait, a jump with the gate disabled, a jump with the gate enabled and no list, the same with a commit pending, and ``GATE_EN`` cleared at edges j - 1, j, j + 1 and j + 10.
     - ``RESTART`` falls and nothing restarts, the disabled jump is not counted, the jump without a list is only counted (with a pending commit, its switch time computed again) with ``RESTART`` 0, and a jump counts exactly when ``GATE_EN`` is 1 in cycle j.
   * - ``gate-jump-limit``
     - Steps of -1,000, 1,000, -999 and 999 ns (small) and of -1,001 and 1,001 ns (jumps).
     - ``TIME_JUMPS`` and ``RESTART`` stay unchanged for the small steps.
   * - ``gate-jump-event``
     - Jumps in cycles t - 1, t, t + 1 and t + 2 of a gate event, jumps in cycles t + 1 and t + 2 of two events in one sample (an entry cut to 2 ns), and a jump in cycle t + 1 of an event with a switch 1 ns after it.
     - The event shows on the pins in cycle t + 3 only when t lies before the jump, and the second of two events, due in cycle t + 4, only when that is before j + 3. The switch due in cycle j + 3 does not take effect: ``PENDING`` stays 1, ``OPER_BANK`` is unchanged, and the commit switches at its new time.
   * - ``gate-jump-random``, ``gate-jump-random-2``
     - Six random lists, each under 8 random steps: small back, small forward, and jumps of up to 30,000 ns or up to 3 s either way.
     - As above, cycle by cycle.
   * - ``gate-jump-random-commits``, ``gate-jump-random-commits-2``
     - As above, with a commit of a new base time (up to 1 ms behind or 60,000 ns ahead) before 40% of the steps. A commit left pending far ahead at the end of a list is dropped by clearing ``GATE_EN``.
     - As above, cycle by cycle.
   * - ``gate-jump-commit-computing``
     - 202 rounds of a list, a jump (half forward, half back past the base) and a commit of a new base d cycles after it, for every d from 0 to 100, so commits land in the first cycle after the jump, all through the restart computation (busy up to j + 91 forward and j + 94 back) and in the first idle cycles. New bases lie 1 ns before the restart time, at it, half a cycle after it, or in the past with a grid point at the margin or 1 ns after it.
     - Cycle by cycle against the model, restart and switch times against the rules of Time steps, the pins and ``STATUS`` through the restart and the switch, admin list reads while the commit waits, and one full list cycle after each switch.
   * - ``gate-jump-traffic``
     - Random lists under express and preemptable traffic, with two jumps of up to 1 s per list.
     - The bench model's checks of hold on the line and of every counter, ``TIME_JUMPS`` included.
   * - ``gate-jump-late``
     - A step back by 5,000 ns in a cycle time of 1,000 ns, then four small steps forward of 1,000 ns within 40 cycles (alone, and with a commit pending whose switch is 1 ns after S), and 100 steps of 1,000 ns in 100 cycles.
     - The pins keep ``ADMIN_GATE_STATES`` up to the restart, which comes no earlier than 3 cycles after the sample that passes S and no later than cycle j + 99 (j + 190 with the commit pending), and the switch has come by j + 260.
   * - ``gate-jump-reset``
     - A reset while the list waits for its restart, then a jump with the gate at its reset value.
     - ``RESTART``, ``TIME_JUMPS`` and ``OPER_LIST_LEN`` read 0 after the reset, nothing restarts, and the later jump is not counted. A second reset with ``ptp_time`` near {1,700,000,000 s} and ``GATE_EN`` set by the first access (edge r + 3) leaves ``TIME_JUMPS`` at 0.
   * - ``gate-jump-wrap``
     - A list running across the seconds wrap from {4,294,967,295 s, 999,999,999 ns} to {0 s, 0 ns}.
     - No jump counted and every event on time.
   * - ``gate-jumps``
     - Three steps back by 100 to 4,000 ns and three forward by 3,000 to 12,000 ns, small or jumps as they fall.
     - As above.

Hold at a switch
----------------

Hold starts low at every switch and at the restart after a time jump, and only
a Set-And-Hold-MAC entry 0 sets it again. The gate model applies this rule. It
also tells the bench model of each switch and restart in the cycle in which it
shows, because the bench model follows hold from ``gate_states`` and cannot
tell a switch from an ordinary event. Each target below runs at 10 Gb/s with a
preemptable frame that waits for hold and reads ``STATUS.HOLD`` before and
after the switch. The waiting mPacket's W0 must be taken exactly 4 cycles
(``RELEASE_ADVANCE``) after hold falls. A frame offered while hold is low must
be taken 6 cycles after the edge that met its start rule, as on a quiet line.

.. list-table::
   :header-rows: 1
   :widths: 26 38 36

   * - target ``test-tx-``
     - stimulus
     - checked besides the above
   * - ``gate-switch-hold-to-states``, ``gate-switch-hold-to-hold``, ``gate-switch-hold-to-release``
     - A one-entry list with Set-And-Hold-MAC, then a list whose entry 0 is SetGateStates, Set-And-Hold-MAC or Set-And-Release-MAC. After a Set-And-Hold-MAC entry 0, entry 1 releases 6,000 ns later, and otherwise every entry is SetGateStates.
     - Hold low from t + 3 unless entry 0 is Set-And-Hold-MAC, in which case the frame waits for entry 1.
   * - ``gate-switch-release-to-states``, ``gate-switch-release-to-hold``, ``gate-switch-release-to-release``
     - The same after a one-entry list with Set-And-Release-MAC. The frame is offered after the switch.
     - Hold stays low, or rises under a Set-And-Hold-MAC entry 0 and the frame waits for entry 1.
   * - ``gate-switch-mid-frame``
     - A 1,500-octet frame on the line when a Set-And-Hold-MAC entry starts, and a list of SetGateStates entries switching in 3,000 ns later.
     - The frame is broken once, no continuation starts before the switch, and the continuation is taken at t + 7.
   * - ``gate-jump-restart-hold``
     - A jump back by 5,000 ns during the Set-And-Hold-MAC entry 1 of a list whose entry 0 is SetGateStates.
     - Hold low after the jump and after the restart, ``RESTART`` 0 and ``ENTRY`` 0 after it, and a frame offered after the restart.

Loopback
--------

The two-port loopback (``dv/tx/loopback``, ``test-tx-loopback-*``) connects
two mms_tx and two mms_rx back to back. Every frame that a far client receives
is matched against the frames its transmitter's clients sent, in order per
class. A good frame must be the frame sent, octet for octet, and a truncated
one a strict prefix of it. At the end the counters of both blocks are read over
APB and compared with these tallies. A line watcher on each direction decodes
the kind of every mPacket. It counts continuations that directly follow their
own previous fragment, which only hold can cause, and it checks that no
preemptable mPacket starts and no preemptable octet is taken later than
``HOLD_ADVANCE`` steps into a hold. The bench knows hold from ``gate_states``,
because its lists clear bit 7 exactly in their hold entries.

At a link loss the transmit part allows this. A preemptable frame that started
with SMD-S and has not ended is abandoned and counted in ``PRE_ABANDONED``, so
it never reaches the far client good. It may arrive with PHY error (with FCS
error too when the four octets before the error end are not a valid trailer),
with assembly error, or not at all. Every other frame must arrive good.
Preemptable frames that start while preemption is not active go out with SMD-E
and arrive on the far express client. The tests check exactly this.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - runs
     - stimulus
     - checked
   * - ``10g``, ``2g5``, ``1g``
     - Random traffic of both classes on both ports.
     - Every frame good, in order and once. Every counter of both blocks exact, and verification succeeded both ways.
   * - ``gate-10g``, ``gate-2g5``
     - On each transmitter a list of two to four entries (Set-And-Release-MAC, Set-And-Hold-MAC, SetGateStates) committed with a base time ahead, and a second list committed under traffic with a base time in the past. ``gate-2g5`` runs with ``ADD_FRAG`` = 2.
     - As above, with the switch time, the ``OPER_*`` registers and ``HOLD_ADVANCE``. ``HOLD`` equals the rises of hold seen on ``gate_states``, the line keeps the hold bound, and at least one fragment is broken by hold.
   * - ``link-10g``, ``link-1g``
     - ``link_up`` of port A's transmitter low two or three times for 30 to 1,500 steps, most often inside a preemptable mPacket.
     - ``STATUS`` reads initial with ``LINK_UP`` and ``P_ACTIVE`` clear while the link is down, then verifying and succeeded again. At least one frame is abandoned. Abandoned frames are never good, and every other frame is good and in order. Bad closes, rejects and error ends at the far receiver number at most ``PRE_ABANDONED``, and ``VERIFY`` and ``RESPOND`` count one more per loss.
   * - ``link-both-10g``, ``-5g``, ``-2g5``, ``-1g``
     - ``link_up`` low on port A alone, on port B alone, and on both overlapping with either rising first, in mid-traffic.
     - As for ``link``, on both ports. ``RESPOND`` counts exactly the verify pulses each transmitter sees with its own link up, and ``VERIFY`` lies between one after reset plus one per loss and that plus one per verify left unanswered by a port whose link was down.
   * - ``ready-10g``, ``ready-5g``
     - Random ``tready`` at the four receive clients, in phases of 5 to 100% and stalls of 40 to 1,200 steps.
     - Truncated frames equal ``EXP_TRUNC`` and ``PRE_TRUNC``, and frames missing at a client are explained by ``EXP_DROP`` and ``PRE_DROP``. Every frame still closes good in the counters. At least one frame is truncated and one dropped.
   * - ``all-10g``, ``all-2g5``
     - All three at once.
     - All of the above.

Protocol model
==============

The fragment protocol was model-checked in Murphi before mms_asm was written
(``make model``, outside CI). Its counterexamples and the cases it settled are
directed tests in ``test-top-line-error-frames``, ``test-top-preemption`` and
``test-top-waits``. The transmit merge against the receive rules and the
verify and respond handshake over a lossy link were model-checked before
mms_merge was written. Their counterexamples are the directed tests
``test-tx-mt1`` to ``test-tx-mt7`` (``doc/protocol_model.rst``).

Replication and elimination testbench
=====================================

mms_frer has its own top-level testbench (``mms_frtb`` in ``dv/frer``),
written from the interface specification without reading the RTL. The test
is chosen with ``+test``, and each make target names a test, a seed and its
settings.

Parts
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - part
     - what it does
   * - talker
     - makes the next tagged frame of a receive stream, with its own sequence counter per stream, and hands one copy to each path. It can lose one copy or give it bad status
   * - path models
     - one per line port, with random delay, loss, duplication, reordering by up to 4 frames and by 40 to 80 frames, and bad status. At most one copy of a frame is harmed, so every sequence number stays recoverable
   * - sources
     - ``s_a`` and ``s_b`` in the receive block's express format, ``s_gen`` in the transmit block's client format, with random gaps between and inside frames and optional 10 Gb/s line pacing
   * - sinks
     - ``m_rcv``, ``m_a`` and ``m_b`` with random tready, long stalls, a hold for directed tests and optional line pacing
   * - APB master
     - one process serves every register access of the tests, with ``pslverr`` returned to the caller
   * - monitors
     - take every input frame as the pins carried it, with the enables sampled at its first beat and the lookup after its key beat, and every output frame with its first and last edge
   * - reference model
     - ``dv/frer/model/mms_frtb_model.sv`` predicts ``m_rcv``, ``m_a``, ``m_b`` and every counter, described below
   * - scoreboard
     - compares each output frame beat for beat (lanes within tkeep), with its length field, timestamp and abort bit, against the head of the model's queue for that output, and reads all port counters and the recovery counters and state of all 16 streams at the end of every test
   * - random initial state
     - every target starts mms_frer from a random state drawn from its seed
   * - watchdog
     - a cycle watchdog fails the test after 2,000,000 cycles unless ``+watchdog`` sets another limit

How the model predicts
----------------------

The model keeps the tables, the stream settings, the 16 records and their
timers, GenSeqNum and all counters. At each edge it takes what the monitors
saw in the order the specification gives. First beats sample the enables,
then the APB write of that edge takes effect, and then lookups, the ``s_gen``
commit and the receive closes see it, port A before port B. Every receive
frame is applied to its record atomically at its close, so the model predicts
the engine's close order without a cycle model of the pipeline. Passed frames
queue for ``m_rcv`` in that order, and committed host frames for each egress
in commit order. A pass reloads the timer, and ticks fall at fixed edges from
the last ``TICK_CYCLES`` write.

Where the specification leaves the outcome open, the model follows every
allowed outcome or flags it. A frame closing within 8 edges of the tick that
runs its stream's count out may see either state. A frame that may or may not
find room opens a second branch of the model, and later outputs and counters
rule out the branches that do not hold (at most 256 at once). A STRIP write
gives the frame on ``m_rcv`` (or the next to start) and the one after it both
forms, which the scoreboard accepts as long as the frame is stripped whole or
not at all, and every later frame the new value. An unmatched host frame takes
``DEFAULT_PORTS`` as written up to the edge after its last beat. Frames around
an install of their entry and a ``DEFAULT_PORTS`` write at the edge of an
unmatched commit are flagged as open, and a test fails on a flagged event
unless it checks that frame itself.
Discard mode on ``m_a`` and ``m_b`` is followed from the ports. An episode
begins after ``STALL_CYCLES`` cycles with a beat held, closes when the held
beat and any closing beat have been taken, and is left at edge x, the next
edge that samples tready high. Every frame behind the held one that commits
at edge x or earlier must be skipped, and every later one must be sent.

Counters are checked at the edge a read shows, the edge before the one that
completes it. GenSeqNum steps one edge after a commit and ``GEN_SENT`` counts
two edges after it. A port counter event is kept with the edges in which it
may count, from the close (or the last beat on ``m_a`` or ``m_b``, or the
commit of a skipped frame) to 16 cycles later, plus 4 for each frame event
that may wait ahead of it. A ``CNT_CLEAR`` drops the events that ended before
its edge and keeps those from its edge on, and an event whose window holds the
clear may read either way. A read of a counter must fall between the counts
that have surely happened and those that may have.

Tests
-----

The targets are ``test-frer-*`` in ``dv/frer/rules.mk``,
``dv/frer/directed.mk``, ``dv/frer/registers.mk``, ``dv/frer/edges.mk``,
``dv/frer/counters.mk``, ``dv/frer/review.mk`` and ``dv/frer/coverage.mk``. Every test also ends with
the full counter read and the check that no expected frame is left.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - target
     - what it does
     - what it checks
   * - ``test-frer-smoke``
     - tagged frames on both ports, one unmatched and one short frame, and host frames of matched streams to both egresses and one unmatched
     - every output frame and counter
   * - ``test-frer-random-1`` to ``-4``
     - phases of random traffic on both sides with the path impairments and random tready on every output. Between phases a short tick lets timers run out, then stream resets, clears, installs (sometimes of another stream's key) and new settings
     - every output frame, the counters after each phase, and counter reads under traffic against the model's value from 20 cycles before the access to its value at the end
   * - ``test-frer-random-stall-1`` to ``-4``
     - as random, with ``m_rcv`` stalls of up to 2,500 cycles so that buffers fill
     - the same, with no-room outcomes followed as branches
   * - ``test-frer-random-discard-1``, ``-2``
     - as random, with line ports that stop for longer than ``STALL_CYCLES``
     - the same, with discard mode followed from the ports
   * - ``test-frer-reset``
     - three resets in the middle of traffic, each followed by traffic on fresh tables
     - outputs quiet up to edge r + 1, inputs not ready up to r + 2, the first beats on ``s_a``, ``s_b`` and ``s_gen`` taken at r + 3, and an ID read with its setup phase in cycle r + 2 completing at r + 3
   * - ``test-frer-rcv-throughput``
     - 1,500 minimum tagged frames on both ports at 10 Gb/s line rate, B a little behind A
     - no idle ``m_rcv`` cycle while a frame waited longer than the latency bound after its close, ``s_a`` and ``s_b`` never not ready, all frames passed, no ``NO_ROOM``, and the ``m_rcv`` busy share as a figure
   * - ``test-frer-gen-throughput``
     - untagged host frames of every length modulo 8 beats at full speed, then matched frames against both egresses at line pace
     - ``s_gen_tready`` never low at full speed and no idle egress cycle while a frame waited longer than the latency bound after its last beat, then tready falls as the queue fills and ``GEN_FRAMES``, ``A_SENT`` and ``B_SENT`` all equal the frames sent
   * - ``test-frer-latency``
     - 600 random receive pairs and single copies and host frames with the outputs always ready
     - the maximum latency of ``m_rcv`` and of ``m_a`` and ``m_b`` against the specification's bounds, minimum and histograms as figures, and the same-edge case as a figure
   * - ``test-frer-recovery-reset``, ``-odd``
     - a pass at every prescaler phase with ``TICK_CYCLES`` 64 and 67, then copies closing at t1 - 8 and t2 + 8 (t1 and t2 are the (R + 1)-th ticks after k and k + 8)
     - the first copy discarded and the second passed at every phase, and the cycles until the state word reads TakeAny again as a figure
   * - ``test-frer-long-frames``
     - 100 frames of 2,000 octets at line rate on both ports with B 300 cycles behind, a single loss on each path every 40 frames
     - every frame passed and no ``NO_ROOM``
   * - ``test-frer-timestamp``
     - 200 pairs with the copies in either order, ``m_rcv`` ready half the time, STRIP cleared halfway
     - the timestamp of the passed copy on every beat
   * - ``test-frer-descriptors-a``, ``-b-drops``
     - unmatched 20-beat frames with ``m_rcv`` stopped, on A, and on B with an oversize frame that runs out of room first
     - the 32nd kept frame kept and the next dropped for no room, and a dropped frame taking no descriptor
   * - ``test-frer-descriptor-return``, ``-10``, ``-9``
     - 32 frames of 20 beats wait on one port, ``m_rcv`` takes all 20 beats of the first (or 10, or 9) and stops, and a new frame closes
     - with all taken the new frame is kept, with 9 taken it is dropped for no room, and with 10 either is allowed
   * - ``test-frer-discard-commit``, ``-0``
     - ``m_a`` stalls inside a frame into discard mode, a second frame commits, and ``m_a`` runs again 2 (or 0) cycles after the host is idle
     - the second frame skipped on ``m_a`` and sent on ``m_b``
   * - ``test-frer-bad-status``
     - bad status on each port
     - the other copy passes, a bad frame takes no sequence number, and bad status outranks everything but oversize
   * - ``test-frer-no-room-a``, ``-b``, ``-both``
     - ``m_rcv`` held low until the descriptors or the buffer fill, on each port and on both
     - the 33rd kept frame and the frame that would take beat 2,049 dropped exactly, and on both ports the duplicates of one port released at once
   * - ``test-frer-oversize``
     - frames over 2,000 octets on each port, with and without a stream
     - dropped and counted, and the oversize frame keeps none of its beats
   * - ``test-frer-enc-error``
     - tagged frames ending at every octet from the EtherType to the sequence number, with and without VLAN, on both ports
     - discarded and counted per port
   * - ``test-frer-untagged``
     - untagged frames of a stream with TakeNoSequence on and off, then swapped, STRIP off
     - pass or discard and ``TAGLESS``
   * - ``test-frer-strip-change``
     - STRIP cleared while passed frames wait for ``m_rcv``
     - the frame on the port and the next may take either value, every later one leaves whole
   * - ``test-frer-review-strip-wait``, ``-on``
     - STRIP cleared (``-on``: set) with ``m_rcv_tready`` low while a 16-octet unmatched frame X, two 4-octet frames and a 26-octet tagged frame wait, after X's first beat is taken. Neighbours: the write before X arrives, with X shown but not taken, in the middle and after the last beat of X, X of 40 and 400 octets, tagged frames of 30 to 2,000 octets or frames of 1 to 3 octets between X and the probes, and the frames after X arriving after the write
     - every frame against the model, and each frame's length on ``m_rcv`` from the STRIP row: the old value before the frame in progress, either value for it and the next, the new value for every later frame
   * - ``test-frer-review-strip-take``, ``-on``
     - the same write landing at each edge while ``m_rcv`` takes its first six beats (X of four beats, two one-beat frames, or a 30- and a 24-octet tagged frame), and after them
     - as above, with the frame whose beat is taken at the write's edge counted as the frame in progress
   * - ``test-frer-rogue-dup``
     - the specification's examples with H = 4 and across the wrap, rogue and duplicate frames at the window's edges and half the sequence space away, and copies on both ports at one edge
     - each decision and counter, and the state word after every step
   * - ``test-frer-seq-wrap``
     - sequence numbers through 65,535 on both paths with loss, duplicates and reordering
     - every output frame and counter
   * - ``test-frer-history``
     - history lengths 2 and 32 with in-order and reordered traffic, and writes of 0, 1, 33, 34 and 63
     - the decisions, and each refused write with ``pslverr`` and the old value kept
   * - ``test-frer-restart``
     - a stream silent for R ticks
     - it resets once and then starts afresh
   * - ``test-frer-cmd-meet``
     - stream commands whose access meets the close of a frame of their stream, then commands under floods of other streams' and the same stream's frames, and refused commands
     - the record is one of the two orders, refused commands get ``pslverr`` and wait for nothing
   * - ``test-frer-onebeat-reads``
     - one-beat frames on both ports every cycle with counter reads and stream commands, and all 16 timers expiring at one tick inside the flood
     - the longest engine access against the access bound (a figure), frames on ``m_rcv`` in close order, and all 16 resets by the timer
   * - ``test-frer-install-mid-a``, ``-b``, ``-gen``
     - an install of the entry while a long frame of the old stream arrives on one port or on ``s_gen``
     - the frame passes unmatched (on ``s_gen`` untagged to ``DEFAULT_PORTS``) and the new stream starts clean (GenSeqNum 0)
   * - ``test-frer-install-edges-a``, ``-b``, ``-gen``
     - a frame's beat 3 swept across the install edge w of its own entry
     - old stream, unmatched or new stream as the specification's table gives, the free cases skipped
   * - ``test-frer-review-gen-install-short``, ``-limit``, ``-max``
     - an install of generation entry 0 (same key, mask A instead of A and B) at 15 edges of a host frame that hit it: 10 and 4 edges before beat 3, the edges of beats 0 to 5, the middle, the edge before the last beat, the last beat, the free edge after it, the commit and the two edges after it. Frames of 60 octets (also with the valid bit clear), of 1,993 to 1,995 and 1,998 (``-limit``), and of 2,000 and 2,001 octets (``-max``), with ``DEFAULT_PORTS`` B
     - the model's decision against the table, each frame on ``m_a`` and ``m_b`` (tagged with the old stream's 1 or the new stream's 0, or untagged on B), drops as length errors only for matched frames over 1,994 octets and frames over 2,000, ``GEN_LEN_ERR``, ``GEN_UNMATCHED``, ``GEN_SEQ`` and ``GEN_SENT`` after every frame, and at the free edge either the old stream or unmatched
   * - ``test-frer-review-gen-default``
     - ``DEFAULT_PORTS`` changed from A to B at each edge from 3 before to 4 after the last beat of an unmatched host frame of 60, 5 and 1 octets
     - the frame on B up to the edge after its last beat, on A from the edge after the commit, and on either at the commit
   * - ``test-frer-gen-wrap``
     - 65,556 host frames of 14 to 16 octets on one generation stream
     - every tag on both egresses through the wrap, then ``GEN_SEQ`` 20 and ``GEN_SENT`` 65,556
   * - ``test-frer-gen-abort``
     - aborted host frames
     - no number taken and nothing sent
   * - ``test-frer-gen-length``
     - length fields disagreeing with the beats both ways, and matched frames of 1,994 and 1,995 and unmatched of 2,000 and 2,001 octets
     - the length errors counted and the frames within the limits sent
   * - ``test-frer-gen-short``
     - short host frames back to back between long ones that keep the send buffer close to full
     - every frame whole on both egresses
   * - ``test-frer-discard-a``, ``-b``
     - one egress stalls in the middle of a frame
     - discard mode after ``STALL_CYCLES``, the closing beat with the abort bit, skipped frames counted, the other egress and ``s_gen`` never held, and the exit
   * - ``test-frer-discard-last-a``, ``-b``
     - the stalled beat is its frame's last
     - no closing beat, the frame counts in ``SENT``, the frames reached are skipped
   * - ``test-frer-discard-exit-a``, ``-b``, ``-mask-a``, ``-mask-b``, ``-a-other-random``, ``-b-other-random``, ``-a-other-low``, ``-b-other-low``
     - with ``STALL_CYCLES`` 12, one egress takes a 40-octet host frame P with tready low for 12 to 16 cycles from its first cycle with a beat held, at beat 0, 1, 5 or the last beat of P, with 0 or 2 frames queued behind P and a frame F whose last beat on ``s_gen`` is placed so that F commits from x - 1 to x + 6 (320 trials). Frames go by ``DEFAULT_PORTS`` or by a generation entry, to the stalled egress alone or to both, with the other egress's tready high, random (75%) or low until a few cycles after x
     - on each egress, x from the ports, P cut after its held beat (or whole when it is the last), every later frame skipped exactly when it commits at x or earlier, and ``SENT`` and ``SKIPPED`` counting what the rule gives
   * - ``test-frer-output-lanes``
     - frames of every length modulo 4 on all outputs, tagged and untagged, stripped and whole
     - the lanes beyond tkeep of every last beat are zero
   * - ``test-frer-copies-apart``
     - two copies of one number closing 0 to 4 edges apart, alone and behind frames of other streams, so that their events issue in consecutive cycles
     - the first copy passes and the second is a duplicate, with ``PASSED`` and ``DISCARDED`` equal to the pairs
   * - ``test-frer-gen-full``
     - with ``m_a`` stopped and discard mode off, a first host frame of each length from 1 to 16 beats, each alone and after a one-beat frame, then 64-beat frames until the send buffer is full
     - ``s_gen_tready`` in every cycle against the room the release rules allow, exactly 1,024 beats held once tready stays low, and every frame on ``m_a`` after the restart
   * - ``test-frer-counter-clear-1``, ``-2``, ``-discard``
     - ``CNT_CLEAR`` at random edges under traffic, most within 16 cycles of a close or a last beat, with reads aimed at the port counters, ``GEN_SEQ`` and ``GEN_SENT`` around them; ``-discard`` adds discard mode and its skips
     - every read against the counts the model allows at the edge it shows
   * - ``test-frer-gen-read-edges``
     - one matched host frame at a time, closing at edge e, with a read of ``GEN_SEQ`` or ``GEN_SENT`` completing at each edge from e to e + 8
     - the first read that shows the step of ``GEN_SEQ`` completes at e + 4 and the first that shows the count of ``GEN_SENT`` at e + 5
   * - ``test-frer-gen-descriptors``
     - with ``m_a`` stopped for less than ``STALL_CYCLES``, 40 one-beat host frames back to back, so that the 32 descriptors run out while frames still wait to commit
     - ``s_gen_tready`` in every cycle against the descriptors and beats the release rules allow, tready low while the descriptors are in use, and all 40 frames on ``m_a`` in order after the restart
   * - ``test-frer-short-unmatched``
     - frames of 1 to 13 octets on both ports with and without a matching DA prefix, some with bad status or with 0xF1 or 0x81 at octet 12, then 14- and 15-octet untagged frames of a stream, two of them with 0x8100 at octets 12 and 13
     - the short frames pass unmatched and touch no record, counts worked out in the test, and the 14- and 15-octet frames discarded as tagless
   * - ``test-frer-hist-lowered``, ``-clear``
     - numbers q to q + 19 of one stream with ``HIST_LEN`` 32, a copy of q + 9 after ``HIST_LEN`` 4 and 32 with no write between, then ``HIST_LEN`` 4, a duplicate of q + 19 (``-clear``: a CLEAR command), ``HIST_LEN`` 32 and copies of q + 9, q + 9 and q + 17
     - the first q + 9 discarded, the q + 9 after the record write passed once, the second q + 9 and q + 17 discarded, with ``PASSED``, ``DISCARDED`` and the state word read after each step
   * - ``test-frer-stall-write-larger``, ``-zero``
     - ``m_a`` stalls in a frame with ``STALL_CYCLES`` 40, and a write of 400 (``-zero``: 0) completes one edge before, at, or one edge after the edge at which the stall count reaches 40
     - the planned edges hit, no discard mode for the write one edge before, discard mode for the write one edge after (kept while the stall goes on for 0), either at the write's own edge, and the frame whole or cut with the closing beat, with ``SENT`` and ``SKIPPED``, to match
   * - ``test-frer-registers``
     - every register's reset value and access rule, table staging, installs and read-back with epochs, traffic with counter reads and stream commands, ``CNT_CLEAR`` at and near counter events, an install at the commit of a frame of the old stream, and ``STATUS`` in discard mode
     - each value against a shadow of the register map written from the specification, every refused write with ``pslverr`` and nothing changed, and the longest waiting access phase against the access bound
   * - ``test-frer-cov-enables``
     - frames on both ports with ``RCV_EN`` clear, then host frames with ``GEN_EN`` clear, then both set again
     - only ``FRAMES`` and ``GEN_FRAMES`` count the dropped frames, the stream's record is untouched, no sequence number is taken, and the first frames after the enable pass
   * - ``test-frer-cov-delta-sweep``
     - after a RESET command and a first frame, one frame of each delta class (-32,768, -H, -(H - 1), -1, 0, 1, 2, H - 1, H, H + 100) for H = 2, 5 and 32, on alternating ports
     - the state word after every probe
   * - ``test-frer-cov-discard-both``
     - ``m_a`` and ``m_b`` stall 20 cycles apart inside frames with ``STALL_CYCLES`` 100, host frames keep coming, then both run again
     - ``STATUS`` 0x3 while both stall and 0 after, ``s_gen`` never held, and every frame sent, cut or skipped as the model follows it
   * - ``test-frer-cov-skip-walk``
     - 80 one-beat host frames while ``m_a`` is in discard mode, with ``m_a`` running again 40 cycles into the burst
     - the frames committed before the exit skipped, the later ones sent, and all 83 frames on ``m_b``
   * - ``test-frer-cov-order-full``
     - 400 untagged 14-octet frames of one stream on each port back to back, with counter reads of that stream in between
     - ``FRAMES`` of both ports, ``PASSED`` 0 during the flood, some ``NO_ROOM`` drops, and ``TAGLESS`` plus ``NO_ROOM`` equal to the frames sent

The protocol models' counterexamples are the remaining directed targets,
listed in the design review results with the case each one covers:
``test-frer-install-reload``, ``test-frer-epoch-wrap``,
``test-frer-pipeline-wait``, ``test-frer-expiry-recheck``,
``test-frer-busy-stream-cmd``, ``test-frer-release-wrap``,
``test-frer-loser-port``, ``test-frer-pop-reads``,
``test-frer-gen-one-reader`` and ``test-frer-discard-mixed``.

Loopback and system tests
-------------------------

``test-frer-loopback-*`` (``dv/frer/loopback``) joins two mms_frer through
two line paths. The near block numbers and replicates the host's frames, and
the far block eliminates them. Each path has its own delay and can lose,
damage, double and reorder copies, never both copies of one frame. The
scoreboard has its own vector recovery and checks every tagged copy leaving
the near block against its host frame and number, every host frame exactly
once on the far ``m_rcv`` with its timestamp (with ``+strict`` also in host
order within its stream), the AXI4-Stream rules on the outputs, far ``s_a``
and ``s_b`` always ready, and the counters and GenSeqNum of both blocks. The
targets vary the impairments: ``clean``, ``loss``, ``skew`` (path B 200 to
260 cycles behind), ``lag`` (1,200 cycles behind), ``reorder``, ``long``
(40% of frames at the limit, 1,994 octets matched and 2,000 unmatched),
``full-long`` and ``backpressure``.

``test-frer-system`` and ``test-frer-system-long`` put an mms_tx, a 10 Gb/s
line and an mms_rx in each path, with express traffic only and the receivers'
maximum frame length set to 2,004 octets for tagged 2,000-octet frames with
their FCS. They check the same end-to-end results, and each transmitter's and
receiver's express counters against what its line did. The bound checkers of
all three blocks are compiled in.

Bound checkers
--------------

Every unit has a checker in ``dv/checkers`` (``frer_checkers.f``), and all of
them run in every ``test-frer-*`` target, in the top-level testbench and on
both blocks of the loopback and system benches.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - checker
     - assertions
     - what they hold
   * - ``mms_frer_in_checker``
     - 29
     - tready high out of reset and low in it, buffer and descriptor bounds, writes only into room, reads only of live rows, pops only of decided heads, a decision for the head shown in its own cycle, one event per close after its push, a sequence number only in the event of a tagged frame without an encoding error, decisions only for issued events, one drop reason per counted frame, one lookup per frame, and against a reference of the kept frames and held beats: no store into a held beat, the head descriptor with its decision, the head's rows read in order and each once, the pop with the last row or unread, and the stored data of every read
   * - ``mms_frer_id_checker``
     - 13
     - each lookup result against the table of the cycle before, results held, one install at a time, the epoch advance, installed entries and their keeping
   * - ``mms_frer_rcvy_checker`` (engine, issue and reference records)
     - 29
     - one issue per cycle, the interlock in stages 1 to 3, decisions four cycles after their event with the right source and flags, ``sw_done`` only for an APB event and within its bound, the close-order queue bound and order, expiries and APB events issued only while waiting, the held slot, the waiting bound of an expiry, the records, decisions and answers against reference records, and no sequence number passed twice while the reference record holds its history bit. The set of passed numbers follows every record write, so a number whose bit a write under a lowered ``HIST_LEN`` cleared may pass again.
   * - ``mms_frer_elim_checker``
     - 27
     - the AXI4-Stream rules on ``m_rcv``, no abort, the length on the first beat against the beats, zero lanes past the keep of a last beat, the timestamp held through the frame, no gap inside a frame or once the next frame's first row was read, order queue bounds, a pass on an empty queue read at once, pops only of decided heads of the right kind, reads of one port per cycle at the head frame's rows, and the beat and frame queue bounds
   * - ``mms_frer_gen_checker``
     - 25
     - tready against room and descriptors, no store into a full buffer, commits in order and contiguous, readers inside the queue, release only when both are past, read slots alternate, GenSeqNum against a shadow count, untagged frames with sequence 0, one outcome and one counted frame per last beat
   * - ``mms_frer_rep_checker``
     - 29
     - the AXI4-Stream rules on its output, keep on middle and last beats, zero lanes past the keep of a last beat, the length only on the first beat and equal to the beats, the abort bit only on a closing beat, no gap in a frame, entry to discard mode exactly when due against the ``STALL_CYCLES`` that the entry decision used, skips only in discard mode or in the bounded walk after it with nothing read or sent, leaving only at a frame boundary and at the first one with ``tready`` high, reads only in its slot and within room, FIFO and queue bounds
   * - ``mms_frer_send_checker`` (send buffer and both egresses, bound to the top level)
     - 6
     - against a reference of the committed frames and held beats: no write into a beat of a committed frame before its release, each commit's start and length, each egress's buffer reads in the commit order of its mask with their flags, slots and landed data, and every octet of every frame on ``m_a`` and ``m_b``, the R-TAG included. An egress is no longer checked once it has entered discard mode.
   * - ``mms_frer_regs_checker``
     - 45
     - the APB3 protocol, ``pready`` low only while an engine access waits and for no longer than the access bound, read data of every register group against shadows, refusals, install strobes and fields, settings held, reset values, counter increments, clears and wraps

Formal proofs
-------------

``make formal`` runs six jobs on the recovery engine and nine on the
buffers, and the record job runs outside it. Each property is also a concurrent assertion of the bound checkers
above. The harnesses, sizes, lemmas and input assumptions are described with
the proofs (Formal proofs, sections Recovery engine and Replication buffers).

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - job
     - property
     - depth
   * - rcvy_timing, rcvy_interlock
     - decisions 4 cycles after issue in issue order, and the interlock
     - unbounded
   * - rcvy_sw_bound, rcvy_exp_bound
     - the 74-cycle access bound and the 69-cycle expiry bound
     - unbounded (induction depth 4)
   * - rcvy_record
     - the tracked stream's decisions, answers and record against a shadow in issue order (outside CI, about 6 minutes)
     - unbounded (induction depth 5)
   * - rcvy_once
     - the shadow passes a sequence number at most once while it stays in the window, which with rcvy_record gives the engine's once property for all time, with ``HIST_LEN`` held for the whole trace
     - unbounded (induction depth 2)
   * - rcvy_once_bmc
     - the same property on the engine's decisions
     - 16 cycles
   * - rxbuf_owner, rxbuf_owner_b
     - receive buffer of port A, and of port B: no write into a held beat before its frame is dropped or popped, and the head descriptor is the oldest kept frame's with its decision
     - unbounded (induction depth 3)
   * - rxbuf_order, rxbuf_order_b
     - the host egress reads only passed heads, each frame's rows in order and once, pops it with its last row or unread, and reads the stored data
     - unbounded (induction depth 3)
   * - txbuf_owner
     - send buffer: no write into a beat of a frame before its release, no commit onto a held descriptor, commits with the frame's start and length (discard mode included)
     - unbounded (induction depth 3)
   * - txbuf_order
     - each egress takes the committed frames of its mask in commit order, each beat once from the frame's own slots, with its flags and data (discard mode off)
     - unbounded (induction depth 3)
   * - txbuf_discard
     - an egress in discard mode takes its frames in commit order, each frame's beats in order and once from its own slots, none of a frame's remaining beats once it skips it, and skips only its own frames
     - unbounded (induction depth 3)
   * - txbuf_egress
     - each egress sends those frames in order with length, R-TAG position, data octet and last beat (discard mode off)
     - 15 cycles
   * - rxbuf_reach, txbuf_reach, txbuf_discard_reach
     - covers: a reused slot, a frame that wraps, four held frames, a frame leaving ``m_a``, a tracked frame cut in discard mode after some of its beats
     - reached by cycle 13, 12 and 12

The buffer proofs run at 8 beats and 4 descriptors per buffer and frames of
at most 28 octets, with ``STALL_CYCLES`` held for the whole trace. The host egress's output stage, which frames an egress
skips in discard mode, the closing beat of a cut frame and the R-TAG's
sequence number are checked in simulation only.

Not checked
-----------

* The scoreboard compares only the lanes within tkeep. The zero lanes past a
  last beat are checked by ``test-frer-output-lanes`` and by the elim and rep
  checkers.
* The model follows at most 256 open no-room branches. A random test that
  opens more fails as "left the outcome open" and proves nothing about the
  design.
* The ``m_rcv`` latency bound is checked only where the specification's
  conditions hold. A frame closing on ``s_b`` at the same edge as an ``s_a``
  frame is reported as a separate figure in ``test-frer-latency``, and frames
  whose own stream has a command, read or expiry near the close are only
  reported in ``test-frer-pipeline-wait``.
* The bench checks ``s_gen_tready`` against the room of the send buffer only
  while ``STALL_CYCLES`` is at least 10,000, so that no egress can enter
  discard mode. ``test-frer-gen-full`` checks it itself with discard mode
  off.
* Installs of one entry four or more times while a frame that hit it is
  arriving or waiting are never made.
* The bench's discard check takes a ``STALL_CYCLES`` write as seen by the
  entry decision at the write's own edge, where the specification allows
  either value. ``test-frer-stall-write-larger`` and ``-zero`` check that edge
  themselves, with the scoreboard of ``m_a`` off.
* Illegal tkeep values on ``s_a`` and ``s_b`` are never sent.
* When short frames for A only and for B only alternate, an egress can idle
  about one cycle per frame, because both egresses share the gen buffer's read
  port. No target measures it. The throughput tests send every frame to both
  egresses.

Known failures
--------------

No ``test-frer-*`` target is listed in ``KNOWN_FAIL``. The recovery checker's
cover property ``c_close_order_full`` is not hit and is left out of the coverage target
with its reason (see Coverage).
