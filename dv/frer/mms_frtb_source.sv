// AXI4-Stream source of frtb_frame beats, with random gaps and optional line pacing
`timescale 1ns / 1ps
module mms_frtb_source #(
    // 0: receive block express format, 1: transmit block client format
    parameter integer CLIENT  = 0,
    parameter integer TUSER_W = 72
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  longint               cycle,
    output logic                 tvalid,
    input  logic                 tready,
    output logic   [       31:0] tdata,
    output logic   [        3:0] tkeep,
    output logic                 tlast,
    output logic   [TUSER_W-1:0] tuser
);
  import mms_frtb_pkg::*;

  frtb_frame pending[$];
  frtb_frame current;
  int beat;
  int idle_left;

  // Gap knobs, in percent and cycles
  int gap_percent = 0;
  int gap_max = 0;
  int inside_percent = 0;
  int inside_max = 0;
  bit line_rate = 0;
  bit stopped = 0;
  int frames_done;
  longint beats_taken;
  longint last_take;

  frtb_random random;

  initial begin
    random = new($sformatf("%m"));
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = '0;
    tlast  = 1'b0;
    tuser  = '0;
  end

  // Two draws for every gap, taken or not, so that a knob changed at the same edge
  // moves no later draw
  function automatic int draw_gap(int percent, int max_cycles);
    bit gap = random.chance(percent);
    int length = random.rnd_range(1, max_cycles);
    return (max_cycles > 0 && gap) ? length : 0;
  endfunction

  function automatic bit idle();
    return current == null && pending.size() == 0 && tvalid !== 1'b1;
  endfunction

  function automatic void drop_all();
    pending.delete();
    current   = null;
    idle_left = 0;
  endfunction

  // Cycles that a frame of this length holds a 10 Gb/s line, with FCS,
  // preamble and the minimum gap
  function automatic int line_cycles(int octets);
    return (octets + 4 + 8 + 12 + 3) / 4;
  endfunction

  function automatic logic [TUSER_W-1:0] beat_user(frtb_frame f, int b);
    logic [TUSER_W-1:0] user = '0;
    bit last = b == f.beats() - 1;
    if (CLIENT) begin
      if (b == 0) user[13:0] = 14'((f.len_field >= 0) ? f.len_field : f.data.size());
      if (last) user[15] = f.abort;
    end else begin
      user[TUSER_W-1:8] = f.ts;
      if (last) user[7:0] = f.status;
    end
    return user;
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
        beats_taken++;
        last_take = cycle;
        if (beat == current.beats() - 1) begin
          frames_done++;
          idle_left = draw_gap(gap_percent, gap_max);
          if (line_rate) idle_left += line_cycles(current.data.size()) - current.beats();
          current = null;
        end else begin
          beat++;
          idle_left = draw_gap(inside_percent, inside_max);
        end
      end
      if (!hold_beat) begin
        if (current == null && pending.size() != 0 && !stopped && idle_left == 0 &&
            cycle >= pending[0].not_before) begin
          current = pending.pop_front();
          beat = 0;
        end
        if (idle_left > 0 || current == null ||
            (beat == current.beats() - 1 && cycle < current.last_not_before)) begin
          if (idle_left > 0) idle_left--;
          tvalid <= 1'b0;
          tlast  <= 1'b0;
        end else begin
          tvalid <= 1'b1;
          tdata <= current.beat_data(beat);
          tkeep <= (CLIENT && beat == current.bad_keep_beat) ? current.bad_keep : current.beat_keep(
              beat
          );
          tlast <= beat == current.beats() - 1;
          tuser <= beat_user(current, beat);
        end
      end
    end
  end

endmodule
