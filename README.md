# Halloysite-MMS

Halloysite-MMS is an IEEE 802.3br MAC merge sublayer (Clause 99) for 1 to
10 Gb/s Ethernet, written in Verilog-2005 for one clock of 312.5 MHz in ASAP7.
It has three blocks, each usable alone with its own top level, file list,
specification part, testbench and results:

- mms_rx, the receive block (release 1.0), takes a 32-bit XGMII-style word
  stream, checks every mCRC and FCS, reassembles preempted frames and delivers
  express and preemptable frames on two AXI4-Stream masters. Express frames
  leave at a fixed latency of 6 cycles at 10 Gb/s.
- mms_tx, the transmit block (release 1.1), takes express
  and preemptable frames on two AXI4-Stream slaves, preempts preemptable frames
  for express traffic and for the hold of an IEEE 802.1Qbv gate schedule,
  appends every FCS and mCRC, runs the verify and respond processes and drives
  a 32-bit XGMII-style word stream.
- mms_frer, the IEEE 802.1CB frame replication and elimination block
  (release 1.0), gives each host frame of a stream the next sequence number in
  an R-TAG and sends a copy to each of two line ports, and on the receive side
  passes the first copy of each sequence number from the two line ports to the
  host with the vector recovery algorithm. Its streams use the formats of the
  other two blocks, so the chip can place it between them.

The chip connects the receive and transmit blocks only through the receive
block's verify and respond pulses.

```
 xgmii_rxd/rxc/rx_dv
        |
   +----------+  words, tags  +-----------------+  express   +---------+   +----------------+
   | mms_rxin |-------------->| mms_crc         |----------->| mms_exp |-->| mms_obuf       |--> m_exp
   | s1, s2   |               | s3 holdback and |            +---------+   +----------------+
   +----------+               | release decision|  preempt.  +---------+   +----------------+
        |                     |                 |----------->| mms_asm |-->| mms_obuf       |--> m_pre
        v                     +-----------------+            +---------+   +----------------+
   +----------+  class              ^    one event per mPacket ---^
   | mms_smd  |---------------------+--> vr_verify_rcvd, vr_respond_rcvd
   +----------+
   ptp_time --> timestamps in mms_exp        APB3 <--> mms_regs (configuration, status, 29 counters)

 s_exp --> mms_txq --+                                  ptp_time --> mms_gcl --> gate_states
                     |    +-----------+  hold, release             |
 s_pre --> mms_txq --+--->| mms_merge |<---------------------------+
                          |  t1       |<-- p_active, requests -- mms_verify <-- vr_*_rcvd, link_up
                          +-----------+
                               | one line command per word
                          +-----------+    +-----------+
                          | mms_txcrc |--->| mms_txenc |--> xgmii_txd/txc, held until xgmii_tx_dv
                          |  t2       |    |  t3, t4   |
                          +-----------+    +-----------+
 APB3 <--> mms_txregs (configuration, gate list, status, 16 counters)

 s_a --> mms_frer_in (A) --8 KiB buffer A--+                      +--> m_rcv (host)
 s_b --> mms_frer_in (B) --8 KiB buffer B--+--> mms_frer_elim ----+
            |  events, in close order              ^ decisions
            +--> mms_frer_rcvy (16 records, vector recovery, timers)
            +--> mms_frer_id (recovery and generation tables, 16 entries each)
 s_gen --> mms_frer_gen --4 KiB gen buffer--+--> mms_frer_rep (A) --> m_a
              sequence numbers at commit    +--> mms_frer_rep (B) --> m_b
 APB3 <--> mms_frer_regs (control, tables, stream settings, commands, counters)
```

## Features

Receive block:

- Framing of the XGMII stream with start alignment on lane 0, error and fault
  handling, and pacing by the data-valid strobe for 10, 5, 2.5 and 1 Gb/s.
- Classification of every SMD (SMD-E, SMD-S0 to S3, SMD-C0 to C3, SMD-V,
  SMD-R) and frag count, with rejection of unknown codes, bad preambles and
  short mPackets.
- Two running CRC-32 states with one next-state matrix per count of valid
  lanes, and the final, non-final or bad verdict at any terminate lane.
- Express checks (FCS, runt, oversize, PHY error) and 802.1AS timestamps with a
  signed offset on every beat.
- Reassembly of preempted frames with frag-count tracking modulo 4, pending
  final with the confirm wait and resume timeout, and the line-error rule that
  keeps a frame cut by a lost continuation from leaving good.
- Verify and respond detection with pulses to the local transmitter.
- Two 32-beat cut-through output buffers that truncate or drop under
  backpressure and count it.
- APB3 registers with enables, limits, status and 29 counters; the C header
  is `sw/include/mms_rx_regs.h`.

Transmit block:

- Two 32-entry cut-through input buffers with a start threshold per class, the
  frame length taken from tuser, length-error and underrun handling, client
  abort and padding to 60 octets.
- Preemption with the Clause 99 break rule (minimum fragment of
  60 + 64 x addFragSize octets, at least 60 octets after a break, breaks on
  word boundaries), SMD-S and SMD-C with frame and frag counts, and
  express-format frames while preemption is not active.
- The verify and respond processes with VERIFY_TIME and VERIFY_LIMIT, and
  p_active.
- An IEEE 802.1Qbv gate control list of 32 entries in two banks, with
  Set-And-Hold-MAC and Set-And-Release-MAC driving hold, base times in the past
  moved forward by whole cycle times, and gate_states exactly 3 cycles after
  each event. A step of `ptp_time` by more than 1,000 ns either way restarts
  the list at the next cycle start past the new time instead of replaying or
  waiting for events.
- FCS and mCRC from the same matrix-form next-state functions as the receive
  block, trailers merged at any lane, and an average gap of 12 octets with a
  deficit idle count.
- APB3 registers with the admin gate list window, status and 16 counters; the
  C header is `sw/include/mms_tx_regs.h`.

Frame replication and elimination block:

- Two line ports in the receive block's express format, each with an
  8,192-octet store-and-forward buffer (frames packed across rows of 128 x 64
  register files) and 32 descriptors, and drops for bad status, no room and
  frames over 2,000 octets.
- Null stream identification on {DA, VLAN tag present, VID} in two tables of 16
  entries with a parallel compare, atomic installs, and install epochs so that
  a frame looked up before an install is handled as unmatched.
- Vector recovery (IEEE 802.1CB-2017, 7.4.3.4) for 16 streams with history
  lengths of 2 to 32, TakeNoSequence, the seven per-stream counters, the reset
  timer reloaded with R + 1 ticks, and stream reset and clear commands, in a
  pipelined engine that takes one event per cycle with a per-stream interlock
  and a reserved issue slot that bounds counter reads.
- Passed frames to the host in close order with the R-TAG stripped and the
  timestamp of the passed copy on every beat.
- A 4,096-octet send buffer with 32 descriptors, sequence generation at commit
  with the R-TAG inserted after SA or the VLAN tag, egress masks per stream and
  DEFAULT_PORTS for unmatched frames, and a discard mode per line port that
  keeps a dead port from holding back the other one or the host.
- APB3 registers with tables, per-stream settings, commands and 36 counters
  outside the engine; the C header is `sw/include/mms_frer_regs.h`.

The interface specification of every block is `doc/interface.rst`, the design
notes `doc/design.rst`, the verification plan `doc/verification_plan.rst`, the
review results `doc/design_review.rst` and the protocol models
`doc/protocol_model.rst`.

## Running

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds (`rtl/mms_rx.f`, `rtl/mms_tx.f`, `rtl/mms_frer.f`, the last with the register file's simulation model) |
| `make test` | unit and top-level tests of the three blocks, prints `test: N passed, M failed` |
| `make elab` | synthesis lint of the three blocks: no latch, loop, undriven or multiply driven net |
| `make mutants` | every mutation row of the three blocks against its test |
| `make formal` | SymbiYosys proofs on mms_asm, mms_merge with its buffers, mms_gcl, and the replication block's recovery engine and buffers |
| `make coverage` | line and branch coverage of the three blocks' RTL in Verilator, and their test plans' cover points |
| `make synth` | synthesis and timing of mms_rx at the ASAP7 slow corner; `SYN_TOP=mms_tx` or `SYN_TOP=mms_frer` for the other blocks |
| `make pnr` | layout of mms_rx at both corners, equivalence and a gate-level test; `SYN_TOP=mms_tx` or `SYN_TOP=mms_frer` for the other blocks |
| `make model` | the Murphi models of the fragment protocol, the transmit merge, the verify handshake, the recovery pipeline and the replication buffers |

The receive and transmit blocks are synthesized and laid out whole, each from
its own layout config (`syn/pnr/mms_rx.mk`, `syn/pnr/mms_tx.mk`, on the shared
settings of `syn/pnr/common.mk`) and its own constraints (`syn/mms_rx.sdc`,
`syn/mms_tx.sdc`). The replication and elimination block, at about 75,700
cells past the 40,000 up to which a block is taken whole by default, is laid
out whole too, from `syn/pnr/mms_frer.mk` and `syn/mms_frer.sdc`, with its twenty
register files as black boxes timed by their Liberty view and placed in
columns by `syn/pnr/mms_frer_macros.tcl`. The layout summary is written to
`build/pnr/<block>/<block>.summary`.

CI runs `.ci/run`, which installs what it needs and runs lint, test, elab,
mutants, formal and coverage. The tools behind each step, with versions, are
listed in `tools/README.rst`.

## Release 1.0 of the receive block

Release 1.0 is mms_rx with all seven units, the interface specification's
receive part, the register header `sw/include/mms_rx_regs.h`, its testbenches,
proofs, mutation table and layout flow. Its ID register reads 0x4D4D5210
(major 1, minor 0). It has every feature of the requirements and no known data
corruption or hang. The figures below were measured on the current RTL.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| express latency at 10, 5, 2.5, 1 Gb/s | 6, 10, 18, 42 cycles, no variation | 6, 10, 18, 42 (min equals max over 160 to 162 frames each, with preempted traffic and backpressure on the preemptable stream) | `make test` (`test-top-latency-*`) |
| back-to-back minimum frames and fragments at minimum gap, tready high | every frame, one beat per word | 118 express and 140 preemptable frames at each rate, all good, no truncation or drop | `make test` (`test-top-throughput-*`) |
| error campaign | every burst of 32 bits or less detected | 20,000 fragments, 2,050 of 2,050 frames damaged by bursts of 1 to 32 bits detected, 476 of 476 longer, no undetected pattern | `make test` (`test-top-campaign`) |
| line and branch coverage of the RTL | 90% | 296 of 296 lines, 266 of 266 branches | `make coverage` |
| test plan cover points | every reachable bin | 258 of 258, with 6 bins the specification rules out ignored, each with its reason | `make coverage` |
| mutants | every row killed or proved equivalent, at most two waived | 35 of 37 killed, 2 waived with reasons, at least three rows per unit | `make mutants` |
| formal proofs on mms_asm | all pass | 10 of 10 jobs: 8 properties proved without a bound and with words at any pacing (2 by abc pdr, 6 by k-induction at depth 3), among them that open and discarding end within the resume timeout plus 16 words, line errors included, and covers of a six-fragment frame whose count wraps, of a paced frame, of a paced release by the wait, and of a resume timeout and an end of discarding in cycles with a line error | `make formal` |
| synthesis, ASAP7 slow corner, 3.2 ns | no negative slack | +94.4 ps, 29,415 cells, 4,766 um2 | `make synth` |
| layout at the slow and fast corners | routed, no DRC, no negative setup or hold slack, equal to the RTL | 33,725 cells at 49% utilisation, all 34,461 nets routed, 0 DRC lines; setup +670.0 / +965.9 ps and hold +56.0 / +17.9 ps at the slow / fast corner; routed netlist proved equal to the RTL; gate-level smoke test from X passes with every control output known after reset | `make pnr` |
| fragment protocol model | no violation | 3 runs hold, up to 4,005,194 states | `make model` |

## Release 1.1 of the transmit block

Release 1.1 is mms_tx with all seven units (two input buffers, verify and
respond, the gate control list, the merge, the CRC stage and the line encoder,
and the register file), the interface specification's transmit part, the
register header `sw/include/mms_tx_regs.h`, its testbench with the loopback
through two mms_rx, proofs, mutation table and layout flow. Its ID register
reads 0x4D4D5411 (major 1, minor 1). It has every feature of its plan and no
known data corruption or hang. The figures below were measured on the current
RTL.

Changes from release 1.0:

- A step of `ptp_time` by more than 1,000 ns in either direction is a time
  jump. It stops the gate list, shows `ADMIN_GATE_STATES` with hold low, and
  restarts the list at the first base + N x cycle time past the new time plus
  2,000 ns, without replaying or waiting for passed events. A pending commit's
  switch time is computed again from the new time. `STATUS.RESTART` (bit 15)
  shows the wait and the new counter `TIME_JUMPS` (0x13C) counts the jumps.
  Steps of up to 1,000 ns behave as before. The change was reviewed on its own,
  and the review's findings are in `doc/design_review.rst`.
- Gate times are compared with the seconds modulo 2^32, so the list runs on
  time across the wrap of the seconds.
- The transmit cover points are sampled at the ports, by the line monitor, the
  client sources and the models, instead of inside the RTL.
- The merge's fragment sizes, octet order and once, and express delay are
  proved without a bound.
- The loopback runs with gate schedules, link loss on either port or both and
  random tready at the far receivers, link loss is tested at each point of a
  frame and its fragments at 10, 5, 2.5 and 1 Gb/s, and every RTL line and
  branch is reached by a test.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| line rate, back-to-back 60-octet frames of each class and mixed at 10, 5, 2.5, 1 Gb/s | the line never idle past the gap while a frame is offered | 21.000 words per frame at every rate, and 61 to 63 octet frames within the gap rule | `make test` (`test-tx-line-rate-*`) |
| express start on a quiet line | 6 cycles at 10 Gb/s from the beat completing the start rule, no variation; 4P + 2 to 5P + 1 cycles at a strobe period of P | 6 (min equals max); 10 to 11, 18 to 21 and 42 to 51 at 5, 2.5 and 1 Gb/s | `make test` (`test-tx-latency-*`) |
| express delay at 10 Gb/s, preemption active, addFragSize 0 to 3 | at most 41, 57, 73, 89 cycles | random traffic 33, 51, 64, 85; directed worst case 41, 57, 73, 89; with client gaps inside frames 32 (addFragSize 0) | `make test` (`test-tx-express-delay-*`) |
| hold, addFragSize 0 and 2 | no preemptable octet later than HOLD_ADVANCE (35, 67 words) | random 18, 29; worst case 35, 67; a quiet line at the window start | `make test` (`test-tx-hold-*`, `test-tx-verify-hold`) |
| gate events | gate_states changes exactly 3 cycles after ptp_time reaches the event time | 3 (min equals max) over lists, commits, cut entries and restarts | `make test` (`test-tx-gate-*`) |
| restart after a time jump | entry 0 again by the first sample at or past the jump's time + 2,000 ns + cycle time, plus 3 cycles | 1 s step forward over a 250 us list: 50,396 ns after the jump (bound 252,000 ns); 1 s step back: 77,972 cycles (bound 78,753); restart time passed before it was known: cycle j + 96 (bound j + 99), with a commit pending j + 187 (bound j + 190) | `make test-tx-gate-jump-forward-far`, `test-tx-gate-jump-back`, `test-tx-gate-jump-late` |
| two ports back to back, each an mms_tx and an mms_rx | every frame good and in order at the far receiver, verification succeeded both ways | all frames good, in order and once at 10, 2.5 and 1 Gb/s; with gate schedules no preemptable octet later than HOLD_ADVANCE (20 of 35 steps at 10 Gb/s, 42 of 67 at 2.5 Gb/s); after link losses only abandoned frames missing or bad and verification succeeded again; with random tready every truncation and drop counted | `make test` (`test-tx-loopback-*`) |
| line and branch coverage of the RTL | 90% | 573 of 573 lines, 372 of 372 branches | `make coverage` |
| test plan cover points, sampled at the ports | every reachable bin | 134 of 134 (120 covergroup bins and 14 checker cover properties) | `make coverage` |
| mutants | every row killed or proved equivalent, at most two waived | 30 of 30 killed (rows 10 and 27 left with their lines and rows 31 and 32 were drawn in their place) | `make mutants` |
| formal proofs on mms_merge with its buffers and on mms_gcl | all pass | 11 of 11 jobs: merge word order and buffer order by abc pdr, fragment sizes, octet order and once, and express delay by k-induction at depth 3, all without a bound, on copies with the 60-octet figures scaled to 12; the jump detection without a bound; gate events (30 cycles) and a jump firing no passed event (22 cycles) as bounded checks; three covers reached | `make formal` |
| synthesis, ASAP7 slow corner, 3.2 ns | no negative slack | +99.6 ps, 32,063 cells, 4,910 um2 | `make synth SYN_TOP=mms_tx` |
| layout at the slow and fast corners | routed, no DRC, no negative setup or hold slack, equal to the RTL | 41,007 cells at 52% utilisation, all 41,845 nets routed, 0 DRC lines; setup +829.1 / +1,037.1 ps and hold +51.5 / +16.0 ps at the slow / fast corner; routed netlist proved equal to the RTL; gate-level smoke test from X passes with every control output known after reset | `make pnr SYN_TOP=mms_tx` |
| protocol models of the merge and of verify and respond | no violation | 5 runs hold, up to 2,717,132 states | `make model` |

## Release 1.0 of the frame replication and elimination block

Release 1.0 is mms_frer with all its units (two receive ports, the tables, the
recovery engine, the host egress, the send port, two send egresses and the
register file), the interface specification's third part, the register header
`sw/include/mms_frer_regs.h`, its bound checkers, protocol models, testbenches,
proofs, mutation table and layout flow. Its ID register reads 0x4D4D4610
(major 1, minor 0). It has every feature of its plan and no known data
corruption or hang. The figures below were measured on the current RTL.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| receive throughput, both ports with the same tagged streams at 10 Gb/s line rate, back-to-back minimum frames | every sequence number once on m_rcv, no drop for lack of room, one beat per cycle while frames wait | 1,500 of 1,500 passed once, 0 dropped, 0 idle m_rcv cycles while a frame waited, m_rcv busy 66% | `make test-frer-rcv-throughput` |
| send throughput, back-to-back frames of every length modulo 8 beats | s_gen one beat per cycle while there is room, each egress one beat per cycle, none dropped | 0 s_gen stall cycles with room, 0 idle cycles on m_a and m_b, tready falls once the queue fills, 800 of 800 sent on each | `make test-frer-gen-throughput` |
| m_rcv latency, egress idle | at most 12 cycles after the last beat | 8 to 9 (8 exactly for a lone frame, 9 for 14 to 16 octets) | `make test-frer-latency` |
| m_a and m_b latency, egress idle | at most 8 cycles after the last beat on s_gen | 6 to 8 | `make test-frer-latency` |
| recovery reset | between R and R + 1 ticks after the last passed frame | at all 64 and all 67 prescaler phases | `make test-frer-recovery-reset`, `test-frer-recovery-reset-odd` |
| long frames, 2,000 octets at full load with skew and single losses | no drop for lack of room | 100 of 100 passed, 0 dropped | `make test-frer-long-frames`, `test-frer-loopback-full-long` |
| recovery counter read or stream command with one-beat frames on both ports and 16 expiries | at most 96 cycles | 66 | `make test-frer-onebeat-reads` |
| two blocks joined through lossy paths, and through an mms_tx and mms_rx pair on each path | every host frame once and in order at the far host | all frames once and in order | `make test-frer-loopback-*`, `test-frer-system*` |
| line and branch coverage of the RTL | 90% | 523 of 523 lines, 505 of 506 branches (the stall count's stop at its maximum, more than 10^6 cycles of a held egress, is not reached) | `make coverage` |
| test plan cover points, sampled at the ports, by the model and the path models | every reachable bin | 203 of 203 reachable (166 covergroup bins and 37 checker cover properties), with 2 bins the specification rules out ignored and the full close-order queue left out, each with its reason | `make coverage` |
| mutants | every row killed or proved equivalent, at most two waived | 30 of 30 killed, two of them by tests added for them, at least four rows per unit (row 14 left with its line and row 32 was drawn in its place) | `make mutants` |
| formal proofs on mms_frer_rcvy and the buffers | all pass | 17 of 17 jobs: decision timing and the interlock (abc pdr), the 74-cycle access bound and the 69-cycle expiry bound (k-induction at depth 4), no sequence number passed twice by the shadow (k = 2) and by the engine as a bounded check of 16 cycles; on copies with 8-beat buffers and 4 descriptors, each receive buffer's ownership and order (both ports) the send buffer's ownership and per-egress order, and the frame order of an egress in discard mode, all without a bound (k = 3), what leaves m_a and m_b as a bounded check of 15 cycles, and three covers reached; the records against a shadow in issue order are proved without a bound (k = 5) outside CI, which together with the shadow's proof gives the engine's once property for all time | `make formal`, and `make formal FORMAL_RCVY_TASKS=rcvy_record` for the records |
| synthesis, ASAP7 slow corner, 3.2 ns | no negative slack | +347.3 ps, 75,715 cells (21,818 registers), 17,511 um2, with the twenty register files as black boxes | `make synth SYN_TOP=mms_frer` |
| layout at the slow and fast corners, whole, with the twenty register files | routed, no DRC, no negative setup or hold slack, equal to the RTL | 103,794 cells and 20 register files at 38% utilisation of the standard cells, all 107,273 nets routed, 0 DRC lines; setup +508.7 / +914.4 ps and hold +52.4 / +18.7 ps at the slow / fast corner; routed netlist proved equal to the RTL with the register files compared at their pins; gate-level smoke test from X with the register files' simulation model passes with every control output known after reset | `make pnr SYN_TOP=mms_frer` |
| protocol models | no violation, each design rule shown necessary | 11 runs hold (the largest 6,675,742 states), 14 counterexamples reproduced with a rule removed | `make model`, `make model-cex` |

## Known issues

All blocks:

- In simulation from a random start state, a reset synchronizer that starts
  low has no falling edge when `rst_n` falls, so the flops behind it take the
  reset at the first clock edge and the outputs show their random start values
  until then. Silicon flops clear on the level of the reset, so this belongs to
  the simulation model. The tests check the outputs from the first edge on.
- The equivalence check of `make pnr` matches registers by behaviour and runs
  without the clock and reset glitch rule, which stops on the reset
  synchronizer. Glitches on those nets are not looked for.
- `make pnr` has no sign-off DRC or LVS deck for ASAP7 beyond the flow's own
  router check, and the gate-level tests run without SDF delays. Hold slack at
  the fast corner is met with little margin (+17.9 ps receive, +16.0 ps
  transmit, +18.7 ps replication).

Receive block:

- A burst confined to the preamble and SMD octets is outside every CRC, as in
  Clause 99 itself. The campaign injects 348 such bursts and counts them apart.
  A burst that turns one valid SMD or frag-count code into another (the codes
  differ in at least four bits) moves a frame to another class or frame number
  with its data intact, and such a frame can be delivered good.
- A non-final fragment whose mCRC is turned into the FCS, followed by a
  continuation that vanishes from the line without any trace, is released good
  with the fragments received. No receiver can tell it from a real frame. A
  lost mPacket on XGMII leaves line errors, which the design does act on.
- Two mutation rows are waived, the most the project allows.
- The packer takes the residue count behind a word from the open alone. This
  is right only because mms_asm never sends a close without an open together
  with an append or a fragment end, which is a bound assertion and a proved
  lemma of the reassembly proofs. A sequential equivalence check of that
  change against the unit before it, by register names, failed 6 of 168
  partitions on states that break this fact, and a miter proof from reset
  took the fact as an assumption.
- Random traffic never reached an oversize cut by the partial beat at the end
  of a non-final fragment. Only the directed fragment-end tests do.

Transmit block:

- The express delay bound and HOLD_ADVANCE hold only while p_active was high
  at the start of the fragment on the line. A preemptable frame sent as SMD-E
  (preemption not active) is never broken and can hold the line for up to
  16,383 octets.
- A time jump costs up to one cycle time plus 2,000 ns of schedule: the gates
  stand at `ADMIN_GATE_STATES` with hold low until the next list cycle start
  past the new time plus 2,000 ns, up to about 1 s with the longest cycle time
  allowed. Resuming inside the running list cycle would need the entry offsets
  as prefix sums. Hold starts low at the restart, as at any switch.
- After a small step forward of `ptp_time` (up to 1,000 ns), the passed events
  take effect one at least every 20 cycles, in time order. A list whose events
  fall due faster than that (entries near the 64 ns minimum) never catches up,
  and if `ptp_time` advances by more than about 9 ns per cycle, events at the
  minimum interval come late, still in order.
- Hold at a switch or restart (low, unless entry 0 is Set-And-Hold-MAC) is
  checked in simulation only, by the bound checker and the gate model. No
  gate proof states it.
- The time jump proof is a bounded check of 22 cycles, shorter than a restart.
  Restart and switch times after a jump are checked in simulation only.
  gcl_events and gcl_reach took 144 s and 259 s of the formal job limit of
  420 s in `make formal` on an otherwise idle machine, and 790 s and 1,083 s
  (past the limit) at a load of about 40 on 8 cores.
- A commit's switch time is known only when the start-time unit has computed
  it, up to 91 cycles after the commit (about 188 after a jump, for a commit
  accepted while the restart time is computed). Small forward steps of
  `ptp_time` in that window can pass the switch time before it is known, and
  the switch would then come only once it is known. This was found by reading
  the design, not in simulation. The specification gives no bound for this case,
  the model takes the switch time as known at once, and no test makes such
  steps.
- A gate disable in the same cycle as a switch installs the pending list, and
  its copy-back runs, before the list stops.
- The testbench's gate model takes a switch in its cycle t even when earlier
  events of the old list push it n cycles later. After a `GATE_EN` clear that
  completes at edge t + 1 to t + n it expects the new list in `STATUS` and the
  `OPER_*` registers, where the block drops the commit as the specification
  says. No test is aimed at that window.
- The loopback matches frames by content, so identical short padded frames
  are interchangeable, and its hold check cannot see preemptable frames sent
  as SMD-E, which the specification exempts. With link losses on both ports, a
  verify that reaches a transmitter whose own link is down goes unanswered and
  is sent again after `VERIFY_TIME`, so `VERIFY` is checked within a range
  (one after reset and one per loss, plus at most one per such verify), while
  `RESPOND` is checked exactly against the verify pulses seen with `link_up`
  high.
- The directed link-loss tests (`test-tx-link-*`) plan every loss in a frame
  started on a quiet line and broken only by 64-octet express frames or by
  hold at the first breakable word. Losses next to other break points, and in
  frames broken three or more times, are reached only by the random
  `test-tx-link-flap-*` runs, which are checked against the model.
- The merge proofs run on copies with 4-entry buffers and the 60-octet figures
  scaled to 12. The gate events are a bounded check of 30 cycles.

Frame replication and elimination block:

- The buffer proofs run on copies with 8-beat buffers and 4 descriptors, and
  leave out progress, the host egress output stage (beat queue, stripping and
  m_rcv), which frames an egress skips in discard mode, the closing beat of a
  cut frame and the R-TAG sequence number, which are checked in simulation
  only. The discard-mode order proof has no concurrent assertion in
  simulation, because the send checker stops at discard mode. What leaves m_a and
  m_b is a bounded check of 15 cycles, and the record proof runs outside CI,
  because it takes about 6 minutes alone and 20 on a loaded machine.
- The engine's close-order queue was never seen full in simulation: the ports
  reached 63 of its 64 entries, because a decided frame keeps its descriptor
  until its release. Whether 64 can be reached was not proved, and its cover
  point is left out with that reason.
- The register files have one Liberty view, which times them at both corners,
  and the layout places them in columns with metal-5 strips over their pin
  edges, because a third of their metal-4 pins lie 0.024 um from their own
  power straps. The clock tree has about 270 ps of skew, so hold repair adds
  about 5,700 buffers.
- After discard mode ends, the skip of the frames committed up to then is
  bounded at 33 cycles by reasoning and by the bound checker in the runs made.
  No test queues all 32 descriptors behind a short discard mode.
- A send egress sends one beat per cycle with no idle cycle between frames
  only while the frames it reaches all go to the same ports. With A-only and
  B-only frames interleaved it can idle, because it reads rows that hold only
  one of its beats and passes over the other port's descriptors one per cycle.
- The install epoch has two bits, so a frame that was looked up before four
  installs of its entry, and is still in a port, is handled as a frame of the
  new stream. The specification states this limit.
- After a reset of a stream, LOST counts the empty history positions behind its
  first frame as lost, as the vector recovery algorithm in the specification
  is written. That rule was not checked against the text of IEEE 802.1CB-2017,
  which is not on this machine.
- The m_rcv latency bound holds only when no command, counter read or timer
  expiry of the frame's own stream is applied near its close. Each one can add
  up to 3 cycles, as the specification states.
- The testbench takes about 11 CPU minutes to build in Verilator, most of it in
  the one file of the test process, which is built at -O0. The stall tests
  run close to the model's limit of 256 open no-room outcomes, and
  `test-frer-pipeline-wait` and `test-frer-release-wrap` still draw other
  stimulus in Verilator than in the simulator, because each forks two
  processes that draw at the same edge. Both pass in both.
- The specification gives a port counter 16 cycles from the frame's close
  only when no other frame event waits, and no release time for a send frame
  with an empty egress mask. The testbench allows a port counter event 4 more
  cycles for each frame event that may wait ahead of it, up to 63, and takes
  such a send frame as released 4 cycles after its commit. Both are the
  testbench's own bounds.
