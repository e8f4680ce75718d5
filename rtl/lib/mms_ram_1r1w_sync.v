// RAM wrapper with a masked write port and a synchronous read port, in
// register-file macros above 4,096 bits and in flops below. A read of a row in
// the cycle it is written returns undefined data on the written bits.
module mms_ram_1r1w_sync #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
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

  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer TILE_ROWS = 128;
  localparam integer TILE_ADDR_W = 7;
  localparam integer TILE_WIDTH = 64;
  localparam integer TILES = DEPTH / TILE_ROWS;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS) ? 1 : 0;

  generate
    if ((1 << ADDR_W) < DEPTH) begin : g_addr_check
      $error("mms_ram_1r1w_sync: ADDR_W %0d is too narrow for depth %0d", ADDR_W, DEPTH);
    end

    if (USE_MACRO != 0) begin : g_macro
      localparam integer TILE_SEL_W = ADDR_W - TILE_ADDR_W;

      if ((WIDTH != TILE_WIDTH) || (DEPTH % TILE_ROWS != 0) || (TILES < 2) ||
          ((1 << TILE_SEL_W) != TILES)) begin : g_shape_check
        $error("mms_ram_1r1w_sync: %0d x %0d bits fits no tiling of 128 x 64 macros", DEPTH,
               WIDTH);
      end

      wire [TILE_SEL_W-1:0] wr_tile = wr_addr[ADDR_W-1:TILE_ADDR_W];
      wire [TILE_SEL_W-1:0] rd_tile = rd_addr[ADDR_W-1:TILE_ADDR_W];
      wire [WIDTH*TILES-1:0] tile_rd_data;
      reg [TILE_SEL_W-1:0] rd_tile_q;

      // Tile select of the read in flight
      always @(posedge clk) begin
        if (rd_en) begin
          rd_tile_q <= rd_tile;
        end
      end

      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        fakeregfile_128x64 u_regfile (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_tile == tile)),
            .raddr_in (rd_addr[TILE_ADDR_W-1:0]),
            .rdata_out(tile_rd_data[tile*WIDTH+:WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_tile == tile)),
            .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data),
            .wmask_in (wr_mask)
        );
      end

      assign rd_data = tile_rd_data[rd_tile_q*WIDTH+:WIDTH];
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_q[wr_addr] <= (mem_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem_q[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
