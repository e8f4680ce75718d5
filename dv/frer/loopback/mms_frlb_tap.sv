// Passive monitor of a stream in the transmit block's client format
module mms_frlb_tap #(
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
    input logic            [15:0] tuser
);
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  string name = "tap";
  int violations;
  int frames;
  // last beats with a nonzero lane beyond tkeep
  int lane_faults;
  mms_frlb_pkg::frlb_frame current;
  bit held;
  logic [52:0] held_beat;

  function automatic void violation(string what);
    violations++;
    if (violations <= 20) $display("%0d %s: AXI4-Stream rule broken: %s", edge_no, name, what);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      held = 0;
    end else begin
      if ($isunknown(tvalid)) violation("tvalid unknown");

      // stability while stalled
      if (held) begin
        if (!tvalid) violation("tvalid dropped before tready");
        else if ({tdata, tkeep, tlast, tuser} !== held_beat)
          violation("payload changed while stalled");
      end
      held = tvalid === 1'b1 && tready !== 1'b1;
      held_beat = {tdata, tkeep, tlast, tuser};

      if (tvalid === 1'b1 && tready === 1'b1) begin
        if ($isunknown({tdata, tkeep, tlast, tuser})) violation("unknown value in a beat");
        if (tuser[14] !== 1'b0) violation("tuser[14] set");
        if (current == null) begin
          current = new();
          current.port = PORT;
          current.first_edge = edge_no;
          current.length_field = int'(tuser[13:0]);
        end else if (tuser[13:0] !== 14'd0) violation("length field on a beat that is not first");
        if (!tlast) begin
          if (tkeep !== 4'hF) violation($sformatf("tkeep %h on a beat that is not last", tkeep));
          if (tuser[15] !== 1'b0) violation("abort on a beat that is not last");
          for (int i = 0; i < 4; i++) current.data.push_back(tdata[8*i+:8]);
        end else begin
          if (!(tkeep inside {4'h1, 4'h3, 4'h7, 4'hF}))
            violation($sformatf("tkeep %h on the last beat", tkeep));
          for (int i = 0; i < 4; i++) if (!tkeep[i] && tdata[8*i+:8] !== 8'h00) lane_faults++;
          for (int i = 0; i < 4; i++) if (tkeep[i]) current.data.push_back(tdata[8*i+:8]);
          current.abort = tuser[15];
          current.last_edge = edge_no;
          frames++;
          mms_frlb_pkg::tapped[PORT].push_back(current);
          current = null;
        end
      end
    end
  end

endmodule
