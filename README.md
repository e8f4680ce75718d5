# Halloysite-MMS receive block

mms_rx is the receive side of an IEEE 802.3br MAC merge sublayer (Clause 99)
for 1 to 10 Gb/s Ethernet. It takes a 32-bit XGMII-style word stream, checks
every mCRC and FCS, reassembles preempted frames and delivers express and
preemptable frames on two AXI4-Stream masters. Express frames leave at a fixed
latency of 6 cycles at 10 Gb/s. It is written in Verilog-2005 for one clock of
312.5 MHz in ASAP7.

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
```

## Features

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

The interface specification is `doc/interface.rst`, the design notes
`doc/design.rst`, the verification plan `doc/verification_plan.rst`, the
review results `doc/design_review.rst` and the protocol model
`doc/protocol_model.rst`.

## Running

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make test` | unit and top-level tests, prints `test: N passed, M failed` |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants` | every mutation row against its test |
| `make formal` | SymbiYosys proofs on mms_asm |
| `make coverage` | line and branch coverage of the RTL in Verilator |
| `make synth` | synthesis and timing at the ASAP7 slow corner |
| `make pnr` | layout at both corners, equivalence and a gate-level test |
| `make model` | the Murphi model of the fragment protocol |

CI runs `.ci/run`, which installs what it needs and runs lint, test, elab,
mutants, formal and coverage. The tools behind each step, with versions, are
listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| express latency at 10, 5, 2.5, 1 Gb/s | 6, 10, 18, 42 cycles, no variation | 6, 10, 18, 42 (min equals max over 160 to 162 frames each, with preempted traffic and backpressure on the preemptable stream) | `make test` (`test-top-latency-*`) |
| back-to-back minimum frames and fragments at minimum gap, tready high | every frame, one beat per word | 118 express and 140 preemptable frames at each rate, all good, no truncation or drop | `make test` (`test-top-throughput-*`) |
| error campaign | every burst of 32 bits or less detected | 20,000 fragments, 2,050 of 2,050 frames damaged by bursts of 1 to 32 bits detected, 476 of 476 longer, no undetected pattern | `make test` (`test-top-campaign`) |
| line and branch coverage of the RTL | 90% | 296 of 296 lines, 266 of 268 branches | `make coverage` |
| test plan cover points | every reachable bin | 255 of 255, with 6 bins the specification rules out ignored, each with its reason | `make coverage` |
| mutants | every row killed or proved equivalent, at most two waived | 29 of 31 killed, 2 waived with reasons | `make mutants` |
| formal proofs on mms_asm | all pass | 7 of 7 (2 unbounded, 5 bounded at 22 or 32 cycles) | `make formal` |
| synthesis, ASAP7 slow corner, 3.2 ns | no negative slack | +67.3 ps, 29,433 cells, 4,770 um2 | `make synth` |
| layout at the slow and fast corners | routed, no DRC, no negative setup or hold slack, equal to the RTL | 33,698 cells at 49% utilisation, all 34,437 nets routed, 0 DRC lines; setup +694.9 / +977.0 ps and hold +55.6 / +19.1 ps at the slow / fast corner; routed netlist proved equal to the RTL; gate-level smoke test from X passes | `make pnr` |
| fragment protocol model | no violation | 3 runs hold, up to 4,005,194 states | `make model` |

## Known issues

- A burst confined to the preamble and SMD octets is outside every CRC, as in
  Clause 99 itself. The campaign injects 348 such bursts and counts them apart.
  A burst that turns one valid SMD or frag-count code into another (the codes
  differ in at least four bits) moves a frame to another class or frame number
  with its data intact, and such a frame can be delivered good.
- A non-final fragment whose mCRC is turned into the FCS, followed by a
  continuation that vanishes from the line without any trace, is released good
  with the fragments received. No receiver can tell it from a real frame. A
  lost mPacket on XGMII leaves line errors, which the design does act on.
- The equivalence check of `make pnr` matches registers by behaviour and runs
  without the clock and reset glitch rule, which stops on the reset
  synchronizer. Glitches on those nets are not looked for.
- `make pnr` has no sign-off DRC or LVS deck for ASAP7 beyond the flow's own
  router check, and the gate-level test runs without SDF delays.
- Five of the seven formal properties are bounded (22 and 32 cycles). A frame
  whose frag count wraps past 3 needs about 30 cycles, so it is checked in
  simulation only.
- Two branches of mms_crc, the length saturation of an mPacket longer than
  65,535 octets, are not reached by any test.
- The mutation draws pooled the units, so mms_exp has one row of 31. Two
  rows are waived, the most the project allows.
- mms_asm's own testbench has a model written together with the RTL, so it is
  not independent. The top-level model is.
