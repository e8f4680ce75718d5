// AXI4-Stream client with random tready, protocol checks and frame capture
module mms_tb_axis_sink (
    input  logic                  clk,
    input  logic                  rst_n,
    input  longint unsigned       edge_no,
    input  logic                  tvalid,
    output logic                  tready,
    input  logic           [31:0] tdata,
    input  logic           [ 3:0] tkeep,
    input  logic                  tlast,
    input  logic           [71:0] tuser
);
  import mms_tb_pkg::*;

  string name = "sink";
  int ready_percent = 100;
  bit force_stall;
  int violations;
  mms_tb_pkg::mms_frame frames[$];
  int beats_taken;

  mms_tb_pkg::mms_frame current;
  bit held;
  logic [31:0] held_data;
  logic [3:0] held_keep;
  logic held_last;
  logic [71:0] held_user;
  longint unsigned last_beat_edge;

  function automatic void violation(string what);
    violations++;
    if (violations <= 20) $display("%0t %s: AXI4-Stream rule broken: %s", $time, name, what);
  endfunction

  int allow_beats;

  // tready draw; while stalled, allow_beats lets single beats through
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tready <= 1'b0;
    else if (force_stall) begin
      if (allow_beats > 0 && !tready && tvalid) begin
        tready <= 1'b1;
        allow_beats--;
      end else tready <= 1'b0;
    end
    else if (ready_percent >= 100) tready <= 1'b1;
    else tready <= chance(ready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // a frame cut by the reset is dropped
      current = null;
      held = 0;
    end else begin
      if ($isunknown(tvalid)) violation("tvalid unknown");

      // stability while stalled
      if (held) begin
        if (!tvalid) violation("tvalid dropped before tready");
        else if (tdata !== held_data || tkeep !== held_keep || tlast !== held_last
                 || tuser !== held_user)
          violation("payload changed while stalled");
      end
      held = tvalid && !tready;
      held_data = tdata;
      held_keep = tkeep;
      held_last = tlast;
      held_user = tuser;

      if (tvalid && tready) begin
        byte unsigned status;
        status = tuser[7:0];
        if ($isunknown({tdata, tkeep, tlast, tuser})) violation("unknown value in a beat");
        if (current == null) begin
          current = new();
          current.timestamp = tuser[71:8];
          current.first_edge = edge_no;
          current.max_gap = 0;
        end else begin
          if (tuser[71:8] !== current.timestamp) violation("timestamp changed inside a frame");
          if (int'(edge_no - last_beat_edge) > current.max_gap)
            current.max_gap = int'(edge_no - last_beat_edge);
          if (!tlast && int'(edge_no - last_beat_edge) > current.body_gap)
            current.body_gap = int'(edge_no - last_beat_edge);
        end
        last_beat_edge = edge_no;
        current.beats++;
        beats_taken++;

        if (!tlast) begin
          if (tkeep !== 4'hF) violation($sformatf("tkeep %h on a beat that is not last", tkeep));
          if (status != 0) violation("status set on a beat that is not last");
          for (int i = 0; i < 4; i++) current.data.push_back(tdata[8*i+:8]);
        end else begin
          if (!(tkeep inside {4'h1, 4'h3, 4'h7, 4'hF}))
            violation($sformatf("tkeep %h on the last beat", tkeep));
          if (status[0] && status[7:1] != 0) violation("good with another status bit");
          if (status == 0) violation("last beat without status");
          if (status[5] && status != ST_TRUNC) violation("truncated with another status bit");
          for (int i = 0; i < 4; i++) if (tkeep[i]) current.data.push_back(tdata[8*i+:8]);
          current.status = status;
          current.last_keep = tkeep;
          current.last_edge = edge_no;
          frames.push_back(current);
          current = null;
        end
      end
    end
  end

  function automatic bit idle();
    return current == null && !tvalid;
  endfunction

endmodule
