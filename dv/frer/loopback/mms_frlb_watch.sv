// Passive monitor of a line port in the receive block's express format
module mms_frlb_watch #(
    parameter int PORT = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input longint unsigned        edge_no,
    input logic                   tvalid,
    input logic                   tready,
    input logic            [31:0] tdata,
    input logic            [ 3:0] tkeep,
    input logic                   tlast,
    input logic            [71:0] tuser
);
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  string name = "watch";
  int violations;
  int frames;
  int stalled_cycles;
  int cycles_out_of_reset;
  mms_frlb_pkg::frlb_frame current;

  function automatic void violation(string what);
    violations++;
    if (violations <= 20) $display("%0d %s: %s", edge_no, name, what);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      cycles_out_of_reset = 0;
    end else begin
      cycles_out_of_reset++;
      // the block keeps tready high once out of reset
      if (cycles_out_of_reset > 8 && tready !== 1'b1) stalled_cycles++;
      if (tvalid === 1'b1 && tready === 1'b1) begin
        if (current == null) begin
          current = new();
          current.port = PORT;
          current.first_edge = edge_no;
          current.timestamp = tuser[71:8];
        end
        if (!tlast) begin
          if (tkeep !== 4'hF) violation($sformatf("tkeep %h on a beat that is not last", tkeep));
          for (int i = 0; i < 4; i++) current.data.push_back(tdata[8*i+:8]);
        end else begin
          for (int i = 0; i < 4; i++) if (tkeep[i]) current.data.push_back(tdata[8*i+:8]);
          current.status = tuser[7:0];
          current.last_edge = edge_no;
          frames++;
          mms_frlb_pkg::closed[PORT].push_back(current);
          current = null;
        end
      end
    end
  end

endmodule
