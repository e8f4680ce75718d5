// Output buffer for one stream, holding 32 beats with the one on the
// AXI4-Stream port, whose outputs come straight from registers. Writes never
// stall. A beat that finds nothing queued goes directly into the output
// register, and any other beat waits a cycle in a staging register before the
// RAM, so the late write data of the decision cycle drives two registers only.
module mms_obuf (
    input  wire        clk,
    input  wire        rst_n,
    // write side
    input  wire        wr_valid,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_keep,
    input  wire        wr_last,
    input  wire [71:0] wr_user,
    // AXI4-Stream master
    output wire        m_tvalid,
    input  wire        m_tready,
    output wire [31:0] m_tdata,
    output wire [ 3:0] m_tkeep,
    output wire        m_tlast,
    output wire [71:0] m_tuser,
    // counter events
    output wire        obuf_cnt_trunc,
    output wire        obuf_cnt_drop
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OCC_W = OBUF_ADDR_W + 1;
  localparam [OCC_W-1:0] OCC_FULL = OBUF_DEPTH[OCC_W-1:0];
  localparam [OCC_W-1:0] OCC_ONE_FREE = OCC_FULL - 1'b1;
  localparam [OCC_W-1:0] OCC_ONE = {{(OCC_W - 1) {1'b0}}, 1'b1};
  localparam [STATUS_W-1:0] STATUS_TRUNC = 1 << ST_TRUNC;

  // Entry fields
  localparam integer ENTRY_USER_LSB = 0;
  localparam integer ENTRY_LAST = TUSER_W;
  localparam integer ENTRY_KEEP_LSB = TUSER_W + 1;
  localparam integer ENTRY_DATA_LSB = TUSER_W + 1 + KEEP_W;

  reg  [       OCC_W-1:0] obuf_occ_q;
  reg  [       OCC_W-1:0] obuf_ram_count_q;
  reg  [ OBUF_ADDR_W-1:0] obuf_wr_ptr_q;
  reg  [ OBUF_ADDR_W-1:0] obuf_rd_ptr_q;
  reg                     obuf_mid_q;
  reg                     obuf_discard_q;
  reg                     obuf_cnt_trunc_q;
  reg                     obuf_cnt_drop_q;

  reg                     obuf_stage_valid_q;
  reg  [OBUF_ENTRY_W-1:0] obuf_stage_q;

  reg                     obuf_valid_s4;
  reg  [      DATA_W-1:0] obuf_data_s4;
  reg  [      KEEP_W-1:0] obuf_keep_s4;
  reg                     obuf_last_s4;
  reg  [     TUSER_W-1:0] obuf_user_s4;

  wire [OBUF_ENTRY_W-1:0] obuf_stage_d;
  wire [OBUF_ENTRY_W-1:0] obuf_ram_rdata;

  // Occupancy before this edge's transfer
  wire                    obuf_full = (obuf_occ_q == OCC_FULL);
  wire                    obuf_one_free = (obuf_occ_q == OCC_ONE_FREE);
  wire                    obuf_nothing_queued = (obuf_occ_q <= OCC_ONE);
  wire                    obuf_ram_empty = (obuf_ram_count_q == {OCC_W{1'b0}});

  // Write rules
  wire                    obuf_first = !obuf_mid_q;
  wire                    obuf_drop = !obuf_discard_q && obuf_first && obuf_full;
  wire                    obuf_accept = wr_valid && !obuf_discard_q && !(obuf_first && obuf_full);
  wire                    obuf_trunc = obuf_accept && !wr_last && obuf_one_free;

  // Movement between staging, RAM and output register
  wire                    obuf_transfer = obuf_valid_s4 && m_tready;
  wire                    obuf_out_free = !obuf_valid_s4 || m_tready;
  wire                    obuf_bypass = obuf_out_free && obuf_nothing_queued;
  wire                    obuf_stage_load = obuf_accept && !obuf_bypass;
  wire                    obuf_ram_read = obuf_out_free && !obuf_ram_empty;
  wire                    obuf_stage_to_out = obuf_out_free && obuf_ram_empty && obuf_stage_valid_q;
  wire                    obuf_ram_write = obuf_stage_valid_q && !obuf_stage_to_out;

  // A truncated beat is always staged, because occupancy 31 means the output
  // register is full. The bypass therefore takes wr_* unchanged.
  assign obuf_stage_d[ENTRY_DATA_LSB+:DATA_W] = wr_data;
  assign obuf_stage_d[ENTRY_KEEP_LSB+:KEEP_W] = wr_keep;
  assign obuf_stage_d[ENTRY_LAST] = wr_last || obuf_one_free;
  assign obuf_stage_d[ENTRY_USER_LSB+TUSER_TS_LSB+:TS_W] = wr_user[TUSER_TS_LSB+:TS_W];
  assign obuf_stage_d[ENTRY_USER_LSB+TUSER_STATUS_LSB+:STATUS_W] =
      (obuf_one_free && !wr_last) ? STATUS_TRUNC : wr_user[TUSER_STATUS_LSB+:STATUS_W];

  // Staging register. Its data loads every cycle because the previous
  // content always moves on to the RAM or the output register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_stage_valid_q <= 1'b0;
      obuf_stage_q       <= {OBUF_ENTRY_W{1'b0}};
    end else begin
      obuf_stage_valid_q <= obuf_stage_load;
      obuf_stage_q       <= obuf_stage_d;
    end
  end

  mms_ram_1r1w #(
      .WIDTH (OBUF_ENTRY_W),
      .DEPTH (OBUF_DEPTH),
      .ADDR_W(OBUF_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (obuf_ram_write),
      .wr_addr(obuf_wr_ptr_q),
      .wr_data(obuf_stage_q),
      .rd_addr(obuf_rd_ptr_q),
      .rd_data(obuf_ram_rdata)
  );

  // Pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_occ_q       <= {OCC_W{1'b0}};
      obuf_ram_count_q <= {OCC_W{1'b0}};
      obuf_wr_ptr_q    <= {OBUF_ADDR_W{1'b0}};
      obuf_rd_ptr_q    <= {OBUF_ADDR_W{1'b0}};
    end else begin
      if (obuf_accept && !obuf_transfer) begin
        obuf_occ_q <= obuf_occ_q + 1'b1;
      end else if (!obuf_accept && obuf_transfer) begin
        obuf_occ_q <= obuf_occ_q - 1'b1;
      end

      if (obuf_ram_write && !obuf_ram_read) begin
        obuf_ram_count_q <= obuf_ram_count_q + 1'b1;
      end else if (!obuf_ram_write && obuf_ram_read) begin
        obuf_ram_count_q <= obuf_ram_count_q - 1'b1;
      end

      if (obuf_ram_write) begin
        obuf_wr_ptr_q <= obuf_wr_ptr_q + 1'b1;
      end

      if (obuf_ram_read) begin
        obuf_rd_ptr_q <= obuf_rd_ptr_q + 1'b1;
      end
    end
  end

  // Frame tracking on the write side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_mid_q       <= 1'b0;
      obuf_discard_q   <= 1'b0;
      obuf_cnt_trunc_q <= 1'b0;
      obuf_cnt_drop_q  <= 1'b0;
    end else begin
      if (wr_valid) begin
        obuf_mid_q <= !wr_last;
      end

      if (wr_valid && wr_last) begin
        obuf_discard_q <= 1'b0;
      end else if (obuf_trunc || (wr_valid && obuf_drop)) begin
        obuf_discard_q <= 1'b1;
      end

      obuf_cnt_trunc_q <= obuf_trunc;
      obuf_cnt_drop_q  <= wr_valid && obuf_drop;
    end
  end

  // Output register takes the oldest beat (RAM, staging, new write)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_valid_s4 <= 1'b0;
      obuf_data_s4  <= {DATA_W{1'b0}};
      obuf_keep_s4  <= {KEEP_W{1'b0}};
      obuf_last_s4  <= 1'b0;
      obuf_user_s4  <= {TUSER_W{1'b0}};
    end else if (obuf_out_free) begin
      obuf_valid_s4 <= obuf_accept || !obuf_nothing_queued;
      if (!obuf_ram_empty) begin
        obuf_data_s4 <= obuf_ram_rdata[ENTRY_DATA_LSB+:DATA_W];
        obuf_keep_s4 <= obuf_ram_rdata[ENTRY_KEEP_LSB+:KEEP_W];
        obuf_last_s4 <= obuf_ram_rdata[ENTRY_LAST];
        obuf_user_s4 <= obuf_ram_rdata[ENTRY_USER_LSB+:TUSER_W];
      end else if (obuf_stage_valid_q) begin
        obuf_data_s4 <= obuf_stage_q[ENTRY_DATA_LSB+:DATA_W];
        obuf_keep_s4 <= obuf_stage_q[ENTRY_KEEP_LSB+:KEEP_W];
        obuf_last_s4 <= obuf_stage_q[ENTRY_LAST];
        obuf_user_s4 <= obuf_stage_q[ENTRY_USER_LSB+:TUSER_W];
      end else begin
        obuf_data_s4 <= wr_data;
        obuf_keep_s4 <= wr_keep;
        obuf_last_s4 <= wr_last;
        obuf_user_s4 <= wr_user;
      end
    end
  end

  assign m_tvalid       = obuf_valid_s4;
  assign m_tdata        = obuf_data_s4;
  assign m_tkeep        = obuf_keep_s4;
  assign m_tlast        = obuf_last_s4;
  assign m_tuser        = obuf_user_s4;

  assign obuf_cnt_trunc = obuf_cnt_trunc_q;
  assign obuf_cnt_drop  = obuf_cnt_drop_q;

endmodule
