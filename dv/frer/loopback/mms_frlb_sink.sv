// Host sink of m_rcv with random tready and the format checks of the passed stream
module mms_frlb_sink (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        edge_no,
    input  logic                   tvalid,
    output logic                   tready,
    input  logic            [31:0] tdata,
    input  logic            [ 3:0] tkeep,
    input  logic                   tlast,
    input  logic            [79:0] tuser
);
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  string name = "m_rcv";
  int ready_percent = 100;
  bit collect = 1;
  int violations;
  int frames;
  // last beats with a nonzero lane beyond tkeep
  int lane_faults;
  mms_frlb_pkg::frlb_frame current;
  bit held;
  logic [116:0] held_beat;

  function automatic void violation(string what);
    violations++;
    if (violations <= 20) $display("%0d %s: AXI4-Stream rule broken: %s", edge_no, name, what);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tready <= 1'b0;
    else if (ready_percent >= 100) tready <= 1'b1;
    else tready <= chance(ready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      held = 0;
    end else begin
      if ($isunknown(tvalid)) violation("tvalid unknown");
      if (held) begin
        if (!tvalid) violation("tvalid dropped before tready");
        else if ({tdata, tkeep, tlast, tuser} !== held_beat)
          violation("payload changed while stalled");
      end
      held = tvalid === 1'b1 && !tready;
      held_beat = {tdata, tkeep, tlast, tuser};

      if (tvalid === 1'b1 && tready) begin
        if ($isunknown({tdata, tkeep, tlast, tuser})) violation("unknown value in a beat");
        if (tuser[15:14] !== 2'b00) violation("tuser[15:14] set");
        if (current == null) begin
          current = new();
          current.first_edge = edge_no;
          current.length_field = int'(tuser[13:0]);
          current.timestamp = tuser[79:16];
        end else begin
          if (tuser[13:0] !== 14'd0) violation("length field on a beat that is not first");
          if (tuser[79:16] !== current.timestamp) violation("timestamp changed inside a frame");
        end
        if (!tlast) begin
          if (tkeep !== 4'hF) violation($sformatf("tkeep %h on a beat that is not last", tkeep));
          for (int i = 0; i < 4; i++) current.data.push_back(tdata[8*i+:8]);
        end else begin
          if (!(tkeep inside {4'h1, 4'h3, 4'h7, 4'hF}))
            violation($sformatf("tkeep %h on the last beat", tkeep));
          for (int i = 0; i < 4; i++) if (!tkeep[i] && tdata[8*i+:8] !== 8'h00) lane_faults++;
          for (int i = 0; i < 4; i++) if (tkeep[i]) current.data.push_back(tdata[8*i+:8]);
          current.last_edge = edge_no;
          frames++;
          if (collect) mms_frlb_pkg::received.push_back(current);
          current = null;
        end
      end
    end
  end

endmodule
