// Stream identification tables. The recovery and generation tables each hold
// 16 entries in flops, and every lookup compares its key with all 16 entries
// of its table at once; the lowest matching index wins and the result is
// registered. An install writes a whole entry at one edge and advances that
// entry's 2-bit epoch, so a lookup sees either the old or the new entry.
module mms_frer_id (
    input  wire          clk,
    input  wire          rst_n,
    // installs
    input  wire          rcv_install,
    input  wire          gen_install,
    input  wire [   3:0] inst_index,
    input  wire          inst_valid,
    input  wire [  60:0] inst_key,
    input  wire [   1:0] inst_mask,
    // lookup A, recovery table
    input  wire          lookup_a_valid,
    input  wire [  60:0] lookup_a_key,
    output wire          lookup_a_hit,
    output wire [   3:0] lookup_a_stream,
    output wire [   1:0] lookup_a_epoch,
    // lookup B, recovery table
    input  wire          lookup_b_valid,
    input  wire [  60:0] lookup_b_key,
    output wire          lookup_b_hit,
    output wire [   3:0] lookup_b_stream,
    output wire [   1:0] lookup_b_epoch,
    // lookup G, generation table
    input  wire          lookup_g_valid,
    input  wire [  60:0] lookup_g_key,
    output wire          lookup_g_hit,
    output wire [   3:0] lookup_g_stream,
    output wire [   1:0] lookup_g_epoch,
    output wire [   1:0] lookup_g_mask,
    // installed state
    output wire [  31:0] rcv_epochs,
    output wire [  31:0] gen_epochs,
    output wire [1023:0] rcv_table,
    output wire [1023:0] gen_table
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port widths are written out above and must follow the header
  generate
    if ((FR_STREAM_W != 4) || (FR_KEY_W != 61) || (FR_MASK_W != 2) || (FR_EPOCH_W != 2) ||
        (FR_STREAMS * FR_EPOCH_W != 32) || (FR_STREAMS * FR_ENTRY_W != 1024)) begin : g_width_check
      $error("mms_frer_id: port widths differ from mms_frer_defs.vh");
    end
  endgenerate

  localparam [FR_EPOCH_W-1:0] EPOCH_ONE = {{(FR_EPOCH_W - 1) {1'b0}}, 1'b1};

  reg  [           FR_STREAMS-1:0] id_rcv_valid_q;
  reg  [  FR_STREAMS*FR_KEY_W-1:0] id_rcv_key_q;
  reg  [FR_STREAMS*FR_EPOCH_W-1:0] id_rcv_epoch_q;
  reg  [           FR_STREAMS-1:0] id_gen_valid_q;
  reg  [  FR_STREAMS*FR_KEY_W-1:0] id_gen_key_q;
  reg  [ FR_STREAMS*FR_MASK_W-1:0] id_gen_mask_q;
  reg  [FR_STREAMS*FR_EPOCH_W-1:0] id_gen_epoch_q;

  // An entry without a VLAN tag keeps VID 0, as the lookup keys do
  wire [             FR_KEY_W-1:0] inst_key_stored;
  assign inst_key_stored[FR_KEY_W-1:FR_KEY_VLAN] = inst_key[FR_KEY_W-1:FR_KEY_VLAN];
  assign inst_key_stored[FR_KEY_VID_LSB+:FR_VID_W] =
      inst_key[FR_KEY_VLAN] ? inst_key[FR_KEY_VID_LSB+:FR_VID_W] : {FR_VID_W{1'b0}};

  // Tables
  genvar entry;
  generate
    for (entry = 0; entry < FR_STREAMS; entry = entry + 1) begin : g_entry
      wire rcv_write = rcv_install && (inst_index == entry);
      wire gen_write = gen_install && (inst_index == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          id_rcv_valid_q[entry] <= 1'b0;
          id_rcv_key_q[entry*FR_KEY_W+:FR_KEY_W] <= {FR_KEY_W{1'b0}};
          id_rcv_epoch_q[entry*FR_EPOCH_W+:FR_EPOCH_W] <= {FR_EPOCH_W{1'b0}};
        end else if (rcv_write) begin
          id_rcv_valid_q[entry] <= inst_valid;
          id_rcv_key_q[entry*FR_KEY_W+:FR_KEY_W] <= inst_key_stored;
          id_rcv_epoch_q[entry*FR_EPOCH_W+:FR_EPOCH_W] <=
              id_rcv_epoch_q[entry*FR_EPOCH_W+:FR_EPOCH_W] + EPOCH_ONE;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          id_gen_valid_q[entry] <= 1'b0;
          id_gen_key_q[entry*FR_KEY_W+:FR_KEY_W] <= {FR_KEY_W{1'b0}};
          id_gen_mask_q[entry*FR_MASK_W+:FR_MASK_W] <= {FR_MASK_W{1'b0}};
          id_gen_epoch_q[entry*FR_EPOCH_W+:FR_EPOCH_W] <= {FR_EPOCH_W{1'b0}};
        end else if (gen_write) begin
          id_gen_valid_q[entry] <= inst_valid;
          id_gen_key_q[entry*FR_KEY_W+:FR_KEY_W] <= inst_key_stored;
          id_gen_mask_q[entry*FR_MASK_W+:FR_MASK_W] <= inst_mask;
          id_gen_epoch_q[entry*FR_EPOCH_W+:FR_EPOCH_W] <=
              id_gen_epoch_q[entry*FR_EPOCH_W+:FR_EPOCH_W] + EPOCH_ONE;
        end
      end

      assign rcv_table[entry*FR_ENTRY_W+FR_ENTRY_KEY_LSB+:FR_KEY_W] =
          id_rcv_key_q[entry*FR_KEY_W+:FR_KEY_W];
      assign rcv_table[entry*FR_ENTRY_W+FR_ENTRY_MASK_LSB+:FR_MASK_W] = {FR_MASK_W{1'b0}};
      assign rcv_table[entry*FR_ENTRY_W+FR_ENTRY_VALID] = id_rcv_valid_q[entry];
      assign gen_table[entry*FR_ENTRY_W+FR_ENTRY_KEY_LSB+:FR_KEY_W] =
          id_gen_key_q[entry*FR_KEY_W+:FR_KEY_W];
      assign gen_table[entry*FR_ENTRY_W+FR_ENTRY_MASK_LSB+:FR_MASK_W] =
          id_gen_mask_q[entry*FR_MASK_W+:FR_MASK_W];
      assign gen_table[entry*FR_ENTRY_W+FR_ENTRY_VALID] = id_gen_valid_q[entry];
    end
  endgenerate

  assign rcv_epochs = id_rcv_epoch_q;
  assign gen_epochs = id_gen_epoch_q;

  // Lookups
  wire [FR_STREAMS-1:0] a_match;
  wire [FR_STREAMS-1:0] b_match;
  wire [FR_STREAMS-1:0] g_match;

  generate
    for (entry = 0; entry < FR_STREAMS; entry = entry + 1) begin : g_compare
      assign a_match[entry] = id_rcv_valid_q[entry] &&
          (id_rcv_key_q[entry*FR_KEY_W+:FR_KEY_W] == lookup_a_key);
      assign b_match[entry] = id_rcv_valid_q[entry] &&
          (id_rcv_key_q[entry*FR_KEY_W+:FR_KEY_W] == lookup_b_key);
      assign g_match[entry] = id_gen_valid_q[entry] &&
          (id_gen_key_q[entry*FR_KEY_W+:FR_KEY_W] == lookup_g_key);
    end
  endgenerate

  // Lowest set bit of a match vector
  function [FR_STREAM_W-1:0] first_index;
    input [FR_STREAMS-1:0] match;
    integer i;
    begin
      first_index = {FR_STREAM_W{1'b0}};
      for (i = FR_STREAMS - 1; i >= 0; i = i - 1) begin
        if (match[i]) first_index = i[FR_STREAM_W-1:0];
      end
    end
  endfunction

  wire [FR_STREAM_W-1:0] a_index = first_index(a_match);
  wire [FR_STREAM_W-1:0] b_index = first_index(b_match);
  wire [FR_STREAM_W-1:0] g_index = first_index(g_match);

  // Registered results
  reg                    id_a_hit_q;
  reg  [FR_STREAM_W-1:0] id_a_stream_q;
  reg  [ FR_EPOCH_W-1:0] id_a_epoch_q;
  reg                    id_b_hit_q;
  reg  [FR_STREAM_W-1:0] id_b_stream_q;
  reg  [ FR_EPOCH_W-1:0] id_b_epoch_q;
  reg                    id_g_hit_q;
  reg  [FR_STREAM_W-1:0] id_g_stream_q;
  reg  [ FR_EPOCH_W-1:0] id_g_epoch_q;
  reg  [  FR_MASK_W-1:0] id_g_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_a_hit_q    <= 1'b0;
      id_a_stream_q <= {FR_STREAM_W{1'b0}};
      id_a_epoch_q  <= {FR_EPOCH_W{1'b0}};
    end else if (lookup_a_valid) begin
      id_a_hit_q    <= |a_match;
      id_a_stream_q <= a_index;
      id_a_epoch_q  <= id_rcv_epoch_q[a_index*FR_EPOCH_W+:FR_EPOCH_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_b_hit_q    <= 1'b0;
      id_b_stream_q <= {FR_STREAM_W{1'b0}};
      id_b_epoch_q  <= {FR_EPOCH_W{1'b0}};
    end else if (lookup_b_valid) begin
      id_b_hit_q    <= |b_match;
      id_b_stream_q <= b_index;
      id_b_epoch_q  <= id_rcv_epoch_q[b_index*FR_EPOCH_W+:FR_EPOCH_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_g_hit_q    <= 1'b0;
      id_g_stream_q <= {FR_STREAM_W{1'b0}};
      id_g_epoch_q  <= {FR_EPOCH_W{1'b0}};
      id_g_mask_q   <= {FR_MASK_W{1'b0}};
    end else if (lookup_g_valid) begin
      id_g_hit_q    <= |g_match;
      id_g_stream_q <= g_index;
      id_g_epoch_q  <= id_gen_epoch_q[g_index*FR_EPOCH_W+:FR_EPOCH_W];
      id_g_mask_q   <= id_gen_mask_q[g_index*FR_MASK_W+:FR_MASK_W];
    end
  end

  assign lookup_a_hit    = id_a_hit_q;
  assign lookup_a_stream = id_a_stream_q;
  assign lookup_a_epoch  = id_a_epoch_q;
  assign lookup_b_hit    = id_b_hit_q;
  assign lookup_b_stream = id_b_stream_q;
  assign lookup_b_epoch  = id_b_epoch_q;
  assign lookup_g_hit    = id_g_hit_q;
  assign lookup_g_stream = id_g_stream_q;
  assign lookup_g_epoch  = id_g_epoch_q;
  assign lookup_g_mask   = id_g_mask_q;

endmodule
