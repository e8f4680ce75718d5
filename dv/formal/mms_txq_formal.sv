// Formal harness of mms_txq: legal frames whose beats carry their own number,
// popped at free times, must reach the head once each and in order
module mms_txq_formal (
    input logic       clk,
    input logic       valid_choice,
    input logic [4:0] len_choice,
    input logic       pop_choice,
    input logic [4:0] start_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic [4:0] start_k;
  always_ff @(posedge clk) start_k <= start_k;
  always_comb assume (start_k <= 5'(TXQ_DEPTH) && start_choice == start_k);

  // Client: frames of 1 to 31 octets, every beat numbered in taking order
  logic mid_q;
  logic [4:0] remain_q;
  logic held_q;
  logic [4:0] held_len_q;
  logic [7:0] taken_q;
  logic tready;

  wire [4:0] fresh_len = len_choice;
  wire [4:0] beat_len = held_q ? held_len_q : fresh_len;
  wire [4:0] due = mid_q ? remain_q : beat_len;
  wire tvalid = held_q || valid_choice;
  wire tlast = due <= 5'd4;
  wire [2:0] bytes = tlast ? due[2:0] : 3'd4;
  wire [3:0] tkeep = (bytes == 3'd4) ? 4'hF : (bytes == 3'd3) ? 4'h7 : (bytes == 3'd2) ? 4'h3 : 4'h1;
  wire [15:0] tuser = {2'b00, mid_q ? 14'd0 : {9'd0, beat_len}};
  wire [31:0] tdata = {24'd0, taken_q};
  wire taken = tvalid && tready;

  always_comb begin
    if (!init_q && !held_q && !mid_q) assume (fresh_len != 5'd0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q      <= 1'b0;
      remain_q   <= 5'd0;
      held_q     <= 1'b0;
      held_len_q <= 5'd0;
      taken_q    <= 8'd0;
    end else begin
      held_q     <= tvalid && !tready;
      held_len_q <= beat_len;
      if (taken) begin
        mid_q    <= !tlast;
        remain_q <= due - 5'd4;
        taken_q  <= taken_q + 8'd1;
      end
    end
  end

  logic offer, valid, first, last, abort, len_err;
  logic [31:0] data;
  logic [2:0] head_bytes;
  logic [13:0] len;
  wire pop = pop_choice && valid;

  mms_txq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_tvalid       (tvalid),
      .s_tready       (tready),
      .s_tdata        (tdata),
      .s_tkeep        (tkeep),
      .s_tlast        (tlast),
      .s_tuser        (tuser),
      .cfg_start_words(start_k),
      .txq_offer      (offer),
      .txq_valid      (valid),
      .txq_data       (data),
      .txq_bytes      (head_bytes),
      .txq_first      (first),
      .txq_last       (last),
      .txq_abort      (abort),
      .txq_len_err    (len_err),
      .txq_len        (len),
      .merge_pop      (pop),
      .merge_flush    (1'b0)
  );

  // Pops counted in order
  logic [7:0] popped_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped_q <= 8'd0;
    else if (pop) popped_q <= popped_q + 8'd1;
  end

  // The head is the next beat not yet popped, and it was taken before
  wire [7:0] stored = taken_q - popped_q;
  wire p_head_order = !valid || (data == {24'd0, popped_q} && stored != 8'd0 && !len_err);
  wire p_level = stored <= 8'(TXQ_DEPTH) + 8'd1;
  wire unused = &{offer, first, last, abort, head_bytes, len, 1'b0};

  always_ff @(posedge clk) begin
    if (!init_q) begin
      a_head_order : assert property (p_head_order);
      a_level : assert property (p_level);
    end
  end

endmodule
