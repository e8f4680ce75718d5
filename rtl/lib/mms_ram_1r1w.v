// RAM wrapper, one write port and one read port
module mms_ram_1r1w #(
    parameter integer WIDTH  = 109,
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = 5
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer FLOP_MAX_BITS = 4096;

  generate
    if (WIDTH * DEPTH >= FLOP_MAX_BITS) begin : g_macro
      // A size at or above the limit needs a PDK macro with a wrapper and
      // simulation model of its own, which this block does not use yet.
      $error("mms_ram_1r1w: %0d x %0d bits needs a RAM macro", DEPTH, WIDTH);
    end

    if ((1 << ADDR_W) < DEPTH) begin : g_addr_check
      $error("mms_ram_1r1w: ADDR_W %0d is too narrow for depth %0d", ADDR_W, DEPTH);
    end
  endgenerate

  // Storage
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  // The read is combinational from the address, so the caller's own register
  // takes the data without an extra RAM stage in front of it.
  assign rd_data = mem_q[rd_addr];

endmodule
