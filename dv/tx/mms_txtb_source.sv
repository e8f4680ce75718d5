// AXI4-Stream client that sends txtb_frame beats with random tvalid gaps
`timescale 1ns / 1ps
module mms_txtb_source (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    output logic          tvalid,
    input  logic          tready,
    output logic   [31:0] tdata,
    output logic   [ 3:0] tkeep,
    output logic          tlast,
    output logic   [15:0] tuser
);
  import mms_txtb_pkg::*;

  mms_txtb_pkg::txtb_frame pending[$];
  mms_txtb_pkg::txtb_frame current;
  int beat;
  int idle_left;

  // Gap knobs, in percent and cycles
  int gap_percent = 0;
  int gap_max = 0;
  int inside_percent = 0;
  int inside_max = 0;
  bit stopped = 0;
  int frames_done;
  int beats_taken;

  // Frames whose length-error beat was taken, kept only for the coverage build
  bit cover_on;
  mms_txtb_pkg::txtb_frame length_error_taken[$];

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  function automatic int draw_gap(int percent, int max_cycles);
    if (max_cycles <= 0 || !chance(percent)) return 0;
    return rnd_range(1, max_cycles);
  endfunction

  function automatic bit idle();
    return current == null && pending.size() == 0 && tvalid !== 1'b1;
  endfunction

  // A reset also resets the client, which drops every frame it holds
  function automatic void drop_all();
    pending.delete();
    current   = null;
    idle_left = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end else begin
      bit hold_beat;
      hold_beat = tvalid === 1'b1 && tready !== 1'b1;
      if (tvalid === 1'b1 && tready === 1'b1 && current != null) begin
        current.take_edge.push_back(cycle);
        beats_taken++;
        if (cover_on && beat == current.lerr_beat) length_error_taken.push_back(current);
        if (beat == current.beats() - 1) begin
          frames_done++;
          current   = null;
          idle_left = draw_gap(gap_percent, gap_max);
        end else begin
          beat++;
          idle_left = draw_gap(inside_percent, inside_max);
          if (beat == current.pause_beat) idle_left += current.pause_cycles;
        end
      end
      if (!hold_beat) begin
        if (current == null && pending.size() != 0 && !stopped && idle_left == 0 &&
            cycle >= pending[0].not_before) begin
          current = pending.pop_front();
          beat = 0;
          if (current.pause_beat == 0) idle_left = current.pause_cycles;
        end
        if (idle_left > 0 || current == null) begin
          if (idle_left > 0) idle_left--;
          tvalid <= 1'b0;
          tlast  <= 1'b0;
        end else begin
          tvalid <= 1'b1;
          tdata  <= current.beat_data[beat];
          tkeep  <= current.beat_keep[beat];
          tlast  <= current.beat_last[beat];
          tuser  <= current.beat_user[beat];
        end
      end
    end
  end

endmodule
