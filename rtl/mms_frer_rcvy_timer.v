// Recovery reset timers: the tick prescaler and, per stream, RemainingTicks
// with its armed bit
module mms_frer_rcvy_timer (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [19:0] cfg_tick_cycles,
    input  wire        cfg_tick_restart,
    // stage-3 updates of the recovery pipeline
    input  wire        reload_valid,
    input  wire [ 3:0] reload_stream,
    input  wire [16:0] reload_ticks,
    input  wire        disarm_valid,
    input  wire [ 3:0] disarm_stream,
    // recovery install strobe
    input  wire        install_valid,
    input  wire [ 3:0] install_stream,
    output wire [15:0] tmr_due
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [FR_TICK_CYCLES_W-1:0] COUNT_ONE = {{(FR_TICK_CYCLES_W - 1) {1'b0}}, 1'b1};
  localparam [FR_REMAIN_W-1:0] REMAIN_ONE = {{(FR_REMAIN_W - 1) {1'b0}}, 1'b1};

  // Prescaler
  reg [FR_TICK_CYCLES_W-1:0] tmr_count_q;

  wire [FR_TICK_CYCLES_W-1:0] count_next = tmr_count_q + COUNT_ONE;
  wire count_wrap = count_next == cfg_tick_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_count_q <= {FR_TICK_CYCLES_W{1'b0}};
    end else if (cfg_tick_restart || count_wrap) begin
      tmr_count_q <= {FR_TICK_CYCLES_W{1'b0}};
    end else begin
      tmr_count_q <= count_next;
    end
  end

  wire                              tmr_tick = count_wrap && !cfg_tick_restart;

  // Per-stream countdown
  reg  [            FR_STREAMS-1:0] tmr_armed_q;
  reg  [FR_STREAMS*FR_REMAIN_W-1:0] tmr_remain_q;

  genvar stream;
  generate
    for (stream = 0; stream < FR_STREAMS; stream = stream + 1) begin : g_stream
      wire [FR_REMAIN_W-1:0] remain = tmr_remain_q[stream*FR_REMAIN_W+:FR_REMAIN_W];
      wire remain_zero = remain == {FR_REMAIN_W{1'b0}};
      wire install = install_valid && (install_stream == stream);
      wire reload = reload_valid && (reload_stream == stream);
      wire disarm = disarm_valid && (disarm_stream == stream);

      // An install wins over a reload or disarm of the old stream in the same edge
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tmr_armed_q[stream] <= 1'b0;
          tmr_remain_q[stream*FR_REMAIN_W+:FR_REMAIN_W] <= {FR_REMAIN_W{1'b0}};
        end else if (install) begin
          tmr_armed_q[stream] <= 1'b0;
        end else if (reload) begin
          tmr_armed_q[stream] <= 1'b1;
          tmr_remain_q[stream*FR_REMAIN_W+:FR_REMAIN_W] <= reload_ticks;
        end else if (disarm) begin
          tmr_armed_q[stream] <= 1'b0;
        end else if (tmr_tick && tmr_armed_q[stream] && !remain_zero) begin
          tmr_remain_q[stream*FR_REMAIN_W+:FR_REMAIN_W] <= remain - REMAIN_ONE;
        end
      end

      assign tmr_due[stream] = tmr_armed_q[stream] && remain_zero;
    end
  endgenerate

  // Port widths are written out above and must follow the header
  generate
    if ((FR_TICK_CYCLES_W != 20) || (FR_STREAM_W != 4) || (FR_REMAIN_W != 17) ||
        (FR_STREAMS != 16)) begin : g_width_check
      $error("mms_frer_rcvy_timer: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

endmodule
