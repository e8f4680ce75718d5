// Bound assertions for mms_frer_id

// disable iff reads the asynchronous reset, which Verilator reports as a sync use
/* verilator lint_off SYNCASYNCNET */
module mms_frer_id_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          rcv_install,
    input logic          gen_install,
    input logic [   3:0] inst_index,
    input logic          inst_valid,
    input logic [  60:0] inst_key,
    input logic [   1:0] inst_mask,
    input logic          lookup_a_valid,
    input logic [  60:0] lookup_a_key,
    input logic          lookup_a_hit,
    input logic [   3:0] lookup_a_stream,
    input logic [   1:0] lookup_a_epoch,
    input logic          lookup_b_valid,
    input logic [  60:0] lookup_b_key,
    input logic          lookup_b_hit,
    input logic [   3:0] lookup_b_stream,
    input logic [   1:0] lookup_b_epoch,
    input logic          lookup_g_valid,
    input logic [  60:0] lookup_g_key,
    input logic          lookup_g_hit,
    input logic [   3:0] lookup_g_stream,
    input logic [   1:0] lookup_g_epoch,
    input logic [   1:0] lookup_g_mask,
    input logic [  31:0] rcv_epochs,
    input logic [  31:0] gen_epochs,
    input logic [1023:0] rcv_table,
    input logic [1023:0] gen_table
);

  // The shared include holds constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic                   hit;
    logic [FR_STREAM_W-1:0] stream;
    logic [FR_EPOCH_W-1:0]  epoch;
    logic [FR_MASK_W-1:0]   mask;
  } result_t;

  // Reference lookup: the first valid entry whose key matches, scanning up
  function automatic result_t search(logic [FR_STREAMS*FR_ENTRY_W-1:0] table_bits,
                                     logic [FR_STREAMS*FR_EPOCH_W-1:0] epochs,
                                     logic [FR_KEY_W-1:0] key);
    result_t result;
    result = '0;
    for (int i = 0; i < FR_STREAMS; i++) begin
      logic [FR_ENTRY_W-1:0] entry;
      entry = table_bits[i*FR_ENTRY_W+:FR_ENTRY_W];
      if (!result.hit && entry[FR_ENTRY_VALID] && entry[FR_ENTRY_KEY_LSB+:FR_KEY_W] == key) begin
        result.hit = 1'b1;
        result.stream = FR_STREAM_W'(i);
        result.epoch = epochs[i*FR_EPOCH_W+:FR_EPOCH_W];
        result.mask = entry[FR_ENTRY_MASK_LSB+:FR_MASK_W];
      end
    end
    return result;
  endfunction

  // The receive table carries no mask
  /* verilator lint_off UNUSEDSIGNAL */
  result_t expect_a, expect_b;
  /* verilator lint_on UNUSEDSIGNAL */
  result_t expect_g;
  assign expect_a = search(rcv_table, rcv_epochs, lookup_a_key);
  assign expect_b = search(rcv_table, rcv_epochs, lookup_b_key);
  assign expect_g = search(gen_table, gen_epochs, lookup_g_key);

  // Results against the tables as they stood in the request cycle
  a_lookup_a :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_a_valid |=> lookup_a_hit == $past(
      expect_a.hit
  ) && (!lookup_a_hit || {lookup_a_stream, lookup_a_epoch} == $past(
      {expect_a.stream, expect_a.epoch}
  )));

  a_lookup_b :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_b_valid |=> lookup_b_hit == $past(
      expect_b.hit
  ) && (!lookup_b_hit || {lookup_b_stream, lookup_b_epoch} == $past(
      {expect_b.stream, expect_b.epoch}
  )));

  a_lookup_g :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_g_valid |=> lookup_g_hit == $past(
      expect_g.hit
  ) && (!lookup_g_hit || {lookup_g_stream, lookup_g_epoch, lookup_g_mask} == $past(
      {expect_g.stream, expect_g.epoch, expect_g.mask}
  )));

  a_result_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_a_valid |=> $stable(
      {lookup_a_hit, lookup_a_stream, lookup_a_epoch}
  ));

  a_result_held_b :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_b_valid |=> $stable(
      {lookup_b_hit, lookup_b_stream, lookup_b_epoch}
  ));

  a_result_held_g :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_g_valid |=> $stable(
      {lookup_g_hit, lookup_g_stream, lookup_g_epoch, lookup_g_mask}
  ));

  // One install per edge
  a_one_install :
  assert property (@(posedge clk) disable iff (!rst_n) !(rcv_install && gen_install));

  // Installs: the whole entry in one edge, and its epoch up by one
  logic [FR_KEY_W-1:0] key_stored;
  assign key_stored = inst_key[FR_KEY_VLAN] ? inst_key :
      {inst_key[FR_KEY_W-1:FR_KEY_VLAN], {FR_VID_W{1'b0}}};

  genvar entry;
  generate
    for (entry = 0; entry < FR_STREAMS; entry++) begin : g_entry
      a_rcv_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          rcv_epochs[entry*FR_EPOCH_W+:FR_EPOCH_W] ==
          $past(
          rcv_epochs[entry*FR_EPOCH_W+:FR_EPOCH_W]
      ) + FR_EPOCH_W'($past(
          rcv_install && inst_index == entry
      )));

      a_gen_epoch :
      assert property (@(posedge clk) disable iff (!rst_n)
          gen_epochs[entry*FR_EPOCH_W+:FR_EPOCH_W] ==
          $past(
          gen_epochs[entry*FR_EPOCH_W+:FR_EPOCH_W]
      ) + FR_EPOCH_W'($past(
          gen_install && inst_index == entry
      )));

      a_rcv_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          rcv_install && inst_index == entry |=>
          rcv_table[entry*FR_ENTRY_W+:FR_ENTRY_W] ==
          {$past(
          inst_valid
      ), {FR_MASK_W{1'b0}}, $past(
          key_stored
      )});

      a_gen_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          gen_install && inst_index == entry |=>
          gen_table[entry*FR_ENTRY_W+:FR_ENTRY_W] ==
          {$past(
          inst_valid
      ), $past(
          inst_mask
      ), $past(
          key_stored
      )});

      a_rcv_entry_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(rcv_install && inst_index == entry) |=>
          $stable(
          rcv_table[entry*FR_ENTRY_W+:FR_ENTRY_W]
      ));

      a_gen_entry_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(gen_install && inst_index == entry) |=>
          $stable(
          gen_table[entry*FR_ENTRY_W+:FR_ENTRY_W]
      ));
    end
  endgenerate

  c_lookup_install :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_a_valid && rcv_install && inst_index == expect_a.stream && expect_a.hit);
  c_two_matches :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_g_valid && expect_g.hit && expect_g.stream != 4'd0);
  c_epoch_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      rcv_install && rcv_epochs[inst_index*FR_EPOCH_W+:FR_EPOCH_W] == 2'd3);

endmodule

bind mms_frer_id mms_frer_id_checker u_id_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rcv_install    (rcv_install),
    .gen_install    (gen_install),
    .inst_index     (inst_index),
    .inst_valid     (inst_valid),
    .inst_key       (inst_key),
    .inst_mask      (inst_mask),
    .lookup_a_valid (lookup_a_valid),
    .lookup_a_key   (lookup_a_key),
    .lookup_a_hit   (lookup_a_hit),
    .lookup_a_stream(lookup_a_stream),
    .lookup_a_epoch (lookup_a_epoch),
    .lookup_b_valid (lookup_b_valid),
    .lookup_b_key   (lookup_b_key),
    .lookup_b_hit   (lookup_b_hit),
    .lookup_b_stream(lookup_b_stream),
    .lookup_b_epoch (lookup_b_epoch),
    .lookup_g_valid (lookup_g_valid),
    .lookup_g_key   (lookup_g_key),
    .lookup_g_hit   (lookup_g_hit),
    .lookup_g_stream(lookup_g_stream),
    .lookup_g_epoch (lookup_g_epoch),
    .lookup_g_mask  (lookup_g_mask),
    .rcv_epochs     (rcv_epochs),
    .gen_epochs     (gen_epochs),
    .rcv_table      (rcv_table),
    .gen_table      (gen_table)
);
