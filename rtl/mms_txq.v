// Input buffer for one client stream. Each beat is checked against the frame
// length from tuser and written to a 32-entry RAM at the edge that takes it,
// and the head entry is read into a register one edge later, so merge sees a
// registered first-word-fall-through head and can pop it every cycle. A second
// small RAM holds the position of every stored last entry, which answers the
// start rule and lets a flush skip the rest of a frame in one cycle.
module mms_txq (
    input  wire        clk,
    input  wire        rst_n,
    // AXI4-Stream slave
    input  wire        s_tvalid,
    output wire        s_tready,
    input  wire [31:0] s_tdata,
    input  wire [ 3:0] s_tkeep,
    input  wire        s_tlast,
    // tuser[14] carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    // start rule
    input  wire [ 4:0] cfg_start_words,
    // head
    output wire        txq_offer,
    output wire        txq_valid,
    output wire [31:0] txq_data,
    output wire [ 2:0] txq_bytes,
    output wire        txq_first,
    output wire        txq_last,
    output wire        txq_abort,
    output wire        txq_len_err,
    output wire [13:0] txq_len,
    input  wire        merge_pop,
    input  wire        merge_flush
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [TXQ_LEVEL_W-1:0] LEVEL_FULL = TXQ_DEPTH[TXQ_LEVEL_W-1:0];
  localparam [TXQ_LEVEL_W-1:0] LEVEL_ONE = {{(TXQ_LEVEL_W - 1) {1'b0}}, 1'b1};
  localparam [TX_KEEP_W-1:0] KEEP_ALL = {TX_KEEP_W{1'b1}};
  localparam [TX_BYTES_W-1:0] BEAT_BYTES = 3'd4;
  localparam [TX_LEN_W-1:0] BEAT_OCTETS = 14'd4;

  // Entry fields
  localparam integer ENTRY_DATA_LSB = 0;
  localparam integer ENTRY_BYTES_LSB = ENTRY_DATA_LSB + TX_DATA_W;
  localparam integer ENTRY_LEN_ERR = ENTRY_BYTES_LSB + TX_BYTES_W;
  localparam integer ENTRY_ABORT = ENTRY_LEN_ERR + 1;
  localparam integer ENTRY_LAST = ENTRY_ABORT + 1;
  localparam integer ENTRY_FIRST = ENTRY_LAST + 1;
  localparam integer ENTRY_LEN_LSB = ENTRY_FIRST + 1;

  // Pointers carry a wrap bit above the RAM address
  reg [TXQ_LEVEL_W-1:0] txq_wr_ptr_q;
  reg [TXQ_LEVEL_W-1:0] txq_rd_ptr_q;
  reg [TXQ_LEVEL_W-1:0] txq_ends_wr_q;
  reg [TXQ_LEVEL_W-1:0] txq_ends_rd_q;
  reg txq_tready_q;

  reg txq_mid_q;
  reg txq_drop_q;
  reg [TX_LEN_W-1:0] txq_remain_q;
  reg [TX_LEN_W-1:0] txq_frame_len_q;

  reg txq_head_valid_q;
  reg [TXQ_ENTRY_W-1:0] txq_head_q;
  reg txq_offer_q;

  reg [TX_BYTES_W-1:0] wr_bytes;
  wire [TXQ_ENTRY_W-1:0] wr_entry;
  wire [TXQ_ENTRY_W-1:0] ram_rd_data;
  wire [TXQ_LEVEL_W-1:0] ends_rd_data;

  // Write side checks. The octets still due before a beat come from tuser
  // on a first beat and from a register after it. A last beat must carry
  // exactly that many, and any other beat must be full with more than four
  // due, so the keep is only compared with a pattern and no adder sits
  // between the client pins and the error flag.
  wire wr_accept = s_tvalid && txq_tready_q;
  wire wr_first = !txq_mid_q;
  wire [TX_LEN_W-1:0] wr_len = wr_first ? s_tuser[TX_TUSER_LEN_LSB+:TX_LEN_W] : txq_frame_len_q;
  wire [TX_LEN_W-1:0] wr_remain = wr_first ? s_tuser[TX_TUSER_LEN_LSB+:TX_LEN_W] : txq_remain_q;
  wire wr_remain_small = wr_remain[TX_LEN_W-1:TX_BYTES_W] == {(TX_LEN_W - TX_BYTES_W) {1'b0}};
  reg [TX_KEEP_W-1:0] wr_last_keep;

  // Keep that a last beat must carry, none when more than four are due
  always @(*) begin
    case (wr_remain[TX_BYTES_W-1:0])
      3'd1: wr_last_keep = 4'b0001;
      3'd2: wr_last_keep = 4'b0011;
      3'd3: wr_last_keep = 4'b0111;
      3'd4: wr_last_keep = 4'b1111;
      default: wr_last_keep = 4'b0000;
    endcase
    if (!wr_remain_small) wr_last_keep = 4'b0000;
  end

  always @(*) begin
    case (s_tkeep)
      4'b0001: wr_bytes = 3'd1;
      4'b0011: wr_bytes = 3'd2;
      4'b0111: wr_bytes = 3'd3;
      4'b1111: wr_bytes = 3'd4;
      default: wr_bytes = 3'd0;
    endcase
  end

  // A zero length fails in both cases whatever the keep
  wire wr_last_err = (wr_last_keep == 4'b0000) || (s_tkeep != wr_last_keep);
  wire wr_mid_err = (s_tkeep != KEEP_ALL) ||
      (wr_remain_small && (wr_remain[TX_BYTES_W-1:0] <= BEAT_BYTES));
  wire wr_err = s_tlast ? wr_last_err : wr_mid_err;

  assign wr_entry[ENTRY_DATA_LSB+:TX_DATA_W] = s_tdata;
  assign wr_entry[ENTRY_BYTES_LSB+:TX_BYTES_W] = wr_bytes;
  assign wr_entry[ENTRY_LEN_ERR] = wr_err;
  assign wr_entry[ENTRY_ABORT] = s_tlast && s_tuser[TX_TUSER_ABORT] && !wr_err;
  assign wr_entry[ENTRY_LAST] = s_tlast || wr_err;
  assign wr_entry[ENTRY_FIRST] = wr_first;
  assign wr_entry[ENTRY_LEN_LSB+:TX_LEN_W] = wr_len;

  // Read side
  wire [TXQ_LEVEL_W-1:0] level = txq_wr_ptr_q - txq_rd_ptr_q;
  wire [TXQ_LEVEL_W-1:0] ends_count = txq_ends_wr_q - txq_ends_rd_q;
  wire ends_stored = ends_count != {TXQ_LEVEL_W{1'b0}};
  wire head_last = txq_head_q[ENTRY_LAST];
  wire head_first = txq_head_q[ENTRY_FIRST];
  wire pop = merge_pop && txq_head_valid_q;
  wire pop_last = pop && head_last;

  // A flush that comes with the pop of the frame's last entry has nothing
  // left to discard, so it must not reach into the next frame.
  wire flush = merge_flush && !pop_last;

  // Without a stored last entry everything stored goes, and the flushed frame
  // is the one the client is still writing, whose beats are dropped from this
  // edge on. The beat of the flush edge is still written and the pointers
  // step over it, which keeps merge's late flush off the RAM write enables.
  wire flush_all = flush && !ends_stored;
  wire flush_client = flush_all && txq_mid_q;
  wire wr_store = wr_accept && !txq_drop_q;
  wire wr_store_last = wr_store && wr_entry[ENTRY_LAST];

  // A held head prefetches its successor, so a pop never steers the read
  // address. A flush reads the entry after the frame's stored last entry.
  // When the flush comes with the pop of that last entry, both addresses
  // are the same, so the raw flush input is enough to select.
  wire [TXQ_ADDR_W-1:0] ends_next_addr = ends_rd_data[TXQ_ADDR_W-1:0] + 1'b1;
  wire [ TXQ_ADDR_W-1:0] ram_rd_addr = merge_flush ? ends_next_addr :
      txq_rd_ptr_q[TXQ_ADDR_W-1:0] + {{(TXQ_ADDR_W - 1) {1'b0}}, txq_head_valid_q};

  mms_ram_1r1w #(
      .WIDTH (TXQ_ENTRY_W),
      .DEPTH (TXQ_DEPTH),
      .ADDR_W(TXQ_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_store),
      .wr_addr(txq_wr_ptr_q[TXQ_ADDR_W-1:0]),
      .wr_data(wr_entry),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Positions of stored last entries, oldest first. Every stored beat writes
  // its position into the free slot after the newest end and only a last
  // entry advances past it, which keeps the length checks off the write
  // enables. The slot is never in use when a beat is stored, because 32
  // stored ends mean a full buffer.
  mms_ram_1r1w #(
      .WIDTH (TXQ_LEVEL_W),
      .DEPTH (TXQ_DEPTH),
      .ADDR_W(TXQ_ADDR_W)
  ) u_ends_ram (
      .clk    (clk),
      .wr_en  (wr_store),
      .wr_addr(txq_ends_wr_q[TXQ_ADDR_W-1:0]),
      .wr_data(txq_wr_ptr_q),
      .rd_addr(txq_ends_rd_q[TXQ_ADDR_W-1:0]),
      .rd_data(ends_rd_data)
  );

  // Next pointers
  wire ends_advance = pop_last || (flush && ends_stored);
  wire [TXQ_LEVEL_W-1:0] wr_ptr_next = txq_wr_ptr_q + {{(TXQ_LEVEL_W - 1) {1'b0}}, wr_store};
  wire [TXQ_LEVEL_W-1:0] ends_wr_next = txq_ends_wr_q + {{(TXQ_LEVEL_W - 1) {1'b0}}, wr_store_last};
  reg [TXQ_LEVEL_W-1:0] head_ptr_next;
  reg [TXQ_LEVEL_W-1:0] ends_rd_next;

  // Oldest entry left after this edge's pop or flush, not counting its write
  always @(*) begin
    if (flush_all) begin
      head_ptr_next = txq_wr_ptr_q;
      ends_rd_next  = txq_ends_rd_q;
    end else if (flush) begin
      head_ptr_next = ends_rd_data + LEVEL_ONE;
      ends_rd_next  = txq_ends_rd_q + LEVEL_ONE;
    end else begin
      head_ptr_next = txq_rd_ptr_q + {{(TXQ_LEVEL_W - 1) {1'b0}}, pop};
      ends_rd_next  = txq_ends_rd_q + {{(TXQ_LEVEL_W - 1) {1'b0}}, pop_last};
    end
  end

  wire [TXQ_LEVEL_W-1:0] rd_ptr_next = flush_client ? wr_ptr_next : head_ptr_next;
  wire [TXQ_LEVEL_W-1:0] ends_rd_store = flush_client ? ends_wr_next : ends_rd_next;
  wire [TXQ_LEVEL_W-1:0] level_next = wr_ptr_next - rd_ptr_next;
  wire drop_next = (txq_drop_q || flush_client || (wr_store && wr_err)) && !(wr_accept && s_tlast);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_wr_ptr_q  <= {TXQ_LEVEL_W{1'b0}};
      txq_rd_ptr_q  <= {TXQ_LEVEL_W{1'b0}};
      txq_ends_wr_q <= {TXQ_LEVEL_W{1'b0}};
      txq_ends_rd_q <= {TXQ_LEVEL_W{1'b0}};
      txq_tready_q  <= 1'b0;
    end else begin
      txq_wr_ptr_q  <= wr_ptr_next;
      txq_rd_ptr_q  <= rd_ptr_next;
      txq_ends_wr_q <= ends_wr_next;
      txq_ends_rd_q <= ends_rd_store;
      txq_tready_q  <= level_next != LEVEL_FULL;
    end
  end

  // Client frame tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_mid_q       <= 1'b0;
      txq_drop_q      <= 1'b0;
      txq_remain_q    <= {TX_LEN_W{1'b0}};
      txq_frame_len_q <= {TX_LEN_W{1'b0}};
    end else begin
      if (wr_accept) begin
        txq_mid_q <= !s_tlast;
      end

      txq_drop_q <= drop_next;

      if (wr_store) begin
        txq_remain_q    <= wr_remain - BEAT_OCTETS;
        txq_frame_len_q <= wr_len;
      end
    end
  end

  // Head register and start rule. Both look at the level left after this
  // edge's pop or flush but before its write, so a beat written at edge e is
  // at the head and counted no earlier than the second edge after it.
  wire head_hold = txq_head_valid_q && !pop && !flush;
  wire [TXQ_LEVEL_W-1:0] load_level = txq_wr_ptr_q - head_ptr_next;
  wire [TXQ_LEVEL_W-1:0] load_ends = ends_count - {{(TXQ_LEVEL_W - 1) {1'b0}}, ends_advance};
  wire [TXQ_LEVEL_W-1:0] start_level = {1'b0, cfg_start_words};
  wire load_valid = load_level != {TXQ_LEVEL_W{1'b0}};
  wire load_offer = load_valid && ram_rd_data[ENTRY_FIRST] &&
      ((load_ends != {TXQ_LEVEL_W{1'b0}}) || (load_level >= start_level));
  wire hold_offer = head_first && (ends_stored || (level >= start_level));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_head_valid_q <= 1'b0;
      txq_head_q       <= {TXQ_ENTRY_W{1'b0}};
      txq_offer_q      <= 1'b0;
    end else begin
      if (head_hold) begin
        txq_offer_q <= hold_offer;
      end else begin
        txq_head_valid_q <= load_valid;
        txq_head_q       <= ram_rd_data;
        txq_offer_q      <= load_offer;
      end
    end
  end

  assign s_tready    = txq_tready_q;
  assign txq_offer   = txq_offer_q;
  assign txq_valid   = txq_head_valid_q;
  assign txq_data    = txq_head_q[ENTRY_DATA_LSB+:TX_DATA_W];
  assign txq_bytes   = txq_head_q[ENTRY_BYTES_LSB+:TX_BYTES_W];
  assign txq_first   = head_first;
  assign txq_last    = head_last;
  assign txq_abort   = txq_head_q[ENTRY_ABORT];
  assign txq_len_err = txq_head_q[ENTRY_LEN_ERR];
  assign txq_len     = txq_head_q[ENTRY_LEN_LSB+:TX_LEN_W];

endmodule
