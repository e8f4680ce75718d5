// Behavioural stand-in for the RAM wrapper in the buffer proofs. A read of
// a row in the cycle it is written, and the output after a cycle without a
// read, are free values, as the wrapper allows.
module mms_ram_1r1w_sync #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  // Left undriven, the proof scripts make it a free value in every cycle
  wire [WIDTH-1:0] undefined_data;

  wire collide = wr_en && (wr_addr == rd_addr);
  wire [WIDTH-1:0] collide_mask = collide ? wr_mask : {WIDTH{1'b0}};

  always @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= (mem_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= (mem_q[rd_addr] & ~collide_mask) | (undefined_data & collide_mask);
    end else begin
      rd_data_q <= undefined_data;
    end
  end

  assign rd_data = rd_data_q;

endmodule
