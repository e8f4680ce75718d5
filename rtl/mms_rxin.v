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
    output reg  [31:0] rxin_data_s2,
    output reg         rxin_in_s2,
    output reg         rxin_first_s2,
    output wire        rxin_last_s2,
    output reg  [ 2:0] rxin_bytes_s2,
    output wire        rxin_err_s2,
    output reg         rxin_line_err_s2,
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
  reg     [XGMII_LANES-1:0] rxin_start_pin;
  reg     [XGMII_LANES-1:0] rxin_term_pin;
  reg     [XGMII_LANES-1:0] rxin_idle_pin;
  reg     [    BYTES_W-1:0] rxin_tail_bytes_pin;
  reg                       rxin_tail_term_pin;
  wire                      rxin_lane0_term_pin;
  wire                      rxin_sequence_pin;
  wire                      rxin_local_fault_pin;
  wire                      rxin_remote_fault_pin;

  always @* begin
    for (lane = 0; lane < XGMII_LANES; lane = lane + 1) begin
      rxin_start_pin[lane] = xgmii_rxc[lane] && (xgmii_rxd[8*lane+:8] == XGMII_START);
      rxin_term_pin[lane]  = xgmii_rxc[lane] && (xgmii_rxd[8*lane+:8] == XGMII_TERM);
      rxin_idle_pin[lane]  = xgmii_rxc[lane] && (xgmii_rxd[8*lane+:8] == XGMII_IDLE);
    end
  end

  // First control character in lanes 1 to 3, as octets kept before it
  always @* begin
    if (xgmii_rxc[1]) begin
      rxin_tail_bytes_pin = 3'd1;
      rxin_tail_term_pin  = rxin_term_pin[1];
    end else if (xgmii_rxc[2]) begin
      rxin_tail_bytes_pin = 3'd2;
      rxin_tail_term_pin  = rxin_term_pin[2];
    end else if (xgmii_rxc[3]) begin
      rxin_tail_bytes_pin = 3'd3;
      rxin_tail_term_pin  = rxin_term_pin[3];
    end else begin
      rxin_tail_bytes_pin = BYTES_FULL;
      rxin_tail_term_pin  = 1'b0;
    end
  end

  assign rxin_lane0_term_pin = rxin_term_pin[0];
  assign rxin_sequence_pin = (xgmii_rxc == 4'b0001) && (xgmii_rxd[7:0] == XGMII_SEQ);
  assign rxin_local_fault_pin = rxin_sequence_pin && (xgmii_rxd[31:8] == XGMII_SEQ_LOCAL_FAULT);
  assign rxin_remote_fault_pin = rxin_sequence_pin && (xgmii_rxd[31:8] == XGMII_SEQ_REMOTE_FAULT);

  // s1 word and its decode
  reg  [ DATA_W-1:0] rxin_data_s1;
  reg                rxin_control0_s1;
  reg                rxin_start0_s1;
  reg                rxin_misaligned_start_s1;
  reg                rxin_idle_or_term_s1;
  reg                rxin_all_idle_s1;
  reg  [BYTES_W-1:0] rxin_tail_bytes_s1;
  reg                rxin_tail_term_s1;
  reg                rxin_local_fault_s1;
  reg                rxin_remote_fault_s1;

  // Lane-0 lookahead flag for the s2 word
  reg                rxin_lookahead_end_s1;
  reg                rxin_lookahead_err_s1;

  // s2 word and its own tags
  reg                rxin_own_last_s2;
  reg                rxin_own_err_s2;

  // Framing state after the s2 word
  reg                rxin_open_s2;
  reg                rxin_skip_s2;

  // Framing of the s1 word as it moves to s2
  wire               rxin_starts_s1;
  wire               rxin_continues_s1;
  wire               rxin_in_s1;
  wire               rxin_tail_end_s1;
  wire               rxin_last_s1;
  wire               rxin_err_s1;
  wire               rxin_open_next_s1;
  wire               rxin_align_err_s1;
  wire               rxin_skip_next_s1;

  assign rxin_starts_s1 = rxin_start0_s1 && regs_rx_en && !rxin_skip_s2;
  assign rxin_continues_s1 = rxin_open_s2 && !rxin_control0_s1;
  assign rxin_in_s1 = rxin_starts_s1 || rxin_continues_s1;
  assign rxin_tail_end_s1 = (rxin_tail_bytes_s1 != BYTES_FULL);
  assign rxin_last_s1 = rxin_in_s1 && rxin_tail_end_s1;
  assign rxin_err_s1 = rxin_last_s1 && !rxin_tail_term_s1;
  assign rxin_open_next_s1 = rxin_in_s1 && !rxin_tail_end_s1;

  // Lane 0 of the incoming word ends the mPacket of the word entering s2
  wire rxin_lookahead_end_pin = rxin_open_next_s1 && xgmii_rxc[0];
  wire rxin_lookahead_err_pin = rxin_lookahead_end_pin && !rxin_lane0_term_pin;

  // A word that ends an mPacket is otherwise ignored, so only a word seen
  // wholly outside an mPacket can raise an alignment error.
  assign rxin_align_err_s1 = !rxin_open_s2 && !rxin_starts_s1 && regs_rx_en && rxin_misaligned_start_s1;
  assign rxin_skip_next_s1 = rxin_align_err_s1 || (rxin_skip_s2 && !rxin_idle_or_term_s1);

  // Anything but idle between mPackets is a line error. A continuation whose
  // start character was damaged leaves exactly this, and mms_asm must not
  // release a pending frame after it. The word that ends an mPacket through
  // lane 0 is part of that ending, not a line error.
  wire rxin_line_err_s1 = regs_rx_en && !rxin_open_s2 && !rxin_starts_s1 && (rxin_skip_s2 || !rxin_all_idle_s1);

  // Fault status
  reg [FAULT_COUNT_W-1:0] rxin_local_fault_count;
  reg [FAULT_COUNT_W-1:0] rxin_remote_fault_count;
  wire rxin_local_fault_next;
  wire rxin_remote_fault_next;

  assign rxin_local_fault_next = rxin_local_fault_s1 ||
      (rxin_local_fault && (rxin_local_fault_count != FAULT_COUNT_LAST));
  assign rxin_remote_fault_next = rxin_remote_fault_s1 ||
      (rxin_remote_fault && (rxin_remote_fault_count != FAULT_COUNT_LAST));

  // Step strobe and s1 capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_step                <= 1'b0;
      rxin_data_s1             <= {DATA_W{1'b0}};
      rxin_control0_s1         <= 1'b0;
      rxin_start0_s1           <= 1'b0;
      rxin_misaligned_start_s1 <= 1'b0;
      rxin_idle_or_term_s1     <= 1'b0;
      rxin_all_idle_s1         <= 1'b0;
      rxin_tail_bytes_s1       <= BYTES_FULL;
      rxin_tail_term_s1        <= 1'b0;
      rxin_local_fault_s1      <= 1'b0;
      rxin_remote_fault_s1     <= 1'b0;
      rxin_lookahead_end_s1    <= 1'b0;
      rxin_lookahead_err_s1    <= 1'b0;
    end else begin
      rxin_step <= xgmii_rx_dv;
      if (xgmii_rx_dv) begin
        rxin_data_s1             <= xgmii_rxd;
        rxin_control0_s1         <= xgmii_rxc[0];
        rxin_start0_s1           <= rxin_start_pin[0];
        rxin_misaligned_start_s1 <= |rxin_start_pin[XGMII_LANES-1:1];
        rxin_idle_or_term_s1     <= |(rxin_idle_pin | rxin_term_pin);
        rxin_all_idle_s1         <= &rxin_idle_pin;
        rxin_tail_bytes_s1       <= rxin_tail_bytes_pin;
        rxin_tail_term_s1        <= rxin_tail_term_pin;
        rxin_local_fault_s1      <= rxin_local_fault_pin;
        rxin_remote_fault_s1     <= rxin_remote_fault_pin;
        rxin_lookahead_end_s1    <= rxin_lookahead_end_pin;
        rxin_lookahead_err_s1    <= rxin_lookahead_err_pin;
      end
    end
  end

  // s2 tags and framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_data_s2     <= {DATA_W{1'b0}};
      rxin_in_s2       <= 1'b0;
      rxin_first_s2    <= 1'b0;
      rxin_own_last_s2 <= 1'b0;
      rxin_bytes_s2    <= BYTES_NONE;
      rxin_own_err_s2  <= 1'b0;
      rxin_line_err_s2 <= 1'b0;
      rxin_open_s2     <= 1'b0;
      rxin_skip_s2     <= 1'b0;
    end else if (xgmii_rx_dv) begin
      rxin_data_s2     <= rxin_data_s1;
      rxin_in_s2       <= rxin_in_s1;
      rxin_first_s2    <= rxin_starts_s1;
      rxin_own_last_s2 <= rxin_last_s1;
      rxin_bytes_s2    <= rxin_in_s1 ? rxin_tail_bytes_s1 : BYTES_NONE;
      rxin_own_err_s2  <= rxin_err_s1;
      rxin_line_err_s2 <= rxin_line_err_s1;
      rxin_open_s2     <= rxin_open_next_s1;
      rxin_skip_s2     <= rxin_skip_next_s1;
    end
  end

  assign rxin_last_s2 = rxin_own_last_s2 || rxin_lookahead_end_s1;
  assign rxin_err_s2  = rxin_own_err_s2 || rxin_lookahead_err_s1;

  // Start-of-frame time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_sof_time <= {TS_W{1'b0}};
    end else if (xgmii_rx_dv && rxin_start_pin[0]) begin
      rxin_sof_time <= ptp_time;
    end
  end

  // Fault status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_local_fault <= 1'b0;
      rxin_remote_fault <= 1'b0;
      rxin_local_fault_count <= {FAULT_COUNT_W{1'b0}};
      rxin_remote_fault_count <= {FAULT_COUNT_W{1'b0}};
    end else if (xgmii_rx_dv) begin
      rxin_local_fault <= rxin_local_fault_next;
      rxin_remote_fault <= rxin_remote_fault_next;
      rxin_local_fault_count  <= rxin_local_fault_s1 ? {FAULT_COUNT_W{1'b0}} : rxin_local_fault_count + 1'b1;
      rxin_remote_fault_count <= rxin_remote_fault_s1 ? {FAULT_COUNT_W{1'b0}} : rxin_remote_fault_count + 1'b1;
    end
  end

  // Counter strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxin_cnt_align_err  <= 1'b0;
      rxin_cnt_code_err   <= 1'b0;
      rxin_cnt_link_fault <= 1'b0;
    end else begin
      rxin_cnt_align_err <= xgmii_rx_dv && rxin_align_err_s1;
      rxin_cnt_code_err <= xgmii_rx_dv && (rxin_err_s1 || rxin_lookahead_err_pin);
      rxin_cnt_link_fault <= xgmii_rx_dv && (rxin_local_fault_next || rxin_remote_fault_next) &&
          !(rxin_local_fault || rxin_remote_fault);
    end
  end

endmodule
