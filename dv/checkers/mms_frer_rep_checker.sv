// Bound assertions for mms_frer_rep

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_rep_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [19:0] cfg_stall_cycles,
    input logic [ 5:0] desc_tail,
    input logic [ 5:0] desc_ptr,
    input logic        rd_slot_mine,
    input logic        rd_en,
    input logic        m_tvalid,
    input logic        m_tready,
    input logic [31:0] m_tdata,
    input logic [ 3:0] m_tkeep,
    input logic        m_tlast,
    input logic [15:0] m_tuser,
    input logic        discard_mode,
    input logic        cnt_sent,
    input logic        cnt_skipped,
    input logic        rep_front_valid_q,
    input logic        rep_back_valid_q,
    input logic [ 2:0] rep_fifo_count_q,
    input logic [ 2:0] available,
    input logic        fifo_pop,
    input logic        fetch_next,
    input logic        rep_flush_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int FIFO_DEPTH = 4;

  // Own count of stalled cycles and of the octets of the frame on the port
  int unsigned stall_run;
  int unsigned frame_octets;
  int unsigned frame_len;
  logic frame_open;

  function automatic int unsigned keep_octets(logic [3:0] keep);
    case (keep)
      4'b0001: return 1;
      4'b0011: return 2;
      4'b0111: return 3;
      4'b1111: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] lane_mask(logic [3:0] keep);
    for (int lane = 0; lane < 4; lane++) lane_mask[8*lane+:8] = {8{keep[lane]}};
  endfunction

  // Cycles spent skipping after the exit
  int unsigned flush_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_run <= 0;
    else flush_run <= rep_flush_q ? flush_run + 1 : 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_run    <= 0;
      frame_octets <= 0;
      frame_len    <= 0;
      frame_open   <= 1'b0;
    end else begin
      stall_run <= (m_tvalid && !m_tready) ? stall_run + 1 : 0;
      if (m_tvalid && m_tready) begin
        if (!frame_open) frame_len <= int'(m_tuser[FR_TUSER_LEN_LSB+:FR_TUSER_LEN_W]);
        frame_octets <= m_tlast ? 0 : frame_octets + keep_octets(m_tkeep);
        frame_open   <= !m_tlast;
      end
    end
  end

  wire closing_beat = m_tlast && m_tkeep == 4'b0001 && m_tdata == '0 &&
      m_tuser == {1'b1, {(FR_TX_TUSER_W - 1) {1'b0}}};
  logic held_q;
  logic [5:0] ptr_q;
  logic [5:0] ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= 1'b0;
      ptr_q   <= '0;
      ahead_q <= '0;
    end else begin
      held_q  <= m_tvalid && !m_tready;
      ptr_q   <= desc_ptr;
      ahead_q <= desc_tail - desc_ptr;
    end
  end

  wire new_beat = m_tvalid && !held_q;
  wire [5:0] ahead = desc_tail - desc_ptr;

  // The pointer moves forward, never past the tail it saw
  wire [5:0] ptr_step = desc_ptr - ptr_q;

  // AXI4-Stream master rules
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> $stable(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ));

  a_keep_mid :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == 4'b1111);

  a_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tlast |-> (m_tdata & ~lane_mask(
      m_tkeep
  )) == '0);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tlast |-> m_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_tvalid);

  // Client format: length on the first beat only, abort only on a closing beat
  a_length_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && frame_open |-> m_tuser[FR_TUSER_LEN_LSB+:FR_TUSER_LEN_W] == '0);

  a_length_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !frame_open |-> m_tuser[FR_TUSER_LEN_LSB+:FR_TUSER_LEN_W] != '0);

  a_tuser_14_clear :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !m_tuser[14]);

  a_abort_is_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tuser[FR_TUSER_ABORT] |-> closing_beat && frame_open);

  a_length_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tlast && !m_tuser[FR_TUSER_ABORT] |->
      frame_octets + keep_octets(
      m_tkeep
  ) == (frame_open ? frame_len : int'(m_tuser[FR_TUSER_LEN_LSB+:FR_TUSER_LEN_W])));

  // One beat per cycle inside a frame while tready is high
  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tready && !m_tlast && !discard_mode |=> m_tvalid);

  // Discard mode: entered after exactly the set number of stalled cycles,
  // then only the closing beat of a cut frame, and left at a frame boundary
  // in a cycle with tready high. The entry is judged against the STALL_CYCLES
  // that the decision used, sampled before the entry edge. A write that
  // completes at that edge is seen only by later decisions.
  a_enter_after_stall :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      discard_mode
  ) |-> $past(
      cfg_stall_cycles
  ) != '0 && stall_run >= int'($past(
      cfg_stall_cycles
  )));

  a_enter_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      !discard_mode && cfg_stall_cycles != '0 && m_tvalid && !m_tready &&
      stall_run + 1 == int'(cfg_stall_cycles) |=> discard_mode);

  a_discard_beats :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      discard_mode
  ) && new_beat |-> closing_beat && $past(
      !m_tlast
  ));

  a_leave_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      discard_mode
  ) |-> $past(
      m_tready && !m_tvalid
  ) && !frame_open);

  a_leave_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_mode && !m_tvalid && m_tready && !frame_open |=> !discard_mode);

  a_skip_in_discard :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_skipped |-> discard_mode || $past(
      discard_mode || rep_flush_q
  ));

  // After the exit only the frames queued up to then are skipped, one per
  // cycle, and nothing is read or sent meanwhile
  a_flush_after_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rep_flush_q) |-> $fell(discard_mode));

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rep_flush_q |-> !rd_en && !m_tvalid);

  a_flush_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) flush_run <= FR_DESC_DEPTH + 2);

  a_sent_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> cnt_sent == $past(
      m_tvalid && m_tready && m_tlast && !m_tuser[FR_TUSER_ABORT]
  ));

  // Descriptor walk and reads
  a_ptr_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ahead) <= FR_DESC_DEPTH);

  a_ptr_forward :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_step <= ahead_q);

  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_slot_mine);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> int'(rep_fifo_count_q) <= FIFO_DEPTH - 2);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rep_fifo_count_q) <= FIFO_DEPTH);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> available != '0);

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) rep_back_valid_q |-> rep_front_valid_q);

  c_discard_cut :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(discard_mode) && !m_tlast);
  c_discard_last :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(discard_mode) && m_tlast);
  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_skipped);
  c_skip_after_exit :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_skipped && !discard_mode && !$past(
      discard_mode
  ));
  c_shared_row :
  cover property (@(posedge clk) disable iff (!rst_n) rd_en && fetch_next);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tready && m_tlast ##1 m_tvalid && m_tready && m_tlast);

endmodule

bind mms_frer_rep mms_frer_rep_checker u_rep_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_stall_cycles (cfg_stall_cycles),
    .desc_tail        (desc_tail),
    .desc_ptr         (desc_ptr),
    .rd_slot_mine     (rd_slot_mine),
    .rd_en            (rd_en),
    .m_tvalid         (m_tvalid),
    .m_tready         (m_tready),
    .m_tdata          (m_tdata),
    .m_tkeep          (m_tkeep),
    .m_tlast          (m_tlast),
    .m_tuser          (m_tuser),
    .discard_mode     (discard_mode),
    .cnt_sent         (cnt_sent),
    .cnt_skipped      (cnt_skipped),
    .rep_front_valid_q(rep_front_valid_q),
    .rep_back_valid_q (rep_back_valid_q),
    .rep_fifo_count_q (rep_fifo_count_q),
    .available        (available),
    .fifo_pop         (fifo_pop),
    .fetch_next       (fetch_next),
    .rep_flush_q      (rep_flush_q)
);
