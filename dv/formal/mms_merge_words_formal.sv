// Formal harness of mms_merge alone: buffer heads are free, and every data
// command must carry exactly the word popped in its decision step
module mms_merge_words_formal (
    input logic        clk,
    input logic        step,
    input logic        tx_en,
    input logic [ 1:0] add_frag,
    input logic        link_up,
    input logic        p_active,
    input logic        verify_req,
    input logic        respond_req,
    input logic        hold,
    input logic        exp_offer,
    input logic        exp_valid,
    input logic [31:0] exp_data,
    input logic [ 2:0] exp_bytes,
    input logic        exp_first,
    input logic        exp_last,
    input logic        exp_abort,
    input logic        exp_len_err,
    input logic [13:0] exp_len,
    input logic        pre_offer,
    input logic        pre_valid,
    input logic [31:0] pre_data,
    input logic [ 2:0] pre_bytes,
    input logic        pre_first,
    input logic        pre_last,
    input logic        pre_abort,
    input logic        pre_len_err,
    input logic [13:0] pre_len
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic exp_pop, exp_flush, pre_pop, pre_flush;
  logic [ 2:0] kind_t1;
  logic [31:0] data_t1;

  /* verilator lint_off PINCONNECTEMPTY */
  mms_merge u_merge (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .step                   (step),
      .cfg_tx_en              (tx_en),
      .cfg_add_frag           (add_frag),
      .link_up                (link_up),
      .vfy_p_active           (p_active),
      .vfy_verify_req         (verify_req),
      .vfy_respond_req        (respond_req),
      .gcl_hold               (hold),
      .exp_offer              (exp_offer),
      .exp_valid              (exp_valid),
      .exp_data               (exp_data),
      .exp_bytes              (exp_bytes),
      .exp_first              (exp_first),
      .exp_last               (exp_last),
      .exp_abort              (exp_abort),
      .exp_len_err            (exp_len_err),
      .exp_len                (exp_len),
      .merge_exp_pop          (exp_pop),
      .merge_exp_flush        (exp_flush),
      .pre_offer              (pre_offer),
      .pre_valid              (pre_valid),
      .pre_data               (pre_data),
      .pre_bytes              (pre_bytes),
      .pre_first              (pre_first),
      .pre_last               (pre_last),
      .pre_abort              (pre_abort),
      .pre_len_err            (pre_len_err),
      .pre_len                (pre_len),
      .merge_pre_pop          (pre_pop),
      .merge_pre_flush        (pre_flush),
      .merge_kind_t1          (kind_t1),
      .merge_data_t1          (data_t1),
      .merge_bytes_t1         (),
      .merge_last_t1          (),
      .merge_end_t1           (),
      .merge_crc_pre_t1       (),
      .merge_crc_init_t1      (),
      .merge_verify_start     (),
      .merge_respond_start    (),
      .merge_cnt_exp_frame    (),
      .merge_cnt_pre_whole    (),
      .merge_cnt_pre_preempted(),
      .merge_cnt_frag         (),
      .merge_cnt_verify       (),
      .merge_cnt_respond      (),
      .merge_cnt_underrun     (),
      .merge_cnt_len_err      (),
      .merge_cnt_abort        (),
      .merge_cnt_abandoned    (),
      .merge_hold_advance     (),
      .merge_release_advance  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function automatic logic [31:0] head_word(input logic [31:0] data, input logic [2:0] bytes,
                                            input logic last);
    if (!last) return data;
    case (bytes)
      3'd1: return {24'd0, data[7:0]};
      3'd2: return {16'd0, data[15:0]};
      3'd3: return {8'd0, data[23:0]};
      default: return data;
    endcase
  endfunction

  // Word popped in the last step
  logic popped_q;
  logic [31:0] popped_word_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q      <= 1'b0;
      popped_word_q <= 32'd0;
    end else if (step) begin
      popped_q <= (pre_pop && pre_valid && !pre_len_err) || (exp_pop && exp_valid && !exp_len_err);
      popped_word_q <= pre_pop ? head_word(
          pre_data, pre_bytes, pre_last
      ) : head_word(
          exp_data, exp_bytes, exp_last
      );
    end
  end

  wire is_data = step && kind_t1 == CMD_DATA;
  wire p_popped_sent = !(step && popped_q) || (is_data && data_t1 == popped_word_q);
  wire p_data_popped = !is_data || popped_q || data_t1 == 32'd0;
  wire p_one_pop = !(pre_pop && exp_pop);

  always_ff @(posedge clk) begin
    if (!init_q) begin
      a_popped_sent : assert property (p_popped_sent);
      a_data_popped : assert property (p_data_popped);
      a_one_pop : assert property (p_one_pop);
    end
  end

endmodule
