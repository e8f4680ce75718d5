// Tests of the top-level testbench, included in mms_tb

  bit check_pre_frames = 1;
  bit check_exp_frames = 1;

  task automatic prologue(bit [31:0] ctrl, int max_len, int signed offset, int unsigned confirm,
                          int unsigned resume);
    line_noise();
    configure(ctrl, max_len, offset, confirm, resume);
    clear_counters();
    repeat (8) @(posedge clk);
  endtask

  task automatic epilogue(longint unsigned extra_words);
    drain(extra_words);
    if (check_exp_frames) compare_frames("express", expected_exp, u_exp_sink.frames);
    if (check_pre_frames) compare_frames("preemptable", expected_pre, u_pre_sink.frames);
    check_counters();
  endtask

  task automatic set_max_len(int max_len);
    wait_line_empty();
    reg_write(A_MAX_LEN, max_len);
    repeat (8) @(posedge clk);
  endtask

  // A wrong count is reported once, by the case that made it
  task automatic check_case_counters();
    check_counters();
    foreach (expected_counters[i]) if (expected_counters[i] >= 0) expected_counters[i] = counters[i];
  endtask

  task automatic settle_pre();
    wait_line_empty();
    repeat (60) @(posedge clk);
    while (!u_pre_sink.idle()) @(posedge clk);
    repeat (40 * period + 40) @(posedge clk);
  endtask

  task automatic send_express(int len, int gap = 0, bit mark = 0);
    mms_mpacket p = express(random_octets(len));
    send(p, gap, mark);
    expect_frame(0, p.data, (len + 4 < 64) ? ST_RUNT : ST_GOOD);
    bump((len + 4 < 64) ? EXP_RUNT : EXP_GOOD);
  endtask

  // A preemptable frame cut into the given fragment sizes, expected good
  task automatic send_preempted(int sizes[$], int frame_no, int gap = 0, int hold = 0);
    mms_mpacket frags[$];
    octets_t payload;
    int length = 0;
    foreach (sizes[i]) length += sizes[i];
    payload = random_octets(length);
    fragment(payload, frame_no, sizes, frags);
    foreach (frags[i]) send(frags[i], (i == frags.size() - 1) ? gap : hold);
    expect_frame(1, payload, (length + 4 < 64) ? ST_RUNT : ST_GOOD);
    bump((length + 4 < 64) ? PRE_RUNT : PRE_GOOD);
    bump(FRAG_RX, sizes.size() - 1);
    if (sizes.size() > 1 && length + 4 >= 64) bump(ASM_OK);
  endtask

  // The data, its FCS, then one control word in place of the terminate
  function automatic syms_t lane0_control_case(byte unsigned lane2, byte unsigned lane3,
                                               octets_t data, bit [31:0] control_word,
                                               bit [3:0] control_flags);
    mms_mpacket p = raw(lane2, lane3, concat(data, le32(crc32(data))), 0);
    syms_t s = p.syms;
    for (int lane = 0; lane < 4; lane++) s.push_back({control_flags[lane], control_word[8*lane+:8]});
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  task automatic test_smoke();
    prologue(7, 1522, rnd_range(-2000, 2000), 24'hFF_FFFF, 400);
    repeat (24) begin
      if (chance(50)) send_express(rnd_range(60, 300), rnd_range(0, 3));
      else begin
        int sizes[$];
        sizes.push_back(rnd_range(60, 300));
        send_preempted(sizes, rnd_range(0, 3), rnd_range(0, 3));
      end
    end
    epilogue(release_words());
  endtask

  // ---------------------------------------------------------------------------
  task automatic test_latency();
    int express_sent = 0;
    check_pre_frames = 0;
    prologue(7, 1522, 0, 24'hFF_FFFF, 3000);
    foreach (expected_counters[i]) expected_counters[i] = -1;
    expected_counters[EXP_GOOD] = 0;
    measure_latency = 1;
    u_pre_sink.ready_percent = rnd_range(20, 90);

    while (express_sent < 160) begin
      int action = rnd_range(0, 9);
      if (u_phy.line_q.size() > 2000) wait_words(500);
      if (chance(10)) u_pre_sink.ready_percent = chance(20) ? 0 : rnd_range(10, 100);
      if (action < 4) begin
        send_express(rnd_range(60, 400), rnd_range(0, 2), 1);
        express_sent++;
      end else begin
        // preempted frame with express frames, verify exchanges and holds between fragments
        mms_mpacket frags[$];
        int sizes[$];
        int length = (action == 9) ? rnd_range(1530, 1800) : rnd_range(60, 1500);
        octets_t payload = random_octets(length);
        random_cuts(length, rnd_range(1, 7), 60, sizes);
        fragment(payload, rnd_range(0, 3), sizes, frags);
        if (action == 8 && frags.size() > 1) frags[0].trailer ^= MCRC_MASK;
        foreach (frags[i]) begin
          frags[i].build();
          send(frags[i], rnd_range(0, 2));
          if (i != frags.size() - 1) begin
            repeat (rnd_range(0, 2)) begin
              if (chance(70)) begin
                send_express(rnd_range(60, 200), rnd_range(0, 2), 1);
                express_sent++;
              end else send(verify_respond(chance(50)), rnd_range(0, 2));
            end
            if (chance(20)) idle_words(rnd_range(1, 300));
          end
        end
      end
    end
    epilogue(release_words());
    check(latency_count == express_sent,
          $sformatf("%0d express latencies measured, %0d frames sent", latency_count, express_sent));
    check(latency_min == latency_target && latency_max == latency_target,
          $sformatf("express latency range %0d to %0d", latency_min, latency_max));
    $display("%s: express latency at strobe period %0d: min %0d, max %0d cycles over %0d frames (target %0d)",
             test_name, period, latency_min, latency_max, latency_count, latency_target);
  endtask

  // ---------------------------------------------------------------------------
  task automatic test_throughput();
    int express_frames = 0;
    int pre_single = 0;
    prologue(7, 1522, 0, 24'hFF_FFFF, 400);

    // 64 to 67 octet frames at the minimum gap, every terminate lane
    for (int i = 0; i < 80; i++) send_express(60 + i % 4);
    // rejects at the minimum gap between express frames, before any frame is pending
    for (int i = 0; i < 8; i++) begin
      send(raw(PREAMBLE, (i % 2) ? 8'h33 : smd_s(i), random_octets((i % 2) ? 70 + i : i / 2)));
      bump((i % 2) ? SMD_ERR : SHORT);
      send_express(60 + i % 4);
    end
    for (int i = 0; i < 80; i++) begin
      int sizes[$] = '{60 + i % 4};
      send_preempted(sizes, i % 4);
    end
    // minimum-size fragments
    for (int i = 0; i < 30; i++) begin
      int sizes[$];
      repeat (2 + i % 5) sizes.push_back(60);
      sizes[sizes.size() - 1] += i % 4;
      send_preempted(sizes, i % 4);
    end
    // both classes interleaved
    for (int i = 0; i < 60; i++) begin
      int sizes[$] = '{60 + (i / 4) % 4};
      if (i % 2) send_express(60 + i % 4);
      else send_preempted(sizes, i % 4);
    end
    epilogue(release_words());

    foreach (u_exp_sink.frames[i])
      if (u_exp_sink.frames[i].max_gap > period)
        check(0, $sformatf("express frame %0d has a gap of %0d cycles between beats", i,
                           u_exp_sink.frames[i].max_gap));
    for (int i = 0; i < 80 && i < u_pre_sink.frames.size(); i++)
      if (u_pre_sink.frames[i].body_gap > period)
        check(0, $sformatf("preemptable frame %0d has a gap of %0d cycles between beats", i,
                           u_pre_sink.frames[i].body_gap));
    check(expected_exp.size() == u_exp_sink.frames.size() && expected_pre.size() == u_pre_sink.frames.size(),
          "every frame delivered");
    $display("%s: strobe period %0d: %0d express and %0d preemptable frames at the minimum gap, %0d express beats",
             test_name, period, u_exp_sink.frames.size(), u_pre_sink.frames.size(),
             u_exp_sink.beats_taken);
  endtask

  // ---------------------------------------------------------------------------
  // Line errors: alignment, control characters inside an mPacket, lane-0 endings
  task automatic test_line_errors();
    mms_mpacket p;
    octets_t data;
    prologue(7, 1522, 0, 24'hFF_FFFF, 64);

    // start in lane 2 outside an mPacket, then an mPacket that is ignored up to its terminate
    put_word({8'h55, CH_START, 8'h12, 8'h34}, 4'b0100);
    bump(ALIGN_ERR);
    send(express(random_octets(61)), 2);
    send_express(100, 2);
    // start in lane 1 and lane 3 followed by idle
    put_word({8'h55, 8'h55, CH_START, 8'h34}, 4'b0010);
    idle_words(1);
    put_word({CH_START, 8'h55, 8'h77, 8'h34}, 4'b1000);
    bump(ALIGN_ERR, 2);
    idle_words(2);
    send_express(64, 2);
    // start in lane 1 with idles after it in the same word: the skip runs on to the
    // next word with an idle or terminate, so the express mPacket is ignored
    put_word({CH_IDLE, CH_IDLE, CH_START, 8'h55}, 4'b1110);
    bump(ALIGN_ERR);
    send(express(random_octets(100)), 2);
    send_express(80, 2);
    // the word that ends the skip holds a start in lane 3, which counts and skips again
    put_word({8'h55, CH_START, 8'h55, 8'h55}, 4'b0100);
    put_word({CH_START, CH_IDLE, CH_IDLE, CH_IDLE}, 4'b1111);
    bump(ALIGN_ERR, 2);
    send(express(random_octets(100)), 2);
    send_express(80, 2);

    // a control character inside the data in lane k
    begin
      byte unsigned chars[5] = '{CH_ERROR, CH_IDLE, 8'h1C, CH_SEQ, CH_START};
      foreach (chars[c])
        for (int lane = 0; lane < 4; lane++) begin
          int at = 80 + lane;  // data index; 8 + at lands in lane
          syms_t s;
          if (chars[c] == CH_START && lane == 0) continue;
          data = random_octets(120);
          p = express(data);
          s = p.syms;
          s[8+at] = {1'b1, chars[c]};
          if (chars[c] == CH_SEQ && lane == 0) begin
            s[8+at+1] = 9'h000;
            s[8+at+2] = 9'h000;
            s[8+at+3] = 9'h001;
            bump(LINK_FAULT);
          end
          put_syms(s);
          idle_words(2);
          expect_frame(0, head(data, at - 4), ST_FCS | ST_PHY);
          bump(EXP_FCS_ERR);
          bump(EXP_PHY_ERR);
          bump(CODE_ERR);
          if (chars[c] == CH_SEQ && lane == 0) idle_words(140);
        end
    end

    // the same start in lane 0: the open mPacket ends, the new one is received
    data = random_octets(120);
    p = express(data);
    begin
      syms_t s;
      mms_mpacket next = express(random_octets(70));
      for (int i = 0; i < 8 + 80; i++) s.push_back(p.syms[i]);
      foreach (next.syms[i]) s.push_back(next.syms[i]);
      put_syms(s);
      idle_words(2);
      expect_frame(0, head(data, 76), ST_FCS | ST_PHY);
      expect_frame(0, next.data, ST_GOOD);
      bump(EXP_FCS_ERR);
      bump(EXP_PHY_ERR);
      bump(CODE_ERR);
      bump(EXP_GOOD);
    end

    // the same cut on a continuation, a verify, a respond and a reject
    for (int kind = 0; kind < 4; kind++) begin
      syms_t s;
      mms_mpacket cut;
      mms_mpacket frags[$];
      mms_mpacket next = express(random_octets(70));
      int received = (kind == 1 || kind == 2) ? 48 : 80;
      case (kind)
        0: begin
          data = random_octets(220);
          fragment(data, 1, '{100, 120}, frags);
          send(frags[0], 2);
          cut = frags[1];
          expect_frame(1, concat(head(data, 100), head(cut.data, received - 4)), ST_FCS | ST_PHY);
          bump(PRE_FCS_ERR);
          bump(PRE_PHY_ERR);
          bump(FRAG_RX);
        end
        1, 2: begin
          cut = verify_respond(kind == 2);
          bump((kind == 2) ? RESPOND_BAD : VERIFY_BAD);
        end
        default: begin
          cut = raw(PREAMBLE, 8'h33, random_octets(120));
          bump(SMD_ERR);
        end
      endcase
      for (int i = 0; i < 8 + received; i++) s.push_back(cut.syms[i]);
      foreach (next.syms[i]) s.push_back(next.syms[i]);
      put_syms(s);
      idle_words(2);
      expect_frame(0, next.data, ST_GOOD);
      bump(CODE_ERR);
      bump(EXP_GOOD);
    end

    // I I S D inside the data: the idle ends it, and the start neither opens nor counts
    data = random_octets(120);
    p = express(data);
    begin
      syms_t s;
      for (int i = 0; i < 8 + 80; i++) s.push_back(p.syms[i]);
      s.push_back({1'b1, CH_IDLE});
      s.push_back({1'b1, CH_IDLE});
      s.push_back({1'b1, CH_START});
      s.push_back({1'b0, 8'h55});
      put_syms(s);
      idle_words(2);
      expect_frame(0, head(data, 76), ST_FCS | ST_PHY);
      bump(EXP_FCS_ERR);
      bump(EXP_PHY_ERR);
      bump(CODE_ERR);
      send_express(80, 2);
    end

    // terminate in every lane
    for (int lane = 0; lane < 4; lane++) send_express(60 + lane, 1);

    // each control character in lane 0 after a full word, on both classes
    for (int cls = 0; cls < 2; cls++) begin
      bit [31:0] words[5] = '{{{3{CH_IDLE}}, CH_ERROR}, {4{CH_IDLE}}, {24'h010000, CH_SEQ},
                              {8'h55, 8'h55, 8'h55, CH_START}, {{3{CH_IDLE}}, 8'h1C}};
      bit [3:0] flags[5] = '{4'hF, 4'hF, 4'h1, 4'h1, 4'hF};
      foreach (words[w]) begin
        syms_t s;
        byte unsigned lane3 = cls ? smd_s(w) : SMD_E;
        mms_mpacket next = express(random_octets(60));
        data = random_octets(64 + 4 * w);
        s = lane0_control_case(PREAMBLE, lane3, data, words[w], flags[w]);
        // a start word is the first word of the next frame
        if (words[w][7:0] == CH_START)
          for (int i = 4; i < next.syms.size(); i++) s.push_back(next.syms[i]);
        put_syms(s);
        idle_words(words[w][7:0] == CH_SEQ ? 140 : 2);
        expect_frame(cls, data, ST_PHY);
        bump(cls ? PRE_PHY_ERR : EXP_PHY_ERR);
        bump(CODE_ERR);
        if (words[w][7:0] == CH_SEQ) bump(LINK_FAULT);
        if (words[w][7:0] == CH_START) begin
          expect_frame(0, next.data, ST_GOOD);
          bump(EXP_GOOD);
        end
      end
      // idle, idle, start, data: the idle ends it and the start is ignored
      data = random_octets(68);
      put_syms(lane0_control_case(PREAMBLE, cls ? smd_s(2) : SMD_E, data,
                                  {8'h55, CH_START, CH_IDLE, CH_IDLE}, 4'b0111));
      idle_words(2);
      expect_frame(cls, data, ST_PHY);
      bump(cls ? PRE_PHY_ERR : EXP_PHY_ERR);
      bump(CODE_ERR);
      // and the terminate, which ends it cleanly
      data = random_octets(64);
      put_syms(lane0_control_case(PREAMBLE, cls ? smd_s(1) : SMD_E, data, {{3{CH_IDLE}}, CH_TERM}, 4'hF));
      idle_words(cls ? release_words() : 2);
      expect_frame(cls, data, ST_GOOD);
      bump(cls ? PRE_GOOD : EXP_GOOD);
    end
    epilogue(release_words());
  endtask

  // ---------------------------------------------------------------------------
  // Lengths after the header, classification rejects, FCS, runt and oversize
  task automatic test_frame_errors();
    octets_t data;
    mms_mpacket p;
    int tiny_max[3] = '{0, 1, 3};
    prologue(7, 1522, 0, 24'hFF_FFFF, 64);

    // 0 to 8 octets after the header for every class
    for (int cls = 0; cls < 5; cls++)
      for (int n = 0; n <= 8; n++) begin
        byte unsigned lane2 = PREAMBLE;
        byte unsigned lane3;
        octets_t body;
        case (cls)
          0: lane3 = SMD_E;
          1: lane3 = smd_s(n);
          2: begin
            lane2 = smd_c(n);
            lane3 = frag_count(n + 1);
          end
          3: lane3 = SMD_V;
          default: lane3 = SMD_R;
        endcase
        data = random_octets(n < 4 ? n : n - 4);
        body = (n < 4) ? data : concat(data, le32(crc32(data) ^ (cls >= 3 ? MCRC_MASK : 0)));
        send(raw(lane2, lane3, body), cls == 1 ? release_words() : 2);
        if (n < 4) bump(SHORT);
        else
          case (cls)
            0: begin
              bump(EXP_RUNT);
              if (data.size() > 0) expect_frame(0, data, ST_RUNT);
            end
            1: begin
              bump(PRE_RUNT);
              if (data.size() > 0) expect_frame(1, data, ST_RUNT);
            end
            2: begin
              bump(SMD_ERR);
              bump(FRAG_RX);
            end
            3: bump(VERIFY_BAD);
            default: bump(RESPOND_BAD);
          endcase
      end

    // unknown SMD, unknown frag count, bad preamble, short before bad preamble
    data = random_octets(80);
    send(raw(PREAMBLE, 8'h33, concat(data, le32(crc32(data)))), 2);
    send(raw(smd_c(0), 8'h00, concat(data, le32(crc32(data)))), 2);
    send(raw(8'h12, SMD_E, concat(data, le32(crc32(data)))), 2);
    bump(SMD_ERR, 3);
    p = express(data);
    p.syms[2] = {1'b0, 8'h54};
    send(p, 2);
    p = raw(PREAMBLE, 8'h33, concat(data, le32(crc32(data))));
    p.syms[5] = {1'b0, 8'hD5};
    send(p, 2);
    bump(BAD_PREAMBLE, 2);
    p = raw(PREAMBLE, SMD_E, head(data, 3));
    p.syms[1] = {1'b0, 8'h00};
    send(p, 2);
    bump(SHORT);

    // FCS error, mCRC trailer, runt with and without FCS error
    p = express(random_octets(90));
    p.trailer ^= 32'h0000_0100;
    p.build();
    send(p, 2);
    expect_frame(0, p.data, ST_FCS);
    bump(EXP_FCS_ERR);
    p = express(random_octets(90), 1);
    send(p, 2);
    expect_frame(0, p.data, ST_FCS);
    bump(EXP_FCS_ERR);
    send_express(59, 2);
    p = express(random_octets(20));
    p.trailer = ~p.trailer;
    p.build();
    send(p, 2);
    expect_frame(0, p.data, ST_FCS | ST_RUNT);
    bump(EXP_FCS_ERR);
    bump(EXP_RUNT);

    // preemptable class disabled
    wait_line_empty();
    set_ctrl(32'h5);
    repeat (8) @(posedge clk);
    data = random_octets(80);
    send(raw(PREAMBLE, smd_s(0), concat(data, le32(crc32(data)))), 2);
    send(raw(smd_c(0), frag_count(0), concat(data, le32(crc32(data)))), 2);
    bump(SMD_ERR, 2);
    wait_line_empty();
    set_ctrl(32'h7);
    repeat (8) @(posedge clk);

    // oversize with MAX_LEN 100: equal, one over, far over with a bad FCS
    set_max_len(100);
    send_express(96, 2);
    p = express(random_octets(97));
    send(p, 2);
    expect_frame(0, p.data, ST_OVERSIZE);
    bump(EXP_OVERSIZE);
    p = express(random_octets(200));
    p.trailer = ~p.trailer;
    p.build();
    send(p, 2);
    expect_frame(0, head(p.data, 100), ST_OVERSIZE);
    bump(EXP_OVERSIZE);
    begin
      mms_mpacket frags[$];
      data = random_octets(200);
      fragment(data, 1, '{100, 100}, frags);
      send(frags[0], 4);
      send(frags[1], release_words());
      expect_frame(1, head(data, 100), ST_OVERSIZE);
      bump(PRE_OVERSIZE);
      bump(FRAG_RX);
    end

    // cut points around maximums that are not a multiple of four, on both classes
    for (int max_len = 100; max_len <= 103; max_len++) begin
      set_max_len(max_len);
      for (int len = max_len - 7; len <= max_len + 5; len += 3) begin
        int cut = cut_length(len, max_len);
        mms_mpacket frags[$];
        data = random_octets(len);
        send(express(data), 1);
        expect_frame(0, head(data, (cut < 0) ? len : cut), (cut < 0) ? ST_GOOD : ST_OVERSIZE);
        bump((cut < 0) ? EXP_GOOD : EXP_OVERSIZE);
        fragment(data, len, (len > 130) ? '{60, len - 60} : '{len}, frags);
        foreach (frags[i]) send(frags[i], 1);
        expect_frame(1, head(data, (cut < 0) ? len : cut), (cut < 0) ? ST_GOOD : ST_OVERSIZE);
        bump((cut < 0) ? PRE_GOOD : PRE_OVERSIZE);
        bump(FRAG_RX, frags.size() - 1);
        if (cut < 0 && frags.size() > 1) bump(ASM_OK);
      end
    end
    idle_words(release_words());

    // maximums below one beat: both classes are cut at their first beat
    foreach (tiny_max[m]) begin
      mms_mpacket frags[$];
      set_max_len(tiny_max[m]);
      data = random_octets(100);
      send(express(data), 2);
      expect_frame(0, head(data, 4), ST_OVERSIZE);
      bump(EXP_OVERSIZE);
      data = random_octets(200);
      fragment(data, m, '{100, 100}, frags);
      foreach (frags[i]) send(frags[i], 2);
      expect_frame(1, head(data, 4), ST_OVERSIZE);
      bump(PRE_OVERSIZE);
      bump(FRAG_RX);
    end
    idle_words(release_words());

    // maximum raised between fragments: the frame keeps 200
    set_max_len(200);
    begin
      mms_mpacket frags[$];
      data = random_octets(300);
      fragment(data, 2, '{150, 150}, frags);
      send(frags[0], 4);
      set_max_len(1522);
      send(frags[1], release_words());
      expect_frame(1, head(data, 200), ST_OVERSIZE);
      bump(PRE_OVERSIZE);
      bump(FRAG_RX);
      wait_line_empty();
    end

    // maximum lowered between fragments, and in the middle of an express frame
    begin
      mms_mpacket frags[$];
      data = random_octets(300);
      fragment(data, 3, '{150, 150}, frags);
      send(frags[0], 4);
      set_max_len(100);
      send(frags[1], release_words());
      expect_frame(1, data, ST_GOOD);
      bump(PRE_GOOD);
      bump(ASM_OK);
      bump(FRAG_RX);
    end
    set_max_len(1522);
    p = express(random_octets(300));
    send(p, 2);
    wait_words(30);
    reg_write(A_MAX_LEN, 100);
    expect_frame(0, p.data, ST_GOOD);
    bump(EXP_GOOD);
    epilogue(release_words());
  endtask

  // Octets delivered by a frame cut at the maximum length, or -1 when it is not cut
  function automatic int cut_length(int len, int max_len);
    for (int beat = 1; 4 * (beat - 1) < len; beat++) begin
      int delivered = (4 * beat < len) ? 4 * beat : len;
      if (delivered + 4 > max_len) return delivered;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Output buffer full at a frame start and in mid-frame, on each class
  task automatic test_buffer_full();
    prologue(7, 1522, chance(50) ? -999_999_995 : 25, 24'hFF_FFFF, 64);
    for (int cls = 0; cls < 2; cls++) begin
      mms_tb_axis_sink_handle_stall(cls, 1);
      for (int k = 0; k < 3; k++) begin
        mms_mpacket p;
        octets_t data = random_octets(200);
        if (cls == 0) p = express(data);
        else begin
          mms_mpacket frags[$];
          fragment(data, k, '{200}, frags);
          p = frags[0];
        end
        send(p, 4, 1);
        if (k == 0) expect_frame(cls, head(data, 128), ST_TRUNC);
        if (k == 2) expect_frame(cls, head(data, 4), ST_TRUNC);
        wait_line_empty();
        repeat (40) @(posedge clk);
        if (k == 1) begin
          if (cls == 0) u_exp_sink.allow_beats = 1;
          else u_pre_sink.allow_beats = 1;
          repeat (20) @(posedge clk);
        end
      end
      idle_words(release_words());
      wait_line_empty();
      mms_tb_axis_sink_handle_stall(cls, 0);
      repeat (200) @(posedge clk);
      bump(cls ? PRE_GOOD : EXP_GOOD, 3);
      bump(cls ? PRE_TRUNC : EXP_TRUNC, 2);
      bump(cls ? PRE_DROP : EXP_DROP, 1);
    end
    epilogue(release_words());

    // timestamps of the truncated frames (start words 0 and 2 of each class)
    check(u_phy.start_edges.size() == 6, "six start words marked");
    for (int cls = 0; cls < 2; cls++) begin
      mms_frame got[$];
      got = cls ? u_pre_sink.frames : u_exp_sink.frames;
      for (int k = 0; k < 2 && k < got.size() && u_phy.start_edges.size() == 6; k++) begin
        bit [63:0] expected = timestamp_at(u_phy.start_edges[3*cls+2*k]);
        check(got[k].timestamp == expected,
              $sformatf("truncated frame timestamp %h, expected %h", got[k].timestamp, expected));
      end
    end
  endtask

  task automatic mms_tb_axis_sink_handle_stall(int cls, bit stall);
    if (cls == 0) u_exp_sink.force_stall = stall;
    else u_pre_sink.force_stall = stall;
  endtask

  // ---------------------------------------------------------------------------
  // Preemption corner cases
  task automatic test_preemption();
    mms_mpacket frags[$];
    octets_t data;
    prologue(7, 1522, 0, 24'hFF_FFFF, 400);

    // terminate in every lane on both fragments, so the mCRC straddles two words
    for (int a = 0; a < 4; a++)
      for (int b = 0; b < 4; b++) send_preempted('{60 + a, 60 + b}, (a + b) % 4);
    // residual and last-word bytes of 5, 6 and 7 at the minimum gap
    send_preempted('{63, 62, 61}, 0);
    send_preempted('{63, 63, 63}, 1);
    send_preempted('{62, 61, 63}, 2);
    // counts wrapping past 3
    send_preempted('{60, 70, 80, 90, 100, 110, 61}, 3);
    send_preempted('{200, 61, 62, 63, 64, 65}, 0, 0, 5);
    idle_words(release_words());

    // SMD-C with no open frame
    data = random_octets(80);
    send(raw(smd_c(2), frag_count(0), concat(data, le32(crc32(data) ^ MCRC_MASK))), 4);
    bump(SMD_ERR);
    bump(FRAG_RX);

    // a lost fragment
    data = random_octets(240);
    fragment(data, 1, '{80, 80, 80}, frags);
    send(frags[0], 2);
    send(frags[2], 4);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(FRAG_RX);

    // SMD-S while a frame is open
    data = random_octets(200);
    fragment(data, 2, '{100, 100}, frags);
    send(frags[0], 2);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    send_preempted('{90, 90}, 3, release_words());

    // a link fault in the middle of a fragment, then the next SMD-C
    data = random_octets(300);
    fragment(data, 0, '{100, 120, 80}, frags);
    send(frags[0], 2);
    begin
      syms_t s = frags[1].syms;
      s[8+40] = {1'b1, CH_SEQ};
      s[8+41] = 9'h000;
      s[8+42] = 9'h000;
      s[8+43] = 9'h001;
      put_syms(s);
      idle_words(2);
    end
    send(frags[2], 140);
    expect_frame(1, data, ST_FCS | ST_PHY, 0);
    bump(PRE_FCS_ERR);
    bump(PRE_PHY_ERR);
    bump(CODE_ERR);
    bump(LINK_FAULT);
    bump(FRAG_RX, 2);
    bump(SMD_ERR);

    // false final on the SMD-S fragment, then the matching SMD-C
    data = random_octets(200);
    fragment(data, 1, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    send(frags[1], 3);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(FRAG_RX);

    // false final on a later fragment
    data = random_octets(300);
    fragment(data, 2, '{100, 100, 100}, frags);
    frags[1].trailer ^= MCRC_MASK;
    frags[1].build();
    foreach (frags[i]) send(frags[i], 3);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(FRAG_RX, 2);

    // pending, then a rejected mPacket, then the continuation in idle
    data = random_octets(200);
    fragment(data, 3, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    send(raw(PREAMBLE, 8'h33, random_octets(70)), 3);
    send(frags[1], 3);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(SMD_ERR, 2);
    bump(FRAG_RX);

    // pending, then a verify exchange, then the matching SMD-C
    data = random_octets(200);
    fragment(data, 0, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    send(verify_respond(0), 3, 1);
    send(verify_respond(1), 3, 1);
    send(frags[1], 3);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(VERIFY_GOOD);
    bump(RESPOND_GOOD);
    bump(FRAG_RX);

    // pending, then an SMD-C that does not match (its predecessor lost)
    data = random_octets(300);
    fragment(data, 1, '{100, 100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    send(frags[2], 3);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(FRAG_RX);

    // pending, express frames in between, then SMD-S releases it
    send_preempted('{120}, 2, 2);
    send_express(80, 2);
    send_express(70, 2);
    send_preempted('{70, 70}, 3, release_words());

    // false final with the continuation gone without a trace: released good with the
    // first fragment alone, the limit the specification states
    data = random_octets(200);
    fragment(data, 0, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 50);
    expect_frame(1, head(data, 100), ST_GOOD);
    bump(PRE_GOOD);

    // false final, then the continuation rejected for a damaged frag count
    data = random_octets(200);
    fragment(data, 0, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    frags[1].syms[7] = {1'b0, frag_count(0) ^ 8'h01};
    send(frags[1], 3);
    expect_frame(1, head(data, 100), ST_ASM);
    bump(ASM_ERR);
    bump(SMD_ERR);
    send_preempted('{90}, 1, 3);

    // the final fragment with its FCS turned into the mCRC, then the next SMD-S
    data = random_octets(200);
    fragment(data, 0, '{100, 100}, frags);
    frags[1].trailer ^= MCRC_MASK;
    frags[1].build();
    send(frags[0], 3);
    send(frags[1], 3);
    expect_frame(1, data, ST_ASM);
    bump(ASM_ERR);
    bump(FRAG_RX);
    send_preempted('{80}, 1, 3);

    // six fragments whose four middle continuations (counts 0 to 3) are rejected for a
    // bad preamble: the last one's count 0 matches, but its CRC run misses them
    data = random_octets(380);
    fragment(data, 2, '{100, 40, 40, 40, 60, 100}, frags);
    for (int i = 1; i <= 4; i++) frags[i].syms[i] = {1'b0, 8'h54};
    foreach (frags[i]) send(frags[i], 2);
    expect_frame(1, concat(head(data, 100), frags[5].data), ST_FCS);
    bump(PRE_FCS_ERR);
    bump(BAD_PREAMBLE, 4);
    bump(FRAG_RX);

    // preemptable enable cleared between fragments
    data = random_octets(200);
    fragment(data, 0, '{100, 100}, frags);
    send(frags[0], 2);
    wait_line_empty();
    set_ctrl(32'h5);
    repeat (40) @(posedge clk);
    send(frags[1], 4);
    wait_line_empty();
    set_ctrl(32'h7);
    repeat (8) @(posedge clk);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(SMD_ERR);
    epilogue(release_words());
  endtask

  // ---------------------------------------------------------------------------
  // Line errors between mPackets against pending and open frames
  task automatic test_line_error_frames();
    mms_mpacket frags[$];
    octets_t data;
    prologue(7, 1522, 0, 24'hFF_FFFF, 400);

    // pending, then the continuation with its start character damaged: the words it
    // leaves are line errors, which close the frame; the next SMD-C finds idle
    data = random_octets(300);
    fragment(data, 2, '{100, 100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    frags[1].syms[0] = {1'b0, CH_START};
    send(frags[1], 3);
    send(frags[2], 3);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(SMD_ERR);
    bump(FRAG_RX);

    // a whole frame pending, then a link fault ordered set between mPackets
    data = random_octets(120);
    fragment(data, 3, '{120}, frags);
    send(frags[0], 2);
    fault_words(1, 1);
    idle_words(140);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(LINK_FAULT);

    // pending, an express frame, then a stray data word
    data = random_octets(120);
    fragment(data, 0, '{120}, frags);
    send(frags[0], 2);
    send_express(70, 1);
    put_word(32'h1234_5678, 4'h0);
    idle_words(4);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);

    // an open frame is not affected by a line error
    data = random_octets(200);
    fragment(data, 1, '{100, 100}, frags);
    send(frags[0], 1);
    put_word(32'h1234_5678, 4'h0);
    put_word({CH_IDLE, CH_TERM, 8'h11, 8'h22}, 4'b1100);
    idle_words(2);
    send(frags[1], release_words());
    expect_frame(1, data, ST_GOOD);
    bump(PRE_GOOD);
    bump(ASM_OK);
    bump(FRAG_RX);

    // pending, and the final fragment ends with T D D D: the data after the terminate
    // is part of the ending, so the next SMD-S releases the frame
    data = random_octets(120);
    fragment(data, 1, '{120}, frags);
    begin
      syms_t s = frags[0].syms;
      s.push_back({1'b0, 8'h11});
      s.push_back({1'b0, 8'h22});
      s.push_back({1'b0, 8'h33});
      put_syms(s);
    end
    idle_words(3);
    expect_frame(1, data, ST_GOOD);
    bump(PRE_GOOD);
    send_preempted('{100}, 2, 3);
    wait_line_empty();
    repeat (60) @(posedge clk);

    // pending, then a stray data word and a misaligned start while RX_EN is 0, which
    // are no line errors: the next SMD-S releases the frame
    data = random_octets(120);
    fragment(data, 3, '{120}, frags);
    send(frags[0], 3);
    wait_line_empty();
    repeat (20) @(posedge clk);
    set_ctrl(32'h6);
    repeat (20) @(posedge clk);
    put_word(32'h1234_5678, 4'h0);
    put_word({8'h55, CH_START, 8'h55, 8'h55}, 4'b0100);
    idle_words(4);
    wait_line_empty();
    repeat (20) @(posedge clk);
    set_ctrl(32'h7);
    repeat (20) @(posedge clk);
    expect_frame(1, data, ST_GOOD);
    bump(PRE_GOOD);
    send_preempted('{100}, 0, 3);

    // pending, then a skip whose last word holds another start in lane 2
    data = random_octets(120);
    fragment(data, 2, '{120}, frags);
    send(frags[0], 2);
    put_word({8'h55, 8'h55, CH_START, 8'h55}, 4'b0010);
    put_word({8'h55, CH_START, CH_IDLE, CH_IDLE}, 4'b0111);
    bump(ALIGN_ERR, 2);
    idle_words(2);
    expect_frame(1, data, ST_ASM);
    bump(ASM_ERR);
    send_preempted('{100}, 1, 3);

    // false final, then the continuation with an error character for its start, then
    // a one-fragment frame; the first frame must close at the damaged words
    damaged_continuation(0);
    send_preempted('{100}, 1, release_words());

    // a one-fragment frame ended by a terminate in lane 0 of the word after its
    // trailer, released by the resume timeout, then the next frame
    data = random_octets(100);
    put_syms(lane0_control_case(PREAMBLE, smd_s(0), data, {{3{CH_IDLE}}, CH_TERM}, 4'hF));
    idle_words(release_words());
    expect_frame(1, data, ST_GOOD);
    bump(PRE_GOOD);
    send_preempted('{100}, 1, 3);

    // the damaged continuation at the reset values of the waits, with no SMD-S after it
    wait_line_empty();
    configure(7, 1522, 0, 24'hFF_FFFF, 24'h00_FFFF);
    damaged_continuation(2);
    idle_words(release_words());
    wait_line_empty();
    configure(7, 1522, 0, 24'hFF_FFFF, 400);

    // discarding after an oversize cut: a stray data word and a rejected mPacket change
    // nothing, and the rest of the frame is dropped
    reg_write(A_MAX_LEN, 100);
    repeat (8) @(posedge clk);
    data = random_octets(400);
    fragment(data, 1, '{200, 100, 100}, frags);
    send(frags[0], 2);
    put_word(32'h1234_5678, 4'h0);
    idle_words(2);
    send(raw(PREAMBLE, 8'h33, random_octets(70)), 2);
    send(frags[1], 2);
    send(frags[2], 2);
    expect_frame(1, head(data, 100), ST_OVERSIZE);
    bump(PRE_OVERSIZE);
    bump(SMD_ERR);
    bump(FRAG_RX, 2);
    set_max_len(1522);
    send_preempted('{100}, 2, 3);

    epilogue(release_words());
  endtask

  // SMD-S with its mCRC turned into the FCS, then its SMD-C with the start character
  // replaced by an error character, whose words are line errors that close the frame
  task automatic damaged_continuation(int frame_no);
    mms_mpacket frags[$];
    octets_t data = random_octets(200);
    bit [31:0] value;
    fragment(data, frame_no, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 3);
    frags[1].syms[0] = {1'b1, CH_ERROR};
    send(frags[1], 3);
    expect_frame(1, head(data, 100), ST_ASM);
    bump(ASM_ERR);
    wait_line_empty();
    repeat (40) @(posedge clk);
    reg_read(A_CNT_BASE + 12'(4 * ASM_ERR), value);
    check(value == expected_counters[ASM_ERR],
          $sformatf("ASM_ERR reads %0d after the damaged continuation, expected %0d", value,
                    expected_counters[ASM_ERR]));
  endtask

  // ---------------------------------------------------------------------------
  // Confirm wait and resume timeout, with the expiry margin on each side
  task automatic test_waits();
    mms_mpacket frags[$];
    octets_t data;
    prologue(7, 1522, 0, 200, 1000);

    // released by the next SMD-S inside the confirm wait
    send_preempted('{100}, 0, 100);
    // confirm wait expires: unconfirmed
    data = random_octets(100);
    fragment(data, 1, '{100}, frags);
    send(frags[0], 400);
    expect_frame(1, data, ST_UNCONF);
    bump(PRE_UNCONFIRMED);
    // a short frame expires as unconfirmed and runt
    data = random_octets(40);
    fragment(data, 1, '{40}, frags);
    send(frags[0], 400);
    expect_frame(1, data, ST_UNCONF | ST_RUNT);
    bump(PRE_UNCONFIRMED);
    bump(PRE_RUNT);
    // hold below the resume timeout
    send_preempted('{100, 100}, 2, 0, 800);
    idle_words(100);
    // hold past the resume timeout, then the continuation in idle
    data = random_octets(200);
    fragment(data, 3, '{100, 100}, frags);
    send(frags[0], 1200);
    send(frags[1], 100);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(PRE_TIMEOUT);
    bump(SMD_ERR);
    bump(FRAG_RX);
    // a long first fragment and a long legal hold
    send_preempted('{1200, 100}, 0, 0, 900);
    idle_words(100);
    // a verify exchange restarts the count; express traffic does not
    data = random_octets(200);
    fragment(data, 1, '{100, 100}, frags);
    send(frags[0], 700);
    send(verify_respond(0), 700, 1);
    bump(VERIFY_GOOD);
    send(frags[1], 100);
    expect_frame(1, data, ST_GOOD);
    bump(PRE_GOOD);
    bump(ASM_OK);
    bump(FRAG_RX);
    data = random_octets(200);
    fragment(data, 2, '{100, 100}, frags);
    send(frags[0], 0);
    repeat (14) send_express(300, 0);
    idle_words(40);
    send(frags[1], 100);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(PRE_TIMEOUT);
    bump(SMD_ERR);
    bump(FRAG_RX);
    // false final: continuation before and after the confirm wait
    data = random_octets(200);
    fragment(data, 3, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 100);
    send(frags[1], 100);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(FRAG_RX);
    data = random_octets(200);
    fragment(data, 0, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 400);
    send(frags[1], 100);
    expect_frame(1, head(data, 100), ST_UNCONF);
    bump(PRE_UNCONFIRMED);
    bump(SMD_ERR);
    bump(FRAG_RX);
    // false final, then a hold past the confirm wait filled with express frames, which
    // do not stop the count, then the continuation
    data = random_octets(200);
    fragment(data, 1, '{100, 100}, frags);
    frags[0].trailer ^= MCRC_MASK;
    frags[0].build();
    send(frags[0], 0);
    repeat (4) send_express(300, 0);
    idle_words(20);
    send(frags[1], 100);
    expect_frame(1, head(data, 100), ST_UNCONF);
    bump(PRE_UNCONFIRMED);
    bump(SMD_ERR);
    bump(FRAG_RX);
    wait_line_empty();

    // confirm wait not below the resume timeout: a lone frame leaves good
    reg_write(A_CONFIRM_WAIT, 24'hFF_FFFF);
    reg_write(A_RESUME_TIMEOUT, 300);
    confirm_wait = 24'hFF_FFFF;
    resume_timeout = 300;
    repeat (8) @(posedge clk);
    send_preempted('{150}, 1, 600);

    // An mPacket that ends in its start word still latches the waits. The frame opened
    // under a resume timeout of 2000 must expire 100 words after that mPacket.
    wait_line_empty();
    reg_write(A_RESUME_TIMEOUT, 2000);
    resume_timeout = 2000;
    repeat (8) @(posedge clk);
    data = random_octets(200);
    fragment(data, 2, '{100, 100}, frags);
    send(frags[0], 2);
    wait_line_empty();
    reg_write(A_RESUME_TIMEOUT, 100);
    resume_timeout = 100;
    repeat (8) @(posedge clk);
    begin
      int frames_before = u_pre_sink.frames.size();
      longint unsigned term_edge;
      longint signed delay;
      u_phy.start_edges.delete();
      u_phy.line_q.push_back({2'd1, 4'b0001, {3{PREAMBLE}}, CH_START});
      put_word({{3{CH_IDLE}}, CH_TERM}, 4'hF);
      idle_words(400);
      expect_frame(1, head(data, 100), ST_ASM);
      bump(SHORT);
      bump(PRE_TIMEOUT);
      bump(ASM_ERR);
      while (u_phy.start_edges.size() == 0) @(posedge clk);
      term_edge = u_phy.start_edges[0] + period;
      while (u_pre_sink.frames.size() == frames_before && u_phy.line_q.size() != 0) @(posedge clk);
      check(u_pre_sink.frames.size() == frames_before + 1,
            "frame closed by the resume timeout latched at a one-word mPacket");
      if (u_pre_sink.frames.size() == frames_before + 1) begin
        delay = longint'(u_pre_sink.frames[frames_before].last_edge) - longint'(term_edge);
        check(delay >= 84 * period && delay <= 116 * period + 32,
              $sformatf("resume timeout took effect %0d cycles after the one-word mPacket, expected 100 words of %0d cycles within the margin",
                        delay, period));
        $display("%s: resume timeout latched at a one-word mPacket: frame closed %0d cycles after it",
                 test_name, delay);
      end
    end
    epilogue(release_words());
  endtask

  // ---------------------------------------------------------------------------
  // Verify and respond
  task automatic test_verify();
    mms_mpacket p;
    mms_mpacket frags[$];
    octets_t data;
    bit [31:0] status;
    prologue(7, 1522, 0, 24'hFF_FFFF, 400);

    send(verify_respond(0), 2, 1);
    send(verify_respond(1), 2, 1);
    bump(VERIFY_GOOD);
    bump(RESPOND_GOOD);
    send(verify_respond(0, 1, 59), 2);
    send(verify_respond(0, 1, 61), 2);
    send(verify_respond(0, 0), 2);
    send(verify_respond(1, 0), 2);
    send(verify_respond(1, 1, 100), 2);
    bump(VERIFY_BAD, 3);
    bump(RESPOND_BAD, 2);
    // a respond whose trailer is neither its mCRC nor its FCS
    p = verify_respond(1);
    p.trailer ^= 32'h0000_0001;
    p.build();
    send(p, 2);
    bump(RESPOND_BAD);
    // error-tagged verify with a good mCRC
    p = verify_respond(0);
    p.syms[p.syms.size() - 1] = {1'b1, CH_ERROR};
    send(p, 2);
    bump(VERIFY_BAD);
    bump(CODE_ERR);

    // between fragments of a preempted frame
    data = random_octets(300);
    fragment(data, 2, '{100, 100, 100}, frags);
    send(frags[0], 1);
    send(verify_respond(0), 1, 1);
    send(frags[1], 1);
    send(verify_respond(1), 1, 1);
    send(verify_respond(0), 1, 1);
    send(frags[2], release_words());
    expect_frame(1, data, ST_GOOD);
    bump(PRE_GOOD);
    bump(ASM_OK);
    bump(FRAG_RX, 2);
    bump(VERIFY_GOOD, 2);
    bump(RESPOND_GOOD);
    wait_line_empty();
    repeat (40) @(posedge clk);

    reg_read(A_STATUS, status);
    check(status[5:4] == 2'b11, $sformatf("STATUS 0x%08x after verify and respond", status));
    reg_write(A_STATUS, 32'h10);
    reg_read(A_STATUS, status);
    check(status[5:4] == 2'b10, $sformatf("STATUS 0x%08x after clearing bit 4", status));
    reg_write(A_STATUS, 32'h20);
    reg_read(A_STATUS, status);
    check(status[5:4] == 2'b00, $sformatf("STATUS 0x%08x after clearing bit 5", status));

    // detection disabled: no pulse, no count
    set_ctrl(32'h3);
    repeat (8) @(posedge clk);
    send(verify_respond(0), 2);
    send(verify_respond(1), 2);
    send(verify_respond(0, 0), 2);
    wait_line_empty();
    set_ctrl(32'h7);
    repeat (40) @(posedge clk);
    reg_read(A_STATUS, status);
    check(status[5:4] == 2'b00, $sformatf("STATUS 0x%08x with detection disabled", status));
    epilogue(release_words());
    check(verify_pulses == expected_counters[VERIFY_GOOD],
          $sformatf("%0d verify pulses, expected %0d", verify_pulses, expected_counters[VERIFY_GOOD]));
    check(respond_pulses == expected_counters[RESPOND_GOOD],
          $sformatf("%0d respond pulses, expected %0d", respond_pulses,
                    expected_counters[RESPOND_GOOD]));
    check(u_phy.verify_edges.size() == 0 && u_phy.respond_edges.size() == 0,
          "every good verify and respond pulsed");
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  task automatic test_registers();
    bit [31:0] value;
    bit error;
    bit [11:0] reg_addr[7] = '{A_ID, A_CTRL, A_MAX_LEN, A_TS_OFFSET, A_CONFIRM_WAIT,
                                A_RESUME_TIMEOUT, A_STATUS};
    bit [31:0] reg_reset[7] = '{32'h4D4D_5210, 32'h7, 1522, 0, 32'hFF_FFFF, 32'hFFFF, 0};
    bit [31:0] reg_mask[7] = '{0, 32'h7, 32'h3FFF, 32'hFFFF_FFFF, 32'hFF_FFFF, 32'hFF_FFFF, 0};
    bit [11:0] unmapped[6] = '{12'h020, 12'h024, 12'h0FC, 12'h174, 12'h200, 12'hFFC};

    // reset values, typed from the specification and cross-checked against the header
    check(mms_hdr_value("ID_VALUE") == 32'h4D4D_5210, "header ID value");
    check(mms_hdr_value("CTRL_RESET") == 32'h7, "header CTRL reset");
    check(mms_hdr_value("MAX_LEN_RESET") == 1522, "header MAX_LEN reset");
    check(mms_hdr_value("CONFIRM_WAIT_RESET") == 32'hFF_FFFF, "header CONFIRM_WAIT reset");
    check(mms_hdr_value("RESUME_TIMEOUT_RESET") == 32'hFFFF, "header RESUME_TIMEOUT reset");
    check(mms_hdr_value("CNT_NUM") == NUM_COUNTERS, "header counter count");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      counter_e which = counter_e'(i);
      check(mms_hdr_value({"CNT_", which.name()}) == i,
            $sformatf("header index of %s", which.name()));
    end

    foreach (reg_addr[i]) begin
      reg_read(reg_addr[i], value);
      check(value == reg_reset[i], $sformatf("reset value of 0x%03x is 0x%08x", reg_addr[i], value));
    end
    reg_read(A_CMD, value);
    check(value == 0, "CMD reads 0");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      reg_read(A_CNT_BASE + 12'(4 * i), value);
      check(value == 0, $sformatf("counter %0d resets to 0", i));
    end

    // read and write, back to back, reserved bits
    foreach (reg_addr[i]) begin
      bit [31:0] pattern;
      if (reg_mask[i] == 0) continue;
      for (int k = 0; k < 3; k++) begin
        pattern = (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : rnd();
        if (reg_addr[i] == A_CTRL) pattern |= 32'h1;
        reg_write(reg_addr[i], pattern);
        reg_read(reg_addr[i], value);
        check(value == (pattern & reg_mask[i]),
              $sformatf("0x%03x reads 0x%08x after writing 0x%08x", reg_addr[i], value, pattern));
      end
    end
    // paddr[1:0] is ignored
    reg_write(A_MAX_LEN | 12'h3, 1234);
    reg_read(A_MAX_LEN | 12'h2, value);
    check(value == 1234, "paddr[1:0] ignored");

    // pslverr cases
    foreach (unmapped[i]) begin
      u_apb.access(0, unmapped[i], 0, value, error);
      check(error && value == 0, $sformatf("read of unmapped 0x%03x", unmapped[i]));
      u_apb.access(1, unmapped[i], 32'hA5A5_A5A5, value, error);
      check(error, $sformatf("write to unmapped 0x%03x", unmapped[i]));
    end
    u_apb.access(1, A_ID, 32'h1234_5678, value, error);
    check(error, "write to ID gives pslverr");
    reg_read(A_ID, value);
    check(value == 32'h4D4D_5210, "ID unchanged by a write");
    u_apb.access(1, A_CNT_BASE + 8, 32'h55, value, error);
    check(error, "write to a counter gives pslverr");
    u_apb.access(0, A_CMD, 0, value, error);
    check(!error && value == 0, "CMD read returns 0 without error");

    // link fault status: now and sticky bits, W1C while the fault is present and after
    configure(7, 1522, 0, 24'hFF_FFFF, 400);
    fault_words(1, 4);
    idle_words(20);
    wait_line_empty();
    repeat (40) @(posedge clk);
    reg_read(A_STATUS, value);
    check(value[3:0] == 4'b0101, $sformatf("STATUS 0x%08x with a local fault", value));
    fault_words(2, 200);
    wait_words(100);
    reg_write(A_STATUS, 32'hC);
    reg_read(A_STATUS, value);
    check(value[3:0] == 4'b1010,
          $sformatf("STATUS 0x%08x after W1C while a remote fault is present", value));
    wait_line_empty();
    idle_words(200);
    wait_line_empty();
    repeat (40) @(posedge clk);
    reg_read(A_STATUS, value);
    check(value[3:0] == 4'b1000,
          $sformatf("STATUS 0x%08x after the faults ended", value));
    reg_write(A_STATUS, 32'hC);
    reg_read(A_STATUS, value);
    check(value[3:0] == 4'b0000, $sformatf("STATUS 0x%08x after W1C", value));

    // counters driven by traffic, then cleared
    send_express(80, 2);
    send_express(40, 2);
    send_preempted('{100, 100}, 1, release_words());
    wait_line_empty();
    repeat (60) @(posedge clk);
    read_counters();
    check(counters[EXP_GOOD] == 1 && counters[EXP_RUNT] == 1 && counters[PRE_GOOD] == 1
          && counters[ASM_OK] == 1 && counters[FRAG_RX] == 1,
          "counters after traffic");
    check(counters[LINK_FAULT] == 1,
          $sformatf("LINK_FAULT reads %0d", counters[LINK_FAULT]));
    reg_write(A_CMD, 1);
    foreach (expected_counters[i]) expected_counters[i] = 0;
    repeat (4) @(posedge clk);
    check_counters();
    expected_exp.delete();
    expected_pre.delete();
    check_pre_frames = 0;
    check_exp_frames = 0;
    epilogue(0);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic on each class, then a start word and an APB access in the
  // first cycle after the internal reset ends
  task automatic test_reset();
    bit [31:0] value;
    bit error;
    check_pre_frames = 0;
    check_exp_frames = 0;
    for (int cls = 0; cls < 2; cls++) begin
      mms_mpacket p;
      mms_mpacket frags[$];
      int taken;
      prologue(7, 1000 + cls, 0, 24'hFF_FFFF, 400);
      if (cls == 0) send(express(random_octets(800)), 2);
      else begin
        fragment(random_octets(800), 1, '{800}, frags);
        send(frags[0], 2);
      end
      // reset once the client has taken part of the frame
      taken = cls ? u_pre_sink.beats_taken : u_exp_sink.beats_taken;
      while ((cls ? u_pre_sink.beats_taken : u_exp_sink.beats_taken) < taken + 20) @(posedge clk);
      @(negedge clk);
      check(m_exp_tvalid === 1'b1 || m_pre_tvalid === 1'b1, "a beat on offer when reset hits");
      rst_n = 1'b0;
      u_phy.line_q.delete();
      repeat (rnd_range(1, 6)) begin
        @(negedge clk);
        check({m_exp_tlast, m_pre_tlast} === 2'b00,
              $sformatf("tlast %b in reset", {m_exp_tlast, m_pre_tlast}));
      end
      // rst_n rises before edge r; the start word is sampled at r + 2
      put_word({{3{CH_IDLE}}, CH_IDLE}, 4'hF);
      p = express(random_octets(90));
      send(p, 2, 1);
      rst_n = 1'b1;
      @(posedge clk);  // edge r
      @(posedge clk);  // edge r + 1
      measure_latency = 1;
      u_apb.access(0, A_ID, 0, value, error);
      check(value == 32'h4D4D_5210 && !error, "APB read in the first cycle after reset");
      check(u_apb.accesses > 0 && reset_release_edge != 0, "reset edge seen");
      wait_line_empty();
      repeat (60) @(posedge clk);
      measure_latency = 0;
      check(latency_count == cls + 1, "express frame after reset delivered");
      reg_read(A_MAX_LEN, value);
      check(value == 1522, "MAX_LEN back at its reset value");
      expected_exp.delete();
      foreach (expected_counters[i]) expected_counters[i] = 0;
      expected_counters[EXP_GOOD] = 1;
      check_counters();
      check(u_exp_sink.frames.size() != 0
            && u_exp_sink.frames[u_exp_sink.frames.size() - 1].data == p.data
            && u_exp_sink.frames[u_exp_sink.frames.size() - 1].status == ST_GOOD,
            "first frame after reset");
    end
    check(u_exp_sink.frames.size() == 2, "the express frame cut by reset was dropped");
    check(u_pre_sink.frames.size() == 0, "the preemptable frame cut by reset was dropped");
    epilogue(0);

    // open, pending and discarding, each between mPackets and inside one
    for (int state_kind = 0; state_kind < 3; state_kind++)
      for (int mid_mpacket = 0; mid_mpacket < 2; mid_mpacket++) reset_in_assembly(state_kind, mid_mpacket);
  endtask

  // Reset with the assembly state open (0), pending (1) or discarding (2), between
  // mPackets or inside one. The continuation sent after it must find idle.
  task automatic reset_in_assembly(int state_kind, bit mid_mpacket);
    mms_mpacket frags[$];
    octets_t data = random_octets(300);
    check_pre_frames = 1;
    check_exp_frames = 1;
    prologue(7, (state_kind == 2) ? 64 : 1522, 0, 24'hFF_FFFF, 400);
    fragment(data, state_kind, '{100, 100, 100}, frags);
    // a false final on the SMD-S leaves the frame pending
    if (state_kind == 1) begin
      frags[0].trailer ^= MCRC_MASK;
      frags[0].build();
    end
    send(frags[0], 2);
    wait_line_empty();
    repeat (20) @(posedge clk);
    // pending waits through an express frame; open and discarding take the next fragment
    if (mid_mpacket) begin
      mms_mpacket p = (state_kind == 1) ? express(random_octets(300)) : frags[1];
      send(p, 2);
      wait_inside_last(p, 2, 12);
    end

    @(negedge clk);
    rst_n = 1'b0;
    u_phy.line_q.delete();
    repeat (rnd_range(1, 6)) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    expected_exp.delete();
    expected_pre.delete();
    u_exp_sink.frames.delete();
    u_pre_sink.frames.delete();
    foreach (expected_counters[i]) expected_counters[i] = 0;

    configure(7, 1522, 0, 24'hFF_FFFF, 400);
    send(frags[(state_kind == 1) ? 1 : 2], 4);
    bump(SMD_ERR);
    bump(FRAG_RX);
    send_express(100, 2);
    send_preempted('{100, 100}, 3, 2);
    send_express(80, 2);
    epilogue(release_words());
  endtask

  // ---------------------------------------------------------------------------
  // Random mixed traffic; the checker predicts every frame, counter and pulse
  task automatic test_random();
    int frames = 0;
    int stress;
    void'($value$plusargs("stress=%d", stress));
    vr_marks_exact = !stress;
    check_pre_frames = 0;
    check_exp_frames = 0;
    if (stress) prologue(7, rnd_range(200, 1522), rnd_range(-1000, 1000), rnd_range(20, 400), rnd_range(100, 900));
    else prologue(7, rnd_range(200, 1522), rnd_range(-1000, 1000), rnd_range(300, 3000), 3000);
    foreach (expected_counters[i]) expected_counters[i] = -1;
    while (frames < 300) begin
      int action = rnd_range(0, 19);
      // configuration written while traffic runs (stress 1), or between bursts of
      // traffic with the line empty (stress 2)
      if (stress && chance(5)) begin
        if (stress == 2) wait_line_empty();
        case (rnd_range(0, 4))
          0: set_ctrl(chance(70) ? 32'h7 : 32'(rnd_range(0, 7)));
          1: reg_write(A_MAX_LEN, rnd_range(64, 1522));
          2: reg_write(A_CONFIRM_WAIT, rnd_range(0, 400));
          3: reg_write(A_RESUME_TIMEOUT, rnd_range(0, 900));
          default: reg_write(A_CMD, 1);
        endcase
        if (ctrl_value[0] == 0 && chance(50)) set_ctrl(7);
      end
      if (u_phy.line_q.size() > 3000) wait_words(1000);
      if (chance(8)) u_exp_sink.ready_percent = chance(15) ? 0 : rnd_range(10, 100);
      if (chance(8)) u_pre_sink.ready_percent = chance(15) ? 0 : rnd_range(10, 100);
      if (action < 6) begin
        mms_mpacket p = express(random_octets(rnd_range(1, 400)), chance(3));
        if (chance(10)) p.inject_burst(rnd_range(0, p.octet_count() * 8 - 8), rnd_range(1, 8));
        send(p, rnd_range(0, 3));
      end else if (action < 15) begin
        mms_mpacket frags[$];
        int sizes[$];
        int length = rnd_range(30, 1600);
        random_cuts(length, rnd_range(1, 7), chance(90) ? 60 : 1, sizes);
        fragment(random_octets(length), rnd_range(0, 3), sizes, frags);
        foreach (frags[i]) begin
          if (chance(4)) frags[i].inject_burst(rnd_range(0, frags[i].octet_count() * 8 - 8),
                                               rnd_range(1, 40));
          if (chance(2)) continue;
          send(frags[i], rnd_range(0, 2));
          if (chance(15)) send(verify_respond(chance(50), chance(90)), rnd_range(0, 2));
          if (chance(15)) send(express(random_octets(rnd_range(60, 200))), rnd_range(0, 2));
          if (chance(5)) idle_words(rnd_range(10, 1500));
        end
      end else if (action < 17) send(verify_respond(chance(50), chance(80)), rnd_range(0, 3));
      else if (action == 17) fault_words(rnd_range(1, 2), rnd_range(1, 3));
      else if (action == 18) begin
        octets_t body = random_octets(rnd_range(0, 12));
        send(raw(chance(50) ? PREAMBLE : smd_c(rnd()), byte'(rnd()), body), rnd_range(0, 2));
      end else begin
        wait_line_empty();
        reg_write(A_MAX_LEN, rnd_range(64, 1522));
        reg_write(A_TS_OFFSET, rnd_range(-999_999_999, 999_999_999));
      end
      frames++;
    end
    if (stress) begin
      wait_line_empty();
      set_ctrl(7);
      reg_write(A_CONFIRM_WAIT, 300);
      reg_write(A_RESUME_TIMEOUT, 1000);
      confirm_wait = 300;
      resume_timeout = 1000;
    end
    epilogue(release_words());
  endtask

  // Wait until the last mPacket queued (followed by gap idle words) has been on the
  // line for the given number of words
  task automatic wait_inside_last(mms_mpacket p, int gap, int words);
    int tail = (p.syms.size() + 3) / 4 + gap;
    while (u_phy.line_q.size() > tail - words) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Enables written around and inside mPackets
  task automatic test_enables();
    mms_mpacket p;
    mms_mpacket frags[$];
    octets_t data;
    prologue(7, 1522, 0, 24'hFF_FFFF, 400);

    // receive disabled: only fault status is kept
    set_ctrl(32'h6);
    repeat (8) @(posedge clk);
    send(express(random_octets(100)), 2);
    fragment(random_octets(100), 0, '{100}, frags);
    send(frags[0], 2);
    send(verify_respond(0), 2);
    fault_words(1, 3);
    idle_words(140);
    bump(LINK_FAULT);
    wait_line_empty();

    // receive disabled inside an express mPacket: it runs to its end
    set_ctrl(32'h7);
    repeat (8) @(posedge clk);
    p = express(random_octets(300));
    send(p, 2);
    expect_frame(0, p.data, ST_GOOD);
    bump(EXP_GOOD);
    wait_words(20);
    set_ctrl(32'h6);
    send(express(random_octets(80)), 2);
    wait_line_empty();
    set_ctrl(32'h7);
    repeat (8) @(posedge clk);

    // preemptable enable cleared while pending: unconfirmed, with runt when short
    for (int len = 100; len >= 40; len -= 60) begin
      data = random_octets(len);
      fragment(data, 1, '{len}, frags);
      send(frags[0], 2);
      wait_line_empty();
      set_ctrl(32'h5);
      repeat (40) @(posedge clk);
      set_ctrl(32'h7);
      repeat (8) @(posedge clk);
      expect_frame(1, data, (len < 60) ? (ST_UNCONF | ST_RUNT) : ST_UNCONF);
      bump(PRE_UNCONFIRMED);
      if (len < 60) bump(PRE_RUNT);
    end

    // cleared while discarding: back to idle, so the next SMD-C is an SMD error
    reg_write(A_MAX_LEN, 100);
    repeat (8) @(posedge clk);
    data = random_octets(300);
    fragment(data, 2, '{200, 100}, frags);
    send(frags[0], 2);
    wait_line_empty();
    set_ctrl(32'h5);
    repeat (40) @(posedge clk);
    set_ctrl(32'h7);
    reg_write(A_MAX_LEN, 1522);
    repeat (8) @(posedge clk);
    send(frags[1], 2);
    expect_frame(1, head(data, 100), ST_OVERSIZE);
    bump(PRE_OVERSIZE);
    bump(SMD_ERR);
    bump(FRAG_RX);
    wait_line_empty();

    // cleared inside a non-final SMD-C: the fragment is taken, then the frame closes
    data = random_octets(500);
    fragment(data, 3, '{100, 300, 100}, frags);
    send(frags[0], 2);
    send(frags[1], 2);
    wait_inside_last(frags[1], 2, 30);
    set_ctrl(32'h5);
    wait_line_empty();
    repeat (40) @(posedge clk);
    set_ctrl(32'h7);
    repeat (8) @(posedge clk);
    send(frags[2], 2);
    expect_frame(1, data, ST_ASM, 0);
    bump(ASM_ERR);
    bump(FRAG_RX, 2);
    bump(SMD_ERR);
    wait_line_empty();

    // cleared inside a final SMD-C: pending, then unconfirmed
    data = random_octets(400);
    fragment(data, 0, '{100, 300}, frags);
    send(frags[0], 2);
    send(frags[1], 2);
    wait_inside_last(frags[1], 2, 30);
    set_ctrl(32'h5);
    wait_line_empty();
    repeat (40) @(posedge clk);
    set_ctrl(32'h7);
    expect_frame(1, data, ST_UNCONF);
    bump(PRE_UNCONFIRMED);
    bump(FRAG_RX);
    epilogue(release_words());

    // PRE_EN cleared around the start of a final SMD-C, inside the window and outside it
    begin
      int offsets[$] = '{-6, -4, 1, 2, 3, 6, 7, 10};
      if (period == 1) begin
        foreach (offsets[i]) pre_en_window_case(offsets[i], i % 4);
        restart_at_period(10);
        prologue(7, 1522, 0, 24'hFF_FFFF, 400);
        offsets = '{-10, -4, 43, 60};
        for (int offset = 5; offset <= 25; offset++) offsets.push_back(offset);
      end else begin
        offsets = '{-4, 4 * period + 3};
        for (int offset = 1; offset <= 4 * period + 2; offset++) offsets.push_back(offset);
      end
      foreach (offsets[i]) pre_en_window_case(offsets[i], i % 4);
    end
  endtask

  // Reset, then run on at another strobe period. The period only changes under reset,
  // because the specification holds it constant while the block runs.
  task automatic restart_at_period(int new_period);
    wait_line_empty();
    repeat (60) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    period = new_period;
    latency_target = 4 * period + 2;
    u_phy.period = period;
    u_phy.phase = rnd_range(0, period - 1);
    repeat (rnd_range(3, 10)) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // An SMD-S fragment ends non-final, then PRE_EN is cleared by a write that completes
  // offset cycles after the start word of the final SMD-C is sampled. Either the SMD-C
  // keeps the old value (accepted, then the pending frame closes unconfirmed) or it takes
  // the new one (rejected as disabled, and the open frame closes with assembly error).
  task automatic pre_en_window_case(int offset, int frame_no);
    mms_mpacket frags[$];
    octets_t data = random_octets(200);
    int tail;
    int frames_before;
    longint signed start_edge = -1;
    longint signed seen_offset;
    bit old_value, new_value;
    longint old_counters[NUM_COUNTERS];
    longint new_counters[NUM_COUNTERS];
    string outcome;

    wait_line_empty();
    repeat (40) @(posedge clk);
    reg_write(A_CMD, 1);
    repeat (8) @(posedge clk);
    frames_before = u_pre_sink.frames.size();
    u_phy.start_edges.delete();
    fragment(data, frame_no, '{100, 100}, frags);
    send(frags[0], 12);
    send(frags[1], 4, 1);
    tail = (frags[1].syms.size() + 3) / 4 + 4;

    // A write called at a falling edge completes two edges later
    forever begin
      @(negedge clk);
      if (start_edge < 0) begin
        int m = 1;
        check(u_phy.line_q.size() >= tail, "SMD-C start word still queued when the write is aimed");
        while ((u_phy.count + m) % period != u_phy.phase) m++;
        start_edge = longint'(edge_no) + m + (u_phy.line_q.size() - tail) * period;
      end
      if (longint'(edge_no) + 2 >= start_edge + offset) break;
    end
    set_ctrl(32'h5);
    while (u_phy.start_edges.size() == 0) @(posedge clk);
    seen_offset = longint'(write_edge) - longint'(u_phy.start_edges[0]);
    check(seen_offset == offset,
          $sformatf("PRE_EN write completed %0d cycles after the SMD-C start word, aimed at %0d",
                    seen_offset, offset));

    wait_line_empty();
    repeat (40) @(posedge clk);
    set_ctrl(32'h7);
    repeat (8) @(posedge clk);
    while (!u_pre_sink.idle()) @(posedge clk);
    repeat (60) @(posedge clk);
    read_counters();

    foreach (old_counters[i]) begin
      old_counters[i] = 0;
      new_counters[i] = 0;
    end
    old_counters[FRAG_RX] = 1;
    old_counters[PRE_UNCONFIRMED] = 1;
    new_counters[SMD_ERR] = 1;
    new_counters[ASM_ERR] = 1;
    old_value = u_pre_sink.frames.size() == frames_before + 1;
    new_value = old_value;
    if (old_value) begin
      mms_frame f = u_pre_sink.frames[frames_before];
      old_value = f.status == ST_UNCONF && f.data == data;
      new_value = f.status == ST_ASM && f.data == head(data, 100);
    end
    foreach (counters[i]) begin
      if (counters[i] != old_counters[i]) old_value = 0;
      if (counters[i] != new_counters[i]) new_value = 0;
    end
    outcome = old_value ? "old value" : new_value ? "new value" : "neither";
    $display("%s: PRE_EN write %0d cycles after the SMD-C start word at strobe period %0d: %s",
             test_name, seen_offset, period, outcome);
    check(old_value || new_value,
          $sformatf("PRE_EN write %0d cycles after the SMD-C start word: outcome is neither the old nor the new value (FRAG_RX %0d, SMD_ERR %0d, ASM_ERR %0d, PRE_UNCONFIRMED %0d)",
                    seen_offset, counters[FRAG_RX], counters[SMD_ERR], counters[ASM_ERR],
                    counters[PRE_UNCONFIRMED]));
    if (seen_offset <= -4)
      check(new_value, $sformatf("PRE_EN write %0d cycles before the SMD-C start word must apply",
                                 -seen_offset));
    if (seen_offset > 4 * period + 2)
      check(old_value, $sformatf("PRE_EN write %0d cycles after the SMD-C start word must not apply",
                                 seen_offset));
  endtask

  // ---------------------------------------------------------------------------
  // mPackets of more than 65,535 data octets. A verify or respond is good only
  // with exactly 60 data octets, so one of 65,596 or 131,132 octets with its own
  // mCRC is bad and never pulses. Express and preemptable frames of that size
  // are cut at MAX_LEN like any other.
  task automatic test_long_mpackets();
    mms_mpacket frags[$];
    octets_t data;
    int cut;
    prologue(7, 16383, 0, 24'hFF_FFFF, 400);

    send(verify_respond(0, 1, 65_596), 2);
    send(verify_respond(1, 1, 131_132), 2);
    bump(VERIFY_BAD);
    bump(RESPOND_BAD);

    data = random_octets(65_592);
    cut  = cut_length(data.size(), 16383);
    send(express(data), 2);
    expect_frame(0, head(data, cut), ST_OVERSIZE);
    bump(EXP_OVERSIZE);

    // one SMD-S with the FCS, cut at the maximum and discarded to its end
    data = random_octets(70_000);
    fragment(data, 1, '{70_000}, frags);
    send(frags[0], release_words());
    expect_frame(1, head(data, cut), ST_OVERSIZE);
    bump(PRE_OVERSIZE);

    // normal traffic afterwards
    send(verify_respond(0), 2, 1);
    bump(VERIFY_GOOD);
    send_express(100, 2);
    send_preempted('{100, 80}, 2, release_words());
    epilogue(release_words());
    check(verify_pulses == 1 && respond_pulses == 0, $sformatf(
          "%0d verify and %0d respond pulses, only the 60-octet verify pulses", verify_pulses,
          respond_pulses));
  endtask

  // ---------------------------------------------------------------------------
  // Counter clear against an event, and two events on one counter
  task automatic test_counter_events();
    prologue(7, 1522, 0, 24'hFF_FFFF, 400);
    check_exp_frames = 0;
    clear_sweep(-4);

    // the same sweep at 2.5 Gb/s
    if (period == 1) begin
      restart_at_period(4);
      prologue(7, 1522, 0, 24'hFF_FFFF, 400);
      clear_sweep(-4 * period);
    end

    reg_write(A_CMD, 1);
    foreach (expected_counters[i]) expected_counters[i] = 0;
    repeat (8) @(posedge clk);

    // a rejected mPacket and then an SMD-C in idle at the minimum gap, every terminate lane
    for (int len = 60; len < 68; len++) begin
      octets_t body = random_octets(len);
      send(raw(PREAMBLE, 8'h33, body), 0);
      send(raw(smd_c(len), frag_count(0), random_octets(70)), 0);
      bump(SMD_ERR, 2);
      bump(FRAG_RX);
    end
    idle_words(4);
    epilogue(release_words());
  endtask

  // Counter clear completing from first_offset cycles before the terminate word of an
  // express frame to 40 cycles after it, at the current strobe period
  task automatic clear_sweep(int first_offset);
    bit [31:0] value;
    int reads[$];
    int first_zero = -1;
    for (int offset = first_offset; offset <= 40; offset++) begin
      longint unsigned start_edge;
      reg_write(A_CMD, 1);
      repeat (40) @(posedge clk);
      send(express(random_octets(60)), 2, 1);
      while (u_phy.start_edges.size() == 0) @(posedge clk);
      start_edge = u_phy.start_edges.pop_front();
      // the terminate word of 60 data octets is word 18 after the start word
      while (longint'(edge_no) + 2 < longint'(start_edge) + 18 * period + offset) @(posedge clk);
      reg_write(A_CMD, 1);
      repeat (60) @(posedge clk);
      reg_read(A_CNT_BASE + 4 * EXP_GOOD, value);
      reads.push_back(int'(value));
    end
    foreach (reads[i]) begin
      check(reads[i] <= 1, $sformatf("EXP_GOOD reads %0d after a clear", reads[i]));
      if (reads[i] == 0 && first_zero < 0) first_zero = i;
      if (first_zero >= 0) check(reads[i] == 0, "an event counted after the clear that followed it");
    end
    check(reads[0] == 1, "an event after the clear is counted");
    check(reads[reads.size() - 1] == 0, "an event 40 cycles before the clear is cleared");
    $display("%s: clear sweep at strobe period %0d, EXP_GOOD survives a clear up to %0d cycles after the terminate word",
             test_name, period, first_offset + first_zero - 1);
  endtask

  `include "mms_tb_campaign.svh"
  `include "mms_tb_fragment_end.svh"
  `include "mms_tb_expiry_line_errors.svh"

  task automatic run_test();
    case (test_name)
      "smoke": test_smoke();
      "latency": test_latency();
      "throughput": test_throughput();
      "line_errors": test_line_errors();
      "frame_errors": test_frame_errors();
      "buffer_full": test_buffer_full();
      "preemption": test_preemption();
      "line_error_frames": test_line_error_frames();
      "waits": test_waits();
      "verify": test_verify();
      "registers": test_registers();
      "reset": test_reset();
      "random": test_random();
      "campaign": test_campaign();
      "enables": test_enables();
      "counter_events": test_counter_events();
      "long_mpackets": test_long_mpackets();
      "oversize_fragment_end": test_oversize_fragment_end();
      "expiry_line_errors": test_expiry_line_errors();
      default: check(0, {"unknown test ", test_name});
    endcase
  endtask
