// Line monitor: decodes every mPacket on the transmit line and checks its form
`timescale 1ns / 1ps
module mms_txtb_monitor (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic   [31:0] xgmii_txd,
    input logic   [ 3:0] xgmii_txc,
    input logic          xgmii_tx_dv
);
  import mms_txtb_pkg::*;
  import mms_txtb_model_pkg::*;

  mms_txtb_model model;
  bit trace;

  // Steps and their cycles
  localparam int STEP_RING = 256;
  longint step_cycle[STEP_RING];
  int step_index;

  // mPacket being taken
  bit in_packet;
  bit [35:0] words[$];
  txtb_mpacket packet;
  int deficit;
  int boundary_step;
  longint words_taken;
  int mpackets;
  int unknown_words;
  int verify_headers;
  longint last_reset_cycle = -1;
  kind_e start_kind[$];
  longint start_taken[$];
  longint headless_taken[$];

  // Preemptable frame open across fragments
  bit frame_open;
  int frame_x;
  int next_frag;
  int next_frame_x;
  bit frame_x_loose;
  octets_t frame_data;
  int frame_fragments;
  longint fragment_w0_decision;

  function automatic void fail(string what);
    model.fail({"line: ", what});
  endfunction

  function automatic void reset_state();
    if (in_packet) begin
      packet.end_kind = END_CUT;
      model.line_done(packet);
    end
    if (frame_open) model.frame_closed(frame_data, END_CUT, frame_fragments);
    in_packet = 0;
    words.delete();
    deficit = 0;
    boundary_step = step_index;
    frame_open = 0;
    next_frame_x = 0;
    frame_x_loose = 0;
  endfunction

  // Idle words after a terminate in lane p, by the deficit idle count
  function automatic int idle_words_after(int lane);
    int gap;
    if (deficit + lane <= 3) begin
      gap = 12 - lane;
      deficit += lane;
    end else begin
      gap = 16 - lane;
      deficit = deficit + lane - 4;
    end
    return (gap - (4 - lane)) / 4;
  endfunction

  function automatic void classify_header(bit [35:0] word);
    bit [7:0] lane[4];
    for (int i = 0; i < 4; i++) lane[i] = word[8*i+:8];
    packet.kind = K_NONE;
    if (word[35:32] != 4'h0 || lane[0] != PREAMBLE || lane[1] != PREAMBLE) begin
      fail($sformatf("bad header word 0x%09x", word));
      return;
    end
    if (lane[2] == PREAMBLE) begin
      if (lane[3] == SMD_E) packet.kind = K_E;
      else if (lane[3] == SMD_V) packet.kind = K_V;
      else if (lane[3] == SMD_R) packet.kind = K_R;
      else if (code_index(lane[3], 0) >= 0) begin
        packet.kind = K_S;
        packet.frame_no = code_index(lane[3], 0);
      end else fail($sformatf("unknown SMD 0x%02x", lane[3]));
    end else if (code_index(lane[2], 1) >= 0 && code_index(lane[3], 0) >= 0) begin
      packet.kind = K_C;
      packet.frame_no = code_index(lane[2], 1);
      packet.frag_no = code_index(lane[3], 0);
    end else fail($sformatf("bad header word 0x%09x", word));
  endfunction

  // Frame and frag count sequences at the header
  function automatic void check_counts();
    if (packet.kind == K_S) begin
      if (frame_open && !model.link_down_between(fragment_w0_decision, packet.w0_decision()))
        fail($sformatf(
             "SMD-S%0d while frame %0d waits for its continuation", packet.frame_no, frame_x));
      if (frame_open) model.frame_closed(frame_data, END_CUT, frame_fragments);
      if (packet.frame_no != next_frame_x && !(frame_x_loose && packet.frame_no == ((next_frame_x + 1) & 3)))
        fail($sformatf("SMD-S%0d, frame count %0d expected", packet.frame_no, next_frame_x));
      next_frame_x = (packet.frame_no + 1) & 3;
      frame_x_loose = 0;
      frame_open = 1;
      frame_x = packet.frame_no;
      next_frag = 0;
      frame_data.delete();
      frame_fragments = 0;
    end else if (packet.kind == K_C) begin
      if (!frame_open) fail($sformatf("SMD-C%0d with no preempted frame", packet.frame_no));
      else if (packet.frame_no != frame_x || packet.frag_no != next_frag)
        fail($sformatf(
             "SMD-C%0d frag %0d, expected SMD-C%0d frag %0d",
             packet.frame_no,
             packet.frag_no,
             frame_x,
             next_frag
             ));
      next_frag = (next_frag + 1) & 3;
    end
  endfunction

  function automatic void finish_packet(int term_lane);
    bit [8:0] syms[$];
    octets_t octets;
    int n;
    int unsigned crc;
    bit run;
    bit [35:0] last_word = words[words.size()-1];

    packet.term_lane = term_lane;
    packet.term_taken_cycle = cycle;

    // Symbols after the header word up to the terminate
    for (int w = 2; w < words.size(); w++)
    for (int lane = 0; lane < 4; lane++) begin
      bit [8:0] sym = {words[w][32+lane], words[w][8*lane+:8]};
      if (sym == {1'b1, CH_TERM}) begin
        for (int rest = lane + 1; rest < 4; rest++)
        if ({words[w][32+rest], words[w][8*rest+:8]} != {1'b1, CH_IDLE})
          fail("lanes after the terminate are not idle");
        break;
      end
      syms.push_back(sym);
    end
    n = syms.size();
    for (int i = 0; i < n; i++) begin
      if (syms[i][8] && !(i == n - 1 && syms[i][7:0] == CH_ERROR))
        fail($sformatf("control character 0x%02x inside %s", syms[i][7:0], packet.name()));
      octets.push_back(syms[i][7:0]);
    end
    run = packet.kind == K_S || packet.kind == K_C;

    if (packet.kind == K_NONE && words.size() == 2) begin
      packet.end_kind = END_ERROR;
    end else if (n > 0 && syms[n-1] == {1'b1, CH_ERROR}) begin
      int m = n - 1;
      bit abort_ok = 0;
      if (m >= 3) begin
        octets_t body;
        for (int i = 0; i < m - 3; i++) body.push_back(octets[i]);
        if (run) begin
          octets_t whole = frame_data;
          foreach (body[i]) whole.push_back(body[i]);
          crc = crc_of(whole, 0, whole.size());
        end else crc = crc_of(body, 0, body.size());
        abort_ok = octets[m-3] == crc[7:0] && octets[m-2] == crc[15:8] && octets[m-1] == crc[23:16]
            && (packet.kind == K_E || run);
        if (abort_ok) begin
          packet.end_kind = END_ABORT;
          packet.data = body;
        end
      end
      if (!abort_ok) begin
        if (last_word == ERROR_END_WORD && m % 4 == 0) begin
          packet.end_kind = END_ERROR;
          for (int i = 0; i < m; i++) packet.data.push_back(octets[i]);
        end else begin
          packet.end_kind = END_BAD;
          fail($sformatf(
               "error character that is neither an abort nor an error end in %s", packet.name()));
        end
      end
    end else if (n >= 4) begin
      for (int i = 0; i < n - 4; i++) packet.data.push_back(octets[i]);
      packet.trailer = {octets[n-1], octets[n-2], octets[n-3], octets[n-4]};
      if (run) begin
        octets_t whole = frame_data;
        foreach (packet.data[i]) whole.push_back(packet.data[i]);
        crc = crc_of(whole, 0, whole.size());
      end else crc = crc_of(packet.data, 0, packet.data.size());
      if (packet.kind == K_E) packet.end_kind = (packet.trailer == crc) ? END_FCS : END_BAD;
      else if (packet.kind == K_V || packet.kind == K_R)
        packet.end_kind = (packet.trailer == (crc ^ MCRC_MASK)) ? END_MCRC : END_BAD;
      else if (run) begin
        if (packet.trailer == crc) packet.end_kind = END_FCS;
        else if (packet.trailer == (crc ^ MCRC_MASK)) packet.end_kind = END_MCRC;
        else packet.end_kind = END_BAD;
      end else packet.end_kind = END_BAD;
      if (packet.end_kind == END_BAD)
        fail($sformatf(
             "%s: trailer 0x%08x does not match crc32 0x%08x", packet.name(), packet.trailer, crc));
    end else begin
      packet.end_kind = END_BAD;
      fail($sformatf("%s ends with %0d octets after its header", packet.name(), n));
    end

    // Sizes and word boundaries
    if (packet.end_kind == END_ERROR && packet.data.size() % 4 != 0)
      fail($sformatf("%s: error end after a partial word", packet.name()));
    if ((packet.kind == K_V || packet.kind == K_R) && packet.end_kind != END_BAD) begin
      if (packet.data.size() != 60 || packet.end_kind != END_MCRC)
        fail($sformatf("%s is not 60 zero octets with an mCRC", packet.name()));
      foreach (packet.data[i])
      if (packet.data[i] != 0) begin
        fail($sformatf("%s carries a nonzero octet", packet.name()));
        break;
      end
    end
    if ((packet.end_kind == END_FCS || packet.end_kind == END_ABORT) && packet.data.size() < 60)
      fail($sformatf(
           "%s: final mPacket of %0d data octets, below 60", packet.name(), packet.data.size()));
    if (packet.end_kind == END_MCRC && run) begin
      int add = model.add_frag_at(packet.w0_decision());
      if (packet.data.size() % 4 != 0)
        fail($sformatf("%s: break off a word boundary", packet.name()));
      if (packet.data.size() < 60 + 64 * add)
        fail($sformatf("%s: non-final fragment below %0d octets", packet.name(), 60 + 64 * add));
    end

    // Reassembly
    if (run || packet.kind == K_NONE) begin
      if (packet.kind == K_NONE) begin
        if (!frame_open) frame_x_loose = 1;
      end
      foreach (packet.data[i]) frame_data.push_back(packet.data[i]);
      frame_fragments++;
      // a loss in the mCRC or terminate step abandons the frame too, so the
      // window for an abandon opens at the fragment's W0
      fragment_w0_decision = packet.w0_decision();
      if (packet.end_kind != END_MCRC) begin
        if (frame_open || packet.kind == K_NONE)
          model.frame_closed(frame_data, packet.end_kind, frame_fragments);
        frame_open = 0;
        frame_data.delete();
        frame_fragments = 0;
      end
    end

    mpackets++;
    if (trace) $display("%0d monitor: %s ends %s", cycle, packet.name(), packet.end_kind.name());
    model.line_done(packet);
    in_packet = 0;
    words.delete();
    boundary_step = step_index + idle_words_after(term_lane) + 1;
    if (trace)
      $display(
          "%0d monitor: terminate lane %0d, deficit now %0d, boundary %0d steps on",
          cycle,
          term_lane,
          deficit,
          boundary_step - step_index
      );
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (model != null) begin
        // Edge 0 is left out: a reset that is already low in the random start
        // state gives the flops no falling edge, so they reset at the first edge
        if (xgmii_tx_dv === 1'b1 && {xgmii_txc, xgmii_txd} !== IDLE_WORD && cycle != 0)
          fail($sformatf("line not idle in reset: 0x%09x", {xgmii_txc, xgmii_txd}));
        reset_state();
      end
      last_reset_cycle = cycle;
      if (xgmii_tx_dv === 1'b1) begin
        step_cycle[step_index%STEP_RING] = cycle;
        step_index++;
      end
    end else if (xgmii_tx_dv === 1'b1 && model != null) begin
      bit [35:0] word;
      longint decision;
      word = {xgmii_txc, xgmii_txd};
      step_cycle[step_index%STEP_RING] = cycle;
      decision = (step_index >= 4) ? step_cycle[(step_index-4)%STEP_RING] : -1;
      words_taken++;
      if ($isunknown(word)) begin
        unknown_words++;
        fail($sformatf("unknown line word %h", word));
      end else if (!in_packet) begin
        if (word == START_WORD) begin
          if (trace)
            $display(
                "%0d monitor: start %0d steps after the first boundary",
                cycle,
                step_index - boundary_step
            );
          if (step_index < boundary_step)
            fail($sformatf(
                 "start %0d words early for the gap and deficit idle count",
                 boundary_step - step_index
                 ));
          in_packet = 1;
          words.delete();
          words.push_back(word);
          packet = new();
          packet.decision.push_back(decision);
          packet.taken_step.push_back(step_index);
          packet.w0_taken_cycle = cycle;
        end else if (word == IDLE_WORD) begin
          // a word chosen before a reset never reaches the line
          if (step_index >= boundary_step && decision > last_reset_cycle) model.line_idle(decision);
        end else begin
          fail($sformatf("word 0x%09x outside an mPacket", word));
        end
      end else begin
        words.push_back(word);
        packet.decision.push_back(decision);
        packet.taken_step.push_back(step_index);
        if (words.size() == 2) begin
          if (word == ERROR_END_WORD) begin
            packet.kind = K_NONE;
            headless_taken.push_back(packet.w0_taken_cycle);
            model.line_start(packet);
            finish_packet(1);
          end else begin
            classify_header(word);
            check_counts();
            if (packet.kind == K_V) verify_headers++;
            start_kind.push_back(packet.kind);
            start_taken.push_back(packet.w0_taken_cycle);
            model.line_start(packet);
          end
        end else begin
          int term;
          term = -1;
          for (int lane = 0; lane < 4; lane++)
          if (term < 0 && word[32+lane] && word[8*lane+:8] == CH_TERM) term = lane;
          if (term >= 0) finish_packet(term);
          else if (words.size() > 4200) begin
            fail("mPacket longer than 4,200 words");
            in_packet = 0;
            words.delete();
          end
        end
      end
      step_index++;
    end else if (xgmii_tx_dv === 1'b1) begin
      step_cycle[step_index%STEP_RING] = cycle;
      step_index++;
    end
  end

endmodule
