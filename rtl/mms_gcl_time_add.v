// Time plus an interval below one second, two stages
module mms_gcl_time_add (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        add_start,
    input  wire        add_kill,
    input  wire [63:0] add_time,
    input  wire [31:0] add_delta,
    output reg         add_done,
    output reg  [63:0] add_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEC_LSB = PTP_W / 2;
  localparam integer HALF_W = PTP_W / 2;
  localparam [HALF_W-1:0] ONE_SEC = 1;

  // Both terms are below 10^9, so the sum fits 31 bits and wraps at most once
  reg               add_valid_s1;
  reg  [HALF_W-1:0] add_sec_s1;
  reg  [HALF_W-1:0] add_ns_s1;

  wire [  HALF_W:0] add_wrapped_s1 = {1'b0, add_ns_s1} - {1'b0, TX_NS_PER_SEC};
  wire              add_below_s1 = add_wrapped_s1[HALF_W];

  // Sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_s1 <= 1'b0;
    end else begin
      add_valid_s1 <= add_start && !add_kill;
    end
  end

  always @(posedge clk) begin
    if (add_start) begin
      add_sec_s1 <= add_time[PTP_W-1:SEC_LSB];
      add_ns_s1  <= add_time[HALF_W-1:0] + add_delta;
    end
  end

  // Wrap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_done <= 1'b0;
    end else begin
      add_done <= add_valid_s1 && !add_kill;
    end
  end

  always @(posedge clk) begin
    if (add_valid_s1) begin
      if (add_below_s1) begin
        add_sum <= {add_sec_s1, add_ns_s1};
      end else begin
        add_sum <= {add_sec_s1 + ONE_SEC, add_wrapped_s1[HALF_W-1:0]};
      end
    end
  end

endmodule
