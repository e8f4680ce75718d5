// Error campaign: seeded bursts on preempted traffic, with our own record of what was sent

  class mms_sent_frame;
    octets_t payload;
    bit preemptable;
    bit damaged;         // a burst reached data or trailer octets
    bit header_damaged;  // a burst stayed inside the preamble and SMD octets
    int longest_burst;
    string bursts;
    int delivered_good;
  endclass

  mms_sent_frame sent_by_key[string];
  mms_sent_frame sent_frames[$];
  int bursts_by_length[6];  // 1-8, 9-16, 17-24, 25-32, 33-64, longer
  int mask_bursts_early, mask_bursts_late;

  function automatic string payload_key(octets_t payload);
    return $sformatf("%08x_%0d", crc32(payload), payload.size());
  endfunction

  function automatic void record_burst(mms_sent_frame frame, mms_mpacket p);
    int bucket;
    if (p.burst_bits == 0) return;
    bucket = (p.burst_bits <= 32) ? (p.burst_bits - 1) / 8 : (p.burst_bits <= 64) ? 4 : 5;
    bursts_by_length[bucket]++;
    if (p.burst_in_header && p.burst_pos + p.burst_bits <= 56) frame.header_damaged = 1;
    else frame.damaged = 1;
    if (p.burst_bits > frame.longest_burst) frame.longest_burst = p.burst_bits;
    frame.bursts = {frame.bursts, $sformatf(" %0d@%0d", p.burst_bits, p.burst_pos)};
  endfunction

  function automatic int burst_length();
    int pick = rnd_range(0, 99);
    if (pick < 80) return rnd_range(1, 32);
    if (pick < 95) return rnd_range(33, 64);
    return rnd_range(65, 400);
  endfunction

  function automatic void maybe_burst(mms_mpacket p, int percent);
    int span = p.octet_count() * 8;
    int where = rnd_range(0, 9);
    int len;
    if (!chance(percent)) return;
    len = burst_length();
    // a fifth of the bursts start in the header, a fifth in the trailer
    if (where < 2) p.inject_burst(rnd_range(0, 55), len);
    else if (where < 4) p.inject_burst(span - 32 + rnd_range(0, 31), len);
    else p.inject_burst(rnd_range(0, span - 1), len);
  endfunction

  function automatic mms_sent_frame new_record(octets_t payload, bit preemptable);
    mms_sent_frame frame = new();
    frame.payload = payload;
    frame.preemptable = preemptable;
    sent_frames.push_back(frame);
    sent_by_key[payload_key(payload)] = frame;
    return frame;
  endfunction

  task automatic campaign_express(int percent);
    octets_t data = random_octets(rnd_range(60, 300));
    mms_mpacket p = express(data);
    mms_sent_frame frame = new_record(data, 0);
    maybe_burst(p, percent);
    record_burst(frame, p);
    send(p, rnd_range(0, 2));
  endtask

  task automatic test_campaign();
    int target = 20000;
    int fragments_sent;
    int damaged_frames, detected_frames, header_only, undetected;
    int good_seen;
    int damaged_by_group[2];  // longest burst up to 32 bits, longer
    int detected_by_group[2];
    string undetected_list[$];
    int start_damage;
    int starts_damaged;
    void'($value$plusargs("fragments=%d", target));
    void'($value$plusargs("start_damage=%d", start_damage));
    check_pre_frames = 0;
    check_exp_frames = 0;
    prologue(7, 1522, 0, 300, 3000);
    foreach (expected_counters[i]) expected_counters[i] = -1;
    u_exp_sink.ready_percent = 100;
    u_pre_sink.ready_percent = 100;

    while (fragments_sent < target) begin
      mms_mpacket frags[$];
      int sizes[$];
      int length = chance(90) ? rnd_range(60, 500) : rnd_range(500, 1500);
      octets_t payload = random_octets(length);
      mms_sent_frame frame = new_record(payload, 1);
      int mask_at = -1;
      bit mask_late;
      if (u_phy.line_q.size() > 4000) wait_words(2000);
      random_cuts(length, rnd_range(1, 7), 60, sizes);
      fragment(payload, rnd_range(0, 3), sizes, frags);
      // the 16-bit burst that turns a non-final fragment's mCRC into the FCS
      if (frags.size() > 1 && chance(8)) begin
        mask_at = rnd_range(0, frags.size() - 2);
        mask_late = chance(50);
        frags[mask_at].trailer ^= MCRC_MASK;
        frags[mask_at].build();
        frags[mask_at].burst_bits = 16;
        frags[mask_at].burst_pos = 56 + 8 * frags[mask_at].data.size() + 16;
        if (mask_late) mask_bursts_late++;
        else mask_bursts_early++;
      end
      foreach (frags[i]) begin
        if (i != mask_at) maybe_burst(frags[i], 12);
        record_burst(frame, frags[i]);
        // the continuation after a false final loses its start character to an error
        if (mask_at >= 0 && i == mask_at + 1 && chance(start_damage)) begin
          frags[i].syms[0] = {1'b1, CH_ERROR};
          frame.damaged = 1;
          frame.bursts = {frame.bursts, " start"};
          starts_damaged++;
        end
        send(frags[i], rnd_range(0, 2));
        fragments_sent++;
        if (i == mask_at) idle_words(mask_late ? rnd_range(340, 600) : rnd_range(0, 250));
        if (i != frags.size() - 1) begin
          if (chance(15)) campaign_express(10);
          if (chance(8)) send(verify_respond(chance(50)), rnd_range(0, 2));
          if (chance(4)) idle_words(rnd_range(1, 400));
        end
      end
      if (chance(20)) campaign_express(10);
    end
    epilogue(release_words());

    // every good frame must be one that was sent, whole, once, and undamaged
    for (int stream = 0; stream < 2; stream++) begin
      mms_frame got[$];
      got = stream ? u_pre_sink.frames : u_exp_sink.frames;
      foreach (got[i]) begin
        string key;
        if (got[i].status != ST_GOOD) continue;
        good_seen++;
        key = payload_key(got[i].data);
        if (!sent_by_key.exists(key) || sent_by_key[key].payload != got[i].data) begin
          undetected++;
          undetected_list.push_back($sformatf("%s frame %0d: good status on data never sent",
                                              stream ? "preemptable" : "express", i));
        end else sent_by_key[key].delivered_good++;
      end
    end
    foreach (sent_frames[i]) begin
      if (sent_frames[i].damaged) begin
        int group = sent_frames[i].longest_burst <= 32 ? 0 : 1;
        damaged_by_group[group]++;
        if (sent_frames[i].delivered_good == 0) detected_by_group[group]++;
      end
      if (sent_frames[i].delivered_good > 1) begin
        undetected++;
        undetected_list.push_back($sformatf("frame %0d delivered good %0d times", i,
                                            sent_frames[i].delivered_good));
      end
      if (sent_frames[i].damaged) begin
        damaged_frames++;
        if (sent_frames[i].delivered_good == 0) detected_frames++;
        else begin
          undetected++;
          undetected_list.push_back($sformatf("frame %0d (%0d octets) good despite bursts%s",
                                              i, sent_frames[i].payload.size(),
                                              sent_frames[i].bursts));
        end
      end else if (sent_frames[i].header_damaged) header_only++;
    end

    $display("%s: %0d fragments, %0d frames, %0d good frames delivered", test_name,
             fragments_sent, sent_frames.size(), good_seen);
    $display("%s: bursts of 1-8 bits %0d, 9-16 %0d, 17-24 %0d, 25-32 %0d, 33-64 %0d, longer %0d",
             test_name, bursts_by_length[0], bursts_by_length[1], bursts_by_length[2],
             bursts_by_length[3], bursts_by_length[4], bursts_by_length[5]);
    $display("%s: mCRC-to-FCS bursts %0d with the continuation before the confirm wait, %0d after",
             test_name, mask_bursts_early, mask_bursts_late);
    if (start_damage > 0)
      $display("%s: continuations after a false final with the start character lost: %0d",
               test_name, starts_damaged);
    $display("%s: frames with data or trailer bursts %0d, detected %0d; header-only bursts %0d",
             test_name, damaged_frames, detected_frames, header_only);
    $display("%s: bursts of 32 bits or less: %0d of %0d damaged frames detected", test_name,
             detected_by_group[0], damaged_by_group[0]);
    $display("%s: longer bursts: %0d of %0d damaged frames detected", test_name,
             detected_by_group[1], damaged_by_group[1]);
    $display("%s: undetected patterns %0d", test_name, undetected);
    foreach (undetected_list[i]) $display("%s:   %s", test_name, undetected_list[i]);
    check(detected_by_group[0] == damaged_by_group[0], "every burst of 32 bits or less detected");
    check(undetected == 0, $sformatf("%0d damaged or unsent frames delivered good", undetected));
    check(fragments_sent >= target, "fragment target reached");
    check(bursts_by_length[0] + bursts_by_length[1] + bursts_by_length[2] + bursts_by_length[3] > 0
          && mask_bursts_early > 0 && mask_bursts_late > 0, "every burst kind injected");
  endtask
