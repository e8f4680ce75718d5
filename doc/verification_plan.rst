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
back-to-back transfers.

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
* A preemptable frame's last partial beat is checked against ``MAX_LEN`` when
  the frame closes, however it closes, and oversize then replaces the close
  status. This follows the express rule that a frame whose length + 4 passes
  the maximum is cut at its last beat.
* A frame closed by the resume timeout counts in both ``PRE_TIMEOUT`` and
  ``ASM_ERR``, since the counters count frames by their status.
* The wait counter restarts at the word that ends a non-express mPacket, and it
  also counts the start and SMD words of the mPacket. The expiry margin covers
  the difference to any other reading.
* A wait register value that a start latches below the current count is
  taken as reached at that start, so its expiry falls within the margin after
  the start word.
* A line error and an alignment error are judged by the ``RX_EN`` value in the
  register when the word is taken. A start outside lane 0 in an ignored word
  other than the one that ends the skip is not counted in ``ALIGN_ERR``.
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

``make formal`` runs eight SymbiYosys jobs on mms_asm and eight on the transmit
block, each property also written as a concurrent assertion in the bound
checker. Every mms_asm property is proved without a bound. The k-induction jobs
share 35 strengthening lemmas, which are proved with them, and the packer's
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
     - unbounded (induction depth 6)
   * - once
     - a good frame has exactly the octets its fragments brought
     - k-induction
     - unbounded (induction depth 6)
   * - good
     - good status only after a final verdict with no forbidding event, within the length limits
     - k-induction
     - unbounded (induction depth 6)
   * - drain
     - a frame closed on the input side has its last beat at the port within 3 cycles of the harness stage
     - k-induction
     - unbounded (induction depth 6)
   * - pending
     - a pending frame closes within the smaller wait plus the 16-word margin
     - k-induction
     - unbounded (induction depth 6), with a word on every cycle
   * - wrap
     - covers: a good six-fragment frame whose count wraps past 3, and a good frame with a paced word inside it
     - smtbmc
     - reached at 28 and 15 cycles

The order, once, good and drain jobs leave the word strobe free, so every
rate is included. The pending job holds for a word on every cycle only,
because its wait lemma fails induction when words are paced, so at 1 to 5 Gb/s
the pending wait is checked in simulation only.

The transmit jobs run on mms_merge, mms_txq and mms_gcl. Two of them are
proved without a bound and give the word-level order: what a buffer takes
reaches its head once and in order, and what merge pops from a head is the
next data command. The frame-level jobs are bounded checks from reset on build
copies scaled down (4-entry buffers, every 60-octet figure of the break rule
cut to 12 octets, 64 octets per addFragSize cut to 16, commit margin 120 ns),
because abc pdr did not converge on the fragment and delay jobs within 8
minutes and the order and once cones are larger still. Their depths, the
scaling and the input assumptions are given beside the harnesses
(``dv/formal/README.rst``). Each property is also a concurrent assertion of the
bound checker of its unit.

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
     - abc bmc3
     - 20 cycles
   * - merge_order
     - every octet of a tagged preemptable frame leaves at its position with its value, after it entered
     - abc bmc3
     - 18 cycles
   * - merge_once
     - a frame that ends normally has sent exactly its length
     - abc bmc3
     - 18 cycles
   * - merge_delay
     - an offered express frame's W0 is decided within 11 + 4 x addFragSize steps (scaled from 35 + 16 x addFragSize)
     - abc bmc3
     - 30 cycles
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
``--coverage-line`` and ``--coverage-user``, every test target of both blocks
runs with the seed and plusargs of its make target, and the runs are merged.
Verilator's random register reset, seeded with the test's seed, stands in for
the simulator's random start state.

The figures are kept per block, and each block must reach the target alone. A
point in a unit that both blocks use (the reset synchronizer, the RAM wrapper
and the CRC include) counts for the block whose instance holds it. In the
loopback testbench Verilator merges the instance names of the two blocks'
shared units, so those six points can't be placed. The report lists them and
leaves them out, and the same units count in each block's own testbench.

The target fails when a run fails, when the lines or branches of either block
fall below 90%, or when a reachable cover-point bin is not hit. A run that is a
listed known issue is reported and does not fail the target. Only passing runs
are merged. An ignored or illegal bin
without a reason on its line, and an illegal bin that is hit, fail the target
too. The one RTL exclusion is the matrix-building function of the CRC include,
which runs only at elaboration (``dv/coverage/exclusions.txt``). Both blocks
include it.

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
     - 266 of 268 (99.3%)
   * - cover-point bins
     - every reachable bin
     - 256 of 256, with 6 bins ignored

The two branches not reached are the length saturation of an mPacket longer
than 65,535 octets in mms_crc.

Transmit block
--------------

The transmit figures come from every test of ``mms_txtb`` in
``dv/tx/rules.mk`` and ``dv/tx/gate.mk`` and from the two transmitters of the
loopback testbench. The covergroups are in ``dv/tx/mms_txtb_cover.sv``, which
binds itself into every mms_tx and is compiled only into the coverage builds.
They sample what the block decides at each step (the merge state and mPacket
format, the requests that are ready, the break word, the deficit idle count and
the line word), the gate engine's events and commits, and the input buffers'
writes. The line monitor and the model check those events, and the covergroups
count which of them occurred. Like the receive covergroups they use plain
crosses only.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - covergroup
     - bins
   * - ``cg_tx_mpacket``
     - the mPacket started: express, preemptable frame sent whole (SMD-E),
       SMD-S, SMD-C, verify and respond
   * - ``cg_tx_break``
     - a break at exactly the minimum fragment (60 + 64 x addFragSize
       octets) or later, at the last word that leaves 60 octets for the tail
       or earlier, and each addFragSize crossed with the two sizes
   * - ``cg_tx_priority``
     - requests that meet at one decision: express with respond, with verify,
       with a continuation and with a new preemptable frame, and respond with
       verify
   * - ``cg_tx_hold``
     - hold asserted and released in each merge state (idle, header, data,
       verify or respond body, trailer, terminate)
   * - ``cg_tx_verify``
     - each of the 11 status changes the verify process can make
   * - ``cg_tx_client``
     - underrun, a length error whose last beat comes early, one whose last
       beat comes late, and a client abort, each on both classes
   * - ``cg_tx_gate``
     - the operation of each gate event (SetGateStates, Set-And-Hold-MAC,
       Set-And-Release-MAC) crossed with its source (entry end, cycle start,
       list switch), an entry cut by the cycle end, and a switch to a first
       list and over a running one
   * - ``cg_tx_base``
     - a commit with its base time ahead, and one with a past base time that
       is moved forward
   * - ``cg_tx_terminate``
     - a terminate in each lane
   * - ``cg_tx_deficit``
     - each deficit idle count value (0 to 3) at an mPacket start

The cover properties of the transmit checkers (mms_txq, mms_txregs and
mms_verify) count as well. No transmit bin is ignored, since every one can be
reached.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - measure
     - target
     - measured (``make coverage``)
   * - RTL lines
     - 90%
     - 516 of 516 (100%)
   * - RTL branches
     - 90%
     - 342 of 344 (99.4%)
   * - cover-point bins
     - every reachable bin
     - 118 of 118 (104 covergroup bins and the 14 checker cover properties), none ignored

The two branches not reached are in mms_merge. One is a continuation
abandoned in the step of its second header word, when ``link_up`` falls there
(``test-tx-abandon-header`` abandons an SMD-S fragment in that step). The other
is a client abort on a short frame whose last beat is its 15th word (57 to 59
octets).

The last eight bins are reached by short directed tests, which also check the
line and ``STATUS``. ``test-tx-release-sweep`` releases hold at each phase of
an express frame at 2.5 Gb/s, so the release falls in its header, trailer and
terminate steps. ``test-tx-release-in-verify`` holds for one 64 ns entry inside
a verify body at 5 Gb/s. In ``test-tx-respond-before-verify`` a respond and the
block's own verify both wait under hold, and the respond goes first after the
release. ``test-tx-verify-succeeded-link``, ``test-tx-verify-failed-link`` and
``test-tx-verify-failed-off`` move the status from succeeded and failed back to
initial by ``link_up``, and from failed to disabled by ``PRE_EN``.

With ``make -j8 coverage`` on the 8-core CI machine the target took about
400 s with every build out of date, of which 131 s were test runs and the rest
the five builds.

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
entries and switches.

The tests are make targets ``test-tx-*`` in ``dv/tx/rules.mk`` and
``dv/tx/gate.mk``: random traffic at the four rates, with resets and with hold;
line rate; the express start latency; the express delay bound for addFragSize
0 to 3, random and the directed worst case; hold and release; every client
error (underrun, length errors both ways, abort); preemption and verification
changes, link loss and transmit enable; the gate list (events, commits, copy-back,
limits, disable, time jumps); registers and reset. ``test-tx-mt1`` to
``test-tx-mt7`` are the protocol models' counterexamples. The two-port loopback
(``dv/tx/loopback``, ``test-tx-loopback-*``) connects two mms_tx and two mms_rx
back to back and checks every frame good, in order and once at the far
receiver, and verification succeeded in both directions.

Protocol model
==============

The fragment protocol was model-checked in Murphi before mms_asm was written
(``make model``, outside CI). Its counterexamples and the cases it settled are
directed tests in ``test-top-line-error-frames``, ``test-top-preemption`` and
``test-top-waits``. The transmit merge against the receive rules and the
verify and respond handshake over a lossy link were model-checked before
mms_merge was written. Their counterexamples are the directed tests
``test-tx-mt1`` to ``test-tx-mt7`` (``doc/protocol_model.rst``).
