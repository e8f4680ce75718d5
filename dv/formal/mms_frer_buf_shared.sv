// Parts shared by the receive and send buffer harnesses
package mms_frer_buf_pkg;

  // Beats of a frame of at most 28 octets
  function automatic logic [3:0] beats_of(input logic [10:0] len);
    logic [10:0] rounded;
    begin
      rounded  = len + 11'd3;
      beats_of = rounded[5:2];
    end
  endfunction

  // Descriptor slot k places after a pointer
  function automatic logic [1:0] slot_at(input logic [2:0] pointer, input int k);
    logic [1:0] step;
    begin
      step    = k[1:0];
      slot_at = pointer[1:0] + step;
    end
  endfunction

endpackage

// Tracked frame on the input stream, from its first beat to its close
module mms_frer_buf_frame (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        s_tvalid,
    input  logic        s_tready,
    input  logic [ 3:0] s_tkeep,
    input  logic        s_tlast,
    input  logic        track_choice,
    input  logic        idle,
    input  logic        receiving,
    output logic        take,
    output logic        in_frame,
    output logic        first,
    output logic        beat,
    output logic [ 3:0] index,
    output logic        close,
    output logic [ 3:0] beats,
    output logic [10:0] close_len
);

  logic in_frame_q;
  logic [3:0] beats_q;

  assign take  = s_tvalid && s_tready;
  assign first = take && !in_frame_q && idle && track_choice;
  assign beat  = receiving || first;
  assign index = first ? 4'd0 : beats_q;
  assign close = take && beat && s_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame_q <= 1'b0;
    else if (take) in_frame_q <= !s_tlast;
  end

  // Beats taken, saturating past the longest frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_q <= 4'd0;
    else if (take && beat && (index != 4'd8)) beats_q <= index + 4'd1;
  end

  logic [2:0] last_octets;
  always_comb begin
    casez (s_tkeep)
      4'b1???: last_octets = 3'd4;
      4'b01??: last_octets = 3'd3;
      4'b001?: last_octets = 3'd2;
      default: last_octets = 3'd1;
    endcase
  end

  assign in_frame  = in_frame_q;
  assign beats     = beats_q;
  assign close_len = (first ? 11'd0 : {5'd0, beats_q, 2'b00}) + {8'd0, last_octets};

endmodule

// Tracked beat in the buffer array: its row and half from the write that
// stores it, the ownership check on later writes, and its stored value.
// The harness reads the tracked row from the array by hierarchical name.
module mms_frer_buf_beat (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        wr_en,
    input  logic [ 1:0] wr_row,
    input  logic        wr_high,
    input  logic        capture,
    input  logic [63:0] tracked_row,
    input  logic        holding,
    input  logic        keeping,
    input  logic [31:0] value,
    output logic        has_beat,
    output logic [ 1:0] row,
    output logic        high,
    output logic        hit,
    output logic        write_free,
    output logic        stored
);

  logic has_beat_q;
  logic [1:0] row_q;
  logic high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_beat_q <= 1'b0;
      row_q      <= 2'd0;
      high_q     <= 1'b0;
    end else if (capture && wr_en) begin
      has_beat_q <= 1'b1;
      row_q      <= wr_row;
      high_q     <= wr_high;
    end
  end

  wire [31:0] stored_value = high_q ? tracked_row[63:32] : tracked_row[31:0];

  assign has_beat   = has_beat_q;
  assign row        = row_q;
  assign high       = high_q;
  assign hit        = wr_en && (wr_row == row_q) && (wr_high == high_q);
  assign write_free = !(has_beat_q && holding && hit);
  assign stored     = !(has_beat_q && keeping) || (stored_value == value);

endmodule

// Descriptors from the head, then up to two frames in the stages before the
// descriptor store, lie back to back from the release pointer, each of 1 to
// 28 octets. Entry k of starts and lengths is the descriptor k places after
// the head.
module mms_frer_buf_chain (
    input  logic [ 2:0]       count,
    input  logic [ 3:0]       origin,
    input  logic [ 3:0][ 2:0] starts,
    input  logic [ 3:0][10:0] lengths,
    input  logic              older_kept,
    input  logic [ 2:0]       older_start,
    input  logic [10:0]       older_len,
    input  logic              newer_kept,
    input  logic [ 2:0]       newer_start,
    input  logic [10:0]       newer_len,
    output logic              ok,
    output logic [ 3:0]       chain_end,
    output logic [ 5:0]       chain_beats
);

  import mms_frer_buf_pkg::*;

  always_comb begin
    ok          = 1'b1;
    chain_end   = origin;
    chain_beats = 6'd0;
    for (int k = 0; k < 4; k++) begin
      if (k < count) begin
        if (starts[k] != chain_end[2:0]) ok = 1'b0;
        if (lengths[k] == 11'd0 || lengths[k] > 11'd28) ok = 1'b0;
        chain_end   = chain_end + beats_of(lengths[k]);
        chain_beats = chain_beats + {2'd0, beats_of(lengths[k])};
      end
    end
    if (older_kept) begin
      if (older_start != chain_end[2:0]) ok = 1'b0;
      if (older_len == 11'd0 || older_len > 11'd28) ok = 1'b0;
      chain_end   = chain_end + beats_of(older_len);
      chain_beats = chain_beats + {2'd0, beats_of(older_len)};
    end
    if (newer_kept) begin
      if (newer_start != chain_end[2:0]) ok = 1'b0;
      if (newer_len == 11'd0 || newer_len > 11'd28) ok = 1'b0;
      chain_end   = chain_end + beats_of(newer_len);
      chain_beats = chain_beats + {2'd0, beats_of(newer_len)};
    end
  end

endmodule
