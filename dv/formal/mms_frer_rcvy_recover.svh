// Vector recovery of one record, shared by the recovery harnesses

  // Atomic vector recovery, written from the interface specification,
  // section "Sequence recovery". Result {pass, take_any, recov, hist,
  // counter increments, lost}.
  localparam integer RESULT_W = 1 + 1 + 16 + 32 + 7 + 6;

  function automatic [RESULT_W-1:0] recover(
      input logic take_any, input logic [15:0] recov, input logic [31:0] hist,
      input logic [5:0] length, input logic no_seq, input logic has_tag, input logic [15:0] seq);
    logic pass;
    logic [31:0] window;
    logic [6:0] inc;
    logic [5:0] lost;
    logic [15:0] difference;
    logic signed [16:0] delta;
    logic [5:0] distance;
    begin
      pass = 1'b0;
      inc  = 7'd0;
      lost = 6'd0;
      for (int j = 0; j < 32; j++) window[j] = j < length;
      difference = seq - recov;
      delta = $signed({difference[15], difference});
      if (!has_tag) begin
        pass = no_seq;
        inc[FR_RC_PASSED] = no_seq;
        inc[FR_RC_TAGLESS] = !no_seq;
      end else if (take_any) begin
        pass = 1'b1;
        take_any = 1'b0;
        recov = seq;
        hist = 32'd1;
        inc[FR_RC_PASSED] = 1'b1;
      end else if (delta >= $signed({11'd0, length}) || delta <= -$signed({11'd0, length})) begin
        inc[FR_RC_ROGUE] = 1'b1;
      end else if (delta > 0) begin
        distance = delta[5:0];
        for (int j = 0; j < 32; j++) begin
          if (j < length && j >= length - distance && !hist[j]) lost = lost + 6'd1;
        end
        pass = 1'b1;
        recov = seq;
        hist = (hist << distance) | 32'd1;
        inc[FR_RC_PASSED] = 1'b1;
        inc[FR_RC_OUT_OF_ORDER] = distance != 6'd1;
      end else begin
        distance = 6'(-delta);
        if (hist[distance]) begin
          inc[FR_RC_DISCARDED] = 1'b1;
        end else begin
          pass = 1'b1;
          hist[distance] = 1'b1;
          inc[FR_RC_PASSED] = 1'b1;
          inc[FR_RC_OUT_OF_ORDER] = 1'b1;
        end
      end
      recover = {pass, take_any, recov, hist & window, inc, lost};
    end
  endfunction
