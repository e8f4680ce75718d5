// Wait expiries that fall inside a run of line errors, included in mms_tb

  typedef enum int {
    RUN_EXPRESS_ERROR,
    RUN_DATA,
    RUN_ALIGN_SKIP,
    RUN_ERROR_CHARS
  } error_run_e;

  // Every kind of run is at least 370 accepted words long
  task automatic line_error_run(error_run_e kind);
    case (kind)
      // An express mPacket of 1,500 data octets that an error character ends early. Its
      // remaining data words and its terminate word are line errors.
      RUN_EXPRESS_ERROR: begin
        mms_mpacket p = express(random_octets(1500));
        int at = rnd_range(8, 31);
        syms_t syms = p.syms;
        syms[8+at] = {1'b1, CH_ERROR};
        put_syms(syms);
        expect_frame(0, head(p.data, at - 4), ST_FCS | ST_RUNT | ST_PHY);
        bump(EXP_FCS_ERR);
        bump(EXP_RUNT);
        bump(EXP_PHY_ERR);
        bump(CODE_ERR);
      end
      RUN_DATA: repeat (400) put_word(rnd(), 4'h0);
      RUN_ALIGN_SKIP: begin
        put_word({8'h55, CH_START, 8'h55, 8'h55}, 4'b0100);
        repeat (400) put_word(rnd(), 4'h0);
        bump(ALIGN_ERR);
      end
      RUN_ERROR_CHARS: repeat (400) put_word({4{CH_ERROR}}, 4'hF);
      default: ;
    endcase
  endtask

  // An open frame of 100 octets whose resume timeout falls inside the run. The frame
  // closes with assembly error, and its continuation then finds idle.
  task automatic timeout_in_run(string label, error_run_e kind, int frame_no);
    mms_mpacket frags[$];
    octets_t data = random_octets(300);
    int first = u_pre_sink.frames.size();
    int seen;

    $display("%s: case %s", test_name, label);
    fragment(data, frame_no, '{100, 200}, frags);
    send(frags[0], 10);
    line_error_run(kind);
    idle_words(1);
    send(frags[1], 3);
    expect_frame(1, head(data, 100), ST_ASM);
    bump(PRE_TIMEOUT);
    bump(ASM_ERR);
    bump(SMD_ERR);
    bump(FRAG_RX);

    send_preempted('{100}, frame_no + 1, release_words());
    settle_pre();
    seen = u_pre_sink.frames.size() - first;
    check(seen == 2, $sformatf("%s: %0d preemptable frames delivered, expected 2", label, seen));
    if (seen >= 1) begin
      mms_frame closed = u_pre_sink.frames[first];
      check(closed.status == ST_ASM && closed.beats == 25 && closed.data == head(data, 100),
            $sformatf("%s: frame left with %0d beats and status %s, expected 25 beats and 0x40",
                      label, closed.beats, hex_status(closed.status)));
    end
    if (seen >= 2)
      check(u_pre_sink.frames[first+1].status == ST_GOOD,
            $sformatf("%s: next frame status %s, expected good", label,
                      hex_status(u_pre_sink.frames[first+1].status)));
    check_case_counters();
  endtask

  // A frame cut at MAX_LEN 100 in its SMD-S leaves discarding at the resume timeout inside
  // the run, so the continuation that follows is an SMD-C in idle.
  task automatic discard_end_in_run(string label, error_run_e kind, int frame_no);
    mms_mpacket frags[$];
    octets_t data = random_octets(300);
    int first = u_pre_sink.frames.size();
    int seen;

    $display("%s: case %s", test_name, label);
    set_max_len(100);
    fragment(data, frame_no, '{200, 100}, frags);
    send(frags[0], 10);
    line_error_run(kind);
    idle_words(1);
    send(frags[1], 3);
    expect_frame(1, head(data, 100), ST_OVERSIZE);
    bump(PRE_OVERSIZE);
    bump(SMD_ERR);
    bump(FRAG_RX);

    send_preempted('{80}, frame_no + 1, release_words());
    settle_pre();
    set_max_len(1522);
    seen = u_pre_sink.frames.size() - first;
    check(seen == 2, $sformatf("%s: %0d preemptable frames delivered, expected 2", label, seen));
    check_case_counters();
  endtask

  task automatic test_expiry_line_errors();
    prologue(7, 1522, 0, 24'hFF_FFFF, 300);

    timeout_in_run("open, express mPacket ended by an error character", RUN_EXPRESS_ERROR, 0);
    timeout_in_run("open, data words", RUN_DATA, 1);
    timeout_in_run("open, words ignored after an alignment error", RUN_ALIGN_SKIP, 2);
    discard_end_in_run("discarding, express mPacket ended by an error character",
                       RUN_EXPRESS_ERROR, 3);
    discard_end_in_run("discarding, error characters", RUN_ERROR_CHARS, 0);

    epilogue(release_words());
  endtask
