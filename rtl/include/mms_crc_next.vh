// CRC-32 next-state functions, one matrix per count of valid byte lanes
//
// Needs C99_CRC_POLY_REFL from mms_c99_defs.vh.

localparam integer CRC_W = 32;
localparam integer CRC_DATA_W = 32;
localparam integer CRC_IN_W = CRC_W + CRC_DATA_W;
localparam integer CRC_MATRIX_W = CRC_W * CRC_IN_W;

// Next-state matrices, parallel syndrome form
//
// This is the matrix form of parallel syndrome computation, S = r.H^T over
// GF(2), from "Ultra-Fast-Scalable BCH Decoder with Efficient-Extended Fast
// Chien Search", section II.A, applied to the reflected CRC-32. Row k of the
// matrix for a lane count is the set of inputs {data, state} whose XOR gives
// bit k of the next state. We find each row by stepping the LFSR with
// symbolic bits, one data bit at a time, lane 0 and its LSB first.
function [CRC_MATRIX_W-1:0] crc_matrix;
  input integer lanes;
  reg     [CRC_MATRIX_W-1:0] rows;
  reg     [    CRC_IN_W-1:0] feedback;
  integer                    lane;
  integer                    bit_index;
  integer                    row;
  begin
    rows = {CRC_MATRIX_W{1'b0}};
    for (row = 0; row < CRC_W; row = row + 1) begin
      rows[row*CRC_IN_W+row] = 1'b1;
    end
    for (lane = 0; lane < lanes; lane = lane + 1) begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        feedback = rows[0+:CRC_IN_W];
        feedback[CRC_W+8*lane+bit_index] = ~feedback[CRC_W+8*lane+bit_index];
        for (row = 0; row < CRC_W - 1; row = row + 1) begin
          rows[row*CRC_IN_W+:CRC_IN_W] = rows[(row+1)*CRC_IN_W+:CRC_IN_W] ^
              (C99_CRC_POLY_REFL[row] ? feedback : {CRC_IN_W{1'b0}});
        end
        rows[(CRC_W-1)*CRC_IN_W+:CRC_IN_W] =
            C99_CRC_POLY_REFL[CRC_W-1] ? feedback : {CRC_IN_W{1'b0}};
      end
    end
    crc_matrix = rows;
  end
endfunction

localparam [CRC_MATRIX_W-1:0] CRC_MATRIX_1 = crc_matrix(1);
localparam [CRC_MATRIX_W-1:0] CRC_MATRIX_2 = crc_matrix(2);
localparam [CRC_MATRIX_W-1:0] CRC_MATRIX_3 = crc_matrix(3);
localparam [CRC_MATRIX_W-1:0] CRC_MATRIX_4 = crc_matrix(4);

// Matrix times {data, state}, one AND and XOR reduction per row
function [CRC_W-1:0] crc_apply;
  input [CRC_MATRIX_W-1:0] matrix;
  input [CRC_W-1:0] state;
  input [CRC_DATA_W-1:0] data;
  reg [CRC_W-1:0] next_state;
  integer row;
  begin
    for (row = 0; row < CRC_W; row = row + 1) begin
      next_state[row] = ^(matrix[row*CRC_IN_W+:CRC_IN_W] &{data, state});
    end
    crc_apply = next_state;
  end
endfunction

function [CRC_W-1:0] crc_next_1;
  input [CRC_W-1:0] state;
  input [7:0] data;
  begin
    crc_next_1 = crc_apply(CRC_MATRIX_1, state, {24'd0, data});
  end
endfunction

function [CRC_W-1:0] crc_next_2;
  input [CRC_W-1:0] state;
  input [15:0] data;
  begin
    crc_next_2 = crc_apply(CRC_MATRIX_2, state, {16'd0, data});
  end
endfunction

function [CRC_W-1:0] crc_next_3;
  input [CRC_W-1:0] state;
  input [23:0] data;
  begin
    crc_next_3 = crc_apply(CRC_MATRIX_3, state, {8'd0, data});
  end
endfunction

function [CRC_W-1:0] crc_next_4;
  input [CRC_W-1:0] state;
  input [31:0] data;
  begin
    crc_next_4 = crc_apply(CRC_MATRIX_4, state, data);
  end
endfunction
