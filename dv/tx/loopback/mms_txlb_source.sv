// AXI4-Stream client of one transmit stream, length on the first beat
module mms_txlb_source (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [31:0] tdata,
    output logic [ 3:0] tkeep,
    output logic        tlast,
    output logic [15:0] tuser
);
  import mms_tb_pkg::*;

  octets_t frames[$];
  int gaps[$];
  int frames_sent;
  int beats_sent;

  octets_t current;
  bit active;
  int beat;
  int beats;
  int wait_cycles;
  bit took;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  // Frame queued with the idle cycles that come before it
  function automatic void push(octets_t data, int gap);
    frames.push_back(data);
    gaps.push_back(gap);
  endfunction

  function automatic bit done();
    return frames.size() == 0 && !active;
  endfunction

  // Handshake at the edge
  always @(posedge clk) begin
    took = tvalid && tready === 1'b1;
    if (!rst_n) begin
      active = 0;
    end else if (took) begin
      beats_sent++;
      beat++;
      if (beat == beats) begin
        active = 0;
        frames_sent++;
      end
    end
  end

  // Beats are driven at the falling edge, without pauses inside a frame, and held while stalled
  always @(negedge clk) begin
    if (!rst_n) begin
      tvalid = 1'b0;
    end else if (!tvalid || took) begin
      if (!active && frames.size() > 0) begin
        if (wait_cycles < gaps[0]) wait_cycles++;
        else begin
          current = frames.pop_front();
          void'(gaps.pop_front());
          wait_cycles = 0;
          active = 1;
          beat = 0;
          beats = (current.size() + 3) / 4;
        end
      end
      if (active) begin
        int first;
        int count;
        first = 4 * beat;
        count = current.size() - first;
        if (count > 4) count = 4;
        tvalid = 1'b1;
        tdata  = 32'(rnd());
        for (int i = 0; i < count; i++) tdata[8*i+:8] = current[first+i];
        tkeep = 4'((1 << count) - 1);
        tlast = beat == beats - 1;
        tuser = 16'(rnd());
        if (tlast) tuser[15] = 1'b0;
        if (beat == 0) tuser[13:0] = 14'(current.size());
      end else begin
        tvalid = 1'b0;
        tdata  = 32'(rnd());
        tkeep  = 4'(rnd());
        tlast  = 1'(rnd());
        tuser  = 16'(rnd());
      end
    end
  end

endmodule
