// Control outputs of a gate-level netlist, known at every edge after reset

module mms_outputs_known #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] outputs
);

  // The netlist starts from X, so checking begins once rst_n has been low
  bit reset_seen;
  longint unsigned checked_edges;
  longint unsigned unknown_edges;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_n === 1'b1) checked_edges <= checked_edges + 1;
  end

  a_outputs_known :
  assert property (@(posedge clk) reset_seen && rst_n === 1'b1 |-> !$isunknown(outputs))
  else begin
    unknown_edges++;
    $error("control outputs unknown after reset: %b", $sampled(outputs));
  end

  final begin
    $display("outputs known: checked %0d edges, %0d unknown", checked_edges, unknown_edges);
    if (checked_edges == 0) $error("outputs known: no edge after reset was checked");
  end

endmodule
