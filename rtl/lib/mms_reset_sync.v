// Reset synchronizer: asynchronous assert, release after two clock edges
module mms_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  localparam integer STAGES = 2;

  // The last stage is the asynchronous reset of the registers behind it, and
  // lint takes that for a mix of synchronous and asynchronous use of one net
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync <= {STAGES{1'b0}};
    end else begin
      sync <= {sync[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync[STAGES-1];

endmodule
