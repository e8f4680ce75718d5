// Flop array with several write ports and combinational read ports
module mms_regfile #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = 5,
    parameter integer WRITES = 1,
    parameter integer READS  = 1
) (
    input  wire                     clk,
    input  wire [       WRITES-1:0] wr_en,
    input  wire [WRITES*ADDR_W-1:0] wr_addr,
    input  wire [ WRITES*WIDTH-1:0] wr_data,
    input  wire [ READS*ADDR_W-1:0] rd_addr,
    output wire [  READS*WIDTH-1:0] rd_data
);

  localparam integer FLOP_MAX_BITS = 4096;

  generate
    if (WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_size_check
      $error("mms_regfile: %0d x %0d bits is too large for flops", DEPTH, WIDTH);
    end

    if ((1 << ADDR_W) < DEPTH) begin : g_addr_check
      $error("mms_regfile: ADDR_W %0d is too narrow for depth %0d", ADDR_W, DEPTH);
    end
  endgenerate

  // Storage. Where two ports write one row at an edge, the higher port wins.
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer port;

  always @(posedge clk) begin
    for (port = 0; port < WRITES; port = port + 1) begin
      if (wr_en[port]) begin
        mem_q[wr_addr[port*ADDR_W+:ADDR_W]] <= wr_data[port*WIDTH+:WIDTH];
      end
    end
  end

  // A read of a row in the cycle it is written returns the old contents, so
  // a caller that needs the new value forwards it itself.
  genvar read;
  generate
    for (read = 0; read < READS; read = read + 1) begin : g_read
      assign rd_data[read*WIDTH+:WIDTH] = mem_q[rd_addr[read*ADDR_W+:ADDR_W]];
    end
  endgenerate

endmodule
