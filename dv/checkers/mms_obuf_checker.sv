// Bound assertions for mms_obuf

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_obuf_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        wr_valid,
    input logic [31:0] wr_data,
    input logic [ 3:0] wr_keep,
    input logic        wr_last,
    input logic [71:0] wr_user,
    input logic        m_tvalid,
    input logic        m_tready,
    input logic [31:0] m_tdata,
    input logic [ 3:0] m_tkeep,
    input logic        m_tlast,
    input logic [71:0] m_tuser,
    input logic        obuf_cnt_trunc,
    input logic        obuf_cnt_drop,
    input logic [ 5:0] obuf_occ_q,
    input logic [ 5:0] obuf_ram_count_q,
    input logic        obuf_stage_valid_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [STATUS_W-1:0] STATUS_TRUNC = 8'(1 << ST_TRUNC);

  typedef logic [OBUF_ENTRY_W-1:0] entry_t;

  // Reference buffer, written from the specification's three write rules
  entry_t model_mem[OBUF_DEPTH];
  int unsigned model_head;
  int unsigned model_tail;
  int unsigned model_occ;
  logic model_mid;
  logic model_discard;
  logic model_trunc_q;
  logic model_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned occ_before;
    int unsigned occ_after;
    int unsigned head_after;
    int unsigned tail_after;
    logic discard_after;
    logic trunc_now;
    logic drop_now;
    entry_t entry;

    if (!rst_n) begin
      model_head    <= 0;
      model_tail    <= 0;
      model_occ     <= 0;
      model_mid     <= 1'b0;
      model_discard <= 1'b0;
      model_trunc_q <= 1'b0;
      model_drop_q  <= 1'b0;
    end else begin
      occ_before = model_occ;
      occ_after = model_occ;
      head_after = model_head;
      tail_after = model_tail;
      discard_after = model_discard;
      trunc_now = 1'b0;
      drop_now = 1'b0;

      if (m_tvalid && m_tready) begin
        head_after = (model_head + 1) % OBUF_DEPTH;
        occ_after  = occ_after - 1;
      end

      if (wr_valid) begin
        if (model_discard) begin
          if (wr_last) discard_after = 1'b0;
        end else if (!model_mid && occ_before == OBUF_DEPTH) begin
          drop_now = 1'b1;
          discard_after = !wr_last;
        end else begin
          entry = {wr_data, wr_keep, wr_last, wr_user};
          if (!wr_last && occ_before == OBUF_DEPTH - 1) begin
            trunc_now = 1'b1;
            discard_after = 1'b1;
            entry = {wr_data, wr_keep, 1'b1, wr_user[TUSER_W-1:STATUS_W], STATUS_TRUNC};
          end
          model_mem[model_tail] <= entry;
          tail_after = (model_tail + 1) % OBUF_DEPTH;
          occ_after  = occ_after + 1;
        end
        model_mid <= !wr_last;
      end

      model_head    <= head_after;
      model_tail    <= tail_after;
      model_occ     <= occ_after;
      model_discard <= discard_after;
      model_trunc_q <= trunc_now;
      model_drop_q  <= drop_now;
    end
  end

  // AXI4-Stream master rules
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> $stable(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ));

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> m_tkeep inside {4'h1, 4'h3, 4'h7, 4'hF});

  a_keep_full_mid_frame :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == 4'hF);

  a_status_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tlast |-> m_tuser[STATUS_W-1:0] == '0);

  a_trunc_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tuser[ST_TRUNC] |-> m_tlast && m_tuser[STATUS_W-1:0] == STATUS_TRUNC);

  // Occupancy
  a_occ_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(obuf_occ_q) <= OBUF_DEPTH);

  // The RAM holds every queued beat but the staged one, and never wraps
  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(obuf_ram_count_q) < OBUF_DEPTH);

  a_ram_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(obuf_occ_q) == int'(obuf_ram_count_q) + int'(obuf_stage_valid_q) + int'(m_tvalid));

  a_occ_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(obuf_occ_q) == model_occ);

  a_valid_model :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid == (model_occ != 0));

  // Every written beat leaves in order, and only the write rules remove one
  a_beat_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> {m_tdata, m_tkeep, m_tlast, m_tuser} == model_mem[model_head]);

  // Counter events, once per truncated or dropped frame
  a_cnt_trunc :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_cnt_trunc == model_trunc_q);

  a_cnt_drop :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_cnt_drop == model_drop_q);

  a_cnt_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(obuf_cnt_trunc && obuf_cnt_drop));

  c_trunc :
  cover property (@(posedge clk) disable iff (!rst_n) obuf_cnt_trunc);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) obuf_cnt_drop);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(obuf_occ_q) == OBUF_DEPTH);
  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && obuf_occ_q == 0 ##1 m_tvalid);
  c_stream :
  cover property (@(posedge clk) disable iff (!rst_n) (m_tvalid && m_tready && wr_valid) [* 8]);

endmodule

bind mms_obuf mms_obuf_checker u_obuf_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .wr_valid          (wr_valid),
    .wr_data           (wr_data),
    .wr_keep           (wr_keep),
    .wr_last           (wr_last),
    .wr_user           (wr_user),
    .m_tvalid          (m_tvalid),
    .m_tready          (m_tready),
    .m_tdata           (m_tdata),
    .m_tkeep           (m_tkeep),
    .m_tlast           (m_tlast),
    .m_tuser           (m_tuser),
    .obuf_cnt_trunc    (obuf_cnt_trunc),
    .obuf_cnt_drop     (obuf_cnt_drop),
    .obuf_occ_q        (obuf_occ_q),
    .obuf_ram_count_q  (obuf_ram_count_q),
    .obuf_stage_valid_q(obuf_stage_valid_q)
);
