// Bound assertions for mms_txq

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_txq_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic [31:0] s_tdata,
    input logic [ 3:0] s_tkeep,
    input logic        s_tlast,
    input logic [15:0] s_tuser,
    input logic [ 4:0] cfg_start_words,
    input logic        txq_offer,
    input logic        txq_valid,
    input logic [31:0] txq_data,
    input logic [ 2:0] txq_bytes,
    input logic        txq_first,
    input logic        txq_last,
    input logic        txq_abort,
    input logic        txq_len_err,
    input logic [13:0] txq_len,
    input logic        merge_pop,
    input logic        merge_flush,
    input logic [ 5:0] level,
    input logic        wr_store,
    input logic [ 5:0] txq_rd_ptr_q
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MODEL_SLOTS = 2 * TXQ_DEPTH;

  typedef struct packed {
    logic [TX_LEN_W-1:0]   len;
    logic                  first;
    logic                  last;
    logic                  aborted;
    logic                  len_err;
    logic [TX_BYTES_W-1:0] bytes;
    logic [TX_DATA_W-1:0]  data;
  } entry_t;

  // Reference buffer, written from the client length rules and the flush rule
  entry_t model_mem[MODEL_SLOTS];
  longint unsigned model_stamp[MODEL_SLOTS];
  int unsigned model_head;
  int unsigned model_count;
  logic model_mid;
  logic model_drop;
  int unsigned model_frame_len;
  int unsigned model_total;
  longint unsigned edge_count;
  logic [4:0] start_prev;

  function automatic int unsigned keep_bytes(logic [3:0] keep);
    case (keep)
      4'b0001: return 1;
      4'b0011: return 2;
      4'b0111: return 3;
      4'b1111: return 4;
      default: return 0;
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned head_after;
    int unsigned count_after;
    int unsigned found;
    int unsigned bytes;
    int unsigned len;
    int unsigned total;
    logic first;
    logic err;
    logic popped_last;
    logic flush_now;
    logic flush_client;
    logic drop_after;
    entry_t entry;

    if (!rst_n) begin
      model_head      <= 0;
      model_count     <= 0;
      model_mid       <= 1'b0;
      model_drop      <= 1'b0;
      model_frame_len <= 0;
      model_total     <= 0;
      edge_count      <= 0;
      start_prev      <= '0;
    end else begin
      head_after   = model_head;
      count_after  = model_count;
      drop_after   = model_drop;
      popped_last  = 1'b0;
      flush_client = 1'b0;

      // Pop
      if (merge_pop && txq_valid && model_count != 0) begin
        popped_last = model_mem[model_head].last;
        head_after  = (head_after + 1) % MODEL_SLOTS;
        count_after = count_after - 1;
      end

      // Flush: the rest of the frame up to its last entry, or everything
      // stored and the client's remaining beats
      flush_now = merge_flush && !popped_last;
      if (flush_now) begin
        found = MODEL_SLOTS;
        for (int unsigned i = 0; i < count_after; i++) begin
          if (found == MODEL_SLOTS && model_mem[(head_after+i)%MODEL_SLOTS].last) found = i;
        end
        if (found != MODEL_SLOTS) begin
          head_after  = (head_after + found + 1) % MODEL_SLOTS;
          count_after = count_after - found - 1;
        end else begin
          head_after   = (head_after + count_after) % MODEL_SLOTS;
          count_after  = 0;
          flush_client = model_mid;
        end
      end

      // Client beat
      if (s_tvalid && s_tready) begin
        if (model_drop || flush_client) begin
          drop_after = !s_tlast;
        end else begin
          first = !model_mid;
          bytes = keep_bytes(s_tkeep);
          len   = first ? int'(s_tuser[TX_TUSER_LEN_LSB+:TX_LEN_W]) : model_frame_len;
          total = (first ? 0 : model_total) + bytes;
          if (s_tlast) err = bytes == 0 || total != len;
          else err = s_tkeep != 4'hF || total >= len;
          entry.len = TX_LEN_W'(len);
          entry.first = first;
          entry.last = s_tlast || err;
          entry.aborted = s_tlast && s_tuser[TX_TUSER_ABORT] && !err;
          entry.len_err = err;
          entry.bytes = TX_BYTES_W'(bytes);
          entry.data = s_tdata;
          model_mem[(head_after+count_after)%MODEL_SLOTS]   <= entry;
          model_stamp[(head_after+count_after)%MODEL_SLOTS] <= edge_count;
          count_after = count_after + 1;
          drop_after  = err && !s_tlast;
          model_frame_len <= len;
          model_total <= total;
        end
        model_mid <= !s_tlast;
      end else if (flush_client) begin
        drop_after = 1'b1;
      end

      model_head  <= head_after;
      model_count <= count_after;
      model_drop  <= drop_after;
      edge_count  <= edge_count + 1;
      start_prev  <= cfg_start_words;
    end
  end

  // Entries stored before the last edge, which the head and the start rule see
  int unsigned old_count;
  logic old_has_last;
  entry_t model_front;

  always_comb begin
    old_count = 0;
    old_has_last = 1'b0;
    for (int unsigned i = 0; i < model_count; i++) begin
      if (model_stamp[(model_head+i)%MODEL_SLOTS] + 1 != edge_count) begin
        old_count++;
        if (model_mem[(model_head+i)%MODEL_SLOTS].last) old_has_last = 1'b1;
      end
    end
    model_front = model_mem[model_head];
  end

  // AXI4-Stream rules of the client, and tready held low in reset
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> $stable(
      {s_tdata, s_tkeep, s_tlast, s_tuser}
  ));

  a_tready_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_tready == (int'(level) < TXQ_DEPTH));

  // Checked one edge on, because a synchronizer that starts low has no
  // falling edge, and the flops then take the reset at the first clock edge
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_tready);

  // Merge's side
  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) merge_pop |-> txq_valid);

  // Level and pointers
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= TXQ_DEPTH);

  a_no_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_store |-> int'(level) < TXQ_DEPTH);

  a_level_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) == model_count);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_flush |=> (txq_rd_ptr_q == $past(
      txq_rd_ptr_q
  )) || (txq_rd_ptr_q == $past(
      txq_rd_ptr_q
  ) + 6'd1));

  // Head in order, at the head from the second edge after its write
  a_valid_model :
  assert property (@(posedge clk) disable iff (!rst_n) txq_valid == (old_count != 0));

  a_head_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      txq_valid |-> {txq_len, txq_first, txq_last, txq_abort, txq_len_err, txq_bytes, txq_data}
      == model_front);

  a_offer_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      txq_offer == (txq_valid && txq_first && (old_has_last || old_count >= int'(start_prev))));

  a_bytes_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      txq_valid && !txq_len_err |-> txq_bytes inside {[3'd1 : 3'd4]});

  a_abort_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      txq_valid && txq_abort |-> txq_last && !txq_len_err);

  a_len_err_last :
  assert property (@(posedge clk) disable iff (!rst_n) txq_valid && txq_len_err |-> txq_last);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == TXQ_DEPTH);
  c_stream :
  cover property (@(posedge clk) disable iff (!rst_n) (merge_pop && s_tvalid && s_tready) [* 8]);
  c_len_err :
  cover property (@(posedge clk) disable iff (!rst_n) txq_valid && txq_len_err);
  c_flush_stored :
  cover property (@(posedge clk) disable iff (!rst_n) merge_flush && old_has_last);
  c_flush_client :
  cover property (@(posedge clk) disable iff (!rst_n) merge_flush && !old_has_last && model_mid);

endmodule

bind mms_txq mms_txq_checker u_txq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_tvalid       (s_tvalid),
    .s_tready       (s_tready),
    .s_tdata        (s_tdata),
    .s_tkeep        (s_tkeep),
    .s_tlast        (s_tlast),
    .s_tuser        (s_tuser),
    .cfg_start_words(cfg_start_words),
    .txq_offer      (txq_offer),
    .txq_valid      (txq_valid),
    .txq_data       (txq_data),
    .txq_bytes      (txq_bytes),
    .txq_first      (txq_first),
    .txq_last       (txq_last),
    .txq_abort      (txq_abort),
    .txq_len_err    (txq_len_err),
    .txq_len        (txq_len),
    .merge_pop      (merge_pop),
    .merge_flush    (merge_flush),
    .level          (level),
    .wr_store       (wr_store),
    .txq_rd_ptr_q   (txq_rd_ptr_q)
);
