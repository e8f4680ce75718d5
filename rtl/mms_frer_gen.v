// Send-side ingress of the replication unit. Host beats are checked against
// the frame length and packed one after another into the gen buffer, and the
// stream is looked up in the generation table once the key is complete. Two
// edges after the last beat a kept frame is committed to a queue of 32
// descriptors with its sequence number and egress mask, and its space returns
// from the queue head once both egresses are past it.
module mms_frer_gen (
    input  wire         clk,
    input  wire         rst_n,
    // AXI4-Stream slave from the host
    input  wire         s_tvalid,
    output wire         s_tready,
    input  wire [ 31:0] s_tdata,
    input  wire [  3:0] s_tkeep,
    input  wire         s_tlast,
    // tuser[14] carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 15:0] s_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    // configuration
    input  wire         cfg_gen_en,
    input  wire [  1:0] cfg_default_ports,
    // generation table lookup
    output wire         lookup_valid,
    output wire [ 60:0] lookup_key,
    input  wire         lookup_hit,
    input  wire [  3:0] lookup_stream,
    input  wire [  1:0] lookup_epoch,
    input  wire [  1:0] lookup_mask,
    input  wire [ 31:0] gen_epochs,
    input  wire         install_valid,
    input  wire [  3:0] install_stream,
    output wire [255:0] gen_seq,
    // counter strobes
    output wire         cnt_frame,
    output wire         cnt_abort,
    output wire         cnt_len_err,
    output wire         cnt_unmatched,
    output wire         cnt_sent_valid,
    output wire [  3:0] cnt_sent_stream,
    // descriptor queue
    output wire [  5:0] desc_tail,
    input  wire [  5:0] a_desc_ptr,
    input  wire [  5:0] b_desc_ptr,
    input  wire [  4:0] a_desc_rd_idx,
    output wire [ 40:0] a_desc_rd_data,
    input  wire [  4:0] b_desc_rd_idx,
    output wire [ 40:0] b_desc_rd_data,
    // shared buffer read port
    output wire         rd_slot,
    input  wire         a_rd_en,
    input  wire [  8:0] a_rd_addr,
    input  wire         b_rd_en,
    input  wire [  8:0] b_rd_addr,
    output wire [ 63:0] rd_data
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port widths are written out above and must follow the header
  generate
    if ((FR_DATA_W != 32) || (FR_KEEP_W != 4) || (FR_TX_TUSER_W != 16) || (FR_MASK_W != 2) ||
        (FR_KEY_W != 61) || (FR_STREAM_W != 4) || (FR_EPOCH_W != 2) ||
        (FR_STREAMS * FR_EPOCH_W != 32) || (FR_STREAMS * FR_SEQ_W != 256) ||
        (FR_DESC_PTR_W != 6) || (FR_DESC_IDX_W != 5) || (FR_GEN_DESC_W != 41) ||
        (FR_GEN_ROW_W != 9) || (FR_ROW_W != 64)) begin : g_width_check
      $error("mms_frer_gen: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

  localparam [FR_GEN_PTR_W-1:0] LEVEL_FULL = {1'b1, {FR_GEN_BEAT_W{1'b0}}};
  localparam [FR_DESC_PTR_W-1:0] DESC_FULL = {1'b1, {FR_DESC_IDX_W{1'b0}}};
  localparam [FR_GEN_PTR_W-1:0] PTR_ONE = {{(FR_GEN_PTR_W - 1) {1'b0}}, 1'b1};
  localparam [FR_DESC_PTR_W-1:0] DESC_ONE = {{(FR_DESC_PTR_W - 1) {1'b0}}, 1'b1};
  localparam [FR_TUSER_LEN_W-1:0] BEAT_OCTETS = 14'd4;
  localparam [FR_TUSER_LEN_W-1:0] MAX_LEN = {3'b000, FR_MAX_LEN};
  localparam [FR_KEEP_W-1:0] KEEP_ALL = 4'b1111;
  localparam integer BEAT_IDX_W = 3;
  localparam [BEAT_IDX_W-1:0] BEAT_KEY = 3'd3;
  localparam [BEAT_IDX_W-1:0] BEAT_PAST_KEY = 3'd4;

  // Host side
  reg gen_tready_q;
  reg gen_mid_q;
  reg gen_off_q;
  reg gen_drop_q;
  reg gen_len_err_q;
  reg [FR_TUSER_LEN_W-1:0] gen_len_q;
  reg [FR_TUSER_LEN_W-1:0] gen_remain_q;
  reg [BEAT_IDX_W-1:0] gen_beat_q;
  reg [FR_GEN_PTR_W-1:0] gen_wr_ptr_q;
  reg [FR_GEN_PTR_W-1:0] gen_start_q;
  reg [FR_DA_W-1:0] gen_da_q;

  // Buffer write stage
  reg gen_wr_valid_q;
  reg [FR_GEN_BEAT_W-1:0] gen_wr_beat_q;
  reg [FR_DATA_W-1:0] gen_wr_data_q;

  // Lookup
  reg gen_lookup_valid_q;
  reg [FR_KEY_W-1:0] gen_lookup_key_q;
  reg gen_lookup_wait_q;
  reg gen_lookup_hit_q;
  reg [FR_STREAM_W-1:0] gen_lookup_stream_q;
  reg [FR_EPOCH_W-1:0] gen_lookup_epoch_q;
  reg [FR_MASK_W-1:0] gen_lookup_mask_q;

  // Commit pipeline, one entry per closed frame
  reg gen_commit_valid_s1;
  reg gen_commit_kept_s1;
  reg gen_commit_off_s1;
  reg gen_commit_abort_s1;
  reg gen_commit_keyed_s1;
  reg gen_commit_vlan_s1;
  reg [FR_LEN_W-1:0] gen_commit_len_s1;
  reg [FR_GEN_BEAT_W-1:0] gen_commit_start_s1;
  reg gen_commit_valid_s2;
  reg gen_commit_kept_s2;
  reg gen_commit_off_s2;
  reg gen_commit_abort_s2;
  reg gen_commit_keyed_s2;
  reg gen_commit_vlan_s2;
  reg [FR_LEN_W-1:0] gen_commit_len_s2;
  reg [FR_GEN_BEAT_W-1:0] gen_commit_start_s2;

  // Descriptor queue and space
  reg [FR_DESC_PTR_W-1:0] gen_reserve_q;
  reg [FR_DESC_PTR_W-1:0] gen_tail_q;
  reg [FR_DESC_PTR_W-1:0] gen_head_q;
  reg [FR_GEN_PTR_W-1:0] gen_release_ptr_q;

  // Sequence increment and counter strobes
  reg gen_number_valid_q;
  reg [FR_STREAM_W-1:0] gen_number_stream_q;
  reg gen_cnt_frame_q;
  reg gen_cnt_abort_q;
  reg gen_cnt_len_err_q;
  reg gen_cnt_unmatched_q;
  reg gen_cnt_sent_q;
  reg [FR_STREAM_W-1:0] gen_cnt_stream_q;

  reg gen_rd_slot_q;

  // Beat checks, as the transmit block's client rules: the octets due before
  // a beat come from tuser on a first beat and from a register after it
  wire beat_take = s_tvalid && gen_tready_q;
  wire beat_first = !gen_mid_q;
  wire [ FR_TUSER_LEN_W-1:0] beat_len = beat_first ? s_tuser[FR_TUSER_LEN_LSB+:FR_TUSER_LEN_W] :
      gen_len_q;
  wire [ FR_TUSER_LEN_W-1:0] beat_remain = beat_first ?
      s_tuser[FR_TUSER_LEN_LSB+:FR_TUSER_LEN_W] : gen_remain_q;
  wire beat_small = beat_remain[FR_TUSER_LEN_W-1:3] == 11'd0;
  reg [FR_KEEP_W-1:0] beat_last_keep;

  // Keep a last beat must carry, none when more than four octets are due
  always @(*) begin
    case (beat_remain[2:0])
      3'd1: beat_last_keep = 4'b0001;
      3'd2: beat_last_keep = 4'b0011;
      3'd3: beat_last_keep = 4'b0111;
      3'd4: beat_last_keep = 4'b1111;
      default: beat_last_keep = 4'b0000;
    endcase
    if (!beat_small) beat_last_keep = 4'b0000;
  end

  wire beat_last_err = (beat_last_keep == 4'b0000) || (s_tkeep != beat_last_keep);
  wire beat_mid_err = (s_tkeep != KEEP_ALL) || (beat_small && (beat_remain[2:0] <= 3'd4));
  wire beat_big = beat_first && (beat_len > MAX_LEN);
  wire beat_err = (s_tlast ? beat_last_err : beat_mid_err) || beat_big;
  wire beat_off = beat_first ? !cfg_gen_en : gen_off_q;
  wire beat_dropping = beat_first ? 1'b0 : gen_drop_q;
  wire beat_abort = s_tuser[FR_TUSER_ABORT];

  // A matched frame over 1,994 octets would pass the limit with its R-TAG.
  // Such a frame has hundreds of beats, so its lookup answer is always in
  // the capture registers by its last beat. An install of its entry at the
  // edge of that beat already makes it unmatched, as the commit will see it.
  wire [FR_EPOCH_W-1:0] capture_epoch_now = gen_epochs[gen_lookup_stream_q*FR_EPOCH_W+:FR_EPOCH_W];
  wire capture_install = install_valid && (install_stream == gen_lookup_stream_q);
  wire capture_matched = gen_lookup_hit_q && (gen_lookup_epoch_q == capture_epoch_now) &&
      !capture_install;
  wire beat_tag_big = (beat_len > {3'b000, FR_GEN_TAGGED_MAX}) && capture_matched;

  // Frame outcome at its last beat
  wire frame_err = (!beat_first && gen_len_err_q) || beat_err || beat_tag_big;
  wire frame_kept = !beat_off && !beat_abort && !frame_err;
  wire frame_close = beat_take && s_tlast;
  wire frame_store = beat_take && !beat_off && !beat_dropping && !beat_err;
  wire [FR_GEN_PTR_W-1:0] frame_start = beat_first ? gen_wr_ptr_q : gen_start_q;
  wire frame_rewind = beat_take && ((s_tlast && !frame_kept) || (!s_tlast && beat_err));

  // Key fields of beat 3
  wire key_octets = s_tkeep[1];
  wire key_vlan = (s_tkeep == KEEP_ALL) && (s_tdata[15:0] == {FR_TPID_VLAN[7:0], FR_TPID_VLAN[15:8]});
  wire [FR_VID_W-1:0] key_vid = key_vlan ? {s_tdata[19:16], s_tdata[31:24]} : {FR_VID_W{1'b0}};
  wire key_beat = beat_take && (gen_beat_q == BEAT_KEY) && !beat_first;
  wire frame_vlan = key_beat ? key_vlan :
      ((gen_beat_q == BEAT_PAST_KEY) && !beat_first && gen_lookup_key_q[FR_KEY_VLAN]);

  // Descriptor queue and space
  // Only the length of the head descriptor is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FR_GEN_DESC_W-1:0] head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FR_LEN_W-1:0] head_len = head_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W];
  wire [FR_GEN_PTR_W-1:0] head_beats = {2'b00, head_len[FR_LEN_W-1:2]} +
      {{(FR_GEN_PTR_W - 1) {1'b0}}, head_len[1:0] != 2'b00};
  wire release_go = (a_desc_ptr != gen_head_q) && (b_desc_ptr != gen_head_q);

  wire [FR_GEN_PTR_W-1:0] wr_ptr_next = frame_rewind ? frame_start :
      (frame_store ? gen_wr_ptr_q + PTR_ONE : gen_wr_ptr_q);
  wire [FR_GEN_PTR_W-1:0] release_ptr_next = release_go ? gen_release_ptr_q + head_beats :
      gen_release_ptr_q;
  wire [FR_DESC_PTR_W-1:0] reserve_next = (frame_close && frame_kept) ? gen_reserve_q + DESC_ONE :
      gen_reserve_q;
  wire [FR_DESC_PTR_W-1:0] head_next = release_go ? gen_head_q + DESC_ONE : gen_head_q;

  // The level after the edge is one of three, chosen by the beat's outcome,
  // which comes late from the host pins. The compares run beside the checks
  // so that only a select follows them.
  wire [FR_GEN_PTR_W-1:0] level_stay = gen_wr_ptr_q - release_ptr_next;
  wire [FR_GEN_PTR_W-1:0] level_step = gen_wr_ptr_q + PTR_ONE - release_ptr_next;
  wire [FR_GEN_PTR_W-1:0] level_rewind = gen_start_q - release_ptr_next;
  wire [FR_DESC_PTR_W-1:0] used_stay = gen_reserve_q - head_next;
  wire [FR_DESC_PTR_W-1:0] used_step = gen_reserve_q + DESC_ONE - head_next;
  wire full_stay = (level_stay == LEVEL_FULL) || (used_stay == DESC_FULL);
  wire full_step = (level_step == LEVEL_FULL) || (used_stay == DESC_FULL);
  wire full_rewind = (level_rewind == LEVEL_FULL) || (used_stay == DESC_FULL);
  wire full_close = (level_step == LEVEL_FULL) || (used_step == DESC_FULL);
  wire close_kept = frame_close && frame_kept;
  reg full_next;

  // A first beat rewinds to the write pointer itself, so it stays put. A
  // kept last beat is always stored.
  always @(*) begin
    if (frame_rewind) begin
      full_next = beat_first ? full_stay : full_rewind;
    end else if (close_kept) begin
      full_next = full_close;
    end else begin
      full_next = frame_store ? full_step : full_stay;
    end
  end

  wire tready_next = !full_next;

  // Host side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_tready_q      <= 1'b0;
      gen_mid_q         <= 1'b0;
      gen_off_q         <= 1'b0;
      gen_drop_q        <= 1'b0;
      gen_len_err_q     <= 1'b0;
      gen_len_q         <= {FR_TUSER_LEN_W{1'b0}};
      gen_remain_q      <= {FR_TUSER_LEN_W{1'b0}};
      gen_beat_q        <= {BEAT_IDX_W{1'b0}};
      gen_wr_ptr_q      <= {FR_GEN_PTR_W{1'b0}};
      gen_start_q       <= {FR_GEN_PTR_W{1'b0}};
      gen_reserve_q     <= {FR_DESC_PTR_W{1'b0}};
      gen_head_q        <= {FR_DESC_PTR_W{1'b0}};
      gen_release_ptr_q <= {FR_GEN_PTR_W{1'b0}};
    end else begin
      gen_tready_q  <= tready_next;
      gen_wr_ptr_q  <= wr_ptr_next;
      gen_reserve_q    <= reserve_next;
      gen_head_q    <= head_next;
      gen_release_ptr_q <= release_ptr_next;

      if (beat_take) begin
        gen_mid_q     <= !s_tlast;
        gen_off_q     <= beat_off;
        gen_drop_q    <= beat_dropping || (beat_err && !beat_off);
        gen_len_err_q <= (beat_first ? 1'b0 : gen_len_err_q) || beat_err;
        gen_len_q     <= beat_len;
        gen_remain_q  <= beat_remain - BEAT_OCTETS;
        gen_start_q   <= frame_start;
        if (beat_first) begin
          gen_beat_q <= {{(BEAT_IDX_W - 1) {1'b0}}, 1'b1};
        end else if (gen_beat_q != BEAT_PAST_KEY) begin
          gen_beat_q <= gen_beat_q + 1'b1;
        end
      end
    end
  end

  // Key capture, data only
  always @(posedge clk) begin
    if (beat_take && beat_first) begin
      gen_da_q[47:16] <= {s_tdata[7:0], s_tdata[15:8], s_tdata[23:16], s_tdata[31:24]};
    end
    if (beat_take && (gen_beat_q == 3'd1) && !beat_first) begin
      gen_da_q[15:0] <= {s_tdata[7:0], s_tdata[15:8]};
    end
    if (key_beat) begin
      gen_lookup_key_q <= {gen_da_q, key_vlan, key_vid};
    end
  end

  // Lookup request and the answer, one edge later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_lookup_valid_q  <= 1'b0;
      gen_lookup_wait_q   <= 1'b0;
      gen_lookup_hit_q    <= 1'b0;
      gen_lookup_stream_q <= {FR_STREAM_W{1'b0}};
      gen_lookup_epoch_q  <= {FR_EPOCH_W{1'b0}};
      gen_lookup_mask_q   <= {FR_MASK_W{1'b0}};
    end else begin
      gen_lookup_valid_q <= key_beat && key_octets;
      gen_lookup_wait_q  <= gen_lookup_valid_q;
      if (gen_lookup_wait_q) begin
        gen_lookup_hit_q    <= lookup_hit;
        gen_lookup_stream_q <= lookup_stream;
        gen_lookup_epoch_q  <= lookup_epoch;
        gen_lookup_mask_q   <= lookup_mask;
      end
    end
  end

  // Buffer write stage. The beat is written one edge after it is taken, and
  // a rewound frame's last beat may still land in the freed space, which the
  // next frame then overwrites.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_wr_valid_q <= 1'b0;
    end else begin
      gen_wr_valid_q <= frame_store;
    end
  end

  always @(posedge clk) begin
    if (frame_store) begin
      gen_wr_beat_q <= gen_wr_ptr_q[FR_GEN_BEAT_W-1:0];
      gen_wr_data_q <= s_tdata;
    end
  end

  // Commit pipeline. A frame of 14 or 15 octets asks for its lookup in the
  // cycle after its last beat, so the answer is there two edges after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_commit_valid_s1 <= 1'b0;
      gen_commit_kept_s1  <= 1'b0;
      gen_commit_off_s1   <= 1'b0;
      gen_commit_abort_s1 <= 1'b0;
      gen_commit_keyed_s1 <= 1'b0;
      gen_commit_vlan_s1  <= 1'b0;
      gen_commit_len_s1   <= {FR_LEN_W{1'b0}};
      gen_commit_start_s1 <= {FR_GEN_BEAT_W{1'b0}};
      gen_commit_valid_s2 <= 1'b0;
      gen_commit_kept_s2  <= 1'b0;
      gen_commit_off_s2   <= 1'b0;
      gen_commit_abort_s2 <= 1'b0;
      gen_commit_keyed_s2 <= 1'b0;
      gen_commit_vlan_s2  <= 1'b0;
      gen_commit_len_s2   <= {FR_LEN_W{1'b0}};
      gen_commit_start_s2 <= {FR_GEN_BEAT_W{1'b0}};
    end else begin
      gen_commit_valid_s1 <= frame_close;
      if (frame_close) begin
        gen_commit_kept_s1 <= frame_kept;
        gen_commit_off_s1 <= beat_off;
        gen_commit_abort_s1 <= beat_abort;
        gen_commit_keyed_s1 <= !beat_first && ((gen_beat_q == BEAT_PAST_KEY) ||
            ((gen_beat_q == BEAT_KEY) && key_octets));
        gen_commit_vlan_s1 <= frame_vlan;
        gen_commit_len_s1 <= beat_len[FR_LEN_W-1:0];
        gen_commit_start_s1 <= frame_start[FR_GEN_BEAT_W-1:0];
      end
      gen_commit_valid_s2 <= gen_commit_valid_s1;
      gen_commit_kept_s2  <= gen_commit_kept_s1;
      gen_commit_off_s2   <= gen_commit_off_s1;
      gen_commit_abort_s2 <= gen_commit_abort_s1;
      gen_commit_keyed_s2 <= gen_commit_keyed_s1;
      gen_commit_vlan_s2  <= gen_commit_vlan_s1;
      gen_commit_len_s2   <= gen_commit_len_s1;
      gen_commit_start_s2 <= gen_commit_start_s1;
    end
  end

  // Commit: matched only with the table's current epoch of the stream
  wire commit_hit = gen_lookup_wait_q ? lookup_hit : gen_lookup_hit_q;
  wire [FR_STREAM_W-1:0] commit_stream = gen_lookup_wait_q ? lookup_stream : gen_lookup_stream_q;
  wire [FR_EPOCH_W-1:0] commit_epoch = gen_lookup_wait_q ? lookup_epoch : gen_lookup_epoch_q;
  wire [FR_MASK_W-1:0] commit_mask = gen_lookup_wait_q ? lookup_mask : gen_lookup_mask_q;
  wire [FR_EPOCH_W-1:0] commit_epoch_now = gen_epochs[commit_stream*FR_EPOCH_W+:FR_EPOCH_W];
  wire commit_matched = gen_commit_keyed_s2 && commit_hit && (commit_epoch == commit_epoch_now);
  wire commit_write = gen_commit_valid_s2 && gen_commit_kept_s2;
  wire commit_number = commit_write && commit_matched;
  wire [FR_SEQ_W-1:0] commit_seq = commit_matched ? gen_seq[commit_stream*FR_SEQ_W+:FR_SEQ_W] :
      {FR_SEQ_W{1'b0}};

  wire [FR_GEN_DESC_W-1:0] commit_desc;
  assign commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W] = gen_commit_start_s2;
  assign commit_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W] = gen_commit_len_s2;
  assign commit_desc[FR_GEN_DESC_SEQ_LSB+:FR_SEQ_W] = commit_seq;
  assign commit_desc[FR_GEN_DESC_TAG] = commit_matched;
  assign commit_desc[FR_GEN_DESC_VLAN] = gen_commit_vlan_s2;
  assign commit_desc[FR_GEN_DESC_MASK_LSB+:FR_MASK_W] = commit_matched ? commit_mask :
      cfg_default_ports;

  mms_regfile #(
      .WIDTH (FR_GEN_DESC_W),
      .DEPTH (FR_DESC_DEPTH),
      .ADDR_W(FR_DESC_IDX_W),
      .WRITES(1),
      .READS (3)
  ) u_desc (
      .clk    (clk),
      .wr_en  (commit_write),
      .wr_addr(gen_tail_q[FR_DESC_IDX_W-1:0]),
      .wr_data(commit_desc),
      .rd_addr({b_desc_rd_idx, a_desc_rd_idx, gen_head_q[FR_DESC_IDX_W-1:0]}),
      .rd_data({b_desc_rd_data, a_desc_rd_data, head_desc})
  );

  // Sequence numbers. The increment lands one edge after the commit, which
  // keeps the lookup answer off the counters' carry chains. The next matched
  // frame commits four edges later at the earliest. An install of the same
  // stream in the commit edge or the one after wins, because the frame was
  // looked up under the entry it replaces.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_number_valid_q  <= 1'b0;
      gen_number_stream_q <= {FR_STREAM_W{1'b0}};
    end else begin
      gen_number_valid_q  <= commit_number && !(install_valid && (install_stream == commit_stream));
      gen_number_stream_q <= commit_stream;
    end
  end

  genvar stream;
  generate
    for (stream = 0; stream < FR_STREAMS; stream = stream + 1) begin : g_seq
      localparam [FR_STREAM_W-1:0] STREAM_ID = stream;

      reg [FR_SEQ_W-1:0] gen_seq_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gen_seq_q <= {FR_SEQ_W{1'b0}};
        end else if (install_valid && (install_stream == STREAM_ID)) begin
          gen_seq_q <= {FR_SEQ_W{1'b0}};
        end else if (gen_number_valid_q && (gen_number_stream_q == STREAM_ID)) begin
          gen_seq_q <= gen_seq_q + 1'b1;
        end
      end

      assign gen_seq[stream*FR_SEQ_W+:FR_SEQ_W] = gen_seq_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_tail_q          <= {FR_DESC_PTR_W{1'b0}};
      gen_cnt_frame_q     <= 1'b0;
      gen_cnt_abort_q     <= 1'b0;
      gen_cnt_len_err_q   <= 1'b0;
      gen_cnt_unmatched_q <= 1'b0;
      gen_cnt_sent_q      <= 1'b0;
      gen_cnt_stream_q    <= {FR_STREAM_W{1'b0}};
      gen_rd_slot_q       <= 1'b0;
    end else begin
      if (commit_write) begin
        gen_tail_q <= gen_tail_q + DESC_ONE;
      end
      gen_cnt_frame_q <= gen_commit_valid_s2;
      gen_cnt_abort_q <= gen_commit_valid_s2 && !gen_commit_off_s2 && gen_commit_abort_s2;
      gen_cnt_len_err_q <= gen_commit_valid_s2 && !gen_commit_off_s2 && !gen_commit_abort_s2 &&
          !gen_commit_kept_s2;
      gen_cnt_unmatched_q <= commit_write && !commit_matched;
      gen_cnt_sent_q <= commit_number;
      gen_cnt_stream_q <= commit_stream;
      gen_rd_slot_q <= !gen_rd_slot_q;
    end
  end

  // Gen buffer
  wire ram_rd_en = gen_rd_slot_q ? b_rd_en : a_rd_en;
  wire [FR_GEN_ROW_W-1:0] ram_rd_addr = gen_rd_slot_q ? b_rd_addr : a_rd_addr;
  wire [ FR_ROW_W-1:0] ram_wr_mask = gen_wr_beat_q[0] ? {{FR_DATA_W{1'b1}}, {FR_DATA_W{1'b0}}} :
      {{FR_DATA_W{1'b0}}, {FR_DATA_W{1'b1}}};

  mms_ram_1r1w_sync #(
      .WIDTH (FR_ROW_W),
      .DEPTH (FR_GEN_ROWS),
      .ADDR_W(FR_GEN_ROW_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (gen_wr_valid_q),
      .wr_addr(gen_wr_beat_q[FR_GEN_BEAT_W-1:1]),
      .wr_mask(ram_wr_mask),
      .wr_data({gen_wr_data_q, gen_wr_data_q}),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(rd_data)
  );

  assign s_tready        = gen_tready_q;
  assign lookup_valid    = gen_lookup_valid_q;
  assign lookup_key      = gen_lookup_key_q;
  assign cnt_frame       = gen_cnt_frame_q;
  assign cnt_abort       = gen_cnt_abort_q;
  assign cnt_len_err     = gen_cnt_len_err_q;
  assign cnt_unmatched   = gen_cnt_unmatched_q;
  assign cnt_sent_valid  = gen_cnt_sent_q;
  assign cnt_sent_stream = gen_cnt_stream_q;
  assign desc_tail       = gen_tail_q;
  assign rd_slot         = gen_rd_slot_q;

endmodule
