// Oversize cuts at the end of a fragment, included in mms_tb

  typedef enum int {
    CUT_THEN_REST,
    CUT_THEN_TIMEOUT,
    CUT_THEN_START,
    CUT_AT_FINAL
  } cut_tail_e;

  // The cut frame as the client took it, and the good frame sent after it
  task automatic check_cut_frame(string label, int first, octets_t data, int length,
                                 bit [3:0] keep);
    mms_frame cut;
    int seen = u_pre_sink.frames.size() - first;
    check(seen == 2, $sformatf("%s: %0d preemptable frames delivered, expected the cut frame and the next one",
                               label, seen));
    if (seen < 1) return;
    cut = u_pre_sink.frames[first];
    check(cut.beats == (length + 3) / 4,
          $sformatf("%s: cut frame has %0d beats, expected %0d", label, cut.beats,
                    (length + 3) / 4));
    check(cut.last_keep == keep,
          $sformatf("%s: last beat tkeep 0x%h, expected 0x%h", label, cut.last_keep, keep));
    check(cut.status == ST_OVERSIZE,
          $sformatf("%s: cut frame status %s, expected 0x08", label, hex_status(cut.status)));
    check(cut.data == head(data, length),
          $sformatf("%s: cut frame carries %0d octets, expected the first %0d of the frame",
                    label, cut.data.size(), length));
    if (seen < 2) return;
    check(u_pre_sink.frames[first+1].status == ST_GOOD,
          $sformatf("%s: next frame status %s, expected good", label,
                    hex_status(u_pre_sink.frames[first+1].status)));
  endtask

  // sizes gives every fragment's data octets, and the frame is cut at the end of fragment
  // cut_at, leaving length octets. What follows the cut fragment is chosen by tail.
  task automatic fragment_end_case(string label, int max_len, int sizes[$], int cut_at,
                                   int length, bit [3:0] keep, cut_tail_e tail, int frame_no);
    mms_mpacket frags[$];
    octets_t data;
    int total = 0;
    int first = u_pre_sink.frames.size();
    int sent = cut_at + 1;

    $display("%s: case %s", test_name, label);
    set_max_len(max_len);
    foreach (sizes[i]) total += sizes[i];
    data = random_octets(total);
    fragment(data, frame_no, sizes, frags);
    if (tail == CUT_AT_FINAL) begin
      frags[cut_at].trailer ^= MCRC_MASK;
      frags[cut_at].build();
    end
    if (tail == CUT_THEN_REST || tail == CUT_AT_FINAL) sent = frags.size();
    for (int i = 0; i < sent; i++) send(frags[i], 3);
    expect_frame(1, head(data, length), ST_OVERSIZE);
    bump(PRE_OVERSIZE);
    bump(FRAG_RX, sent - 1);

    // After a cut at a final verdict the assembly state is idle, so every later SMD-C of
    // the frame is an SMD error.
    if (tail == CUT_AT_FINAL) bump(SMD_ERR, sent - 1 - cut_at);
    if (tail == CUT_THEN_TIMEOUT) idle_words(release_words());

    send_preempted('{60, 56}, frame_no + 1, release_words());
    settle_pre();
    check_cut_frame(label, first, data, length, keep);
    check_case_counters();
  endtask

  task automatic test_oversize_fragment_end();
    prologue(7, 1522, 0, 24'hFF_FFFF, 300);

    fragment_end_case("60 + 61 at 124", 124, '{60, 61, 100}, 1, 121, 4'h1, CUT_THEN_REST, 0);
    fragment_end_case("60 + 62 at 125", 125, '{60, 62, 100}, 1, 122, 4'h3, CUT_THEN_REST, 1);
    fragment_end_case("60 + 63 at 126", 126, '{60, 63, 100}, 1, 123, 4'h7, CUT_THEN_REST, 2);

    // middle fragments of 1 to 3 octets on a frame at the limit
    for (int k = 1; k <= 3; k++)
      fragment_end_case($sformatf("120 + %0d at 124", k), 124, '{120, k, 100}, 1, 120 + k,
                        4'((1 << k) - 1), CUT_THEN_REST, k);
    fragment_end_case("118 + 1 + 2 at 124", 124, '{118, 1, 2, 100}, 2, 121, 4'h1,
                      CUT_THEN_REST, 3);

    // the SMD-S mPacket itself ends past the limit
    fragment_end_case("121 at 124", 124, '{121, 100}, 0, 121, 4'h1, CUT_THEN_REST, 0);

    // the rest of the frame lost: the cut frame has already closed, so neither the resume
    // timeout nor the next SMD-S closes it again
    fragment_end_case("60 + 61 at 124, then the timeout", 124, '{60, 61, 100}, 1, 121, 4'h1,
                      CUT_THEN_TIMEOUT, 1);
    fragment_end_case("60 + 61 at 124, then an SMD-S", 124, '{60, 61, 100}, 1, 121, 4'h1,
                      CUT_THEN_START, 2);

    fragment_end_case("60 + 61 final at 124", 124, '{60, 61, 100}, 1, 121, 4'h1, CUT_AT_FINAL,
                      3);

    // 121 + 4 does not pass 125, so the residue is carried and the next full beat is cut
    fragment_end_case("60 + 61 at 125", 125, '{60, 61, 100}, 2, 124, 4'hF, CUT_THEN_REST, 0);

    set_max_len(1522);
    epilogue(release_words());
  endtask
