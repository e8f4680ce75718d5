Halloysite-MMS receive block: design notes
##########################################

These notes describe how mms_rx is built inside: the pipeline, the words and
events passed between units, and the timing each unit must meet. What is seen
at the ports is specified in the interface specification.

Pipeline
========

The line word passes three register stages before it is released.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - stage
     - unit
     - contents
   * - s1
     - mms_rxin
     - the captured word with its per-lane decode
   * - s2
     - mms_rxin
     - the lookahead word with its tags (in mPacket, first, last, byte count, error)
   * - s3
     - mms_crc
     - the holdback word, where the release decision is made
   * - s4
     - mms_obuf
     - the AXI4-Stream output register (express); mms_asm sits in front of it on the preemptable side

s1 and s2 shift at the edge that takes a line word (``xgmii_rx_dv`` high).
The release decision for the s3 word is made in the next cycle, flagged by
``rxin_step``, which is the strobe registered. s3 and mms_smd's class
registers load at the edge that ends each decision cycle, which is the same
edge at 10 Gb/s, so s3 always holds the word that s2 held before it. At
10 Gb/s ``rxin_step`` is always high. In a decision cycle s1 holds the newest
word, so its lane-0 flag, s2's tags and the s3 word together tell whether s3 is
a data word, the last data word (and with how many octets), or part of the
trailer or header. The decision goes through mms_crc, mms_exp and mms_obuf to
the output register in the same cycle. That path sets the clock, so nothing on
it may wait for a value that could have been computed a cycle earlier.

A start word sampled at edge c sits in s1 from edge c. The first data word W2
is sampled at edge c + 2P, moves into s3 at edge c + 3P + 1, stays there
while W4 enters s1 at edge c + 4P, is decided in the cycle ending at edge
c + 4P + 1 and is in the output
register after that edge. It is therefore valid in cycle c + 4P + 2.

Signals between units
=====================

Every signal below is valid in a cycle in which ``rxin_step`` is high and is
ignored otherwise. Signals named ``*_s2`` come from registers of mms_rxin (with
at most the s1 lane-0 flag gated in); signals named ``*_s3`` are either
registers of s3 or the combinational decision made from them.

mms_rxin to mms_smd, mms_crc and mms_exp
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``rxin_step``
     - a word was taken at the previous edge; s1 to s3 hold new contents
   * - ``rxin_data_s2[31:0]``
     - the s2 word, lane n in bits 8n+7..8n
   * - ``rxin_in_s2``
     - the s2 word belongs to an mPacket
   * - ``rxin_first_s2``
     - the s2 word is W0 (also to mms_asm, which latches the waits there and holds timed closes until the header is classified)
   * - ``rxin_last_s2``
     - the s2 word is the last word of its mPacket (its own terminate or error in lanes 1 to 3, or s1's lane-0 flag)
   * - ``rxin_bytes_s2[2:0]``
     - octets of the mPacket in the s2 word, 1 to 4; below 4 only on the last word
   * - ``rxin_err_s2``
     - with ``rxin_last_s2``: the mPacket ended with the error tag
   * - ``rxin_line_err_s2``
     - the s2 word is a line error in the sense of the specification: outside any mPacket, not all idle, or ignored after an alignment error (to mms_asm)
   * - ``rxin_sof_time[63:0]``
     - ``ptp_time`` sampled at the edge that took the most recent start word; it holds until the next one
   * - ``rxin_local_fault``, ``rxin_remote_fault``
     - current fault status, to mms_regs
   * - ``rxin_cnt_*``
     - one-cycle counter events: alignment error, code error (one per error-tagged mPacket), link fault

mms_smd to mms_crc and mms_asm
------------------------------

mms_smd looks at W0 and W1 as they pass s2 and registers the class at the shift
that moves W1 into s3. The class stays valid until the next mPacket's W1 moves
into s3, which is after the previous mPacket's last decision.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``smd_hdr_s3``
     - the s3 word is W1 of an mPacket, so the class below is new in this decision cycle
   * - ``smd_class_s3[2:0]``
     - ``CLASS_*`` from the header alone (express, start, continuation, verify, respond, reject); shortness is added by mms_crc
   * - ``smd_reason_s3[2:0]``
     - ``REASON_*`` for a header reject: preamble, unknown SMD, unknown frag count, disabled
   * - ``smd_frame_s3[1:0]``, ``smd_frag_s3[1:0]``
     - frame number and frag count for SMD-S and SMD-C

mms_smd also takes the end event from mms_crc to judge verify and respond, to
drive ``vr_verify_rcvd`` and ``vr_respond_rcvd`` (registered), and to raise the
reject counters (``SHORT``, ``BAD_PREAMBLE`` and its share of ``SMD_ERR``).

mms_crc to mms_exp, mms_asm and mms_smd
---------------------------------------

mms_crc releases data words and one end event per mPacket. Both are
combinational from s3, s2 and the s1 lane-0 flag in a decision cycle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``crc_word_s3``
     - a data word is released (express, SMD-S or SMD-C class only; never a header, trailer, verify, respond or reject octet)
   * - ``crc_data_s3[31:0]``, ``crc_keep_s3[3:0]``
     - the word and its valid lanes from lane 0 (0xF except on the last data word)
   * - ``crc_first_s3``, ``crc_last_s3``
     - first and last data word of the mPacket
   * - ``crc_end_s3``
     - the mPacket ends here: one event per mPacket of every class. With data it falls on the last data word; without data it stands alone
   * - ``crc_class_s3``, ``crc_frame_s3``, ``crc_frag_s3``
     - the class, frame number and frag count, valid with words and the end event. At the end a short mPacket reads ``CLASS_REJECT``
   * - ``crc_reason_s3``
     - with ``CLASS_REJECT`` at the end, the reason (``REASON_SHORT`` first)
   * - ``crc_verdict_s3``
     - at the end, ``VERDICT_FINAL``, ``VERDICT_NONFINAL`` or ``VERDICT_BAD`` (bad for short and rejected mPackets)
   * - ``crc_err_s3``
     - at the end, the error tag
   * - ``crc_len_s3[15:0]``
     - at the end, the data length in octets, saturating

The end event of an mPacket that ends in W0 or W1 comes in the decision in
which s3 holds that word, and every other end event in the decision in which
s2 holds the last word. Shortness is therefore always known by the W1
decision, so a short mPacket's ``CLASS_REJECT`` end falls in the same cycle as
its ``smd_hdr_s3``, and mms_asm must let that reject override the header class.

A decision cycle can hold the end event of one mPacket and no word of another,
because the next mPacket's W0 can only reach s3 after the previous mPacket's
last word has left it.

mms_exp to mms_obuf and mms_asm
-------------------------------

``exp_obuf_*`` is the express write port of the output buffer, combinational
from the crc signals in the decision cycle: valid, data, keep, last and tuser
(``{timestamp, status}``, status zero except on the last beat). ``exp_ts_s3``
is the timestamp of the mPacket whose words are in s3, valid from its first
data word to its end, and is what mms_asm stores for an SMD-S. The timestamp is
computed from ``rxin_sof_time`` and the offset while W0 and W1 pass s2 and s3.

mms_asm to mms_obuf
-------------------

``asm_obuf_*`` has the same format as the express write port. mms_asm registers
the crc signals before using them and writes at most one beat per cycle.

Counter events to mms_regs
--------------------------

Each unit raises one-cycle strobes named ``<unit>_cnt_<counter>``. mms_rx sums
them into ``cnt_inc``, two bits per counter, in the order of the counter index.

Units
=====

mms_rxin
--------

Decodes each lane, frames mPackets, applies the alignment rule and fault
status, and builds the s2 tags with the s1 lane-0 flag as lookahead.

mms_smd
-------

Checks the preamble and classifies the SMD and frag-count octets. Samples
``PRE_EN`` and ``VR_EN`` at the mPacket start. Judges verify and respond from
the end event.

mms_crc
-------

Holds the local and preemptable CRC-32 states and the s3 word. The next-state
logic is one GF(2) matrix per count of valid lanes, each a function that
synthesis flattens into an XOR tree. This is the matrix form of parallel
syndrome computation, S = r·H^T, from "Ultra-Fast-Scalable BCH Decoder with
Efficient-Extended Fast Chien Search", section II.A, applied to CRC-32: the
state after n octets is a fixed linear map of the old state and the n octets.
The four candidates for 1 to 4 lanes and their FCS and mCRC compares are
computed in parallel and selected by the trailer position.

mms_exp
-------

Applies the express checks, with the length flags for each possible byte count
prepared a cycle ahead, and computes every mPacket's timestamp.

mms_asm
-------

The assembly state of the interface specification, a packer that realigns
fragments with up to three residual octets, and a hold of up to two beats so
that the last beat of an open frame is never written before the frame's fate is
known.

mms_obuf
--------

A 32-beat buffer behind mms_ram_1r1w with an output register. The write side
never stalls. An empty buffer writes straight into the output register. Any
other beat waits a cycle in a staging register before the RAM, so the late
write data of the decision cycle drives two registers only. The wrapper's flop
array reads combinationally, which a RAM macro would not do, so a deeper buffer
built from a macro would need one more read stage in front of the output
register.

mms_regs
--------

APB3 slave, configuration registers, status and the 29 counters.
