// Formal harness of the once property on the shadow record alone, with free
// events in issue order
module mms_frer_rcvy_once_formal (
    input logic        clk,
    input logic [ 1:0] kind_choice,
    input logic        tagged_choice,
    input logic [15:0] seq_choice,
    input logic        clear_choice,
    input logic        install_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_FRAME = 2'd1;
  localparam [1:0] KIND_RESET = 2'd2;
  localparam [1:0] KIND_EXPIRY = 2'd3;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Settings and the followed number, chosen once per trace. HIST_LEN never
  // changes here, so a record write under a lowered HIST_LEN is not proved.
  logic [5:0] hist_len_k;
  logic take_no_seq_k;
  logic [15:0] seq_k;
  always_ff @(posedge clk) begin
    hist_len_k <= hist_len_k;
    take_no_seq_k <= take_no_seq_k;
    seq_k <= seq_k;
  end

  always_comb begin
    assume (hist_len_k >= FR_HIST_LEN_MIN && hist_len_k <= FR_HIST_LEN_MAX);
  end

  logic [31:0] window;
  always_comb for (int j = 0; j < 32; j++) window[j] = j < hist_len_k;

  // One event per cycle. A frame is a matched frame of the stream without
  // an encoding error, a reset is a RESET command, an expiry one that acts.
  // An install can come with any of them and is applied first.
  wire frame = kind_choice == KIND_FRAME;
  wire sw_reset = kind_choice == KIND_RESET;
  wire sw_clear = (kind_choice == KIND_NONE) && clear_choice;
  wire exp_acts = kind_choice == KIND_EXPIRY;
  wire install = install_choice;

  `include "mms_frer_rcvy_recover.svh"

  // Shadow record, updated as the record harness updates it
  logic sh_take_any_q;
  logic [15:0] sh_recov_q;
  logic [31:0] sh_hist_q;

  wire base_take_any = install ? 1'b1 : sh_take_any_q;
  wire [15:0] base_recov = install ? 16'd0 : sh_recov_q;
  wire [31:0] base_hist = install ? 32'd0 : sh_hist_q;

  wire [RESULT_W-1:0] result = recover(
      base_take_any, base_recov, base_hist, hist_len_k, take_no_seq_k, tagged_choice, seq_choice
  );
  wire res_pass = result[RESULT_W-1];
  wire res_take_any = result[RESULT_W-2];
  wire [15:0] res_recov = result[RESULT_W-3-:16];
  wire [31:0] res_hist = result[RESULT_W-19-:32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_take_any_q <= 1'b1;
      sh_recov_q <= 16'd0;
      sh_hist_q <= 32'd0;
    end else if (frame) begin
      sh_take_any_q <= res_take_any;
      sh_recov_q <= res_recov;
      sh_hist_q <= res_hist;
    end else if (sw_reset) begin
      sh_take_any_q <= 1'b1;
      sh_recov_q <= base_recov;
      sh_hist_q <= 32'd0;
    end else if (sw_clear) begin
      sh_take_any_q <= base_take_any;
      sh_recov_q <= base_recov;
      sh_hist_q <= base_hist & window;
    end else if (exp_acts && !install) begin
      sh_take_any_q <= 1'b1;
      sh_hist_q <= 32'd0;
    end else if (install) begin
      sh_take_any_q <= 1'b1;
      sh_recov_q <= 16'd0;
      sh_hist_q <= 32'd0;
    end
  end

  // Once monitor, as in the record harness but at issue and on the shadow's
  // own pass result
  logic once_passed_q;
  logic [15:0] once_difference;
  logic signed [16:0] once_distance;
  always_comb begin
    once_difference = seq_k - seq_choice;
    once_distance   = $signed({once_difference[15], once_difference});
  end
  wire once_pass = frame && tagged_choice && res_pass;
  wire once_base = !(install || sw_reset || exp_acts) && once_passed_q;
  wire p_once = !(once_pass && once_base && seq_choice == seq_k);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      once_passed_q <= 1'b0;
    end else if (once_pass && seq_choice == seq_k) begin
      once_passed_q <= 1'b1;
    end else if (once_pass && once_distance <= -$signed({11'd0, hist_len_k})) begin
      once_passed_q <= 1'b0;
    end else begin
      once_passed_q <= once_base;
    end
  end

  // Lemmas: a followed number sits in the window with its bit set, the
  // history holds RecovSeqNum outside TakeAny, and nothing above the length
  wire [15:0] once_behind = sh_recov_q - seq_k;
  wire lemma_once = !once_passed_q ||
      (!sh_take_any_q && once_behind < {10'd0, hist_len_k} && sh_hist_q[once_behind[4:0]]);
  wire lemma_shadow = (sh_take_any_q ? (sh_hist_q == 32'd0) : sh_hist_q[0]) &&
      ((sh_hist_q & ~window) == 32'd0);

  always_ff @(posedge clk) begin
    if (!init_q) begin
      a_once : assert property (p_once);
`ifdef LEMMAS
      a_lemma_once : assert (lemma_once);
      a_lemma_shadow : assert (lemma_shadow);
`endif
    end
  end

endmodule
