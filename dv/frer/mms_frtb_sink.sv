// AXI4-Stream sink with random tready, stalls and optional 10 Gb/s line pacing
`timescale 1ns / 1ps
module mms_frtb_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    input  logic         tvalid,
    output logic         tready,
    input  logic         tlast,
    input  logic   [3:0] tkeep
);
  import mms_frtb_pkg::*;

  int ready_percent = 100;
  bit hold_low = 0;
  int stall_left;
  // Long stalls, drawn in random cycles
  int stall_percent = 0;
  int stall_max = 0;
  // Line pacing: after each frame, tready stays low for the rest of the
  // cycles the frame would hold a 10 Gb/s line, with FCS, preamble and gap
  bit line_rate = 0;
  // A stall of a set length: once hold_skip more beats have been taken,
  // tready is low in the next hold_cycles cycles that have tvalid high
  int hold_skip = 0;
  int hold_cycles = 0;
  int frame_octets;
  int frame_beats;
  longint frames_taken;
  longint beats_taken;

  frtb_random random;

  initial begin
    random = new($sformatf("%m"));
    tready = 1'b0;
  end

  function automatic void stall_for(int cycles);
    stall_left = cycles;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      frame_octets = 0;
      frame_beats  = 0;
    end else begin
      bit stall_start, ready;
      int stall_length;
      if (hold_cycles > 0) begin
        if (hold_skip > 0) begin
          if (tvalid === 1'b1 && tready === 1'b1) hold_skip--;
        end else if (tvalid === 1'b1) hold_cycles--;
      end
      if (tvalid === 1'b1 && tready === 1'b1) begin
        beats_taken++;
        frame_beats++;
        frame_octets += tkeep[3] ? 4 : tkeep[2] ? 3 : tkeep[1] ? 2 : 1;
        if (tlast === 1'b1) begin
          frames_taken++;
          if (line_rate) stall_left += (frame_octets + 4 + 8 + 12 + 3) / 4 - frame_beats;
          frame_octets = 0;
          frame_beats  = 0;
        end
      end

      // Three draws every cycle, used or not, so that a knob changed at the same edge
      // moves no later draw
      stall_start = random.rnd_range(0, 9999) < stall_percent;
      stall_length = random.rnd_range(1, stall_max);
      ready = random.chance(ready_percent);
      if (stall_left == 0 && stall_start) stall_left = stall_length;
      if (stall_left > 0) begin
        stall_left--;
        tready <= 1'b0;
      end else if (hold_cycles > 0 && hold_skip == 0) tready <= 1'b0;
      else tready <= !hold_low && ready;
    end
  end

endmodule
