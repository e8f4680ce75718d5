// Line front end. Every accepted word is decoded lane by lane into s1 and is
// framed into mPackets as it moves on to s2, where it carries its tags. Whether
// the s2 word is the last one of its mPacket can depend on lane 0 of the word
// behind it, so we work that flag out from the pins as the word enters s1 and
// keep it in a register beside the s2 tags.
module mms_rxin (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] xgmii_rxd,
    input  wire [ 3:0] xgmii_rxc,
    input  wire        xgmii_rx_dv,
    input  wire [63:0] ptp_time,
    input  wire        regs_rx_en,
    output reg         rxin_step,
    output wire [31:0] rxin_data_s2,
    output wire        rxin_in_s2,
    output wire        rxin_first_s2,
    output wire        rxin_last_s2,
    output wire [ 2:0] rxin_bytes_s2,
    output wire        rxin_err_s2,
    output wire        rxin_line_err_s2,
    output reg  [63:0] rxin_sof_time,
    output reg         rxin_local_fault,
    output reg         rxin_remote_fault,
    output reg         rxin_cnt_align_err,
    output reg         rxin_cnt_code_err,
    output reg         rxin_cnt_link_fault
);

  // The shared headers hold definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_rx_defs.vh"
  `include "mms_xgmii_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FAULT_COUNT_W = $clog2(XGMII_FAULT_CLEAR_WORDS);
  localparam integer FAULT_COUNT_END = XGMII_FAULT_CLEAR_WORDS - 1;
  localparam [FAULT_COUNT_W-1:0] FAULT_COUNT_LAST = FAULT_COUNT_END[FAULT_COUNT_W-1:0];
  localparam [BYTES_W-1:0] BYTES_NONE = 3'd0;
  localparam [BYTES_W-1:0] BYTES_FULL = 3'd4;

  integer                   lane;

  // Lane decode from the pins
  reg     [XGMII_LANES-1:0] pin_start;
  reg     [XGMII_LANES-1:0] pin_term;
  reg     [XGMII_LANES-1:0] pin_idle;
  reg     [    BYTES_W-1:0] pin_tail_bytes;
  reg                       pin_tail_term;
  wire                      pin_lane0_term;
  wire                      pin_sequence;
  wire                      pin_local_fault;
  wire                      pin_remote_fault;

  always @* begin
    for (lane = 0; lane < XGMII_LANES; lane = lane + 1) begin
      pin_start[lane] = xgmii_rxc[lane] && (xgmii_rxd[8*lane+:8] == XGMII_START);
      pin_term[lane]  = xgmii_rxc[lane] && (xgmii_rxd[8*lane+:8] == XGMII_TERM);
      pin_idle[lane]  = xgmii_rxc[lane] && (xgmii_rxd[8*lane+:8] == XGMII_IDLE);
    end
  end

  // First control character in lanes 1 to 3, as octets kept before it
  always @* begin
    if (xgmii_rxc[1]) begin
      pin_tail_bytes = 3'd1;
      pin_tail_term  = pin_term[1];
    end else if (xgmii_rxc[2]) begin
      pin_tail_bytes = 3'd2;
      pin_tail_term  = pin_term[2];
    end else if (xgmii_rxc[3]) begin
      pin_tail_bytes = 3'd3;
      pin_tail_term  = pin_term[3];
    end else begin
      pin_tail_bytes = BYTES_FULL;
      pin_tail_term  = 1'b0;
    end
  end

  assign pin_lane0_term = pin_term[0];
  assign pin_sequence = (xgmii_rxc == 4'b0001) && (xgmii_rxd[7:0] == XGMII_SEQ);
  assign pin_local_fault = pin_sequence && (xgmii_rxd[31:8] == XGMII_SEQ_LOCAL_FAULT);
  assign pin_remote_fault = pin_sequence && (xgmii_rxd[31:8] == XGMII_SEQ_REMOTE_FAULT);

  // s1 word and its decode
  reg  [ DATA_W-1:0] s1_data;
  reg                s1_ctrl0;
  reg                s1_start0;
  reg                s1_misaligned_start;
  reg                s1_idle_or_term;
  reg                s1_all_idle;
  reg  [BYTES_W-1:0] s1_tail_bytes;
  reg                s1_tail_term;
  reg                s1_local_fault;
  reg                s1_remote_fault;

  // Lane-0 lookahead flag for the s2 word
  reg                s1_ends_s2;
  reg                s1_ends_s2_err;

  // s2 word and its own tags
  reg  [ DATA_W-1:0] s2_data;
  reg                s2_in;
  reg                s2_first;
  reg                s2_last;
  reg  [BYTES_W-1:0] s2_bytes;
  reg                s2_err;
  reg                s2_line_err;

  // Framing state after the s2 word
  reg                frame_open;
  reg                frame_skip;

  // Framing of the s1 word as it moves to s2
  wire               frame_starts;
  wire               frame_continues;
  wire               frame_in;
  wire               frame_tail_end;
  wire               frame_last;
  wire               frame_err;
  wire               frame_open_next;
  wire               frame_align_err;
  wire               frame_skip_next;

  assign frame_starts = s1_start0 && regs_rx_en && !frame_skip;
  assign frame_continues = frame_open && !s1_ctrl0;
  assign frame_in = frame_starts || frame_continues;
  assign frame_tail_end = (s1_tail_bytes != BYTES_FULL);
  assign frame_last = frame_in && frame_tail_end;
  assign frame_err = frame_last && !s1_tail_term;
  assign frame_open_next = frame_in && !frame_tail_end;

  // Lane 0 of the incoming word ends the mPacket of the word entering s2
  wire lookahead_end = frame_open_next && xgmii_rxc[0];
  wire lookahead_err = lookahead_end && !pin_lane0_term;

  // A word that ends an mPacket is otherwise ignored, so only a word seen
  // wholly outside an mPacket can raise an alignment error.
  assign frame_align_err = !frame_open && !frame_starts && regs_rx_en && s1_misaligned_start;
  assign frame_skip_next = frame_align_err || (frame_skip && !s1_idle_or_term);

  // Anything but idle between mPackets is a line error. A continuation whose
  // start character was damaged leaves exactly this, and mms_asm must not
  // release a pending frame after it. The word that ends an mPacket through
  // lane 0 is part of that ending, not a line error.
  wire frame_line_err = regs_rx_en && !frame_open && !frame_starts && (frame_skip || !s1_all_idle);

  // Fault status
  reg [FAULT_COUNT_W-1:0] local_fault_count;
  reg [FAULT_COUNT_W-1:0] remote_fault_count;
  wire local_fault_next;
  wire remote_fault_next;

  assign local_fault_next = s1_local_fault ||
      (rxin_local_fault && (local_fault_count != FAULT_COUNT_LAST));
  assign remote_fault_next = s1_remote_fault ||
      (rxin_remote_fault && (remote_fault_count != FAULT_COUNT_LAST));

  // Step strobe and s1 capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_step           <= 1'b0;
      s1_data             <= {DATA_W{1'b0}};
      s1_ctrl0            <= 1'b0;
      s1_start0           <= 1'b0;
      s1_misaligned_start <= 1'b0;
      s1_idle_or_term     <= 1'b0;
      s1_all_idle         <= 1'b0;
      s1_tail_bytes       <= BYTES_FULL;
      s1_tail_term        <= 1'b0;
      s1_local_fault      <= 1'b0;
      s1_remote_fault     <= 1'b0;
      s1_ends_s2          <= 1'b0;
      s1_ends_s2_err      <= 1'b0;
    end else begin
      rxin_step <= xgmii_rx_dv;
      if (xgmii_rx_dv) begin
        s1_data             <= xgmii_rxd;
        s1_ctrl0            <= xgmii_rxc[0];
        s1_start0           <= pin_start[0];
        s1_misaligned_start <= |pin_start[XGMII_LANES-1:1];
        s1_idle_or_term     <= |(pin_idle | pin_term);
        s1_all_idle         <= &pin_idle;
        s1_tail_bytes       <= pin_tail_bytes;
        s1_tail_term        <= pin_tail_term;
        s1_local_fault      <= pin_local_fault;
        s1_remote_fault     <= pin_remote_fault;
        s1_ends_s2          <= lookahead_end;
        s1_ends_s2_err      <= lookahead_err;
      end
    end
  end

  // s2 tags and framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_data     <= {DATA_W{1'b0}};
      s2_in       <= 1'b0;
      s2_first    <= 1'b0;
      s2_last     <= 1'b0;
      s2_bytes    <= BYTES_NONE;
      s2_err      <= 1'b0;
      s2_line_err <= 1'b0;
      frame_open  <= 1'b0;
      frame_skip  <= 1'b0;
    end else if (xgmii_rx_dv) begin
      s2_data     <= s1_data;
      s2_in       <= frame_in;
      s2_first    <= frame_starts;
      s2_last     <= frame_last;
      s2_bytes    <= frame_in ? s1_tail_bytes : BYTES_NONE;
      s2_err      <= frame_err;
      s2_line_err <= frame_line_err;
      frame_open  <= frame_open_next;
      frame_skip  <= frame_skip_next;
    end
  end

  assign rxin_data_s2  = s2_data;
  assign rxin_in_s2    = s2_in;
  assign rxin_first_s2 = s2_first;
  assign rxin_last_s2  = s2_last || s1_ends_s2;
  assign rxin_bytes_s2 = s2_bytes;
  assign rxin_err_s2   = s2_err || s1_ends_s2_err;
  assign rxin_line_err_s2 = s2_line_err;

  // Start-of-frame time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_sof_time <= {TS_W{1'b0}};
    end else if (xgmii_rx_dv && pin_start[0]) begin
      rxin_sof_time <= ptp_time;
    end
  end

  // Fault status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_local_fault   <= 1'b0;
      rxin_remote_fault  <= 1'b0;
      local_fault_count  <= {FAULT_COUNT_W{1'b0}};
      remote_fault_count <= {FAULT_COUNT_W{1'b0}};
    end else if (xgmii_rx_dv) begin
      rxin_local_fault   <= local_fault_next;
      rxin_remote_fault  <= remote_fault_next;
      local_fault_count  <= s1_local_fault ? {FAULT_COUNT_W{1'b0}} : local_fault_count + 1'b1;
      remote_fault_count <= s1_remote_fault ? {FAULT_COUNT_W{1'b0}} : remote_fault_count + 1'b1;
    end
  end

  // Counter strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_cnt_align_err  <= 1'b0;
      rxin_cnt_code_err   <= 1'b0;
      rxin_cnt_link_fault <= 1'b0;
    end else begin
      rxin_cnt_align_err <= xgmii_rx_dv && frame_align_err;
      rxin_cnt_code_err <= xgmii_rx_dv && (frame_err || lookahead_err);
      rxin_cnt_link_fault <= xgmii_rx_dv && (local_fault_next || remote_fault_next) &&
          !(rxin_local_fault || rxin_remote_fault);
    end
  end

endmodule
