// Bound reference of the send buffer and its two egresses

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_send_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic [ 3:0] s_tkeep,
    input logic        s_tlast,
    input logic        wr_valid,
    input logic [ 9:0] wr_beat,
    input logic [31:0] wr_data,
    input logic        close_valid,
    input logic        commit,
    input logic [40:0] commit_desc,
    input logic        release_go,
    input logic        m_a_tvalid,
    input logic        m_a_tready,
    input logic [31:0] m_a_tdata,
    input logic [ 3:0] m_a_tkeep,
    input logic        m_a_tlast,
    input logic [15:0] m_a_tuser,
    input logic        a_discard_mode,
    input logic        m_b_tvalid,
    input logic        m_b_tready,
    input logic [31:0] m_b_tdata,
    input logic [ 3:0] m_b_tkeep,
    input logic        m_b_tlast,
    input logic [15:0] m_b_tuser,
    input logic        b_discard_mode,
    // each egress's buffer reads: the beats taken with their flags, and the
    // read that lands
    input logic [ 1:0] fetch,
    input logic [ 1:0] fetch_two,
    input logic [61:0] fetch_meta0,
    input logic [61:0] fetch_meta1,
    input logic [19:0] fetch_slot0,
    input logic [19:0] fetch_slot1,
    input logic [63:0] land_data0,
    input logic [31:0] land_data1
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BUF_BEATS = 2 * FR_GEN_ROWS;

  typedef struct {
    int unsigned start;
    int unsigned len;
    bit [1:0] mask;
    bit tag;
    logic [7:0] octets[$];
    logic [31:0] beats[$];
  } committed_t;

  committed_t ref_committed[$];
  committed_t ref_sent[2][$];
  committed_t ref_fetch[2][$];
  int unsigned fetch_index[2];
  bit [1:0] flight_valid[2];
  logic [31:0] flight_data[2][2];
  int unsigned ref_closed_len[$];
  logic [31:0] ref_data[BUF_BEATS];
  bit ref_held[BUF_BEATS];
  int unsigned ref_frame_octets;
  int unsigned ref_end;
  bit ref_end_known;
  int unsigned out_beat[2];
  bit out_checked[2];

  function automatic int unsigned keep_octets(logic [3:0] keep);
    if (keep[3]) return 4;
    if (keep[2]) return 3;
    if (keep[1]) return 2;
    return 1;
  endfunction

  // The frame as an egress must send it, with the R-TAG after SA or the
  // VLAN tag when the commit tagged it
  function automatic committed_t expected_frame(logic [40:0] desc, int unsigned start,
                                                int unsigned len);
    committed_t frame;
    logic [7:0] stored[$];
    int unsigned tag_pos;
    frame.start = start;
    frame.len   = len;
    frame.mask  = desc[FR_GEN_DESC_MASK_LSB+:FR_MASK_W];
    frame.tag   = desc[FR_GEN_DESC_TAG];
    for (int beat = 0; beat < (len + 3) / 4; beat++) begin
      frame.beats.push_back(ref_data[(start+beat)%BUF_BEATS]);
    end
    for (int octet = 0; octet < len; octet++) begin
      stored.push_back(ref_data[(start+octet/4)%BUF_BEATS][8*(octet%4)+:8]);
    end
    tag_pos = (len >= 16 && stored[12] == 8'h81 && stored[13] == 8'h00) ? 16 : 12;
    // A tag position equal to the length puts the R-TAG at the end
    for (int octet = 0; octet <= len; octet++) begin
      if (desc[FR_GEN_DESC_TAG] && octet == tag_pos) begin
        frame.octets.push_back(8'hF1);
        frame.octets.push_back(8'hC1);
        frame.octets.push_back(8'h00);
        frame.octets.push_back(8'h00);
        frame.octets.push_back(desc[FR_GEN_DESC_SEQ_LSB+8+:8]);
        frame.octets.push_back(desc[FR_GEN_DESC_SEQ_LSB+:8]);
      end
      if (octet < len) frame.octets.push_back(stored[octet]);
    end
    return frame;
  endfunction

  // Checks of this cycle
  int unsigned write_slot;
  bit store_free_ok;
  bit commit_ok;
  bit egress_ok[2];
  logic m_beat[2];
  logic [31:0] m_data[2];
  logic [3:0] m_keep[2];
  logic m_last[2];
  logic [15:0] m_user[2];

  assign m_beat[0]  = m_a_tvalid && m_a_tready;
  assign m_beat[1]  = m_b_tvalid && m_b_tready;
  assign m_data[0]  = m_a_tdata;
  assign m_data[1]  = m_b_tdata;
  assign m_keep[0]  = m_a_tkeep;
  assign m_keep[1]  = m_b_tkeep;
  assign m_last[0]  = m_a_tlast;
  assign m_last[1]  = m_b_tlast;
  assign m_user[0]  = m_a_tuser;
  assign m_user[1]  = m_b_tuser;
  assign write_slot = int'(wr_beat) % BUF_BEATS;

  // Beats an egress takes, in order, against the frames of its mask, and the
  // data of the reads that land
  bit fetch_ok[2];
  bit land_ok [2];
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      automatic int unsigned index = fetch_index[port];
      automatic int unsigned frame = 0;
      fetch_ok[port] = 1'b1;
      land_ok[port] = (!flight_valid[port][0] || land_data0[32*port+:32] == flight_data[port][0]) &&
          (!flight_valid[port][1] || land_data1 == flight_data[port][1]);
      for (int beat = 0; beat < 2; beat++) begin
        if (fetch[port] && (beat == 0 || fetch_two[port])) begin
          automatic logic [30:0] meta = fetch_meta0[31*port+:31];
          automatic int unsigned slot = fetch_slot0[10*port+:10];
          if (beat == 1) begin
            meta = fetch_meta1[31*port+:31];
            slot = fetch_slot1[10*port+:10];
          end
          if (frame >= ref_fetch[port].size()) begin
            fetch_ok[port] = 1'b0;
          end else begin
            automatic int unsigned beats = (ref_fetch[port][frame].len + 3) / 4;
            if (meta[30] != (index == 0) || meta[29] != (index + 1 == beats) ||
                int'(meta[28:18]) != ref_fetch[port][frame].len ||
                meta[1] != ref_fetch[port][frame].tag ||
                slot != (ref_fetch[port][frame].start + index) % BUF_BEATS) begin
              fetch_ok[port] = 1'b0;
            end
            if (meta[29]) begin
              frame = frame + 1;
              index = 0;
            end else begin
              index = index + 1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    store_free_ok = !(wr_valid && ref_held[write_slot]);
    commit_ok = !commit || (ref_closed_len.size() != 0 &&
        int'(commit_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W]) == ref_closed_len[0] &&
        (!ref_end_known || int'(commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W]) == ref_end));
    for (int port = 0; port < 2; port++) begin
      egress_ok[port] = 1'b1;
      if (m_beat[port] && out_checked[port]) begin
        if (ref_sent[port].size() == 0) begin
          egress_ok[port] = 1'b0;
        end else begin
          automatic int unsigned total = ref_sent[port][0].octets.size();
          automatic int unsigned beats = (total + 3) / 4;
          if (out_beat[port] == 0 && int'(m_user[port][13:0]) != total) egress_ok[port] = 1'b0;
          if (m_last[port] != (out_beat[port] + 1 == beats)) egress_ok[port] = 1'b0;
          for (int lane = 0; lane < 4; lane++) begin
            automatic int unsigned octet = 4 * out_beat[port] + lane;
            if (octet < total && m_data[port][8*lane+:8] !== ref_sent[port][0].octets[octet]) begin
              egress_ok[port] = 1'b0;
            end
          end
        end
      end
    end
  end

  committed_t new_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_committed.delete();
      ref_sent[0].delete();
      ref_sent[1].delete();
      ref_fetch[0].delete();
      ref_fetch[1].delete();
      ref_closed_len.delete();
      for (int i = 0; i < BUF_BEATS; i++) ref_held[i] = 1'b0;
      ref_frame_octets = 0;
      ref_end_known = 1'b0;
      out_beat = '{0, 0};
      out_checked = '{1'b1, 1'b1};
      fetch_index = '{0, 0};
      flight_valid[0] <= 2'b00;
      flight_valid[1] <= 2'b00;
    end else begin
      // Releases free the oldest committed frame's beats
      if (release_go && ref_committed.size() != 0) begin
        for (int beat = 0; beat < (ref_committed[0].len + 3) / 4; beat++) begin
          ref_held[(ref_committed[0].start+beat)%BUF_BEATS] = 1'b0;
        end
        void'(ref_committed.pop_front());
      end

      // A frame commits two edges after its last beat, or is dropped then
      if (close_valid && ref_closed_len.size() != 0) begin
        if (commit) begin
          new_frame = expected_frame(
            commit_desc,
            int'(commit_desc[FR_GEN_DESC_START_LSB+:FR_GEN_BEAT_W]),
            int'(commit_desc[FR_GEN_DESC_LEN_LSB+:FR_LEN_W])
          );
          for (int beat = 0; beat < (new_frame.len + 3) / 4; beat++) begin
            ref_held[(new_frame.start+beat)%BUF_BEATS] = 1'b1;
          end
          ref_committed.push_back(new_frame);
          for (int port = 0; port < 2; port++) begin
            if (new_frame.mask[port]) begin
              ref_sent[port].push_back(new_frame);
              ref_fetch[port].push_back(new_frame);
            end
          end
          ref_end = (new_frame.start + (new_frame.len + 3) / 4) % BUF_BEATS;
          ref_end_known = 1'b1;
        end
        void'(ref_closed_len.pop_front());
      end

      if (wr_valid) ref_data[write_slot] <= wr_data;

      if (s_tvalid && s_tready) begin
        if (s_tlast) begin
          ref_closed_len.push_back(ref_frame_octets + keep_octets(s_tkeep));
          ref_frame_octets = 0;
        end else begin
          ref_frame_octets = ref_frame_octets + 4;
        end
      end

      // Beats taken this cycle land in the next, and a frame leaves the
      // fetch reference with its last beat
      for (int port = 0; port < 2; port++) begin
        flight_valid[port] <= 2'b00;
        for (int beat = 0; beat < 2; beat++) begin
          if (fetch[port] && (beat == 0 || fetch_two[port]) && ref_fetch[port].size() != 0) begin
            if (beat == 0 ? fetch_meta0[31*port+29] : fetch_meta1[31*port+29]) begin
              flight_data[port][beat] <= ref_fetch[port][0].beats[fetch_index[port]];
              void'(ref_fetch[port].pop_front());
              fetch_index[port] = 0;
            end else begin
              flight_data[port][beat] <= ref_fetch[port][0].beats[fetch_index[port]];
              fetch_index[port] = fetch_index[port] + 1;
            end
            flight_valid[port][beat] <= out_checked[port];
          end
        end
      end

      // Discard mode skips and cuts frames, which this reference does not
      // follow, so an egress is no longer checked once it has entered it
      if (a_discard_mode) out_checked[0] = 1'b0;
      if (b_discard_mode) out_checked[1] = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (m_beat[port]) begin
          out_beat[port] = m_last[port] ? 0 : out_beat[port] + 1;
          if (m_last[port] && ref_sent[port].size() != 0) void'(ref_sent[port].pop_front());
        end
      end
    end
  end

  a_send_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_free_ok);

  a_send_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ok);

  a_send_fetch_a :
  assert property (@(posedge clk) disable iff (!rst_n) !out_checked[0] || (fetch_ok[0] && land_ok[0]));

  a_send_fetch_b :
  assert property (@(posedge clk) disable iff (!rst_n) !out_checked[1] || (fetch_ok[1] && land_ok[1]));

  a_send_egress_a :
  assert property (@(posedge clk) disable iff (!rst_n) egress_ok[0]);

  a_send_egress_b :
  assert property (@(posedge clk) disable iff (!rst_n) egress_ok[1]);

endmodule

bind mms_frer mms_frer_send_checker u_send_checker (
    .clk(clk),
    .rst_n(rst_n_sync),
    .s_tvalid(s_gen_tvalid),
    .s_tready(s_gen_tready),
    .s_tkeep(s_gen_tkeep),
    .s_tlast(s_gen_tlast),
    .wr_valid(u_gen.gen_wr_valid_q),
    .wr_beat(u_gen.gen_wr_beat_q),
    .wr_data(u_gen.gen_wr_data_q),
    .close_valid(u_gen.gen_commit_valid_s2),
    .commit(u_gen.commit_write),
    .commit_desc(u_gen.commit_desc),
    .release_go(u_gen.release_go),
    .m_a_tvalid(m_a_tvalid),
    .m_a_tready(m_a_tready),
    .m_a_tdata(m_a_tdata),
    .m_a_tkeep(m_a_tkeep),
    .m_a_tlast(m_a_tlast),
    .m_a_tuser(m_a_tuser),
    .a_discard_mode(rep_a_discard_mode),
    .m_b_tvalid(m_b_tvalid),
    .m_b_tready(m_b_tready),
    .m_b_tdata(m_b_tdata),
    .m_b_tkeep(m_b_tkeep),
    .m_b_tlast(m_b_tlast),
    .m_b_tuser(m_b_tuser),
    .b_discard_mode(rep_b_discard_mode),
    .fetch({u_rep_b.fetch_go, u_rep_a.fetch_go}),
    .fetch_two({
      u_rep_b.fetch_pair || u_rep_b.fetch_next, u_rep_a.fetch_pair || u_rep_a.fetch_next
    }),
    .fetch_meta0({u_rep_b.fetch_meta0, u_rep_a.fetch_meta0}),
    .fetch_meta1({u_rep_b.fetch_meta1, u_rep_a.fetch_meta1}),
    .fetch_slot0({u_rep_b.front_beat, u_rep_a.front_beat}),
    .fetch_slot1({
      u_rep_b.fetch_next ? u_rep_b.back_beat : u_rep_b.front_beat + 10'd1,
      u_rep_a.fetch_next ? u_rep_a.back_beat : u_rep_a.front_beat + 10'd1
    }),
    .land_data0({u_rep_b.in0_data, u_rep_a.in0_data}),
    .land_data1(gen_rd_data[63:32])
);
