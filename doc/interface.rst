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
that word counts again and keeps the line ignored. Inside the ignored run,
every word with a start in lane 1, 2 or 3 counts in ``ALIGN_ERR`` too.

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
frame. The partial last beat of a fragment counts at the fragment's end. When
it passes the maximum at a final verdict, the frame is cut there with oversize
status and, following the discarding rows, goes to idle instead of pending.
Runt is checked only when a frame is released or closes unconfirmed.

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
     - 0x4D4D5210
     - block identifier: bits 31:16 are 0x4D4D, bits 15:8 0x52 for the receive block, bits 7:4 the major and bits 3:0 the minor version (1.0)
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


Halloysite-MMS transmit block: interface specification
######################################################

mms_tx is the transmit side of the MAC merge sublayer. It takes express and
preemptable frames on two AXI4-Stream slaves, appends the FCS to every frame and
the mCRC to every non-final fragment, preempts preemptable frames for express
frames and for the hold of an IEEE 802.1Qbv gate schedule, runs the verify and
respond process of IEEE 802.3 Clause 99, and drives a 32-bit XGMII-style word
stream. It is usable alone. It shares with mms_rx the Clause 99 encodings given
in the receive part (Classification, Trailer and verdict), and the chip joins
the two blocks only through the verify and respond pulses of the local receiver.

This part follows the conventions of the receive part. There is one clock
(``clk``, 312.5 MHz) and one active-low asynchronous reset (``rst_n``). *Cycle
n* is the clock period that ends at rising edge n, and a value is *sampled in
cycle n* when it is taken at edge n. Octets run in lane order within a word, and
lane n is bits 8n+7..8n. Everything here is visible at the ports and registers
and is what the reference model and the tests are written from. Where this part
and the RTL disagree, this part decides which one is fixed.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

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
     - asynchronous reset, active low, also the reset of both clients and of the APB master (see Reset)
   * - ``s_exp_tvalid``, ``s_exp_tready``
     - in, out
     - 1, 1
     - express stream handshake
   * - ``s_exp_tdata``, ``s_exp_tkeep``
     - in
     - 32, 4
     - express data, octet n of the beat in bits 8n+7..8n, first octet in byte 0
   * - ``s_exp_tlast``, ``s_exp_tuser``
     - in
     - 1, 16
     - end of frame, and ``tuser`` with the length on the first beat and the abort bit on the last (see Client streams)
   * - ``s_pre_*``
     - as above
     - as above
     - preemptable stream, same signals as the express stream
   * - ``xgmii_txd``
     - out
     - 32
     - transmit word, lane n in bits 8n+7..8n, lane 0 first on the line
   * - ``xgmii_txc``
     - out
     - 4
     - control flag per lane, bit n for lane n
   * - ``xgmii_tx_dv``
     - in
     - 1
     - the PHY takes the word on ``xgmii_txd``/``xgmii_txc`` at every edge at which this strobe is sampled high
   * - ``ptp_time``
     - in
     - 64
     - 802.1AS time, ``{seconds[31:0], nanoseconds[31:0]}``, nanoseconds below 10^9
   * - ``link_up``
     - in
     - 1
     - the PCS has link
   * - ``vr_verify_rcvd``, ``vr_respond_rcvd``
     - in
     - 1 each
     - one-cycle pulses from the local receiver: a good verify or respond mPacket arrived
   * - ``gate_states``
     - out
     - 8
     - 802.1Qbv gate states of the eight traffic-class queues, bit n for queue n, 1 = open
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

Client streams
==============

Format
------

Each stream carries whole frames without FCS. Every beat but the last of a
frame has ``tkeep`` = 0xF, and the last beat has 0x1, 0x3, 0x7 or 0xF, so it
carries 1 to 4 octets from byte 0. ``tuser[13:0]`` on the first beat is the
frame length L in octets without FCS (1 to 16383). ``tuser[15]`` on the last
beat is the abort bit. ``tuser`` is ignored on every other beat, and
``tuser[14]`` is always ignored. A one-beat frame carries both fields.

A beat is taken at an edge that samples ``tvalid`` and ``tready`` high. Each
class has a buffer of 32 beats. ``s_exp_tready`` (``s_pre_tready``) comes from
a register and is high in cycle n + 1 exactly when fewer than 32 beats are
stored in its buffer after edge n. A beat is stored from the edge that takes it
up to the edge that ends the decision step that uses it, or the step that
flushes it. Beats that the block drops (see Length errors and Underrun) are
taken but not stored.

Once a frame has started on the line the block needs one beat per line word, so
a client should deliver a frame's beats without pauses once it has offered it.
Pauses before the start rule is met are harmless.

Start rule
----------

Frames are sent cut-through. A frame is *offered* in cycle c when its first
beat is at the head of its buffer and either its last beat (or a beat with a
length error) or at least ``START_WORDS`` of its beats, for that class, were
taken at edges up to and including c - 2. The first beat of a frame is at the
head once every earlier frame of its class has been sent, dropped or flushed.
The gap after a frame gives the buffer time to bring the next one to the head,
so the next frame of a class can start at the first boundary after the
previous one when its start rule is met by then.
``START_WORDS`` is 2 for express and 8 for preemptable after reset.

Length errors
-------------

A beat is a *length-error beat* in any of these cases:

1. a beat that is not last and has ``tkeep`` other than 0xF;
2. a last beat with ``tkeep`` other than 0x1, 0x3, 0x7 or 0xF;
3. a first beat whose length field is 0;
4. a last beat after which the frame's octet total differs from L;
5. a beat that is not last and after which the octet total reaches or passes L.

The length-error beat takes the place of the frame's last beat, and the later
beats of that frame up to and including the client's last beat are taken and
dropped. On the line the frame ends with an error end in the word that the
length-error beat would have filled (see Frame ends). A frame whose first beat
is a length-error beat sends nothing and counts only in ``EXP_LEN_ERR`` or
``PRE_LEN_ERR``.

Line output
===========

Words and rates
---------------

The PHY takes a word in every cycle in which ``xgmii_tx_dv`` is high. At
10 Gb/s the strobe is always high. At 5, 2.5 and 1 Gb/s it is high in one cycle
out of every P = 2, 4 and 10, with a constant period and any phase.
``xgmii_txd`` and ``xgmii_txc`` change only at an edge at which the strobe is
sampled high, so every word is taken exactly once. A cycle in which the strobe
is high is a *step*, and line time here is counted in steps (words).

Every word on the line is chosen in a step, its *decision step*, and taken by
the PHY at the fourth step after it. At 10 Gb/s a word chosen in cycle c is on
the pins in cycle c + 4 and taken at edge c + 4. The words of one mPacket are
chosen in consecutive steps and follow each other on the line without a gap.
The rules below (priority, breaks, underrun, hold) are stated at the decision
step, and the inputs they name are those of that cycle.

Out of reset and whenever no mPacket is sent the line carries idle words:
0x07 in every lane with ``xgmii_txc`` = 0xF.

mPackets
--------

An mPacket is a start word W0, a header word W1, its data words, and the words
that carry its trailer and terminate. W0 is always start 0xFB in lane 0 and
preamble 0x55 in lanes 1 to 3 (``xgmii_txd`` = 0x555555FB, ``xgmii_txc`` = 0x1).
W1 depends on the kind.

.. list-table:: Header word W1 (``xgmii_txc`` = 0)
   :header-rows: 1
   :widths: 34 12 12 12 12 18

   * - kind
     - lane 0
     - lane 1
     - lane 2
     - lane 3
     - trailer
   * - express frame, or a preemptable frame while preemption is not active
     - 0x55
     - 0x55
     - 0x55
     - SMD-E 0xD5
     - FCS
   * - first fragment of a preemptable frame, frame count x
     - 0x55
     - 0x55
     - 0x55
     - SMD-S\ *x*
     - mCRC, or FCS when it is the last
   * - continuation, frame count x, frag count f
     - 0x55
     - 0x55
     - SMD-C\ *x*
     - frag count *f*
     - mCRC, or FCS when it is the last
   * - verify
     - 0x55
     - 0x55
     - 0x55
     - SMD-V 0x07
     - mCRC
   * - respond
     - 0x55
     - 0x55
     - 0x55
     - SMD-R 0x19
     - mCRC

SMD-S0 to S3 are 0xE6, 0x4C, 0x7F, 0xB3, SMD-C0 to C3 are 0x61, 0x52, 0x9E,
0x2A, and frag count 0 to 3 is sent as 0xE6, 0x4C, 0x7F, 0xB3.

Data words carry the frame's octets in order from lane 0 of the word after W1,
four per word, so data word j holds octets 4j - 4 to 4j - 1 of the frame
(padding included, see Padding), or of the fragment for a continuation. Every
data word but the last of an mPacket carries four octets. The last carries
k = 1 to 4.

The trailer is computed as in the receive part. For a frame of data octets D
(padded), c = crc32(D) in zlib form and the FCS octets are c[7:0], c[15:8],
c[23:16], c[31:24] in that order. A fragment's mCRC is c' XOR 0xFFFF0000, where
c' is crc32 of every data octet of the frame from its first octet up to the end
of that fragment, so a preempted frame's FCS covers all its fragments. Verify
and respond mPackets use crc32 of their own 60 data octets. Call the trailer
octets T0 to T3. The trailer follows the last data octet directly, and the
terminate 0xFD follows the trailer.

.. list-table:: Last data word with k octets, and the words after it (d = data, T = trailer, ``xgmii_txc`` in hex)
   :header-rows: 1
   :widths: 8 28 32 32

   * - k
     - last data word
     - next word
     - word after that
   * - 4
     - d d d d (0x0)
     - T0 T1 T2 T3 (0x0)
     - 0xFD 0x07 0x07 0x07 (0xF)
   * - 3
     - d d d T0 (0x0)
     - T1 T2 T3 0xFD (0x8)
     - idle
   * - 2
     - d d T0 T1 (0x0)
     - T2 T3 0xFD 0x07 (0xC)
     - idle
   * - 1
     - d T0 T1 T2 (0x0)
     - T3 0xFD 0x07 0x07 (0xE)
     - idle

So the terminate sits in lane p = k mod 4, in the word after the last data word
for k = 1 to 3 and one word later for k = 4.

Other ends. An *abort end* is the FCS end with T3 replaced by the error
character 0xFE with its control bit set. T3 is always in the word after the
last data word (lane k - 1, or lane 3 for k = 4), so that word's ``xgmii_txc``
gains that bit. An *error end* carries no trailer: the word after the last word
sent is 0xFE 0xFD 0x07 0x07 with ``xgmii_txc`` = 0xF (``xgmii_txd`` =
0x0707FDFE), so its terminate sits in lane 1. An error end can follow W0, W1 or
any full data word.

Examples
--------

A verify mPacket is always these 19 words, because its data is 60 zero octets
and crc32 of them is 0x04128908 (mCRC 0xFBED8908). A respond mPacket differs
only in W1 lane 3.

.. list-table::
   :header-rows: 1
   :widths: 20 25 15 40

   * - word
     - ``xgmii_txd``
     - ``xgmii_txc``
     - contents
   * - W0
     - 0x555555FB
     - 0x1
     - start, preamble
   * - W1
     - 0x07555555
     - 0x0
     - preamble, SMD-V
   * - data 1 to 15
     - 0x00000000
     - 0x0
     - 60 zero octets
   * - mCRC
     - 0xFBED8908
     - 0x0
     - T0 to T3 = 0x08 0x89 0xED 0xFB
   * - terminate
     - 0x070707FD
     - 0xF
     - terminate in lane 0

An express frame of 61 octets 0x01, 0x02, ... 0x3D has crc32 0xABBCF765. After
W0, W1 (0xD5555555) and data words 1 to 15, data word 16 is 0xBCF7653D (0x3D
and T0 to T2) and the next word is 0x0707FDAB with ``xgmii_txc`` = 0xE. With the
abort bit set, that word is 0x0707FDFE with ``xgmii_txc`` = 0xF.

Transmit order
==============

Boundaries and priority
-----------------------

An *mPacket boundary* is a decision step that comes after the step that chose
the previous mPacket's terminate word and in which the word chosen would be the
first word after that mPacket's gap or later (see Gap). In each boundary c the
block starts the first of these that is ready, or sends idle:

1. an express frame that is offered;
2. a respond mPacket, when a respond is requested;
3. a verify mPacket, when a verify is requested;
4. the next fragment of a preempted frame, when its next beat was taken at an
   edge up to and including c - 2;
5. a new preemptable frame that is offered.

While hold is high (see Hold and release) items 2 to 5 do not start. While
``CTRL.TX_EN`` is 0 nothing starts: an mPacket already being sent completes,
a preempted frame waits, and requests and offered frames stay pending.
``CTRL.TX_EN``, ``CTRL.ADD_FRAG`` and p_active are taken when each mPacket
starts, and a fragment keeps them to its end.

Gap
---

The gap runs from the terminate octet (included) to the next start, and the
next start always goes in lane 0. The block keeps a deficit idle count d (0 to
3, reset 0) as in IEEE 802.3 Clause 46. For a terminate in lane p (an error end
has p = 1), the gap is 12 - p octets and d becomes d + p when d + p <= 3, and
otherwise 16 - p octets and d becomes d + p - 4. Only terminates change d. The
first boundary after an mPacket is the step that chooses the first word after
its gap. The gap averages 12 octets and is never below 9.

.. list-table:: Gap after each terminate lane
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - terminate lane p
     - d before
     - gap (octets)
     - idle words after the terminate word
     - d after
   * - 0
     - 0 to 3
     - 12
     - 2
     - unchanged
   * - 1
     - 0, 1, 2
     - 11
     - 2
     - d + 1
   * - 1
     - 3
     - 15
     - 3
     - 0
   * - 2
     - 0, 1
     - 10
     - 2
     - d + 2
   * - 2
     - 2, 3
     - 14
     - 3
     - d - 2
   * - 3
     - 0
     - 9
     - 2
     - 3
   * - 3
     - 1, 2, 3
     - 13
     - 3
     - d - 1

Back-to-back frames of 60 octets thus take 19 words each (W0, W1, 15 data
words, the trailer word and the terminate word) and two idle words.

Preemptable frames
------------------

A new preemptable frame starts with SMD-S\ *x* when p_active is high (see Verify
and respond) and ``link_up`` is high in its decision step. x is the frame count,
reset 0, which advances modulo 4 after every SMD-S. Otherwise the frame is sent
whole with SMD-E and an FCS, exactly like an express frame, and it is never
broken. It counts in ``PRE_WHOLE`` and does not advance x.

A frame started with SMD-S\ *x* may be broken into fragments. Every later
fragment is a continuation with SMD-C\ *x* and frag count f, which is 0 for the
first continuation of the frame and advances modulo 4 with each one. The frame
count, the frag count and the data continue across fragments whatever other
mPackets come in between.

Break rule. A fragment is *breakable* when p_active was high at its start. In
the decision step of a breakable fragment's data word w, w becomes the
fragment's last data word, with an mCRC end, when all of these hold in that
cycle:

1. an express frame is offered, or hold is high;
2. F + 4 >= 60 + 64 x A, where F is the number of data octets the fragment
   carried before w and A is the ``ADD_FRAG`` value taken at the fragment's
   start;
3. L' - N - 4 >= 60, where N is the number of the frame's data octets sent
   before w in all its fragments and L' = max(L, 60) is the padded length.

Breaks fall on client-beat boundaries only, w is always a full word, and every
non-final fragment carries a multiple of 4 data octets, at least 60 + 64 x A of
them. The final fragment carries at least 60 data octets. So a break is possible
only in a frame whose padded length is at least 120 + 64 x A octets, and a
fragment can be broken only after its data word 15 + 16 x A.

Example, A = 0. A preemptable frame of L = 130 sent as SMD-S0 can be broken
after data word 15, 16 or 17 (60, 64 or 68 octets sent, 70, 66 or 62 to
follow) and no later. If an express frame is offered in the decision step of
word 16, word 16 ends the fragment. The next word carries the mCRC, then come
the terminate word and two idle words, and the express W0 is chosen 5 steps
after word 16. When the express frame has ended and its gap is over, the
continuation SMD-C0 with frag count 0 (W1 = 0xE6615555) carries octets 64 to
129 in 17 data words, the last with k = 2, and ends with the frame's FCS.

Completion. A preempted frame is always completed before any other frame of
the preemptable stream starts, whatever happens to p_active, ``CTRL.PRE_EN``,
``CTRL.TX_EN`` or hold in the meantime. A continuation that starts while
p_active is low is not breakable, so it carries the rest of the frame.

Link loss. In any step in which ``link_up`` is low, a preemptable frame that
started with SMD-S and has not ended is *abandoned*:

* if one of its fragments is being sent and its last data word has not been
  chosen, that step carries an error end in place of the next word (W1 or a data
  word);
* if the last data word has been chosen, that fragment ends normally;
* in either case, and when the frame was waiting between fragments, the rest of
  the frame is flushed from the buffer and later beats of it from the client
  are taken and dropped, up to and including its last beat.

``PRE_ABANDONED`` counts each abandoned frame once. It also counts in
``PRE_PREEMPTED`` when it had been broken at least once and in ``PRE_WHOLE``
otherwise. No continuation starts in a step in which ``link_up`` is low, since
the frame is abandoned instead. ``link_up`` does not affect express frames and
SMD-E frames, which keep being sent while the link is down, nor a verify or
respond mPacket already being sent. A new preemptable frame does not start in
the step that flushes an abandoned frame, nor in the cycle after it.

Hold and release
----------------

Hold comes from the gate control list (see Gate control list) and reads in
``STATUS.HOLD``. While hold is high, no continuation, no new preemptable frame
(SMD-S or SMD-E) and no verify or respond mPacket starts, and a breakable
fragment is broken at its first data word that meets rules 2 and 3. Express
frames are not affected. When hold falls, the waiting mPackets start in the
order of the priority list.

HOLD_ADVANCE and RELEASE_ADVANCE (see Latencies) give the worst-case time from
the rise of hold to a line without preemptable octets, and from the fall of hold
to the start of a waiting preemptable mPacket.

Frame ends
==========

Padding. A frame shorter than 60 octets is padded with zero octets to 60. The
lanes of the last beat beyond its ``tkeep`` are sent as zero, followed by zero
words as needed. The FCS covers the 60 padded octets, and the break rule counts
the padded length.

Normal end. The final mPacket of a frame ends with the FCS end.

Abort. When the abort bit is set on the last beat, the final mPacket ends with
the abort end in place of the FCS end, so the receiver sees a PHY error. The
frame counts in its frame counter and in ``EXP_ABORT`` or ``PRE_ABORT``.

Underrun. A data word that needs a client beat is chosen in step c only if that
beat was taken at an edge up to and including c - 2. Padding and trailer words
need no beat. When the beat is missing, step c carries an error end in place of
the word, the rest of the frame is flushed (its stored beats, and its later
beats as they arrive, up to and including its last beat), and the frame counts
in its frame counter and in ``EXP_UNDERRUN`` or ``PRE_UNDERRUN``. An underrun in
a continuation ends the preempted frame the same way.

Length error. In the decision step of the word that a length-error beat would
fill, an error end goes out instead, and the frame counts in its frame counter
and in ``EXP_LEN_ERR`` or ``PRE_LEN_ERR``. When that word is data word 1 of a
continuation, the continuation is W0, W1 and the error end. A frame whose first
beat is a length-error beat is dropped in the boundary in which it would have
started. It takes no line word and counts only in its length-error counter. A
length-error beat with the abort bit set is a length error only.

Verify and respond
==================

The verify status is one of disabled, initial, verifying, succeeded and failed
(``STATUS.VSTAT`` values 0 to 4).

* Disabled while ``CTRL.PRE_EN`` is 0 or ``CTRL.VERIFY_DIS`` is 1.
* Otherwise initial while ``link_up`` is low. When ``link_up`` is high the
  status goes to verifying and a verify mPacket is requested.
* Each verify mPacket starts a wait at its decision step v. The wait expires at
  edge v + ``VERIFY_TIME`` (a value of 0 counts as 1), with the value taken at
  v. At 10 Gb/s its W0 is taken at edge v + 4, so the wait measured from the
  line is 4 cycles shorter.
* A ``vr_respond_rcvd`` pulse sampled while the status is verifying makes it
  succeeded. This includes a pulse at the expiry edge and one that arrives
  before the verify mPacket has gone out. A pulse in any other status is
  ignored.
* At an expiry the verify count (verify mPackets sent since the status entered
  verifying) is compared with ``VERIFY_LIMIT``. While it is lower a new verify
  mPacket is requested, else the status goes to failed. A limit of 0 counts
  as 1.
* Succeeded and failed hold. ``link_up`` low, ``CTRL.PRE_EN`` cleared or
  ``CTRL.VERIFY_DIS`` set restarts the process from initial (or disabled) and
  drops the request, the wait and the verify count. A verify mPacket already
  being sent completes.

A respond is requested by a ``vr_verify_rcvd`` pulse sampled while
``CTRL.PRE_EN`` is 1 and ``link_up`` is high. The request is seen by decisions
from the next cycle on and is cleared when a respond mPacket starts. A pulse
sampled in the decision step of that start sets it again, so one more respond
follows. Pulses that arrive while it is set merge into one respond. Only a
respond start (or a reset) clears the request, so a request set before
``link_up`` fell or ``CTRL.PRE_EN`` was cleared is still answered. It does not
depend on ``CTRL.VERIFY_DIS`` or on the verify status.

Neither request starts an mPacket while hold is high or ``CTRL.TX_EN`` is 0.
They stay pending and go out at a later boundary.

*p_active* is ``CTRL.PRE_EN`` and ``link_up`` and (verify status succeeded or
``CTRL.VERIFY_DIS``), and reads in ``STATUS.P_ACTIVE``. A cause sampled at edge
n (a ``vr_respond_rcvd`` pulse, a change of ``link_up``, an expiry, or a
register write that completes at edge n) changes the verify status, p_active and
the verify request so that decisions in cycles up to n use the old state and
decisions from cycle n + 3 on the new one, and an APB read completing at
edge n + 3 or later returns the new state. A ``vr_respond_rcvd`` pulse sampled
at edge n + 1 or n + 2 after another cause at edge n may meet the status before
or after that cause. Tests keep their checks outside that window. Note that a new preemptable frame also needs ``link_up`` high in its own
decision step for SMD-S.

Latencies and bounds
====================

Fixed figures
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - pipeline, decision to line
     - a word chosen in step s is taken by the PHY at the fourth step after s. At 10 Gb/s it is on the pins in cycle s + 4
   * - express start on a quiet line, 10 Gb/s
     - W0 is on the pins in cycle e + 6 and taken at edge e + 6, where e is the edge that took the beat completing the start rule. The line is quiet when the step in cycle e + 2 is a boundary
   * - express start on a quiet line, P = 2, 4, 10
     - W0 is taken at step s4, where s0 is the first step at or after cycle e + 2 and sj the j-th step after s0. This is 4P + 2 to 5P + 1 cycles after e, depending on the strobe phase
   * - gate event to ``gate_states`` and hold
     - the new value appears in cycle t + 3, where t is the first cycle in which the sampled ``ptp_time`` is at or past the event time
   * - hold to a line without preemptable octets
     - ``HOLD_ADVANCE`` steps, see below
   * - release to a waiting preemptable W0
     - ``RELEASE_ADVANCE`` steps, see below

The quiet-line figure at 10 Gb/s is 2 cycles from the client edge to the head
of the buffer and 4 steps of pipeline. It does not depend on preemptable traffic
that has ended, on the verify state or on hold.

Express delay bound
-------------------

With preemption active, an express frame waits only for the mPacket on the line
when it is offered. Let o = e + 2 be the first cycle in which the frame is
offered at 10 Gb/s, with no other express frame ahead of it, ``CTRL.TX_EN`` at
1, and p_active high at the start of the preemptable mPacket being sent. The
longest wait comes from a fragment that started in step o - 1 (just too early
to see the offer) and cannot be broken at all. By the break rule a fragment
started with ``ADD_FRAG`` = A can be broken after its data word w only for
w >= 15 + 16A and when at least 60 octets follow w, so a remainder R cannot be
broken exactly when R < 120 + 64A. The longest such remainder is 119 + 64A
octets, which is 30 + 16A data words, the last with k = 3.

.. list-table:: Worst-case wait, decision steps counted from o
   :header-rows: 1
   :widths: 40 60

   * - step
     - word chosen
   * - o - 1
     - W0 of the preemptable fragment
   * - o
     - W1
   * - o + 1 to o + 30 + 16A
     - data words 1 to 30 + 16A, the last with k = 3 and T0
   * - o + 31 + 16A
     - T1 T2 T3, terminate in lane 3
   * - o + 32 + 16A to o + 34 + 16A
     - three idle words (gap 13 for d = 1 to 3; with d = 0 the gap is 9 and one step less)
   * - o + 35 + 16A
     - express W0

A remainder of 116 + 64A (k = 4) ends one step earlier, and 117 or 118 + 64A
reach the same step through gaps of 15 and 14. A breakable fragment started in
step o - 1 ends after data word 15 + 16A and lets the express W0 go in step
o + 20 + 16A. A verify or respond mPacket started in o - 1 lets it go in step
o + 20. So the worst case is the unbreakable remainder.

.. list-table:: Express delay bound at 10 Gb/s
   :header-rows: 1
   :widths: 16 28 28 28

   * - ``ADD_FRAG``
     - longest unbreakable remainder (octets)
     - wait (steps after o)
     - W0 on the pins, at most (cycles after e)
   * - 0
     - 119
     - 35
     - 41
   * - 1
     - 183
     - 51
     - 57
   * - 2
     - 247
     - 67
     - 73
   * - 3
     - 311
     - 83
     - 89

At lower rates the wait is the same number of steps, counted from the first
step at or after cycle e + 2. The bound does not cover an SMD-E frame from the
preemptable stream, which may be up to 16383 octets, so it holds once p_active
has been high since before the start of the preemptable mPacket on the line.

HOLD_ADVANCE and RELEASE_ADVANCE
--------------------------------

The same worst case gives the hold figure. Let h be the first cycle in which
hold is high, and count steps from the first step at or after h. No preemptable
mPacket starts from step 0 on, so the worst case is the unbreakable remainder of
119 + 64A octets started in step -1. Its last octet (T3) is chosen in step
31 + 16A and taken by the PHY at step 35 + 16A, and its gap ends so that step
35 + 16A is a boundary. So ``HOLD_ADVANCE`` = 35 + 16A: no preemptable octet is
taken after step ``HOLD_ADVANCE``, and an express frame offered from that step
on is chosen at once.

Release needs no waiting for the line, because nothing preemptable is on it.
Let l be the first cycle in which hold is low. A waiting continuation or
offered preemptable frame, with no express frame, respond or verify ready and
the line at a boundary, is chosen in the first step at or after l and taken at
the fourth step after it. ``RELEASE_ADVANCE`` = 4 for every ``ADD_FRAG``.
Like the express bound, both figures hold when p_active was high at the start
of the preemptable mPacket on the line.

.. list-table:: Register values, in steps
   :header-rows: 1
   :widths: 25 25 25 25

   * - ``ADD_FRAG``
     - fragment minimum (data octets + mCRC)
     - ``HOLD_ADVANCE``
     - ``RELEASE_ADVANCE``
   * - 0
     - 64
     - 35
     - 4
   * - 1
     - 128
     - 51
     - 4
   * - 2
     - 192
     - 67
     - 4
   * - 3
     - 256
     - 83
     - 4

Both registers follow the current ``CTRL.ADD_FRAG``. A fragment that started
with a larger value keeps it, so after lowering ``ADD_FRAG`` the old figure
holds until that fragment has ended.

Example. A Set-And-Hold-MAC entry starts at time T, and t is the first cycle
in which ``ptp_time`` is at or past T. Hold is high from cycle t + 3. At
10 Gb/s with ``ADD_FRAG`` = 0 the last preemptable octet is on the pins no later
than cycle t + 38, and an express frame offered from cycle t + 38 on, with no
other express frame ahead of it, has its W0 on the pins 4 cycles after it is
offered. At a lower rate the first step at or after t + 3 comes up to P - 1
cycles later, and each step is P cycles.

Gate control list
=================

Lists and entries
-----------------

The block runs an IEEE 802.1Qbv gate control list from ``ptp_time``. An entry
holds an operation, eight gate states and an interval in ns. ``gate_states``
goes to the traffic-class queues in front of the block, which use it to select
frames. The block itself acts only on hold.

.. list-table:: Operations
   :header-rows: 1
   :widths: 12 30 58

   * - op
     - 802.1Qbv name
     - effect at the entry start
   * - 0
     - SetGateStates
     - ``gate_states`` = the entry's states, hold unchanged
   * - 1
     - Set-And-Hold-MAC
     - ``gate_states`` = the entry's states, hold asserted
   * - 2
     - Set-And-Release-MAC
     - ``gate_states`` = the entry's states, hold released
   * - 3
     - none
     - refused at the write with ``pslverr``

There are two lists of 32 entries. Software writes the *admin* list through the
list window (entry i at 0x200 + 8i, word 0 ``{op[9:8], states[7:0]}``, word 1
the interval) together with ``ADMIN_BASE_NS``, ``ADMIN_BASE_SEC``,
``ADMIN_CYCLE_TIME`` and ``ADMIN_LIST_LEN``, and commits them. A write of one
word keeps the other word of its entry. Intervals and the cycle time must lie
within 64 to 999,999,999 ns, the base nanoseconds below 10^9 and the list
length within 1 to 32, and a write outside these limits is refused. The 64 ns
minimum covers the engine's pipeline from one event to the next. The admin list
holds undefined values after reset until it is written, so software writes
entries 0 to ``ADMIN_LIST_LEN`` - 1 before the first commit.

Commit and switch time
----------------------

Writing 1 to ``CMD.COMMIT`` at edge w commits the admin configuration when the
gate is enabled and nothing is pending or being copied. Otherwise the commit is
refused: the write gets ``pslverr``, ``COMMIT_REFUSED`` counts and
``STATUS.CONFIG_ERR`` is set. After an accepted commit ``STATUS.PENDING`` reads
1 from the next access on, and the admin list, times and length stay frozen
until the copy after the switch has ended.

Let now be ``ptp_time`` sampled at edge w + 1 and M = now + 2,000 ns. The
switch time S is the admin base time B when B > M. Otherwise it is
B + N x cycle time with the smallest N for which S > M, as the list config
machine of 802.1Qbv does. All times are ``{seconds, nanoseconds}`` compared as
one number, with nanoseconds carried into seconds at 10^9 and the seconds taken
modulo 2^32, so that two times less than 2^31 s apart keep their order across
the wrap of the seconds.

Example. B = {0 s, 0 ns} and a cycle time of 250,000 ns are committed at
now = {1,700,000,000 s, 123,456,789 ns}. M is {1,700,000,000 s,
123,458,789 ns}. Whole seconds are multiples of the cycle time, so the time from
B to M leaves a remainder of 123,458,789 mod 250,000 = 208,789 ns, and S =
M - 208,789 + 250,000 = {1,700,000,000 s, 123,500,000 ns}. A base time of
now + 1,000 ns with a cycle time of 1,000,000 ns gives S = base + 1,000,000 ns,
and a base exactly at M also moves by one cycle time.

At the switch, the first cycle t in which ``ptp_time`` is at or past S, the
committed list becomes the operating list and its cycle starts with entry 0.
The running cycle of the old list is cut wherever it is. From cycle t + 3,
``gate_states`` and hold follow entry 0, ``STATUS.ENTRY`` is 0,
``STATUS.OPER_BANK`` has toggled, the ``OPER_*`` registers show the new
configuration with S as the base time, ``STATUS.PENDING`` is 0 and
``STATUS.COPY_BUSY`` is 1. There is no cycle between a commit and the end of
its copy in which both ``PENDING`` and ``COPY_BUSY`` are 0.

Copy-back
---------

After the switch the block copies the whole operating list (32 entries) into
the admin list, so that the admin list reads back what was committed and a
commit that changes only the base time installs the same list again.
``STATUS.COPY_BUSY`` falls within 64 cycles after cycle t + 3. While it is 1,
writes to ``ADMIN_BASE_NS``, ``ADMIN_BASE_SEC``, ``ADMIN_CYCLE_TIME`` and
``ADMIN_LIST_LEN``, list reads, list writes and commits are refused with
``pslverr``. While a commit is pending the same writes and commits are
refused, and list reads are allowed. ``GATE_CTRL`` can be written at any time.

Running the list
----------------

List cycle k (not to be confused with clock cycles) starts at
C(k) = S + k x cycle time. Entry 0 starts at C(k), and entry i at the end of
entry i - 1, that is C(k) plus the intervals of entries 0 to i - 1, for i below
``OPER_LIST_LEN``. An entry that would run past C(k + 1) is cut there, and
entries that would start at or after C(k + 1) do not start in list cycle k.
When the intervals add up to less than the cycle time, the last entry's states
and hold stay until C(k + 1).

Example. Entries of 600, 300 and 300 ns in a cycle time of 1,000 ns start at
C(k), C(k) + 600 and C(k) + 900 ns, and the third is cut to 100 ns. With a
cycle time of 1,500 ns the third ends at C(k) + 1,200 ns and its states stay
for the remaining 300 ns.

Each entry start is an *event*. Its states and hold appear in cycle t + 3,
where t is the first cycle in which the sampled ``ptp_time`` is at or past the
event time, and ``STATUS.ENTRY`` shows its index. Events very close together
(an entry cut short by the list cycle end, or a switch just after an event of the
old list) all take effect, in time order. An event whose cycle t + 3 is already
taken by an earlier event takes effect in the next cycle that is free. A switch
that earlier events push from cycle t + 3 to t + 3 + n takes place in cycle
t + n, so a ``GATE_EN`` clear that completes at edge t + n still drops its
commit. Events of the old list at or after the switch time never take effect.
``HOLD`` counts every rise of hold. A switch whose entry 0 is Set-And-Hold-MAC
while hold is high keeps it high, so ``HOLD`` does not count it.

Time steps
----------

The engine compares each sample of ``ptp_time`` with the sample of the cycle
before. Both are taken as one number of nanoseconds (seconds x 10^9 plus
nanoseconds), and the difference, taken modulo 2^32 x 10^9 ns so that the
seconds may wrap, is the *step* of that cycle. Normally the clock advances by
a few nanoseconds each cycle, and a step of 0 to 12 ns changes nothing. A step
back or forward of at most 1,000 ns is *small*. After a small step back, the
next event waits until ``ptp_time`` reaches it again. After a small step
forward, the events passed take effect one after another in time order, at
least one every 20 cycles, until the engine has caught up, and the list runs
on time from then on. An event whose cycle t comes less than 20 cycles after
the previous event took effect may also come at that pace, up to 20 cycles
after it. Later events appear at t + 3.

A step of more than 1,000 ns in either direction is a *time jump*. Let j be the
cycle of the jump (its sample is the first one that lies more than 1,000 ns
away from the sample of cycle j - 1) and now_j that sample. A jump in a cycle
in which ``GATE_EN`` is 1 restarts the schedule from the new time instead of
replaying or waiting for events:

- ``TIME_JUMPS`` counts the jump.
- An event of the operating list, or a switch, takes effect only if its cycle
  t lies before j and it would appear in cycle j + 2 or earlier. From cycle
  j + 3, ``gate_states`` is ``ADMIN_GATE_STATES`` and hold is low, as with no
  list running, and ``STATUS.ENTRY`` keeps its value.
- If a list was operating (or waiting for an earlier restart), it restarts at
  the restart time S, the first time of the form ``OPER_BASE`` + N x
  ``OPER_CYCLE_TIME`` (N any integer, negative after a jump back past the
  base) that lies past now_j + 2,000 ns. ``STATUS.RESTART`` is 1 from cycle
  j + 3 until the restart takes effect. At the first cycle t whose sample is
  at or past S, list cycle 0 starts again with entry 0, exactly as at a
  switch: from cycle t + 3, ``gate_states`` and hold follow entry 0,
  ``STATUS.ENTRY`` is 0 and ``STATUS.RESTART`` is 0, and ``OPER_BASE_NS`` and
  ``OPER_BASE_SEC`` show S. The bank, ``OPER_CYCLE_TIME``, ``OPER_LIST_LEN``
  and the admin list do not change, and no copy-back runs. Hold starts low at
  the restart, as at any switch, and an entry 0 with Set-And-Hold-MAC sets it.
- If a commit is pending, its switch time is computed again with now = now_j
  by the rule of a commit (the admin base time when it lies past now_j +
  2,000 ns, or else the first base + N x cycle time past that point). The
  commit stays pending and switches at that time as usual, with its bank
  toggle and copy-back. A restarted list runs until then, as any operating
  list does until a switch. A switch time at or before S ends the wait
  instead: the restart is dropped and ``RESTART`` falls at the switch.
- With no list operating and no commit pending only the count is made, and
  ``RESTART`` stays 0.

The restart time is known at most 97 cycles after the jump, and the switch
time of a pending commit at most 91 cycles after that. Should ``ptp_time``
pass either time before it is known (only through further small steps
forward), it takes effect once both are known. With no commit pending the
restart shows no later than cycle j + 99. With a commit pending, the earlier
of the two shows no later than cycle j + 190, and the later one follows in
time order after the events between them, as in any catch-up.

The restart bound follows. ``gate_states`` and hold follow entry 0 again from
3 cycles after the first sample at or past now_j + 2,000 ns +
``OPER_CYCLE_TIME`` at the latest. Until then the gates stand at
``ADMIN_GATE_STATES`` with hold low, so a jump costs up to one cycle time plus
2,000 ns of schedule, however far time moved. The switch of a commit that was
pending at the jump follows the commit rule, so a base time that lies past
now_j + 2,000 ns is kept however far ahead it is, and the restarted list runs
until it.

Example. A list of 8 entries with a cycle time of 250,000 ns runs from
``OPER_BASE`` = {100 s, 0 ns}. Time steps back by 1 s from
{101 s, 300,000,500 ns} to now_j = {100 s, 300,000,500 ns}. The engine stops
the list, shows ``ADMIN_GATE_STATES`` with hold low from cycle j + 3, and takes
S as the first multiple of 250,000 ns from the base past
{100 s, 300,002,500 ns}, that is {100 s, 300,250,000 ns}, about 78,000 cycles
later. A step forward by 1 s from the same list fires none of the 32,000
passed events and restarts the same way, at most 252,000 ns after the jump.
With a base of {100 s, 0 ns} and a cycle time of 300,000 ns, a jump back to
now_j = {99 s, 999,000,000 ns} gives S = {99 s, 999,100,000 ns}, that is
N = -3.

A second jump before the restart or switch takes effect computes both times
again from its own now_j. A commit accepted while ``RESTART`` is 1 becomes
pending as usual, and the restart still takes effect at S unless the commit
switches first. A commit whose own sample (cycle w + 1) lies at or after j
needs no second computation. Clearing ``GATE_EN`` drops the restart along
with the list and a pending commit, and ``RESTART`` falls with them. A
copy-back that is running when a jump comes completes as usual.

Gate disable
------------

``GATE_CTRL.GATE_EN`` is 0 after reset. While it is 0, ``gate_states`` is
``GATE_CTRL.ADMIN_GATE_STATES``, hold is low, and commits are refused. Clearing
it drops a pending commit (``STATUS.PENDING`` falls) and stops the operating
list, whose configuration stays readable in the ``OPER_*`` registers. A copy
that is running completes. A write to ``GATE_CTRL`` that completes at edge w
shows on ``gate_states`` and hold from cycle w + 3 at the latest, and not
before cycle w + 1. When the gate is enabled again, ``gate_states`` stays
``ADMIN_GATE_STATES`` and hold stays low until a commit switches.

Registers
=========

The APB3 slave has no wait states: ``pready`` is high whenever the block is out
of reset. ``paddr[1:0]`` is ignored, ``prdata`` is 0 outside a read, and
reserved bits read 0 and ignore writes. A write takes effect at the edge that
completes it, and a write that gets ``pslverr`` changes nothing, apart from the
count and flag of a refused commit.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - address
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4D5411
     - block identifier, laid out as the receive block's, with 0x54 for the transmit block and version 1.1
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000003
     - bit 0 ``TX_EN``, bit 1 ``PRE_EN``, bit 2 ``VERIFY_DIS``, bits 5:4 ``ADD_FRAG`` (addFragSize 0 to 3)
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - writing 1 to bit 0 (``CNT_CLEAR``) clears every counter, to bit 1 (``COMMIT``) commits the admin gate configuration, and reads return 0
   * - 0x00C
     - ``VERIFY_TIME``
     - RW
     - 3,125,000
     - bits 25:0, verify wait in clock cycles (reset 10 ms)
   * - 0x010
     - ``VERIFY_LIMIT``
     - RW
     - 3
     - bits 7:0, verify mPackets sent before failing
   * - 0x014
     - ``START_WORDS``
     - RW
     - 0x00000802
     - bits 4:0 express, bits 12:8 preemptable, beats of the start rule, 1 to 31 each
   * - 0x018
     - ``STATUS``
     - RO, W1C
     - see fields
     - bits 2:0 ``VSTAT``, bit 3 ``P_ACTIVE``, bit 4 ``HOLD``, bit 5 ``LINK_UP``, bit 6 ``PENDING``, bit 7 ``CONFIG_ERR`` (W1C), bit 8 ``OPER_BANK``, bits 13:9 ``ENTRY``, bit 14 ``COPY_BUSY``, bit 15 ``RESTART``
   * - 0x01C
     - ``HOLD_ADVANCE``
     - RO
     - 35
     - bits 7:0, steps, for the current ``ADD_FRAG``
   * - 0x020
     - ``RELEASE_ADVANCE``
     - RO
     - 4
     - bits 7:0, steps
   * - 0x040
     - ``GATE_CTRL``
     - RW
     - 0x0000FF00
     - bit 0 ``GATE_EN``, bits 15:8 ``ADMIN_GATE_STATES``
   * - 0x044
     - ``ADMIN_BASE_NS``
     - RW
     - 0
     - bits 29:0, nanoseconds of the admin base time, below 10^9
   * - 0x048
     - ``ADMIN_BASE_SEC``
     - RW
     - 0
     - seconds of the admin base time
   * - 0x04C
     - ``ADMIN_CYCLE_TIME``
     - RW
     - 1,000,000
     - bits 29:0, ns, 64 to 999,999,999
   * - 0x050
     - ``ADMIN_LIST_LEN``
     - RW
     - 1
     - bits 5:0, entries, 1 to 32
   * - 0x054
     - ``OPER_BASE_NS``
     - RO
     - 0
     - nanoseconds of the switch time in use
   * - 0x058
     - ``OPER_BASE_SEC``
     - RO
     - 0
     - seconds of the switch time in use
   * - 0x05C
     - ``OPER_CYCLE_TIME``
     - RO
     - 0
     - cycle time in use, ns
   * - 0x060
     - ``OPER_LIST_LEN``
     - RO
     - 0
     - list length in use
   * - 0x100 + 4i
     - counter i
     - RO
     - 0
     - see Counters, i = 0 to 15
   * - 0x200 + 8i
     - admin entry i, word 0
     - RW
     - undefined
     - bits 7:0 gate states, bits 9:8 op, for i = 0 to 31
   * - 0x204 + 8i
     - admin entry i, word 1
     - RW
     - undefined
     - interval in ns, 64 to 999,999,999

After reset ``STATUS`` reads 0 in every field but two. ``LINK_UP`` follows the
port, and ``VSTAT`` is initial (1) with the reset ``CTRL`` until ``link_up`` is
seen high. ``ENTRY`` and ``OPER_BANK`` describe the operating list.
``CONFIG_ERR`` is set by a refused commit and cleared by writing 1, and a set
and a clear in the same cycle leave it set. A write to ``STATUS`` is never an
error, and only its bit 7 acts. ``CMD`` is write-only, and a read of it returns
0 without error.

.. list-table:: Accesses that get ``pslverr``
   :header-rows: 1
   :widths: 45 55

   * - access
     - condition
   * - read or write
     - unmapped address (a read returns 0)
   * - write
     - ``ID``, ``HOLD_ADVANCE``, ``RELEASE_ADVANCE``, ``OPER_*`` or a counter
   * - write ``START_WORDS``
     - either field is 0
   * - write ``ADMIN_BASE_NS``
     - the written 32-bit value is 10^9 or more
   * - write ``ADMIN_CYCLE_TIME``, list word 1
     - the written 32-bit value is outside 64 to 999,999,999
   * - write ``ADMIN_LIST_LEN``
     - the written 32-bit value is outside 1 to 32
   * - write list word 0
     - bits 9:8 are 3
   * - write ``ADMIN_BASE_NS``, ``ADMIN_BASE_SEC``, ``ADMIN_CYCLE_TIME``, ``ADMIN_LIST_LEN`` or a list word
     - ``PENDING`` or ``COPY_BUSY`` is 1
   * - read a list word
     - ``COPY_BUSY`` is 1 (returns 0)
   * - write ``CMD`` with bit 1 set
     - ``GATE_EN`` is 0, or ``PENDING`` or ``COPY_BUSY`` is 1. ``COMMIT_REFUSED`` counts, ``CONFIG_ERR`` is set, and a ``CNT_CLEAR`` in the same write is not done

Configuration changes. A ``CTRL`` write that completes at edge w applies
``TX_EN`` and ``ADD_FRAG`` to every decision from cycle w + 1 on, and
``PRE_EN`` and ``VERIFY_DIS`` through p_active as stated under Verify and
respond. ``HOLD_ADVANCE`` reads the figure of the new ``ADD_FRAG`` from the
next access. A ``START_WORDS`` write applies to start rules evaluated from
cycle w + 3 on and never to those before cycle w + 1. ``VERIFY_TIME`` is taken
at each verify start and ``VERIFY_LIMIT`` at each expiry.

Counters
--------

Every counter is 32 bits, read-only, and wraps. Writing 1 to ``CMD`` bit 0
clears them all at the edge that completes the write. Events in the same cycle
as the clear are counted after it. A counter shows its event no later than 16
cycles after the PHY has taken the last word of the mPacket concerned (its
terminate word), after the drop of a frame, the rise of hold, the refused
commit or the cycle of a time jump, and never before the decision step of that mPacket's W0.

.. list-table::
   :header-rows: 1
   :widths: 6 10 22 62

   * - i
     - address
     - name
     - counts
   * - 0
     - 0x100
     - ``EXP_FRAMES``
     - express frames sent, at their end, whatever the end
   * - 1
     - 0x104
     - ``PRE_WHOLE``
     - preemptable frames sent in one mPacket (SMD-E, or SMD-S never broken), whatever the end, abandoned ones included
   * - 2
     - 0x108
     - ``PRE_PREEMPTED``
     - preemptable frames broken at least once, at their end, abandoned ones included
   * - 3
     - 0x10C
     - ``FRAG``
     - continuation mPackets (aMACMergeFragCountTx), one whose W1 was replaced by the error end at link loss included
   * - 4
     - 0x110
     - ``HOLD``
     - rises of hold (aMACMergeHoldCount)
   * - 5
     - 0x114
     - ``VERIFY``
     - verify mPackets sent
   * - 6
     - 0x118
     - ``RESPOND``
     - respond mPackets sent
   * - 7
     - 0x11C
     - ``EXP_UNDERRUN``
     - express frames ended by an underrun
   * - 8
     - 0x120
     - ``PRE_UNDERRUN``
     - preemptable frames ended by an underrun
   * - 9
     - 0x124
     - ``EXP_LEN_ERR``
     - express frames with a length-error beat, sent in part or dropped
   * - 10
     - 0x128
     - ``PRE_LEN_ERR``
     - preemptable frames with a length-error beat, sent in part or dropped
   * - 11
     - 0x12C
     - ``EXP_ABORT``
     - express frames ended with the abort end
   * - 12
     - 0x130
     - ``PRE_ABORT``
     - preemptable frames ended with the abort end
   * - 13
     - 0x134
     - ``COMMIT_REFUSED``
     - refused commits
   * - 14
     - 0x138
     - ``PRE_ABANDONED``
     - preemptable frames abandoned at link loss
   * - 15
     - 0x13C
     - ``TIME_JUMPS``
     - time jumps of ``ptp_time`` seen while ``GATE_EN`` is 1

A frame counts once in exactly one of ``EXP_FRAMES``, ``PRE_WHOLE`` and
``PRE_PREEMPTED`` when its W0 went out. A frame dropped at its first beat
counts only in its length-error counter.

Reset
=====

``rst_n`` resets the whole block asynchronously and is released inside the
block through a two-stage synchronizer. Let edge r be the first rising edge of
``clk`` at which ``rst_n`` is sampled high. The logic leaves reset after edge
r + 1. ``s_exp_tready`` and ``s_pre_tready`` come from registers, so they rise
in cycle r + 3 and the first client beat is taken at edge r + 3. ``pready``
rises after edge r + 1, so the first APB access to complete is one whose access
phase is sampled at edge r + 2. A master that starts its setup phase in the
first cycle after reset (sampled at edge r + 2) completes at edge r + 3.

From the fall of ``rst_n`` up to edge r + 1 the line carries idle words (the
output register is reset to idle, so an mPacket being sent stops at once and
the link partner sees it end with an idle), ``pready`` and ``pslverr`` are low,
``prdata`` is 0 and ``gate_states`` is 0xFF, the reset value of
``ADMIN_GATE_STATES``. ``s_exp_tready`` and ``s_pre_tready`` are low up to edge
r + 2. A reset discards every frame in
flight and the contents of both buffers, a preempted frame, the verify and
respond requests and the wait, the verify status, the frame count, the deficit
idle count, the gate schedule (operating and pending) and the counters and
registers, which return to their reset values. The admin list becomes
undefined. ``rst_n`` is also the reset of the two AXI4-Stream clients, which
drop a frame cut by the reset.

With the reset ``CTRL`` and ``link_up`` high, the verify status goes to
verifying at once and a verify mPacket is requested, so it is the first
mPacket after reset unless a client offers an express frame before it.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - commit while a commit is pending
     - refused with ``pslverr``, ``COMMIT_REFUSED`` counts and ``CONFIG_ERR`` is set. The pending configuration stays
   * - commit during the copy-back
     - refused as above
   * - commit with the gate disabled
     - refused as above
   * - admin time, list length or list write during the copy-back or while pending
     - ``pslverr``, nothing written
   * - list read during the copy-back
     - ``pslverr``, reads 0
   * - ``GATE_EN`` cleared while a commit is pending
     - the commit is dropped and ``PENDING`` falls
   * - ``GATE_EN`` cleared during the copy-back
     - the copy completes. ``gate_states`` goes to ``ADMIN_GATE_STATES``
   * - a switch time just after an event of the old list
     - both take effect in time order, the second at least one cycle after the first
   * - hold and an express offer in the same cycle
     - either one breaks a breakable fragment at the first word that meets rules 2 and 3. The express frame starts at the next boundary, since hold does not bar it
   * - hold rises in the decision step of a preemptable W0, verify or respond W0
     - that mPacket does not start
   * - express offer and respond request at one boundary
     - the express frame starts. The respond starts at the next boundary at which no express frame is offered
   * - respond and verify requests at one boundary
     - the respond starts first
   * - ``vr_verify_rcvd`` in the decision step of a respond W0
     - the request is set again and one more respond follows
   * - ``vr_verify_rcvd`` pulses while a respond is requested
     - one respond
   * - ``vr_respond_rcvd`` at the edge at which the verify wait expires
     - succeeded
   * - ``PRE_EN`` cleared while a frame is preempted
     - the frame is completed with continuations, which are not breakable. Later preemptable frames go out with SMD-E. The verify status is disabled, and a respond request already set is still answered
   * - ``link_up`` low inside a fragment
     - the fragment ends with an error end unless its last data word was chosen. The frame is abandoned and flushed, ``PRE_ABANDONED`` counts
   * - ``link_up`` low in the same step as an underrun or a length-error beat of that frame
     - the frame is abandoned, and only ``PRE_ABANDONED`` and the frame counter count
   * - ``link_up`` low inside a verify or respond mPacket
     - the mPacket completes. The verify status goes to initial and a new verify follows when ``link_up`` is high again. A respond request already set is still answered
   * - ``link_up`` low inside an express or SMD-E frame
     - no effect on that frame
   * - ``TX_EN`` cleared inside an mPacket
     - the mPacket completes, and a breakable fragment can still be broken by the break rule. Nothing new starts until ``TX_EN`` is set
   * - ``ADD_FRAG`` written inside a fragment
     - the fragment keeps the value taken at its start
   * - ``CTRL`` write completing at edge w and an mPacket start near it
     - a start chosen in cycle w or earlier uses the old ``TX_EN`` and ``ADD_FRAG``, one chosen from cycle w + 1 on the new ones
   * - ``START_WORDS`` written while a frame waits for its start rule
     - the rule uses the old value up to cycle w and the new one from cycle w + 3, either one in between
   * - ``GATE_EN`` cleared in the cycle of a gate event
     - from cycle w + 3 on, ``gate_states`` is ``ADMIN_GATE_STATES`` and hold is low, whatever the event did
   * - commit in the cycle of a gate event of the operating list
     - independent, the event takes effect and the commit becomes pending
   * - time jump while a commit is pending, its switch time known or still being computed
     - the switch time is computed again from the jump's sample. The operating list stops from cycle j + 3 and restarts at S, unless the switch comes first
   * - commit accepted at edge w and a time jump in cycle j with j <= w + 1
     - the commit's switch time is computed from its own sample, which already lies past the jump. The operating list stops from cycle j + 3 and restarts at S, unless the switch comes first
   * - time jump during the copy-back
     - the copy completes. The operating list restarts at S without another copy
   * - commit while ``STATUS.RESTART`` is 1
     - accepted and pending. The list restarts at S and runs until the switch, unless the switch comes first
   * - time jump in the cycle of a gate event or a switch
     - one that would appear in cycle j + 2 or earlier takes effect. One whose cycle t is j or later, or that would appear in cycle j + 3 or later, does not
   * - ``GATE_EN`` cleared while ``RESTART`` is 1
     - the restart is dropped. From cycle w + 3 ``RESTART`` is 0, ``gate_states`` is ``ADMIN_GATE_STATES`` and hold is low
   * - counter clear within 16 cycles after a time jump
     - ``TIME_JUMPS`` may or may not count that jump (order free)
   * - a frame dropped at its first beat and an mPacket of another kind at one boundary
     - the drop takes no line word. The other mPacket starts in the same step or the next one (order free)
   * - counter clear and a counter event in the same cycle
     - the event counts after the clear
   * - ``CONFIG_ERR`` set and write-1 clear in the same cycle
     - the bit stays set
   * - frames on the express and preemptable streams
     - the order on the line is set by the priority at each boundary and by the break rule
   * - a respond received while verifying, before the verify mPacket has started
     - the status goes to succeeded and the verify request is withdrawn, so that verify is not sent
   * - ``link_up`` low in the step after an SMD-S W0, so that W1 becomes the error end
     - the frame count has advanced with that SMD-S, and the next SMD-S carries the following count
   * - ``link_up`` low after the last data word of a frame's final fragment was chosen
     - the frame ends normally and is not abandoned, ``PRE_ABANDONED`` does not count
   * - a length-error beat not yet taken in the decision step of its word
     - an underrun, as for any missing beat
   * - a ``vr_verify_rcvd`` pulse at the edge of a ``CTRL`` write that changes ``PRE_EN``
     - either value of ``PRE_EN`` may apply (order free)
   * - an express frame whose first beat is a length-error beat, while a breakable fragment is sent
     - the frame is offered, so it can break the fragment, and is then dropped without a line word


Halloysite-MMS frame replication and elimination block: interface specification
###############################################################################

mms_frer is an IEEE 802.1CB frame replication and elimination unit for the
chip's two line ports, with the vector recovery algorithm. On the send side it
takes frames from the host on ``s_gen``, identifies their stream, gives each
frame of a stream the next sequence number in an R-TAG and sends a copy to each
line port on ``m_a`` and ``m_b``. On the receive side it takes the frames of
both line ports on ``s_a`` and ``s_b``, identifies their stream, reads the
R-TAG, and passes the first copy of each sequence number to the host on
``m_rcv`` while it discards the other copies. The block is usable alone. Its
line port inputs use the express stream format of the receive block and its
other streams the client format of the transmit block, so the chip can place it
between them.

This part follows the conventions of the receive part. There is one clock
(``clk``, 312.5 MHz) and one active-low asynchronous reset (``rst_n``). *Cycle
n* is the clock period that ends at rising edge n, and a value is *sampled in
cycle n* when it is taken at edge n. Octet n of a frame is in beat n / 4
(rounded down), lane n mod 4, and lane n is bits 8n+7..8n. Everything here is
visible at the ports and registers and is what the reference model and the
tests are written from. Some timing figures are bounds rather than exact
counts, and a test relies on the bound only. Where this part and the RTL
disagree, this part decides which one is fixed.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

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
     - asynchronous reset, active low, also the reset of the peers of all six streams and of the APB master (see Reset)
   * - ``s_a_tvalid``, ``s_a_tready``
     - in, out
     - 1, 1
     - frames from line port A, handshake
   * - ``s_a_tdata``, ``s_a_tkeep``
     - in
     - 32, 4
     - data, first octet in lane 0
   * - ``s_a_tlast``, ``s_a_tuser``
     - in
     - 1, 72
     - end of frame, and ``{timestamp[63:0], status[7:0]}`` (see Line port inputs)
   * - ``s_b_*``
     - as above
     - as above
     - frames from line port B, same signals as ``s_a``
   * - ``m_rcv_tvalid``, ``m_rcv_tready``
     - out, in
     - 1, 1
     - passed frames to the host, handshake
   * - ``m_rcv_tdata``, ``m_rcv_tkeep``
     - out
     - 32, 4
     - data
   * - ``m_rcv_tlast``, ``m_rcv_tuser``
     - out
     - 1, 80
     - end of frame, and ``tuser`` with the length, abort bit and timestamp (see Outputs)
   * - ``s_gen_tvalid``, ``s_gen_tready``
     - in, out
     - 1, 1
     - frames from the host, handshake
   * - ``s_gen_tdata``, ``s_gen_tkeep``
     - in
     - 32, 4
     - data
   * - ``s_gen_tlast``, ``s_gen_tuser``
     - in
     - 1, 16
     - end of frame, and ``tuser`` with the length on the first beat and the abort bit on the last
   * - ``m_a_tvalid``, ``m_a_tready``
     - out, in
     - 1, 1
     - replicated frames to line port A's transmitter, handshake
   * - ``m_a_tdata``, ``m_a_tkeep``
     - out
     - 32, 4
     - data
   * - ``m_a_tlast``, ``m_a_tuser``
     - out
     - 1, 16
     - end of frame, and ``tuser`` as on ``s_gen``
   * - ``m_b_*``
     - as above
     - as above
     - replicated frames to line port B's transmitter, same signals as ``m_a``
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

Streams
=======

Format
------

All six streams follow AXI4-Stream and carry whole frames without FCS. A beat
is taken at an edge that samples ``tvalid`` and ``tready`` high. Every beat but
the last of a frame has ``tkeep`` = 0xF, and the last beat has 0x1, 0x3, 0x7 or
0xF, so it carries 1 to 4 octets from lane 0. The senders on ``s_a`` and
``s_b`` must keep to this rule. On ``s_gen`` a beat that breaks it makes the
frame a length error (see Send side). On the three outputs, once ``tvalid`` is
high it stays high, and ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` stay
constant, until a cycle in which ``tready`` is high. The lanes of a last beat
beyond its ``tkeep`` are don't-care on the inputs and zero on the outputs.

Line port inputs
----------------

``s_a`` and ``s_b`` take the receive block's express stream. The frame's
timestamp is ``tuser[71:8]`` of its first beat, and its status is
``tuser[0]`` of its last beat, good when set. The other status bits and
``tuser`` on the other beats are ignored. ``s_a_tready`` and ``s_b_tready``
come from registers and are high whenever the block is out of reset, so each
port takes a beat in each cycle. A frame that cannot be kept is taken and
dropped (see Receive side). The frame length is counted from the beats, four
octets per beat and the last beat by its ``tkeep``.

Host input
----------

``s_gen`` takes the transmit block's client stream. ``tuser[13:0]`` on the
first beat is the frame length L in octets, and ``tuser[15]`` on the last beat
is the abort bit. ``tuser`` is ignored on every other beat, and ``tuser[14]``
is always ignored. A one-beat frame carries both fields. ``s_gen_tready`` is
given under Send buffer.

Outputs
-------

.. list-table:: ``tuser`` of the output streams
   :header-rows: 1
   :widths: 18 14 68

   * - stream
     - bits
     - contents
   * - ``m_rcv``
     - 13:0
     - frame length in octets, as sent on ``m_rcv``, on the first beat, and 0 on every other beat
   * - ``m_rcv``
     - 15:14
     - always 0. The abort bit is never set on ``m_rcv``
   * - ``m_rcv``
     - 79:16
     - timestamp of the passed copy, on every beat
   * - ``m_a``, ``m_b``
     - 13:0
     - frame length in octets, as sent, on the first beat, and 0 on every other beat
   * - ``m_a``, ``m_b``
     - 14
     - always 0
   * - ``m_a``, ``m_b``
     - 15
     - abort bit, set only on the closing beat of a frame cut in discard mode

So ``m_rcv`` can feed a transmit block's client input as well as the host, and
``m_a`` and ``m_b`` feed the two line transmitters directly.

Frame layout
============

A frame is DA (octets 0 to 5) and SA (6 to 11), then optionally one VLAN tag,
then the rest. A frame has a *VLAN tag* when it has at least 16 octets and
octets 12 and 13 are 0x81 and 0x00. The VID is then octet 14 bits 3:0 (VID
bits 11:8) and octet 15 (VID bits 7:0). The priority and DEI bits of the TCI
are not used.

The R-TAG (IEEE 802.1CB-2017) is six octets at position p, which is 16 in a
frame with a VLAN tag and 12 otherwise.

.. list-table:: R-TAG at position p
   :header-rows: 1
   :widths: 20 80

   * - octets
     - contents
   * - p, p + 1
     - EtherType 0xF1C1, 0xF1 first
   * - p + 2, p + 3
     - reserved, 0x00 0x00 when sent. They are not checked on receipt
   * - p + 4, p + 5
     - sequence number, most significant octet first

A received frame is *tagged* when octets p and p + 1 are present and equal
0xF1 and 0xC1. Its sequence number is ``{octet p + 4, octet p + 5}``. A tagged
frame with fewer than p + 6 octets has an *encoding error*. For example, an
18-octet frame without a VLAN tag and with 0xF1C1 at octets 12 and 13 is a
good tagged frame, and a 17-octet one is an encoding error. Octets 12 and 13
of a 14- or 15-octet frame are always taken as a possible R-TAG, since such a
frame has no VLAN tag. Tagged, sequence number and encoding error are used only
for frames of matched recovery streams.

Stream identification
=====================

Keys and tables
---------------

Streams are identified by 802.1CB's null stream identification. The *key* of a
frame is {DA, VLAN tag present, VID}, with VID 0 when there is no VLAN tag. A
frame with fewer than 14 octets has no key and is always unmatched.

The block has two tables of 16 entries, the recovery table for ``s_a`` and
``s_b`` and the generation table for ``s_gen``, and entry i of a table is
*stream i* of that side. An entry holds a valid bit and a key, and a
generation entry also an egress mask. A frame *hits* entry i when the entry is
valid and its key equals the frame's key, all 61 bits. When several entries
hit, the lowest index wins. An entry installed without a VLAN tag stores VID 0,
so it matches frames without a VLAN tag only.

Lookup instant. Let edge k be the edge that takes beat 3 of a frame (octets 12
to 15, the last beat of a 14- or 15-octet frame). The frame is looked up
against the table as it stands after edge k, and the result holds for the
whole frame, whatever is installed later.

Installs
--------

Software writes an entry's DA, VLAN and mask fields into the staging registers
of its table and then writes the table's ``INSTALL`` register with the entry
index and the valid bit. The write that completes at edge w installs the whole
entry at that edge, in one step, so a lookup sees the entry either as it was or
as installed, not a mix. The staging registers keep their values. An
install with the valid bit clear removes the entry.

An install of entry i, with the valid bit set or clear, starts stream i
afresh:

* Recovery table: stream i's record is reset (TakeAny set, RecovSeqNum 0, an
  empty history and its seven counters 0), and its reset timer is stopped.
  The timer stays stopped until the first reloading pass of the new stream,
  even when a frame of the old stream is decided around the install. The
  stream's settings (``RCVY_CFG``, ``RESET_TICKS``) are kept.
* Generation table: stream i's GenSeqNum and ``GEN_SENT`` count go to 0.

Each entry has a 2-bit install epoch, which advances (modulo 4) with every
install and reads in the table read-back. A frame carries the epoch of the
entry it hit, and a frame whose lookup used an entry as it was before an
install of that entry is handled as *unmatched* if it is applied after the
install. It does not take the new stream's record or sequence numbers. In port
terms, for an install that completes at edge w:

.. list-table:: Frames around an install of their entry
   :header-rows: 1
   :widths: 40 60

   * - frame
     - handled as
   * - beat 3 taken at edge w or later
     - the new entry
   * - on ``s_gen``, beat 3 taken at edge w - 1 or earlier and last beat at edge w or later
     - unmatched
   * - on ``s_gen``, last beat taken at edge w - 2 or earlier
     - the old stream, with the old stream's next GenSeqNum
   * - on ``s_gen``, last beat taken at edge w - 1
     - the old stream or unmatched (free)
   * - on ``s_a`` or ``s_b``, beat 3 taken at edge w - 1 or earlier and last beat at edge w or later
     - unmatched
   * - on ``s_a`` or ``s_b``, last beat taken at edge w - 8 or earlier, with no other event waiting
     - the old stream (the install then resets the record it used)
   * - any other frame on ``s_a`` or ``s_b``
     - the old stream or unmatched (free)

Tests that need one outcome keep clear of the free cases. The epoch has two
bits, so a frame that sees four or more installs of its entry after its lookup
and before it is applied (its commit on ``s_gen``) may be handled as matched.
Tests do not install one entry four times while a frame that hit it is arriving
or waiting for its decision.

Receive side
============

Taking frames
-------------

Each line port takes whole frames. A frame is *kept* unless one of the
following drops it, and the first rule that applies decides its counter. Every
frame whose last beat is taken counts in ``FRAMES`` of its port, whatever its
outcome.

.. list-table:: Receive drops, in order of precedence
   :header-rows: 1
   :widths: 40 60

   * - condition
     - counter
   * - ``CTRL.RCV_EN`` was 0 when the frame's first beat was taken
     - none besides ``FRAMES``
   * - more than 2,000 octets (*oversize*)
     - ``OVERSIZE``
   * - status bit 0 of the last beat clear (*bad*)
     - ``BAD``
   * - no room in the port's buffer or no free descriptor (see Receive buffers)
     - ``NO_ROOM``

A dropped frame leaves no trace beyond its counters. It makes no recovery
event and does not reach ``m_rcv``.

Receive buffers
---------------

Each line port has its own buffer of 2,048 beats (8,192 octets) and 32
descriptors. Frames are packed beat after beat whatever their length, so a
frame of n octets holds ceil(n / 4) beats, and four frames of 2,000
octets always fit. The buffer *holds* the beats of its kept frames that have
not been released, plus the beats stored so far of the frame being received. A
beat that finds 2,048 beats held is not stored and its frame is dropped for no
room. At the frame's last beat, when 32 kept frames are held, the frame is
dropped for no room too. The beats of a dropped frame are freed no later than
its last beat, and an oversize frame never holds more than 501 beats.

Kept frames are released strictly in the order in which they closed on their
port. A discarded frame is released as soon as it is decided and all earlier
kept frames of its port are released, whether or not ``m_rcv`` is busy. A
passed frame is released no later than the edge that takes its last beat on
``m_rcv``. The egress reads up to 10 beats ahead of ``m_rcv``, so a passed
frame can be released while up to 10 beats, its own last ones and those of
earlier frames, have still to leave. Tests that expect a ``NO_ROOM`` drop, or
none, keep a margin of 10 beats and one descriptor around these instants.

Note that a passed frame waiting for ``m_rcv`` also holds back the release of
the discarded frames behind it on its port. While ``m_rcv_tready`` is low the
buffers fill and the ports then drop frames for no room.

Recovery events
---------------

Each kept frame is one *frame event* for the recovery engine, which decides
whether it passes or is discarded. A frame *closes* at the edge that takes its
last beat. Frame events are applied in the order in which their frames closed,
and when frames of ``s_a`` and ``s_b`` close at the same edge, the ``s_a``
frame goes first. The order of frames on ``m_rcv`` follows from this (see Host
egress).

A frame event is for *stream i* when the frame hit recovery entry i and is not
made unmatched by an install. Otherwise it is *unmatched*. An unmatched frame
always passes and counts in ``UNMATCHED`` of its port, and no recovery state
changes. This includes frames of fewer than 14 octets and frames that were
looked up before an install of their entry.

Sequence recovery
=================

Records and settings
--------------------

Each recovery stream has one record: TakeAny, RecovSeqNum (16 bits), a
SequenceHistory of up to 32 bits, and seven 32-bit wrapping counters. Bit 0 of
the history stands for RecovSeqNum itself and bit j for RecovSeqNum - j. After
reset each record has TakeAny set, RecovSeqNum 0, an empty history and zero
counters. Each stream has three settings:

.. list-table:: Stream settings
   :header-rows: 1
   :widths: 26 14 60

   * - setting
     - reset
     - meaning
   * - history length H (``RCVY_CFG.HIST_LEN``)
     - 32
     - frerSeqRcvyHistoryLength, 2 to 32
   * - TakeNoSequence (``RCVY_CFG.TAKE_NO_SEQ``)
     - 0
     - pass untagged frames of the stream
   * - reset time R (``RESET_TICKS``)
     - 2,000
     - ticks from the last reloading pass to the stream's reset, 0 to 65,535

Decisions
---------

The engine runs the vector recovery algorithm of IEEE 802.1CB-2017, 7.4.3.4,
with a sequence space of 65,536. For a frame event of stream s with sequence
number n, the first row that applies decides. delta is (n - RecovSeqNum) modulo
65,536 read as a signed number from -32,768 to 32,767.

.. list-table:: Decision for a frame event of a matched stream
   :header-rows: 1
   :widths: 30 12 58

   * - case
     - decision
     - effect on the record
   * - encoding error
     - discard
     - none. ``ENC_ERR`` of the port counts
   * - untagged, TakeNoSequence set
     - pass
     - ``PASSED`` + 1. Nothing else changes, and the timer is not reloaded
   * - untagged, TakeNoSequence clear
     - discard
     - ``TAGLESS`` + 1
   * - tagged, TakeAny set
     - pass
     - TakeAny cleared, RecovSeqNum = n, history = 1 (bit 0 alone), ``PASSED`` + 1, timer reloaded
   * - tagged, \|delta\| >= H (delta = -32,768 included)
     - discard
     - ``ROGUE`` + 1
   * - tagged, 0 < delta < H
     - pass
     - see Advancing the history. ``PASSED`` + 1, ``OUT_OF_ORDER`` + 1 when delta is not 1, timer reloaded
   * - tagged, -H < delta <= 0, history bit -delta set
     - discard
     - ``DISCARDED`` + 1 (a duplicate)
   * - tagged, -H < delta <= 0, history bit -delta clear
     - pass
     - history bit -delta set, ``PASSED`` + 1, ``OUT_OF_ORDER`` + 1, timer reloaded

Advancing the history. For 0 < delta < H the history bits H - delta to H - 1
leave the window, and each of them that is clear counts once in ``LOST``. The
new history is the old one shifted up by delta with bit 0 set, and RecovSeqNum
becomes n. History bits at or above H are never consulted, and they are cleared
whenever the record is written. Note that after TakeAny the history holds bit 0
alone, so the first advances of a stream also count the empty positions behind
its first frame in ``LOST`` (two in the example below).

Each decision of a matched stream counts in one of ``PASSED``,
``DISCARDED``, ``ROGUE``, ``TAGLESS`` and the port's ``ENC_ERR``.

Example, H = 4
--------------

The stream starts after reset. The history is written with bit 3 on the left.

.. list-table::
   :header-rows: 1
   :widths: 10 10 12 14 12 42

   * - n
     - delta
     - decision
     - RecovSeqNum
     - history
     - counters
   * - 10
     - (TakeAny)
     - pass
     - 10
     - 0001
     - ``PASSED`` 1
   * - 10
     - 0
     - discard
     - 10
     - 0001
     - ``DISCARDED`` 1
   * - 12
     - 2
     - pass
     - 12
     - 0101
     - ``PASSED`` 2, ``OUT_OF_ORDER`` 1, ``LOST`` 2 (bits 2 and 3 were clear)
   * - 11
     - -1
     - pass
     - 12
     - 0111
     - ``PASSED`` 3, ``OUT_OF_ORDER`` 2
   * - 11
     - -1
     - discard
     - 12
     - 0111
     - ``DISCARDED`` 2
   * - 16
     - 4
     - discard
     - 12
     - 0111
     - ``ROGUE`` 1
   * - 15
     - 3
     - pass
     - 15
     - 1001
     - ``PASSED`` 4, ``OUT_OF_ORDER`` 3, ``LOST`` 3 (of bits 1 to 3, only bit 3 was clear)
   * - 13
     - -2
     - pass
     - 15
     - 1101
     - ``PASSED`` 5, ``OUT_OF_ORDER`` 4

Example, wrap. With H = 32, RecovSeqNum 65,534 and history 0x00000003, a frame
with n = 1 has delta 3. It passes with ``OUT_OF_ORDER`` + 1, and ``LOST`` counts
the clear bits among bits 29 to 31, here 3. RecovSeqNum becomes 1 and the
history 0x00000019. A later frame with n = 65,535 has delta -2 and bit 2 clear,
so it passes out of order and the history becomes 0x0000001D.

Reset timer
-----------

Ticks come from a free-running prescaler of ``TICK_CYCLES`` clock cycles (1 ms
after reset). Let b be edge r + 1 after a reset (see Reset), or edge w + 1
after a ``TICK_CYCLES`` write that completes at edge w. Ticks fall at edges
b + k x ``TICK_CYCLES`` for k = 1, 2, and so on, with the value written, until
the next write. A write restarts the count, so the tick that the old value
would have given does not come. A tick that falls at edge w itself still comes.

Each stream has a counter RemainingTicks and an armed bit. A pass that reloads
the timer (the rows that say so above) sets RemainingTicks to R + 1 and arms
it, with the R of that moment. At each tick, every armed stream with
RemainingTicks above 0 counts down by one. A reload at the edge of a tick wins.
When an armed stream's counter is 0, the stream's *expiry* is queued. The
expiry acts only if the stream is still armed with RemainingTicks 0 when it is
applied. It then sets TakeAny, clears the history, counts ``RESETS`` + 1 and
disarms the timer, and RecovSeqNum is kept. Otherwise it does nothing.

The reload of R + 1 makes the reset fall between R and R + 1 tick periods after
the last reloading pass, not earlier, whatever the prescaler's phase. In port
terms, let the last reloading pass belong to a frame closed at edge k, and let
t1 and t2 be the (R + 1)-th tick after edge k and after edge k + 8. With no
other event waiting, frames of the stream closed at edge t1 - 8 or earlier do
not see the reset, and those closed at edge t2 + 8 or later do. R = 0
resets the stream at the first tick after the pass. A stream that is TakeAny or
has just been reset is disarmed and does not reset again, so ``RESETS`` counts
once per silence. Untagged frames under TakeNoSequence, discarded frames and
changes of R do not touch a running count.

Under any load an expiry is applied within 96 cycles of the tick that ran the
count out, by the slot rule of Engine order and access bound. Tests that check
the edges of the window use a ``TICK_CYCLES`` of at least 64.

Stream commands and counter reads
---------------------------------

``STREAM_CMD`` sends one command for stream s to the engine:

* RESET acts as an expiry without its condition. It sets TakeAny, clears the
  history, counts ``RESETS`` + 1 and disarms the timer, and RecovSeqNum is
  kept.
* CLEAR sets the stream's seven recovery counters to 0 and leaves its state
  alone. A CLEAR writes the record, so it also clears history bits at or above
  H.

The APB write completes (``pready`` high) once the command is applied, so
every frame that closes after the completing edge sees its result. A read of a
recovery counter likewise returns the value after all events applied before
the read, and frames that close after the completing edge are not included.
A frame that closes during the access is applied before or after the command
or read (order free). An increment by a frame applied before a CLEAR shows in
no later read.

Engine order and access bound
-----------------------------

The engine applies at most one event per clock cycle. Events are frame events,
stream commands and counter reads (one at a time, from APB), and expiries.
Each cycle it picks the first of these that can go:

1. in one cycle out of four, the non-frame event (command, read or expiry)
   that has waited longest, which then keeps first place in the following
   cycles until it goes,
2. the next frame event in close order,
3. the RESET or CLEAR command,
4. the expiry that was queued first,
5. the counter read.

An event for stream s waits while the previous event of s was picked less than
three cycles before. Frames that hit no entry and encoding errors do not wait
for this. Frame events do not overtake each other, so decisions and ``m_rcv``
follow close order. With no other event waiting, the event of a frame closed at
edge k is applied by edge k + 8, and a counter read whose access phase starts
after that shows it.

The slot of item 1 gives APB a bound even when both ports deliver one-beat
frames every cycle and all 16 timers expire at once. When the access phase of
a recovery counter read or a ``STREAM_CMD`` write starts in cycle a, ``pready``
is high in cycle a + 96 at the latest.

Host egress
===========

Order
-----

Passed frames leave on ``m_rcv`` in close order, ``s_a`` before ``s_b`` at the
same edge, one beat per cycle while ``m_rcv_tready`` is high. A frame is sent
whole once it has started. Discarded frames do not appear.

Stripping
---------

When ``CTRL.STRIP`` is set (its reset value) and the frame is tagged and was
decided as a frame of a matched stream, the six R-TAG octets p to p + 5 are
removed and the rest moves up by six octets, two lanes and one beat. The length
on the first beat is then the received length minus 6, and the last beat's
``tkeep`` follows the new length. Unmatched frames and untagged frames leave
exactly as received. When ``CTRL.STRIP`` is 0 no frame is changed.

Example without a VLAN tag. A 27-octet tagged frame on ``s_a`` with sequence
number 0x0005 and payload P0 to P8 leaves as 21 octets (D = DA, S = SA, lanes 0
to 3 from left to right):

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - beat
     - ``s_a``
     - ``m_rcv``, stripped
   * - 0
     - D0 D1 D2 D3
     - D0 D1 D2 D3, ``tuser[13:0]`` = 21
   * - 1
     - D4 D5 S0 S1
     - D4 D5 S0 S1
   * - 2
     - S2 S3 S4 S5
     - S2 S3 S4 S5
   * - 3
     - F1 C1 00 00
     - P0 P1 P2 P3
   * - 4
     - 00 05 P0 P1
     - P4 P5 P6 P7
   * - 5
     - P2 P3 P4 P5
     - P8, ``tkeep`` 0x1, last
   * - 6
     - P6 P7 P8, ``tkeep`` 0x7, last
     -

Example with a VLAN tag of VID 100. A 31-octet tagged frame leaves as 25
octets:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - beat
     - ``s_b``
     - ``m_rcv``, stripped
   * - 0 to 2
     - DA and SA
     - DA and SA, ``tuser[13:0]`` = 25 on beat 0
   * - 3
     - 81 00 00 64
     - 81 00 00 64
   * - 4
     - F1 C1 00 00
     - P0 P1 P2 P3
   * - 5
     - 00 05 P0 P1
     - P4 P5 P6 P7
   * - 6
     - P2 P3 P4 P5
     - P8, ``tkeep`` 0x1, last
   * - 7
     - P6 P7 P8, ``tkeep`` 0x7, last
     -

Latency and throughput
----------------------

The ``m_rcv`` egress is *idle* when it holds no beat, no passed frame waits to
leave and ``m_rcv_tready`` is high. Take a passed frame closed at edge k with
the egress idle and no other event ahead of it. That means that no other frame
closed in the 8 edges before edge k, that for an ``s_b`` frame none closed on
``s_a`` at edge k, and that between edge k - 8 and edge k + 12 the frame's
stream has no stream command or counter read in progress and its timer does not
run out. The first beat of the frame is then valid on ``m_rcv`` no later than
cycle k + 12. An ``s_b`` frame closing at edge k does not count against an
``s_a`` frame, which goes first, and commands, reads and expiries of other
streams do not count either. When no command, read or expiry of any stream is
waiting, the first beat is valid in cycle k + 8 exactly, or k + 9 for a frame
of 14 to 16 octets, whose key is complete only with its last beat.

Each command, read or expiry of the frame's own stream that the engine applies
ahead of it can add up to 3 cycles, and with the egress idle and no other frame
event waiting the first beat is valid no later than cycle k + 96 in any case.
With ``m_rcv_tready`` high, a passed frame closed at least 12 cycles before the
previous frame's last beat leaves ``m_rcv`` follows that frame with no idle
cycle, whichever ports the two come from. This holds while each frame event is
applied within 8 cycles of its close. When frame events arrive faster than the
engine applies them (one-beat frames on both ports, or frames of one stream
that close less than three cycles apart), or while commands, reads or expiries
take engine cycles, ``m_rcv`` can idle between frames.

Send side
=========

Taking frames
-------------

``s_gen`` takes whole frames. A frame is *good* unless one of the following
drops it, and the first rule that applies decides its counter. Every frame
whose last beat is taken counts in ``GEN_FRAMES``.

.. list-table:: Send drops, in order of precedence
   :header-rows: 1
   :widths: 50 50

   * - condition
     - counter
   * - ``CTRL.GEN_EN`` was 0 when the frame's first beat was taken
     - none besides ``GEN_FRAMES``
   * - the abort bit is set on the last beat
     - ``GEN_ABORT``
   * - a *length error*: L is 0 or above 2,000, a beat other than the last has ``tkeep`` other than 0xF, the last beat's ``tkeep`` is not 0x1, 0x3, 0x7 or 0xF, the frame's octet total differs from L, or the frame is matched and L is above 1,994
     - ``GEN_LEN_ERR``

The 1,994-octet limit for matched frames keeps the tagged frame within the
2,000 octets that every receiving port accepts. A dropped frame takes no
sequence number and is not sent. A send frame is not dropped for lack of
room, because ``s_gen_tready`` holds the host back instead.

Sequence generation
-------------------

A good frame is *committed* at edge e + 2, where edge e takes its last beat.
It is *matched* when it hit generation entry s and the entry has not been
installed up to edge e + 1 since its lookup (see Installs).

* A matched frame takes stream s's GenSeqNum, which then advances by one modulo
  65,536 at edge e + 3, and is sent tagged with that number on the ports of the
  entry's egress mask. ``GEN_SENT`` of stream s counts it at edge e + 4, two
  edges after the commit (this is the edge that the counter clear rule refers
  to). The step one edge after the commit keeps the lookup answer off the
  number's carry chain. No frame sees it, because the next matched frame
  commits four edges later at the earliest, but a read of ``GEN_SEQ`` that
  completes at edge e + 3 still returns the number the frame took.
* An unmatched frame is sent untagged on the ports of ``CTRL.DEFAULT_PORTS``
  as it stands after edge e + 1, and counts in ``GEN_UNMATCHED``.

GenSeqNum is 0 after reset and after an install of its entry, so the first
frame of a stream carries 0, and 65,535 is followed by 0. When a frame of the
old stream commits at the edge of an install, it takes the old stream's number
and the new stream still starts at 0. Dropped frames take no number, so the
numbers on the lines have no gaps. Mask bit 0 selects ``m_a`` and bit 1
``m_b``. A frame with an empty mask still commits, takes its number and counts,
and is released without being sent.

Send buffer
-----------

The send side has one buffer of 1,024 beats (4,096 octets) and 32 descriptors,
packed as on the receive side. It holds the beats stored so far of the frame
being received and the beats of the good frames whose last beat has been taken
and that are not yet released. Such a frame is released once each egress of its
mask has sent or skipped it, in commit order. The release comes no later than 4
cycles after the edge that takes the last beat of its last copy. Each egress
reads up to 12 beats ahead of its port, so the release can also come while up
to 12 beats have still to leave each egress. A frame being dropped stops
holding beats by its last beat at the latest and holds no more than 501.

``s_gen_tready`` comes from a register. It is high in cycle n + 1 when, after
edge n, the buffer holds fewer than 1,024 beats and fewer than 32 good frames
whose last beat has been taken are held. So the host can send one beat per
cycle while there is room, and ``s_gen_tready`` also falls when short frames
use up the descriptors with half the buffer free.

Tag insertion
-------------

Each egress sends the frames of its mask in commit order, one beat per cycle
while its ``tready`` is high. When every frame is for the same ports (all for
A, all for B or all for both) it leaves no idle cycle between frames. When
frames for A alone and for B alone are interleaved, an egress can leave idle
cycles between its frames, because both egresses share one read port of the
buffer and a row may hold only one of its beats. A matched frame gains the R-TAG
{0xF1, 0xC1, 0x00, 0x00, GenSeqNum high, GenSeqNum low} at position p, after
octet 11, or after octet 15 when the frame has a VLAN tag. The octets from p on
move down by six, two lanes and one beat later. The length on the first beat is
L + 6. An unmatched frame leaves as received, with length L. Both egresses send
identical copies.

The examples of Stripping run backwards here. The 21-octet frame D0 to S5, P0
to P8 committed as stream 2 with GenSeqNum 5 leaves on ``m_a`` and ``m_b`` as
the 27-octet frame shown there on ``s_a``, with beats 0 to 2 unchanged, beat 3
F1 C1 00 00, beat 4 00 05 P0 P1, beat 5 P2 to P5, beat 6 P6 P7 P8 with
``tkeep`` 0x7, and ``tuser[13:0]`` = 27 on beat 0. A 25-octet frame with VLAN
tag 81 00 00 64 in beat 3 keeps beat 3 and gets F1 C1 00 00 in beat 4.

Latency. An egress is *idle* when it holds no beat, no frame of its mask waits,
it is not in discard mode and its ``tready`` is high. For a good frame whose
last beat is taken at edge k and whose mask includes an idle egress, the
first beat is valid on that egress in cycle k + 6, k + 7 or k + 8, and so no
later than k + 8. Which one depends on the phase of the buffer's read port,
which alternates between the egresses cycle by cycle, and on where the frame
starts in a buffer row, neither of which the ports show. The two egresses may
therefore differ by a cycle.

Discard mode
------------

A line transmitter that stops taking beats must not hold back the other line
or the host. When ``STALL_CYCLES`` is not 0 and an egress has held a beat with
its ``tready`` low in ``STALL_CYCLES`` consecutive cycles, it enters discard
mode in the next cycle, and its ``STATUS.DISCARD_A`` or ``DISCARD_B`` bit reads
1. In discard mode:

* The held beat stays on the port, unchanged, until it is taken, as AXI4-Stream
  requires.
* If the held beat was not the last of its frame, the beat after it is a
  closing beat: ``tdata`` 0, ``tkeep`` 0x1, ``tlast`` 1 and ``tuser`` 0x8000
  (abort bit only). The rest of the cut frame is not sent.
* The egress skips each frame of its mask that it reaches, and each one
  counts in ``SKIPPED`` of that egress. The cut frame counts in ``SKIPPED``
  too.
* The egress leaves discard mode at edge x, the end of the first cycle after
  the held beat (and the closing beat, if any) has been taken in which it is
  between frames and its ``tready`` is high. The status bit reads 0 from
  cycle x + 1.
* A frame of its mask is skipped exactly when it commits at edge x or
  earlier, that is when its last beat on ``s_gen`` is taken at edge x - 2 or
  earlier. Frames that commit at edge x + 1 or later are sent normally. Let
  edge c take the closing beat, or the held beat when it is the last of its
  frame. Since x is at least c + 1, every frame that waited when discard mode
  began, and every frame whose last beat on ``s_gen`` is taken at edge c - 1
  or earlier, is skipped. ``SKIPPED`` can still count such frames up to 33
  cycles after the status bit falls.

A frame whose held beat is the last beat and is taken in discard mode counts in
``SENT``. ``SENT`` counts frames whose last beat is taken without the abort
bit, so each frame of an egress's mask counts in one of ``SENT`` and
``SKIPPED``. The other egress is not affected, and the send buffer keeps
draining. ``STALL_CYCLES`` = 0 disables discard mode, and an egress then waits
for its ``tready`` for ever.

Example. With ``STALL_CYCLES`` = 100, ``m_b_tready`` falls in the middle of a
frame and stays low for 150 cycles. After 100 cycles ``STATUS.DISCARD_B`` is 1,
and from then on frames for ``m_b`` are skipped while ``m_a`` keeps sending.
When ``m_b_tready`` rises, the held beat is taken, then the closing beat, and
the egress leaves discard mode at the next edge x if ``m_b_tready`` is still
high. Every frame for ``m_b`` that ended on ``s_gen`` at edge x - 2 or earlier
is skipped, and later ones go out on ``m_b`` again.

Registers
=========

The APB3 slave has a 12-bit byte address and 32-bit data. ``paddr[1:0]`` is
ignored, ``prdata`` is 0 outside a read, and reserved bits read 0 and ignore
writes. A write takes effect at the edge that completes it, and a write that
gets ``pslverr`` changes nothing. A read returns the registers as they stand
after the edge that ends its setup phase, so a read without wait states that
completes at edge c shows the state after edge c - 1. Accesses complete
without wait states (``pready`` high) except reads of the recovery counter window and accepted
writes of ``STREAM_CMD``, which wait for the engine (see Engine order and
access bound). ``pready`` is low during those waits and high otherwise while
the block is out of reset.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 18 8 14 46

   * - address
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4D4610
     - block identifier laid out as the receive block's, with 0x46 for this block and version 1.0
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000017
     - bit 0 ``RCV_EN``, bit 1 ``GEN_EN``, bit 2 ``STRIP``, bits 5:4 ``DEFAULT_PORTS`` (bit 4 A, bit 5 B)
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - writing 1 to bit 0 (``CNT_CLEAR``) clears the 20 port counters and the 16 ``GEN_SENT`` counts. Reads return 0
   * - 0x00C
     - ``TICK_CYCLES``
     - RW
     - 312,500
     - bits 19:0, clock cycles per tick, 1 to 1,048,575 (reset 1 ms)
   * - 0x010
     - ``STALL_CYCLES``
     - RW
     - 31,250
     - bits 19:0, stall cycles before discard mode, 0 disables (reset 100 us)
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``DISCARD_A``, bit 1 ``DISCARD_B``
   * - 0x018
     - ``STREAM_CMD``
     - WO
     - 0
     - bits 3:0 stream, bit 8 ``RESET``, bit 9 ``CLEAR``, exactly one of the two. Reads return 0
   * - 0x020
     - ``RCV_DA_HI``
     - RW
     - 0
     - bits 15:0, DA octets 0 and 1, octet 0 in bits 15:8
   * - 0x024
     - ``RCV_DA_LO``
     - RW
     - 0
     - DA octets 2 to 5, octet 2 in bits 31:24 and octet 5 in bits 7:0
   * - 0x028
     - ``RCV_VLAN``
     - RW
     - 0
     - bits 11:0 VID, bit 12 VLAN tag present
   * - 0x02C
     - ``RCV_INSTALL``
     - WO
     - 0
     - bits 3:0 entry, bit 8 valid. Installs the staged entry. Reads return 0
   * - 0x030 to 0x03C
     - ``GEN_DA_HI``, ``GEN_DA_LO``, ``GEN_VLAN``, ``GEN_INSTALL``
     - RW, WO
     - 0
     - as the four registers above, for the generation table. ``GEN_VLAN`` adds the egress mask in bits 17:16 (bit 16 A, bit 17 B)
   * - 0x080 + 4i
     - port counter i
     - RO
     - 0
     - see Counters, i = 0 to 19
   * - 0x100 + 16i
     - recovery entry i, ``DA_HI``
     - RO
     - 0
     - the fields as last installed, laid out as ``RCV_DA_HI``, plus bits 25:24 the epoch and bit 31 valid, i = 0 to 15
   * - 0x104 + 16i
     - recovery entry i, ``DA_LO``
     - RO
     - 0
     - as ``RCV_DA_LO``
   * - 0x108 + 16i
     - recovery entry i, ``VLAN``
     - RO
     - 0
     - as ``RCV_VLAN``, with VID 0 when bit 12 is 0
   * - 0x200 + 16i to 0x208 + 16i
     - generation entry i
     - RO
     - 0
     - as the recovery entries, and the ``VLAN`` word adds the mask in bits 17:16
   * - 0x300 + 16i
     - ``RCVY_CFG`` i
     - RW
     - 0x00000020
     - bits 5:0 ``HIST_LEN`` (2 to 32), bit 8 ``TAKE_NO_SEQ``, for stream i
   * - 0x304 + 16i
     - ``RESET_TICKS`` i
     - RW
     - 2,000
     - bits 15:0, reset time R of stream i in ticks
   * - 0x308 + 16i
     - ``GEN_SEQ`` i
     - RO
     - 0
     - bits 15:0, the GenSeqNum that the next matched frame of generation stream i takes
   * - 0x30C + 16i
     - ``GEN_SENT`` i
     - RO
     - 0
     - matched frames committed on generation stream i, 32 bits, wrapping
   * - 0x400 + 32i + 4j
     - recovery counter j of stream i
     - RO, waits
     - 0
     - j = 0 to 6 as in Counters. j = 7 is the state, with TakeAny in bit 16 and RecovSeqNum in bits 15:0 (0x00010000 after reset)

Words 0x10C + 16i and 0x20C + 16i, and addresses not in the table, are
unmapped. A read of an unmapped address returns 0 without ``pslverr``.

.. list-table:: Accesses that get ``pslverr``
   :header-rows: 1
   :widths: 45 55

   * - access
     - condition
   * - write
     - unmapped address, or any register marked RO
   * - write ``RCVY_CFG``
     - bits 5:0 outside 2 to 32
   * - write ``TICK_CYCLES``
     - bits 19:0 are 0
   * - write ``STREAM_CMD``
     - bits 8 and 9 both set or both clear

Refused writes complete without wait states. Reads never get ``pslverr``, and
writes to ``CMD``, ``STREAM_CMD`` and the two ``INSTALL`` registers are
accepted whatever else they hold.

Configuration changes. A write that completes at edge w is seen by each
decision taken at edge w + 1 or later, and by none taken at edge w - 1 or
earlier. A decision at edge w may see either value. The decisions and their
instants are:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - setting
     - taken when
   * - ``RCV_EN``, ``GEN_EN``
     - the frame's first beat is taken
   * - ``DEFAULT_PORTS``
     - the frame commits, two edges after its last beat on ``s_gen``
   * - ``STRIP``
     - the egress prepares the frame. A write at edge w applies to the frames that start on ``m_rcv`` after the frame in progress at edge w and the one after it. With no passed frame in the buffers at edge w, it applies to all later frames
   * - ``HIST_LEN``, ``TAKE_NO_SEQ``, ``RESET_TICKS``
     - the frame event is applied. Frames that close at edge w + 1 or later see the new value, frames that closed earlier either value. A new R is used at the next reload and does not change a running count
   * - ``TICK_CYCLES``
     - restarts the prescaler (see Reset timer)
   * - ``STALL_CYCLES``
     - compared in every cycle with the current stall count. A value at or below a count already reached enters discard mode in the next cycle. Writing 0 stops further entries and does not end a discard mode already entered

Counters
--------

Every counter is 32 bits, read-only, and wraps. Port counters and ``GEN_SENT``
are cleared by ``CMD.CNT_CLEAR`` at the edge that completes the write. An event
at the same edge counts after the clear, so the counter reads 1 for it. A port
counter shows its event no later than 16 cycles after the edge that closes the
frame concerned on ``s_a``, ``s_b`` or ``s_gen``, or takes its last beat on
``m_a`` or ``m_b``, with no other frame event waiting on the receive side.

.. list-table:: Port counters at 0x080 + 4i
   :header-rows: 1
   :widths: 6 10 22 62

   * - i
     - address
     - name
     - counts
   * - 0
     - 0x080
     - ``A_FRAMES``
     - frames whose last beat is taken on ``s_a``, whatever their outcome
   * - 1
     - 0x084
     - ``A_BAD``
     - ``s_a`` frames dropped for bad status
   * - 2
     - 0x088
     - ``A_NO_ROOM``
     - ``s_a`` frames dropped for lack of buffer room or of a descriptor
   * - 3
     - 0x08C
     - ``A_OVERSIZE``
     - ``s_a`` frames dropped for more than 2,000 octets
   * - 4
     - 0x090
     - ``A_ENC_ERR``
     - kept ``s_a`` frames of matched streams discarded for an encoding error (frerCpsSeqEncErroredPackets)
   * - 5
     - 0x094
     - ``A_UNMATCHED``
     - kept ``s_a`` frames passed as unmatched
   * - 6 to 11
     - 0x098 to 0x0AC
     - ``B_FRAMES`` to ``B_UNMATCHED``
     - the same for ``s_b``
   * - 12
     - 0x0B0
     - ``GEN_FRAMES``
     - frames whose last beat is taken on ``s_gen``, whatever their outcome
   * - 13
     - 0x0B4
     - ``GEN_ABORT``
     - ``s_gen`` frames dropped for the abort bit
   * - 14
     - 0x0B8
     - ``GEN_LEN_ERR``
     - ``s_gen`` frames dropped for a length error
   * - 15
     - 0x0BC
     - ``GEN_UNMATCHED``
     - good ``s_gen`` frames committed as unmatched
   * - 16
     - 0x0C0
     - ``A_SENT``
     - frames whose last beat is taken on ``m_a`` without the abort bit
   * - 17
     - 0x0C4
     - ``A_SKIPPED``
     - frames of ``m_a``'s mask skipped or cut in discard mode
   * - 18
     - 0x0C8
     - ``B_SENT``
     - as ``A_SENT``, for ``m_b``
   * - 19
     - 0x0CC
     - ``B_SKIPPED``
     - as ``A_SKIPPED``, for ``m_b``

Recovery counters sit in each stream's record and are read through the engine
at 0x400 + 32i + 4j. They are cleared by a CLEAR command or an install of the
stream, never by ``CMD.CNT_CLEAR``.

.. list-table:: Recovery counters of stream i
   :header-rows: 1
   :widths: 6 28 66

   * - j
     - name
     - counts (802.1CB name)
   * - 0
     - ``PASSED``
     - passed frames of the stream (frerCpsSeqRcvyPassedPackets)
   * - 1
     - ``DISCARDED``
     - duplicates discarded (frerCpsSeqRcvyDiscardedPackets)
   * - 2
     - ``OUT_OF_ORDER``
     - passed frames with delta other than 1 (frerCpsSeqRcvyOutOfOrderPackets)
   * - 3
     - ``ROGUE``
     - frames outside the history window (frerCpsSeqRcvyRoguePackets)
   * - 4
     - ``LOST``
     - clear history bits that left the window (frerCpsSeqRcvyLostPackets)
   * - 5
     - ``TAGLESS``
     - untagged frames discarded (frerCpsSeqRcvyTaglessPackets)
   * - 6
     - ``RESETS``
     - expiries that acted and RESET commands (frerCpsSeqRcvyResets)

Reset
=====

``rst_n`` resets the whole block asynchronously and is released inside the
block through a two-stage synchronizer. Let edge r be the first rising edge of
``clk`` at which ``rst_n`` is sampled high. The logic leaves reset after edge
r + 1. ``s_a_tready``, ``s_b_tready`` and ``s_gen_tready`` come from
registers, so they rise in cycle r + 3 and the first beat on each is taken at
edge r + 3. ``pready`` rises after edge r + 1, so the first APB access to
complete is one whose access phase is sampled at edge r + 2. A master that
starts its setup phase in the first cycle after reset (sampled at edge r + 2)
completes at edge r + 3. The prescaler starts at edge r + 1, so the first tick
is at edge r + 1 + ``TICK_CYCLES``.

From the fall of ``rst_n`` up to edge r + 1, ``m_rcv_tvalid``, ``m_a_tvalid``,
``m_b_tvalid``, their ``tlast``, ``pready`` and ``pslverr`` are low and
``prdata`` is 0. The three ``tready`` outputs are low up to edge r + 2. A reset
discards the frames in flight, the contents of all three buffers, the
waiting events and decisions, discard mode, both tables (all entries invalid,
epochs 0), the staging registers, the recovery records (TakeAny set, zero
counters), the timers (disarmed) and the prescaler, the GenSeqNums, and the
counters and registers, which return to their reset values. ``rst_n`` is also
the reset of the peers of all six streams and of the APB master, so a peer drops
a frame cut by the reset. An egress's frame cut by the reset is not closed by
an abort beat.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - frames of one stream close on ``s_a`` and ``s_b`` at the same edge
     - the ``s_a`` frame is applied first, so with equal sequence numbers the ``s_b`` copy is the duplicate
   * - frames of different streams close on both ports at one edge
     - both are applied, ``s_a`` first, and leave ``m_rcv`` in that order when passed. The ``s_a`` frame keeps the latency bound of an idle egress
   * - an install of recovery entry i while a frame that hit it arrives on ``s_a`` or ``s_b``
     - see Frames around an install of their entry. A frame made unmatched passes, is not stripped and counts in ``UNMATCHED``
   * - an install of generation entry i while a frame that hit it arrives on ``s_gen``
     - as above. A frame made unmatched is sent untagged on ``DEFAULT_PORTS`` and takes no number, so the new stream starts at 0
   * - an install of entry i and a queued or pending expiry of stream i
     - the install stops the timer, so the expiry does nothing and ``RESETS`` stays 0
   * - an install of an entry with the same key as a lower entry
     - the lower entry wins each lookup, so the new entry is not hit
   * - a RESET or CLEAR command and frame events of that stream
     - applied in engine order. Frames that close after the command completes see its result, frames closed before it either
   * - a counter read and frame events of that stream
     - as above for the value read
   * - an expiry and a passing frame event of the same stream
     - applied in engine order. If the frame goes first and reloads the timer, the expiry does nothing. If the expiry goes first, the frame meets TakeAny and passes. With no other event waiting, only a frame closed within 8 cycles of the tick that ran the count out may see either
   * - an expiry and a discarded frame of the same stream
     - the frame does not reload the timer, so the expiry acts in either order
   * - a reload and a tick at the same edge
     - the reload wins, RemainingTicks is R + 1
   * - ``TICK_CYCLES`` written while the prescaler counts
     - the count restarts from the write, the pending tick does not come, and each RemainingTicks keeps its value
   * - ``HIST_LEN`` lowered with history bits set above the new length
     - those bits are not consulted and are cleared at the stream's next record write. Raised again before any write, they are consulted again
   * - ``RCVY_CFG`` or ``RESET_TICKS`` written while frames of the stream are in flight
     - frames that close after the write use the new value, earlier ones either
   * - ``STRIP`` written while frames wait for ``m_rcv``
     - as in Configuration changes. A frame is stripped whole or not at all
   * - ``DEFAULT_PORTS`` or ``GEN_EN`` written while a frame arrives on ``s_gen``
     - ``GEN_EN`` as at the first beat, ``DEFAULT_PORTS`` as at the commit
   * - ``RCV_EN`` cleared while a frame arrives, or with frames in the buffers
     - the arriving frame and the buffered ones are handled as usual. Frames that start later are dropped at their first beat
   * - ``GEN_EN`` cleared with frames committed
     - the committed frames are sent. Frames that start later are dropped at their first beat
   * - an unmatched ``s_gen`` frame while ``DEFAULT_PORTS`` is 0
     - committed and counted in ``GEN_UNMATCHED``, then released without being sent
   * - ``CMD.CNT_CLEAR`` and a counter event at the same edge
     - the event counts after the clear
   * - a CLEAR command and an increment of the same counter
     - ordered by the engine. An increment applied before the clear is lost, one after it counts
   * - an install and a ``GEN_SENT`` increment of that stream at the same edge
     - as for the install and the frame concerned. A frame handled as the old stream counts before the install resets the count, and never counts in the new stream's ``GEN_SENT``, even when the install comes between its commit and edge e + 4
   * - two installs of one entry in a row
     - each resets the stream, and the epoch advances by two
   * - a RESET command while the stream's timer runs, or while it is TakeAny
     - the stream resets and ``RESETS`` counts in both cases. The timer is disarmed, so a queued expiry does nothing
   * - a recovery counter read during a stream's reset by the timer
     - ordered by the engine. The read shows ``RESETS`` before or after the expiry
   * - a read of a stream whose entry was installed and that has had no event since
     - its counters read 0 and the state reads 0x00010000
   * - ``STALL_CYCLES`` written while an egress stalls
     - the new value applies to the count already reached
   * - both egresses stalled
     - both enter discard mode on their own counts. ``s_gen`` keeps taking frames once they are skipped
   * - a frame whose mask excludes an egress in discard mode
     - not counted by that egress
   * - ``m_rcv_tready`` low for a long time
     - the receive buffers fill and the ports drop frames for no room. No frame is cut on ``m_rcv``
   * - a discarded frame behind a passed frame that waits for ``m_rcv``
     - it is released only after the passed frame
   * - a frame on ``s_gen`` while 32 frames are committed and held
     - ``s_gen_tready`` is low until one is released. No frame is dropped
   * - a frame of 14 or 15 octets on any port
     - looked up without a VLAN tag. On ``s_a`` and ``s_b`` a matched one with 0xF1C1 at octets 12 and 13 is an encoding error
   * - a frame closes at the edge of an install of its entry
     - as in Frames around an install of their entry
