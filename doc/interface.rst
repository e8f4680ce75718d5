Halloysite-MMS receive block: interface specification
######################################################

mms_rx receives one Ethernet port as a stream of 32-bit XGMII-style words and
delivers express frames and reassembled preemptable frames on two AXI4-Stream
masters. Everything in this document is visible at the ports and registers and
is what the reference model and the tests are written from. Where this document
and the RTL disagree, this document decides which one is fixed.

The block has one clock (``clk``, 312.5 MHz) and one active-low asynchronous
reset (``rst_n``). In this document, *cycle n* is the clock period that ends at
rising edge n, and a value is *sampled in cycle n* when it is taken at edge n.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 312.5 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low (see Reset)
   * - ``xgmii_rxd``
     - in
     - 32
     - receive word, lane n in bits 8n+7..8n, lane 0 first on the line
   * - ``xgmii_rxc``
     - in
     - 4
     - control flag per lane, bit n for lane n
   * - ``xgmii_rx_dv``
     - in
     - 1
     - the word is taken in every cycle in which this strobe is high
   * - ``ptp_time``
     - in
     - 64
     - 802.1AS time, ``{seconds[31:0], nanoseconds[31:0]}``, nanoseconds below 10^9
   * - ``m_exp_tvalid``, ``m_exp_tready``
     - out, in
     - 1, 1
     - express stream handshake
   * - ``m_exp_tdata``, ``m_exp_tkeep``
     - out
     - 32, 4
     - express data, byte n in bits 8n+7..8n, first octet in byte 0
   * - ``m_exp_tlast``, ``m_exp_tuser``
     - out
     - 1, 72
     - end of frame, ``{timestamp[63:0], status[7:0]}``
   * - ``m_pre_*``
     - as above
     - as above
     - preemptable stream, same signals as the express stream
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB3 control
   * - ``paddr``, ``pwdata``
     - in
     - 12, 32
     - APB3 byte address and write data
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB3 read data, ready and error
   * - ``vr_verify_rcvd``, ``vr_respond_rcvd``
     - out
     - 1 each
     - one-cycle pulses to the local transmitter

Line input
==========

Words and rates
---------------

A word is taken in every cycle in which ``xgmii_rx_dv`` is high. At 10 Gb/s the
strobe is always high. At 5, 2.5 and 1 Gb/s it is high in one cycle out of every
P = 2, 4 and 10 cycles, with a constant period and any phase. Words presented
while the strobe is low are ignored. The strobe period is not configured; the
block simply follows the strobe. Line time in this document is counted in
*accepted words*.

The control characters are the usual XGMII ones: idle 0x07, start 0xFB,
terminate 0xFD, error 0xFE and sequence 0x9C, each with its ``xgmii_rxc`` bit
set. A lane with its ``xgmii_rxc`` bit clear is a data octet.

mPackets
--------

An mPacket starts with a start character in lane 0 and ends at the next
terminate. The word with the start is W0, the next one W1, and data begins in
lane 0 of W2. Octets run in lane order within a word and word by word.

.. list-table:: Ending an mPacket
   :header-rows: 1
   :widths: 45 55

   * - what is seen inside an mPacket
     - outcome
   * - terminate in lane k of a word
     - the mPacket ends after lanes 0..k-1 of that word; the rest of the word is ignored
   * - error character, idle, sequence or any other control character except start, in lane k
     - the mPacket ends after lanes 0..k-1 with the *error tag*
   * - start character in lane 0
     - the mPacket ends after the previous word with the error tag, and a new mPacket starts with this word
   * - start character in lane 1, 2 or 3
     - the mPacket ends after lanes 0..k-1 with the error tag

A word with a terminate in lane 0 ends the mPacket after the previous word, so
the previous word is its last, with four octets. Whatever follows the ending
character in the same word is ignored, a start included, so ``I I S D`` ends an
open mPacket at the idle and neither opens an mPacket nor counts an alignment
error. An mPacket ended by the error
tag is treated exactly like one ended by a terminate at the same place, and its
frame gets PHY error status.

Outside an mPacket, data words, idle, terminate and error characters are
ignored. A start in lane 1, 2 or 3 outside an mPacket is an alignment error
(``ALIGN_ERR`` counts each such word). The line is then ignored, start
characters in lane 0 included, up to and including the next word after it that
holds an idle or a terminate character in any lane. A start outside lane 0 in
that word counts again and keeps the line ignored.

Out of reset the line is outside any mPacket, so whatever the line carries
(a PHY's random initial state included) is ignored until a start in lane 0.

Faults
------

A sequence ordered set is a word with the sequence character in lane 0 and
data in lanes 1 to 3. Lanes 1 to 3 of 0x00, 0x00, 0x01 are local fault and
0x00, 0x00, 0x02 remote fault. Local fault status is set when a local fault
ordered set is accepted and cleared after 128 consecutive accepted words
without one. Remote fault status behaves the same way. ``LINK_FAULT`` counts
each change of "local or remote fault set" from 0 to 1. Both follow the line
within 16 cycles of the word that changes them. Inside an mPacket a
sequence ordered set also ends the mPacket with the error tag.

Receive enable
--------------

When ``CTRL.RX_EN`` is 0 a start character does not open an mPacket, no
alignment error is counted, and the line is ignored apart from fault status. An mPacket already open when the bit
is cleared runs to its end.

Classification
==============

Every mPacket is classified from W0 and W1. The preamble octets are lanes 1 to
3 of W0 and lanes 0 and 1 of W1, and must all be 0x55. Lane 2 and lane 3 of W1
select the class.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - W1 lane 2
     - W1 lane 3
     - class
   * - 0x55
     - SMD-E 0xD5
     - express
   * - 0x55
     - SMD-S0..S3 0xE6, 0x4C, 0x7F, 0xB3
     - start of a preemptable frame, frame number x = 0..3
   * - 0x55
     - SMD-V 0x07 or SMD-R 0x19
     - verify or respond
   * - SMD-C0..C3 0x61, 0x52, 0x9E, 0x2A
     - frag count 0xE6, 0x4C, 0x7F, 0xB3 for 0..3
     - continuation with frame number x = 0..3 and frag count 0..3
   * - 0x55
     - any other value
     - reject, unknown SMD
   * - SMD-C value
     - any other value
     - reject, unknown frag count
   * - any other value
     - any
     - reject, unknown SMD

An mPacket is also rejected for these reasons, which take precedence in this
order over the ones in the table:

1. It is *short*: it ends before four octets have followed W1, so its trailer is
   incomplete. This includes an mPacket that ends in W0 or W1.
2. Its preamble is bad.
3. It is an SMD-S or SMD-C mPacket and ``CTRL.PRE_EN`` was 0 at its start
   (reason *disabled*).

A rejected mPacket delivers nothing. Its counter is ``SHORT``, ``BAD_PREAMBLE``
or, for unknown SMD, unknown frag count and disabled, ``SMD_ERR``.

Trailer and verdict
===================

The last four octets of every mPacket are its trailer, and the octets from W2
up to the trailer are its data. The data length is the number of data octets,
zero or more. The CRC is CRC-32 as in IEEE 802.3 Clause 3, which is what
zlib's ``crc32`` returns, and a 32-bit CRC value c is sent low octet first.

* The FCS of a run of octets is c = crc32 of those octets.
* The mCRC is the FCS XOR 0xFFFF0000 (in this zlib form), so it differs from the
  FCS in the last two trailer octets only.

Each mPacket gets a verdict by comparing its trailer with the FCS and the mCRC
of a CRC run: *final* if the trailer equals the FCS, *non-final* if it equals
the mCRC, and *bad* otherwise. The CRC run depends on the class.

* Express, verify and respond mPackets: the run is the mPacket's own data.
* An SMD-S mPacket starts a new preemptable run with its data.
* An SMD-C mPacket continues the preemptable run with its data, from wherever
  the last SMD-S or SMD-C mPacket left it, whatever happened to that mPacket and
  whatever other classes came in between. No other class, and no rejected
  mPacket, changes the preemptable run.

Example: a frame of 300 octets (FCS included) sent as SMD-S0 with 120 data
octets and SMD-C0 with the remaining 180 octets gives the first fragment the
trailer crc32(first 120 octets) ^ 0xFFFF0000 and the second the original FCS,
which equals crc32(all 296 data octets).

Express frames
==============

Each express mPacket is one frame. Its data octets are delivered in order on
the express stream. Its status is made from these conditions.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - status bit
     - condition
   * - FCS error
     - the verdict is not final (a non-final verdict, an mCRC trailer, is an FCS error here)
   * - runt
     - data length + 4 is below 64
   * - PHY error
     - the mPacket ended with the error tag
   * - oversize
     - the frame was cut, see below; the other bits are then clear
   * - good
     - none of the bits above is set

Oversize. ``MAX_LEN`` is latched at the mPacket's start. The frame is cut at the
first beat after which (octets delivered so far) + 4 exceeds the latched
maximum. That beat is delivered whole as the last beat with oversize status, and
the rest of the mPacket is dropped. A frame whose data length + 4 equals the
maximum is not oversize.

An express mPacket with no data octet delivers nothing. It is counted as its
status says, which always includes runt.

Latency. With the express buffer empty, the first beat of an express frame is
valid exactly 4P + 2 cycles after the cycle in which its start word is sampled,
where P is the strobe period: 6, 10, 18 and 42 cycles at 10, 5, 2.5 and 1 Gb/s.
This figure never depends on preemptable traffic, reassembly state or the
preemptable stream's backpressure. With ``m_exp_tready`` held high the express
stream takes every frame at full line rate.

Preemptable frames
==================

Preemptable frames arrive as an SMD-S mPacket followed by zero or more SMD-C
mPackets, with mPackets of any other class in between. The block keeps one
*assembly state*: idle, open, pending or discarding. In open, pending and
discarding it also holds the frame number x and the frag count f that the next
SMD-C of the frame must carry.

Events
------

The assembly state reacts to mPackets in line order. An SMD-S or SMD-C mPacket
acts when it is classified, and its verdict acts when it ends. Every other
class acts when it ends.

.. list-table:: Assembly rules
   :header-rows: 1
   :widths: 16 28 56

   * - state
     - event
     - outcome
   * - idle
     - SMD-S x
     - open a frame with x and f = 0, latch ``MAX_LEN`` and take the mPacket's timestamp
   * - idle
     - SMD-C
     - SMD error (``SMD_ERR``); the mPacket is dropped
   * - idle
     - reject, express, verify, respond, line error
     - no change
   * - open
     - SMD-C with frame number x and frag count f
     - accepted: f advances modulo 4 and the data is appended
   * - open
     - SMD-C with another frame number or frag count
     - the frame closes with assembly error; the mPacket is dropped; idle
   * - open
     - SMD-S
     - the frame closes with assembly error, and a new frame opens as from idle
   * - open
     - verdict non-final
     - stays open
   * - open
     - verdict final
     - pending
   * - open
     - verdict bad, or the error tag
     - the frame closes with FCS error (bad verdict) and PHY error (error tag); idle. The error tag wins over a final or non-final verdict
   * - open
     - reject, express, verify, respond, line error
     - no change
   * - pending
     - SMD-S
     - the frame is released, then a new frame opens as from idle
   * - pending
     - SMD-C, or a rejected mPacket
     - the frame closes with assembly error; an SMD-C is dropped; idle
   * - pending
     - line error
     - the frame closes with assembly error; idle
   * - pending
     - express, verify, respond
     - no change
   * - discarding
     - SMD-C with frame number x and frag count f
     - accepted and dropped; f advances modulo 4; a final, bad or error-tagged end goes to idle
   * - discarding
     - SMD-C with another frame number or frag count
     - dropped; idle
   * - discarding
     - SMD-S
     - a new frame opens as from idle
   * - discarding
     - reject, express, verify, respond, line error
     - no change

The verdict of an SMD-C mPacket that was dropped is ignored. In discarding,
the end of the fragment that was cut (which may be the SMD-S mPacket itself)
also follows the discarding rows.

A *line error* is an accepted word outside any mPacket that holds anything but
idle characters and a start in lane 0: a data octet, an error, terminate or
sequence character, a start in lane 1, 2 or 3, or any word ignored after an
alignment error. The word whose lane-0 character ends an mPacket belongs to
that ending and is not a line error. A line error is what a continuation leaves
on the line when its start character is damaged, so a pending frame must not be
released after one. While ``CTRL.RX_EN`` is 0 there are no line errors.

*Released* means the frame closes with good status, or with runt if its length
(all data octets + 4) is below 64. A frame reaches pending only through a final
verdict. A final verdict can also come from a 16-bit error on the last two
trailer octets of a non-final fragment, so pending holds the frame's last beat
until the next SMD-S shows that the frame really ended.

One case is beyond any receiver. If a non-final fragment's trailer is turned
into the FCS and the continuation that follows vanishes from the line without
a trace, the frame is released good with the fragments received. A lost
mPacket on XGMII leaves data, error or terminate characters, which are line
errors, so this needs a second fault of a kind the link does not produce.

Waits
-----

Two registers bound how long the assembly state waits for the line. Their
values are latched at every mPacket start, so a change made on a quiet line
applies from the next mPacket on. Both are counted by one *wait counter* in
accepted words. The counter restarts at 0 when
a non-express mPacket (any class but express) ends, and it does not advance
from the word after such an mPacket's W1 until that mPacket ends. Express
mPackets do not affect it.

* In open, when the counter reaches ``RESUME_TIMEOUT`` the frame closes with
  assembly error and is counted in ``PRE_TIMEOUT``; idle.
* In pending, when the counter reaches ``CONFIRM_WAIT`` and ``CONFIRM_WAIT`` is
  below ``RESUME_TIMEOUT``, the frame closes with unconfirmed status (runt also,
  when short), never good, and is counted in ``PRE_UNCONFIRMED``.
* In pending, when the counter reaches ``RESUME_TIMEOUT`` and ``CONFIRM_WAIT``
  is not below it, the frame is released. By then no continuation of the frame
  can still be due, because ``RESUME_TIMEOUT`` is set longer than the link
  partner's longest hold.
* In discarding, when the counter reaches ``RESUME_TIMEOUT`` the state goes to
  idle.

An expiry can take effect up to 16 accepted words after the counter reaches the
register value, so tests keep that margin on each side. A register value of 0
expires at once.

Length checks
-------------

The frame length is the sum of its accepted fragments' data octets, + 4. The
frame is cut at the first output beat after which (octets delivered so far) + 4
exceeds the ``MAX_LEN`` latched at SMD-S. That beat leaves as the last beat with
oversize status, and the assembly state goes to discarding for the rest of the
frame. Runt is checked only when a frame is released or closes unconfirmed.

Frames with no data
-------------------

A frame that closes before any data octet has been appended is not delivered,
but it is counted as its status says. An SMD-S mPacket with no data octet and a
final verdict closes at once as a runt, without passing through pending.

Preemptable enable
------------------

``CTRL.PRE_EN`` is sampled at each mPacket's start for classification, and SMD-S
and SMD-C mPackets that start while it is 0 are rejected as disabled. When the
bit is 0 and no non-express mPacket is being received, an open frame closes
with assembly error, a pending frame closes as unconfirmed, and discarding goes
to idle. An mPacket whose header has not been classified yet counts as being
received, because it may be a continuation of the open frame. The waits'
expiries wait for the header in the same way.

Status of a closed frame
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - how the frame closed
     - status bits
   * - released
     - good, or runt
   * - confirm wait expired
     - unconfirmed, plus runt when short
   * - bad verdict or error tag on a fragment
     - FCS error if the verdict was bad, PHY error if the error tag was set
   * - assembly error, resume timeout, an open frame when the preemptable enable is cleared
     - assembly error
   * - cut at the maximum length
     - oversize

A frame that closes early carries every data octet appended to it, the octets of
a fragment that ended bad included, so an aborted frame ends with whatever the
realigner held. The length check applies to that last beat too, and when it
fires the status is oversize in place of the close status.

A frame's timestamp is that of its SMD-S mPacket. Frames leave in the order of
their SMD-S mPackets. Preemptable frames have no fixed latency.

Verify and respond
==================

A rejected mPacket is never a verify or respond mPacket, so a short one or one
with a bad preamble counts only as a reject. A verify (or respond) mPacket is *good* when ``CTRL.VR_EN`` was 1 at its start,
it did not end with the error tag, its data length is exactly 60 and its verdict
is non-final (its trailer is the mCRC of its own 60 data octets). The data
values are not checked. A good one pulses ``vr_verify_rcvd`` (or
``vr_respond_rcvd``) high for exactly one cycle, no later than 2P + 6 cycles
after the word holding its terminate is sampled, sets the sticky status bit and
counts in ``VERIFY_GOOD`` (``RESPOND_GOOD``). With ``CTRL.VR_EN`` at 1 any other
verify (respond) mPacket counts in ``VERIFY_BAD`` (``RESPOND_BAD``). With it at
0 they are not counted and never pulse. Verify and respond mPackets never reach
a client.

Output streams
==============

Both streams follow AXI4-Stream. Once ``tvalid`` is high it stays high, and
``tdata``, ``tkeep``, ``tlast`` and ``tuser`` stay constant, until a cycle in
which ``tready`` is high. Every beat but the last of a frame carries four
octets (``tkeep`` = 0xF). The last beat carries 1 to 4 octets from byte 0
(``tkeep`` = 0x1, 0x3, 0x7 or 0xF). FCS and mCRC octets are never delivered.

``tuser[71:8]`` is the frame's timestamp on every beat. ``tuser[7:0]`` is the
status on the last beat and zero on every other beat.

.. list-table:: Status bits
   :header-rows: 1
   :widths: 12 22 66

   * - bit
     - name
     - meaning
   * - 0
     - good
     - set only when every other bit is clear
   * - 1
     - FCS error
     - a trailer was bad (express: not the FCS)
   * - 2
     - runt
     - frame length below 64 octets
   * - 3
     - oversize
     - cut at the maximum frame length
   * - 4
     - PHY error
     - an mPacket of the frame ended with the error tag
   * - 5
     - truncated
     - cut by the output buffer; no other bit is set
   * - 6
     - assembly error
     - preemptable only, see the assembly rules
   * - 7
     - unconfirmed
     - preemptable only, the confirm wait expired

The two streams are independent. Backpressure on one never affects the other,
and the order in which the two streams present frames relative to each other is
free.

Timestamps
----------

``ptp_time`` is sampled in the same cycle as each start word. The frame's
timestamp is that value plus the signed ``TS_OFFSET`` in nanoseconds, with the
nanoseconds wrapped into 0 to 10^9 - 1 and the carry or borrow applied to the
seconds, which wrap modulo 2^32. ``TS_OFFSET`` is latched at the mPacket's start
and its magnitude must be below 10^9.

Example: ptp_time {5, 999 999 990} with ``TS_OFFSET`` = 25 gives {6, 15}; with
``TS_OFFSET`` = -999 999 995 it gives {4, 999 999 995}.

Output buffer
-------------

Each stream has a buffer of 32 beats. Its *occupancy* is the number of beats
written into it and not yet taken by the client, the beat on the port included,
as it stands before the transfer at the same clock edge. A beat arriving from
the frame logic is handled as follows.

1. The first beat of a frame that finds occupancy 32 is dropped with the whole
   frame, which is counted once in ``EXP_DROP`` or ``PRE_DROP``.
2. A beat that is not the last of its frame and finds occupancy 31 is written
   as the last beat, with status truncated alone and the frame's timestamp. The
   rest of the frame is discarded, and the frame is counted once in
   ``EXP_TRUNC`` or ``PRE_TRUNC``.
3. Any other beat is written.

The frame counters (good, FCS error and so on) count frames as the frame logic
closes them, before the buffer, so a frame that closes good and is then
truncated counts in both ``*_GOOD`` and ``*_TRUNC``.

Registers
=========

The APB3 slave has no wait states: ``pready`` is high whenever the block is out
of reset. ``paddr[1:0]`` is ignored. A read of an unmapped address returns 0
with ``pslverr``; a write to an unmapped address or to a read-only register is
ignored with ``pslverr``. Reserved bits read 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 20 10 18 42

   * - address
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4D5201
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000007
     - bit 0 ``RX_EN``, bit 1 ``PRE_EN``, bit 2 ``VR_EN``
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - writing 1 to bit 0 clears every counter; reads 0
   * - 0x00C
     - ``MAX_LEN``
     - RW
     - 1522
     - bits 13:0, maximum frame length in octets, FCS included
   * - 0x010
     - ``TS_OFFSET``
     - RW
     - 0
     - signed nanoseconds added to every timestamp
   * - 0x014
     - ``CONFIRM_WAIT``
     - RW
     - 0xFFFFFF
     - bits 23:0, accepted words
   * - 0x018
     - ``RESUME_TIMEOUT``
     - RW
     - 0x00FFFF
     - bits 23:0, accepted words
   * - 0x01C
     - ``STATUS``
     - RO, W1C
     - 0
     - bit 0 local fault now, bit 1 remote fault now (RO); bits 2 and 3 their sticky copies, bit 4 verify received, bit 5 respond received (W1C)
   * - 0x100 + 4i
     - counter i
     - RO
     - 0
     - see below, i = 0 to 28

``CMD`` is write-only: a write is not an error and a read returns 0 without
error. A sticky bit is set in every cycle in which its condition holds (for a
fault, while the fault is present), so a clear while the fault is still present
has no lasting effect. A set and a write-1 clear in the same cycle leave the bit
set.

Configuration changes take effect at the next mPacket start. A write that
completes at edge w applies to every mPacket whose start word is sampled at
edge w + 4 or later, and never to one whose start word was sampled before edge
w - 4P - 2. An mPacket that starts between the two may see the old or the new
value.
A preemptable frame keeps the ``MAX_LEN`` latched by its SMD-S for all its
fragments, and ``PRE_EN`` has the additional effect described under Preemptable
frames.

Counters
--------

Every counter is 32 bits, read-only, and wraps. Writing 1 to ``CMD`` bit 0
clears them all at the edge that completes the write. Events in the same cycle
as the clear are counted after it, so the counter then reads the number of
those events. Two events on one counter in one cycle both count.

.. list-table::
   :header-rows: 1
   :widths: 6 10 24 60

   * - i
     - address
     - name
     - counts
   * - 0
     - 0x100
     - ``EXP_GOOD``
     - express frames closed good
   * - 1
     - 0x104
     - ``EXP_FCS_ERR``
     - express frames closed with FCS error
   * - 2
     - 0x108
     - ``EXP_RUNT``
     - express frames closed with runt, including those with no data octet
   * - 3
     - 0x10C
     - ``EXP_OVERSIZE``
     - express frames cut at the maximum length
   * - 4
     - 0x110
     - ``EXP_PHY_ERR``
     - express frames closed with PHY error
   * - 5
     - 0x114
     - ``EXP_TRUNC``
     - express frames truncated by the output buffer
   * - 6
     - 0x118
     - ``EXP_DROP``
     - express frames dropped whole by the output buffer
   * - 7
     - 0x11C
     - ``PRE_GOOD``
     - preemptable frames closed good
   * - 8
     - 0x120
     - ``PRE_FCS_ERR``
     - preemptable frames closed with FCS error
   * - 9
     - 0x124
     - ``PRE_RUNT``
     - preemptable frames closed with runt
   * - 10
     - 0x128
     - ``PRE_OVERSIZE``
     - preemptable frames cut at the maximum length
   * - 11
     - 0x12C
     - ``PRE_PHY_ERR``
     - preemptable frames closed with PHY error
   * - 12
     - 0x130
     - ``PRE_TRUNC``
     - preemptable frames truncated by the output buffer
   * - 13
     - 0x134
     - ``PRE_DROP``
     - preemptable frames dropped whole by the output buffer
   * - 14
     - 0x138
     - ``PRE_UNCONFIRMED``
     - preemptable frames closed unconfirmed
   * - 15
     - 0x13C
     - ``PRE_TIMEOUT``
     - open preemptable frames closed by the resume timeout
   * - 16
     - 0x140
     - ``SMD_ERR``
     - mPackets rejected for unknown SMD, unknown frag count or disabled, and SMD-C mPackets in idle
   * - 17
     - 0x144
     - ``ASM_ERR``
     - preemptable frames closed with assembly error
   * - 18
     - 0x148
     - ``ASM_OK``
     - preemptable frames released good that had at least one accepted SMD-C
   * - 19
     - 0x14C
     - ``FRAG_RX``
     - SMD-C mPackets received (not rejected), whatever their outcome
   * - 20
     - 0x150
     - ``VERIFY_GOOD``
     - good verify mPackets
   * - 21
     - 0x154
     - ``VERIFY_BAD``
     - other verify mPackets, while ``VR_EN`` is 1
   * - 22
     - 0x158
     - ``RESPOND_GOOD``
     - good respond mPackets
   * - 23
     - 0x15C
     - ``RESPOND_BAD``
     - other respond mPackets, while ``VR_EN`` is 1
   * - 24
     - 0x160
     - ``ALIGN_ERR``
     - words with a start outside lane 0, outside an mPacket
   * - 25
     - 0x164
     - ``CODE_ERR``
     - mPackets ended with the error tag, of any class, rejected ones included
   * - 26
     - 0x168
     - ``BAD_PREAMBLE``
     - mPackets rejected for a bad preamble
   * - 27
     - 0x16C
     - ``SHORT``
     - mPackets rejected as short
   * - 28
     - 0x170
     - ``LINK_FAULT``
     - changes of "local or remote fault" from clear to set

A counter reflects an event no later than 32 cycles after the end of the
mPacket, the expiry or the buffer decision that caused it.

Reset
=====

``rst_n`` resets the whole block asynchronously and is released inside the
block through a two-stage synchronizer. Let edge r be the first rising edge of
``clk`` at which ``rst_n`` is sampled high. The logic leaves reset after edge
r + 1, so a start word sampled at edge r + 2 is the first to be taken.
``pready`` rises after edge r + 1, so the first APB access to complete is one
whose access phase is sampled at edge r + 2. A master that starts its setup
phase in the first cycle after reset (sampled at edge r + 2) completes at edge
r + 3.

While ``rst_n`` is low and up to edge r + 1, ``m_exp_tvalid``, ``m_exp_tlast``,
``m_pre_tvalid``, ``m_pre_tlast``, ``pready``, ``pslverr``, ``vr_verify_rcvd``
and ``vr_respond_rcvd`` are low and
the line is ignored. A reset discards every frame in flight, the contents of
both buffers, the assembly state, the counters and the registers, which return
to their reset values. ``rst_n`` is also the reset of the two AXI4-Stream
clients and of the APB master, so a client drops a frame cut by the reset.
After reset the line is outside any mPacket, as described under Line input.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - counter clear and a counter event in the same cycle
     - the event counts after the clear
   * - two events on one counter in one cycle (``SMD_ERR`` from a reject and from an SMD-C in idle)
     - both count
   * - sticky status set and write-1 clear in the same cycle
     - the bit stays set
   * - a register write while an mPacket is being received
     - the mPacket keeps the value it latched at its start; ``PRE_EN`` also acts between fragments
   * - ``MAX_LEN`` changed between fragments of a preemptable frame
     - the frame keeps the value latched at SMD-S
   * - a buffer write and a client transfer at one edge
     - the write sees the occupancy before the transfer
   * - frames on the express and preemptable streams
     - their relative order is free
   * - ``PRE_EN`` cleared in the cycle in which the resume timeout expires
     - the enable wins: the frame closes with assembly error and ``PRE_TIMEOUT`` does not count
   * - two closes of one kind (two runts, say) in one cycle
     - both count, the second up to one cycle later
   * - a frame's release and the next SMD-S
     - the released frame's last beat leaves before any beat of the new frame
