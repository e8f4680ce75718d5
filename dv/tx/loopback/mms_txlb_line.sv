// Line watcher of one direction: mPacket kinds, hold breaks and the hold bound
module mms_txlb_line (
    input logic        clk,
    input logic        rst_n,
    input logic        pace,
    input logic [31:0] txd,
    input logic [ 3:0] txc,
    input logic [ 7:0] gate_states
);

  typedef enum int {
    KIND_NONE,
    KIND_EXPRESS,
    KIND_START,
    KIND_CONTINUATION,
    KIND_VERIFY,
    KIND_RESPOND,
    KIND_CUT,
    KIND_OTHER
  } kind_e;

  string name = "line";
  int hold_advance = 35;

  // Counts
  int express_starts;
  int start_fragments;
  int continuations;
  int verify_packets;
  int respond_packets;
  int cut_headers;
  int error_ends;
  int other_headers;
  int hold_rises;
  int hold_breaks;
  int late_octets;
  int late_starts;
  int latest_step = -1;

  bit in_packet;
  int word_index;
  kind_e kind;
  kind_e previous_kind;
  bit hold_seen;
  int hold_steps;

  function automatic kind_e classify(logic [31:0] word);
    byte unsigned lane2 = word[23:16];
    byte unsigned lane3 = word[31:24];
    if (word[15:0] != 16'h5555) return KIND_OTHER;
    if (lane2 inside {8'h61, 8'h52, 8'h9E, 8'h2A}) return KIND_CONTINUATION;
    if (lane2 != 8'h55) return KIND_OTHER;
    if (lane3 == 8'hD5) return KIND_EXPRESS;
    if (lane3 inside {8'hE6, 8'h4C, 8'h7F, 8'hB3}) return KIND_START;
    if (lane3 == 8'h07) return KIND_VERIFY;
    if (lane3 == 8'h19) return KIND_RESPOND;
    return KIND_OTHER;
  endfunction

  function automatic bit preemptable(kind_e which);
    return which == KIND_START || which == KIND_CONTINUATION;
  endfunction

  function automatic bit in_preemptable();
    return in_packet && preemptable(kind);
  endfunction

  // Hold is read from gate_states: the lists of this bench clear bit 7 exactly in their hold entries
  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet = 0;
      kind = KIND_NONE;
      previous_kind = KIND_NONE;
      hold_seen = 0;
    end else begin
      bit hold;
      int step;
      hold = gate_states[7] === 1'b0;
      if (hold && !hold_seen) begin
        hold_rises++;
        hold_steps = 0;
      end
      hold_seen = hold;

      if (pace === 1'b1) begin
        step = hold_steps;
        if (hold) hold_steps++;

        if (!in_packet) begin
          if (txc[0] && txd[7:0] == 8'hFB) begin
            in_packet = 1;
            word_index = 0;
            kind = KIND_NONE;
          end
        end else begin
          word_index++;

          // Header word
          if (word_index == 1) begin
            kind = txc != 0 ? KIND_CUT : classify(txd);
            case (kind)
              KIND_EXPRESS: express_starts++;
              KIND_START: start_fragments++;
              KIND_CONTINUATION: continuations++;
              KIND_VERIFY: verify_packets++;
              KIND_RESPOND: respond_packets++;
              KIND_CUT: cut_headers++;
              default: other_headers++;
            endcase
            if (kind == KIND_CONTINUATION && preemptable(previous_kind)) hold_breaks++;

            // A preemptable W0 chosen at step 0 of the hold or later is taken at step 4
            if (hold && preemptable(kind) && step >= 5) begin
              late_starts++;
              if (late_starts <= 5)
                $display("%0t %s: preemptable mPacket started at hold step %0d", $time, name, step);
            end
          end

          // Only a word whose lane 0 is a control character holds no octet of the mPacket
          if (hold && preemptable(kind) && !txc[0] && step > latest_step) latest_step = step;
          if (hold && preemptable(kind) && !txc[0] && step > hold_advance) begin
            late_octets++;
            if (late_octets <= 5)
              $display(
                  "%0t %s: preemptable octets taken at hold step %0d, HOLD_ADVANCE %0d",
                  $time,
                  name,
                  step,
                  hold_advance
              );
          end

          // End of the mPacket
          for (int lane = 0; lane < 4; lane++) begin
            if (txc[lane] && txd[8*lane+:8] == 8'hFD && in_packet) begin
              if (txc[0] && txd[7:0] == 8'hFE) error_ends++;
              in_packet = 0;
              previous_kind = kind;
            end
          end
        end
      end
    end
  end

endmodule
