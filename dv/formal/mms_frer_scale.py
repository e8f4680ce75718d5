#!/usr/bin/env python3
"""Write the scaled copies of the replication and elimination buffers that the
buffer proofs read. Every edit must match its source exactly once, so a
changed source line stops the build instead of leaving a size unscaled."""

import sys
from pathlib import Path

# Buffers of 4 rows (8 beats), 4 descriptors, an order queue of 8, and
# frames of at most 28 octets (7 beats), so that a kept frame always fits.
# The tagged limit of the send side stays 4 octets under the maximum, which
# keeps the lookup answer in its capture registers by the last beat of any
# frame over the limit, as at full size.
DEFS = [
    ("FR_MAX_LEN = 11'd2000;", "FR_MAX_LEN = 11'd28;"),
    ("FR_GEN_TAGGED_MAX = 11'd1994;", "FR_GEN_TAGGED_MAX = 11'd24;"),
    ("FR_RX_ROWS = 1024;", "FR_RX_ROWS = 4;"),
    ("FR_RX_ROW_W = 10;", "FR_RX_ROW_W = 2;"),
    ("FR_RX_BEAT_W = 11;", "FR_RX_BEAT_W = 3;"),
    ("FR_RX_PTR_W = 12;", "FR_RX_PTR_W = 4;"),
    ("FR_GEN_ROWS = 512;", "FR_GEN_ROWS = 4;"),
    ("FR_GEN_ROW_W = 9;", "FR_GEN_ROW_W = 2;"),
    ("FR_GEN_BEAT_W = 10;", "FR_GEN_BEAT_W = 3;"),
    ("FR_GEN_PTR_W = 11;", "FR_GEN_PTR_W = 4;"),
    ("FR_DESC_DEPTH = 32;", "FR_DESC_DEPTH = 4;"),
    ("FR_DESC_IDX_W = 5;", "FR_DESC_IDX_W = 2;"),
    ("FR_DESC_PTR_W = 6;", "FR_DESC_PTR_W = 3;"),
    ("FR_ORDER_DEPTH = 64;", "FR_ORDER_DEPTH = 8;"),
    ("FR_ORDER_IDX_W = 6;", "FR_ORDER_IDX_W = 3;"),
]

# Port widths are written out in the units, so they follow the header here
IN = [
    ("(FR_RX_BEAT_W != 11)", "(FR_RX_BEAT_W != 3)"),
    ("(FR_RX_ROW_W != 10)", "(FR_RX_ROW_W != 2)"),
    ("output wire [10:0] head_start,", "output wire [ 2:0] head_start,"),
    ("input  wire [ 9:0] rd_addr,", "input  wire [ 1:0] rd_addr,"),
]

ELIM = [
    ("(FR_RX_BEAT_W != 11)", "(FR_RX_BEAT_W != 3)"),
    ("(FR_RX_ROW_W != 10)", "(FR_RX_ROW_W != 2)"),
    ("input  wire [10:0] a_head_start,", "input  wire [ 2:0] a_head_start,"),
    ("input  wire [10:0] b_head_start,", "input  wire [ 2:0] b_head_start,"),
    ("output wire [ 9:0] a_rd_addr,", "output wire [ 1:0] a_rd_addr,"),
    ("output wire [ 9:0] b_rd_addr,", "output wire [ 1:0] b_rd_addr,"),
    ("ROW_ONE = 10'd1;", "ROW_ONE = 2'd1;"),
]

GEN = [
    ("(FR_DESC_PTR_W != 6)", "(FR_DESC_PTR_W != 3)"),
    ("(FR_DESC_IDX_W != 5)", "(FR_DESC_IDX_W != 2)"),
    ("(FR_GEN_DESC_W != 41)", "(FR_GEN_DESC_W != 34)"),
    ("(FR_GEN_ROW_W != 9)", "(FR_GEN_ROW_W != 2)"),
    ("output wire [  5:0] desc_tail,", "output wire [  2:0] desc_tail,"),
    ("input  wire [  5:0] a_desc_ptr,", "input  wire [  2:0] a_desc_ptr,"),
    ("input  wire [  5:0] b_desc_ptr,", "input  wire [  2:0] b_desc_ptr,"),
    ("input  wire [  4:0] a_desc_rd_idx,", "input  wire [  1:0] a_desc_rd_idx,"),
    ("input  wire [  4:0] b_desc_rd_idx,", "input  wire [  1:0] b_desc_rd_idx,"),
    ("output wire [ 40:0] a_desc_rd_data,", "output wire [ 33:0] a_desc_rd_data,"),
    ("output wire [ 40:0] b_desc_rd_data,", "output wire [ 33:0] b_desc_rd_data,"),
    ("input  wire [  8:0] a_rd_addr,", "input  wire [  1:0] a_rd_addr,"),
    ("input  wire [  8:0] b_rd_addr,", "input  wire [  1:0] b_rd_addr,"),
]

REP = [
    ("(FR_DESC_PTR_W != 6)", "(FR_DESC_PTR_W != 3)"),
    ("(FR_DESC_IDX_W != 5)", "(FR_DESC_IDX_W != 2)"),
    ("(FR_GEN_DESC_W != 41)", "(FR_GEN_DESC_W != 34)"),
    ("(FR_GEN_ROW_W != 9)", "(FR_GEN_ROW_W != 2)"),
    ("input  wire [ 5:0] desc_tail,", "input  wire [ 2:0] desc_tail,"),
    ("output wire [ 5:0] desc_ptr,", "output wire [ 2:0] desc_ptr,"),
    ("output wire [ 4:0] desc_rd_idx,", "output wire [ 1:0] desc_rd_idx,"),
    ("input  wire [40:0] desc_rd_data,", "input  wire [33:0] desc_rd_data,"),
    ("output wire [ 8:0] rd_addr,", "output wire [ 1:0] rd_addr,"),
    ("BEATS_ONE = 10'd1;", "BEATS_ONE = 3'd1;"),
    ("BEATS_TWO = 10'd2;", "BEATS_TWO = 3'd2;"),
    ("DESC_ONE = 6'd1;", "DESC_ONE = 3'd1;"),
]

# Reader copies for the ownership jobs. The room checks between a reader and
# its output stage become free values (undriven wires, made free by the
# proof scripts), so the reader may run at any pace. Every pace the output
# stage allows is among them, and the output stage leaves the proofs' cone.
ELIM_READER = ELIM + [
    ("wire continue_room = (beat_queue_pending + {2'b00, continue_beats}) <= BEAT_QUEUE_FULL;", "wire continue_room;"),
    ("wire start_room = beat_queue_pending <= BEAT_QUEUE_START_MAX;", "wire start_room;"),
    ("wire frame_room = el_frame_queue_count_q != FRAME_QUEUE_FULL;", "wire frame_room;"),
]

REP_READER = REP + [
    ("wire fifo_room = rep_fifo_count_q <= FIFO_ROOM_MAX;", "wire fifo_room;"),
    ("wire skipping = rep_discard_q || rep_flush_q;", "wire skipping;"),
]

COPIES = [
    ("rtl/include/mms_frer_defs.vh", DEFS),
    ("rtl/mms_frer_in.v", IN),
    ("rtl/mms_frer_gen.v", GEN),
    ("rtl/mms_frer_rep.v", REP),
    ("rtl/mms_frer_elim.v", ELIM_READER, "mms_frer_elim_reader.v"),
    ("rtl/mms_frer_rep.v", REP_READER, "mms_frer_rep_reader.v"),
]


def main():
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    for source, edits, *name in COPIES:
        text = Path(source).read_text()
        for old, new in edits:
            count = text.count(old)
            if count != 1:
                sys.exit(f"formal: '{old}' found {count} times in {source}")
            text = text.replace(old, new)
        (out_dir / (name[0] if name else Path(source).name)).write_text(text)


if __name__ == "__main__":
    main()
