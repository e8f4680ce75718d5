// Bound assertions for mms_frer_elim

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_elim_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        decision_valid,
    input logic        decision_port,
    input logic        decision_pass,
    input logic        a_head_valid,
    input logic        a_head_decided,
    input logic        a_head_pass,
    input logic [10:0] a_head_start,
    input logic [10:0] a_head_len,
    input logic        a_head_pop,
    input logic        a_rd_en,
    input logic [ 9:0] a_rd_addr,
    input logic        b_head_valid,
    input logic        b_head_decided,
    input logic        b_head_pass,
    input logic [10:0] b_head_start,
    input logic [10:0] b_head_len,
    input logic        b_head_pop,
    input logic        b_rd_en,
    input logic [ 9:0] b_rd_addr,
    input logic        m_rcv_tvalid,
    input logic        m_rcv_tready,
    input logic [31:0] m_rcv_tdata,
    input logic [ 3:0] m_rcv_tkeep,
    input logic        m_rcv_tlast,
    input logic [79:0] m_rcv_tuser,
    input logic [ 6:0] order_count,
    input logic        order_port,
    input logic        rd_start,
    input logic        rd_issue,
    input logic        rd_done,
    input logic        rd_port,
    input logic [ 9:0] rd_row,
    input logic [ 3:0] el_beat_queue_count_q,
    input logic [ 2:0] el_frame_queue_count_q,
    input logic        frame_queue_pop
);

  // The shared header holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BEAT_QUEUE_DEPTH = 8;
  localparam int FRAME_QUEUE_DEPTH = 4;

  // Reference reader: the rows of the head frame, in order, from the first
  // row read to the pop
  logic ref_busy;
  logic ref_port;
  logic [10:0] ref_start;
  logic [9:0] ref_row;
  logic [9:0] ref_last_row;
  logic [10:0] start_now;
  logic [10:0] len_now;
  // The last row is the end beat without its half bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [10:0] end_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [9:0] expect_row;
  logic [9:0] expect_last;

  assign start_now = order_port ? b_head_start : a_head_start;
  assign len_now = order_port ? b_head_len : a_head_len;
  assign end_beat = start_now + 11'((12'(len_now) + 12'd3) >> 2) - 11'd1;
  assign expect_row = ref_busy ? ref_row : start_now[10:1];
  assign expect_last = ref_busy ? ref_last_row : end_beat[10:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_busy <= 1'b0;
      ref_port <= 1'b0;
      ref_start <= '0;
      ref_row <= '0;
      ref_last_row <= '0;
    end else if (rd_issue) begin
      if (!ref_busy) begin
        ref_port <= order_port;
        ref_start <= start_now;
        ref_last_row <= end_beat[10:1];
      end
      ref_row  <= expect_row + 10'd1;
      ref_busy <= expect_row != expect_last;
    end
  end

  // Host stream state
  logic out_mid;
  logic [13:0] out_len;
  logic [13:0] out_octets;
  logic [63:0] out_ts;
  logic [2:0] keep_octets;

  always_comb begin
    case (m_rcv_tkeep)
      4'h1: keep_octets = 3'd1;
      4'h3: keep_octets = 3'd2;
      4'h7: keep_octets = 3'd3;
      default: keep_octets = 3'd4;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mid <= 1'b0;
      out_len <= '0;
      out_octets <= '0;
      out_ts <= '0;
    end else if (m_rcv_tvalid && m_rcv_tready) begin
      out_mid <= !m_rcv_tlast;
      if (!out_mid) begin
        out_len <= m_rcv_tuser[13:0];
        out_ts <= m_rcv_tuser[79:16];
        out_octets <= 14'd4;
      end else begin
        out_octets <= out_octets + 14'd4;
      end
    end
  end

  // Cycle of each started frame's first row read, oldest first. A fixed
  // array, because an element of a queue cannot be read in a property.
  logic [63:0] cycle_count;
  logic [63:0] start_cycle[FRAME_QUEUE_DEPTH];
  int start_count;
  int start_kept;

  assign start_kept = start_count - int'(frame_queue_pop && start_count != 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      start_count <= 0;
      for (int i = 0; i < FRAME_QUEUE_DEPTH; i++) start_cycle[i] <= '0;
    end else begin
      cycle_count <= cycle_count + 64'd1;
      start_count <= start_kept + int'(rd_start);
      for (int i = 0; i < FRAME_QUEUE_DEPTH; i++) begin
        if (rd_start && i == start_kept) start_cycle[i] <= cycle_count;
        else if (frame_queue_pop && start_count != 0 && i + 1 < FRAME_QUEUE_DEPTH)
          start_cycle[i] <= start_cycle[i+1];
      end
    end
  end

  logic next_started_early;
  assign next_started_early = el_frame_queue_count_q != 3'd0 && start_count != 0 &&
      cycle_count >= start_cycle[0] + 64'd1;

  // Lanes a last beat's keep leaves out
  logic [31:0] unkept_lanes;
  assign unkept_lanes = ~{{8{m_rcv_tkeep[3]}}, {8{m_rcv_tkeep[2]}}, {8{m_rcv_tkeep[1]}},
      {8{m_rcv_tkeep[0]}}};

  // AXI4-Stream master
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcv_tvalid && !m_rcv_tready |=> m_rcv_tvalid && $stable(
      {m_rcv_tdata, m_rcv_tkeep, m_rcv_tlast, m_rcv_tuser}
  ));

  a_keep_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcv_tvalid |->
      (m_rcv_tlast ? (m_rcv_tkeep inside {4'h1, 4'h3, 4'h7, 4'hF}) : (m_rcv_tkeep == 4'hF)));

  a_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcv_tvalid |-> m_rcv_tuser[15:14] == 2'b00);

  a_length_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcv_tvalid |->
      (out_mid ? (m_rcv_tuser[13:0] == 14'd0) : (m_rcv_tuser[13:0] inside {[14'd1 : 14'd2000]})));

  a_length_beats :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcv_tvalid && m_rcv_tlast |->
      (out_mid ? out_octets + 14'(keep_octets) == out_len : 14'(keep_octets) == m_rcv_tuser[13:0]));

  a_length_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) m_rcv_tvalid && out_mid |->
      out_octets < out_len);

  a_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcv_tvalid |-> (m_rcv_tdata & unkept_lanes) == 32'd0);

  a_timestamp_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcv_tvalid && out_mid |-> m_rcv_tuser[79:16] == out_ts);

  // One beat per cycle inside a frame, and between frames once the next
  // frame's first row was read in an earlier cycle
  a_no_gap_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcv_tvalid && m_rcv_tready && !m_rcv_tlast |=> m_rcv_tvalid);

  a_no_gap_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rcv_tvalid && m_rcv_tready && m_rcv_tlast && next_started_early |=> m_rcv_tvalid);

  // Order queue
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(order_count) <= FR_ORDER_DEPTH);

  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid && decision_pass |-> int'(order_count) < FR_ORDER_DEPTH);

  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue |-> order_count != 7'd0 || (decision_valid && decision_pass));

  // A read that starts on an empty queue serves the pass decision of its cycle
  a_order_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_start && order_count == 7'd0 |-> decision_valid && decision_pass && order_port == decision_port);

  // Pops: only decided heads, the reader only passed ones and releases only
  // discarded ones
  a_pop_a_decided :
  assert property (@(posedge clk) disable iff (!rst_n) a_head_pop |-> a_head_valid && a_head_decided);

  a_pop_b_decided :
  assert property (@(posedge clk) disable iff (!rst_n) b_head_pop |-> b_head_valid && b_head_decided);

  a_pop_a_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_head_pop |-> a_head_pass == (rd_done && !rd_port));

  a_pop_b_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_head_pop |-> b_head_pass == (rd_done && rd_port));

  // Reads: rows of the front port's head frame in order, the pop with the last
  a_read_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_rd_en && b_rd_en));

  a_read_start_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue && !ref_busy |->
      (order_port ? (b_head_valid && b_head_decided && b_head_pass) :
                    (a_head_valid && a_head_decided && a_head_pass)));

  a_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> rd_row == expect_row &&
      (a_rd_en ? a_rd_addr : b_rd_addr) == expect_row);

  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue && ref_busy |-> rd_port == ref_port);

  a_read_head_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ref_busy |->
      (ref_port ? (b_head_valid && b_head_start == ref_start) :
                  (a_head_valid && a_head_start == ref_start)));

  a_pop_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> rd_done == (expect_row == expect_last));

  // Internal queues
  a_beat_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(el_beat_queue_count_q) <= BEAT_QUEUE_DEPTH);

  a_frame_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(el_frame_queue_count_q) <= FRAME_QUEUE_DEPTH);

  a_start_stamps :
  assert property (@(posedge clk) disable iff (!rst_n) start_count == int'(el_frame_queue_count_q));

  c_order_deep :
  cover property (@(posedge clk) disable iff (!rst_n) int'(order_count) >= 32);
  c_both_released :
  cover property (@(posedge clk) disable iff (!rst_n) a_head_pop && b_head_pop);
  c_release_while_reading :
  cover property (@(posedge clk) disable iff (!rst_n) rd_issue && (rd_port ? a_head_pop : b_head_pop));
  c_back_to_back_ports :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_rcv_tvalid && m_rcv_tready && m_rcv_tlast ##1 m_rcv_tvalid);
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_rcv_tvalid && !m_rcv_tready);

endmodule

bind mms_frer_elim mms_frer_elim_checker u_elim_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .decision_valid        (decision_valid),
    .decision_port         (decision_port),
    .decision_pass         (decision_pass),
    .a_head_valid          (a_head_valid),
    .a_head_decided        (a_head_decided),
    .a_head_pass           (a_head_pass),
    .a_head_start          (a_head_start),
    .a_head_len            (a_head_len),
    .a_head_pop            (a_head_pop),
    .a_rd_en               (a_rd_en),
    .a_rd_addr             (a_rd_addr),
    .b_head_valid          (b_head_valid),
    .b_head_decided        (b_head_decided),
    .b_head_pass           (b_head_pass),
    .b_head_start          (b_head_start),
    .b_head_len            (b_head_len),
    .b_head_pop            (b_head_pop),
    .b_rd_en               (b_rd_en),
    .b_rd_addr             (b_rd_addr),
    .m_rcv_tvalid          (m_rcv_tvalid),
    .m_rcv_tready          (m_rcv_tready),
    .m_rcv_tdata           (m_rcv_tdata),
    .m_rcv_tkeep           (m_rcv_tkeep),
    .m_rcv_tlast           (m_rcv_tlast),
    .m_rcv_tuser           (m_rcv_tuser),
    .order_count           (order_count),
    .order_port            (order_port),
    .rd_start              (rd_start),
    .rd_issue              (rd_issue),
    .rd_done               (rd_done),
    .rd_port               (rd_port),
    .rd_row                (rd_row),
    .el_beat_queue_count_q (el_beat_queue_count_q),
    .el_frame_queue_count_q(el_frame_queue_count_q),
    .frame_queue_pop       (frame_queue_pop)
);
