// Installs and DEFAULT_PORTS writes around an s_gen frame, and STRIP writes while frames wait
`define FRTB_REVIEW

// Outcome of an s_gen frame around an install of its entry, from the table
// of the Installs section
localparam int REVIEW_NEW = 0;
localparam int REVIEW_UNMATCHED = 1;
localparam int REVIEW_FREE = 2;
localparam int REVIEW_OLD = 3;

// Edges of the last s_gen frame's beat 3 and last beat, of the last
// GEN_INSTALL and CTRL writes, and the m_rcv beats taken before the CTRL write
longint review_gen_key = -1;
longint review_gen_last = -1;
longint review_install = -1;
longint review_ctrl = -1;
longint review_rcv_beats;
longint review_ctrl_beats = -1;
bit review_ctrl_take;
int review_gen_beat;
always @(posedge clk) begin
  longint e;
  e = cycle + 1;
  if (rst_n !== 1'b1) review_gen_beat = 0;
  else begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) begin
      if ({paddr[11:2], 2'b00} == FR_REG_GEN_INSTALL) review_install = e;
      if ({paddr[11:2], 2'b00} == FR_REG_CTRL) begin
        review_ctrl = e;
        review_ctrl_beats = review_rcv_beats;
        review_ctrl_take = m_rcv_tvalid === 1'b1 && m_rcv_tready === 1'b1;
      end
    end
    if (m_rcv_tvalid === 1'b1 && m_rcv_tready === 1'b1) review_rcv_beats++;
    if (s_gen_tvalid === 1'b1 && s_gen_tready === 1'b1) begin
      if (review_gen_beat == 3) review_gen_key = e;
      if (s_gen_tlast === 1'b1) begin
        review_gen_last = e;
        review_gen_beat = 0;
      end else review_gen_beat++;
    end
  end
end

// Install at edge w = k + offset, where edge k takes beat 3 and edge
// k + beats - 4 the last beat. A frame of fewer than 4 beats is not swept.
function automatic int review_gen_class(int offset, int beats);
  if (offset <= 0) return REVIEW_NEW;
  if (offset <= beats - 4) return REVIEW_UNMATCHED;
  if (offset == beats - 3) return REVIEW_FREE;
  return REVIEW_OLD;
endfunction

function automatic string review_class_name(int kind);
  case (kind)
    REVIEW_NEW: return "new entry";
    REVIEW_UNMATCHED: return "unmatched";
    REVIEW_FREE: return "old stream or unmatched";
    default: return "old stream";
  endcase
endfunction

// A frame as m_a or m_b must carry it, tagged with seq or untagged
function automatic frtb_expect review_gen_form(frtb_frame f, bit with_tag, bit [15:0] seq);
  frtb_expect e = new();
  e.data = f.data;
  e.len_field = f.data.size();
  if (with_tag) begin
    int p = frame_vlan(f.data) ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
    byte unsigned tag[6] = '{8'hF1, 8'hC1, 8'h00, 8'h00, seq[15:8], seq[7:0]};
    for (int i = FR_RTAG_LEN - 1; i >= 0; i--) e.data.insert(p, tag[i]);
    e.len_field += FR_RTAG_LEN;
  end
  e.what = $sformatf("%0d octets %s", f.data.size(),
                     with_tag ? $sformatf("tagged, seq %0d", seq) : "untagged");
  return e;
endfunction

// One outcome: dropped for a length error, or sent on ports as form
class review_outcome;
  bit len_err;
  bit unmatched;
  bit [1:0] ports;
  frtb_expect form;
  int seq_after;
  int sent_after;
endclass

// The outcome the specification gives to the swept frame. The old stream
// has mask A and B and its next GenSeqNum is 1, the new entry has mask A
// alone (or is removed), and DEFAULT_PORTS is B.
function automatic review_outcome review_expected(frtb_frame f, int kind, bit valid);
  review_outcome r = new();
  int length = f.data.size();
  bit matched = kind == REVIEW_OLD || (kind == REVIEW_NEW && valid);
  r.unmatched = !matched;
  r.len_err   = length > FR_MAX_LEN || (matched && length > FR_GEN_TAGGED_MAX);
  if (r.len_err) r.ports = 0;
  else if (!matched) r.ports = 2'b10;
  else r.ports = kind == REVIEW_OLD ? 2'b11 : 2'b01;
  r.form = review_gen_form(f, matched, kind == REVIEW_OLD ? 16'd1 : 16'd0);
  // an install after the commit restarts the stream
  r.seq_after = (kind == REVIEW_NEW && valid && !r.len_err) ? 1 : 0;
  r.sent_after = r.seq_after;
  return r;
endfunction

// The trial's frames on m_a and m_b against one outcome
function automatic bit review_seen_is(review_outcome r, bit report);
  bit ok = 1;
  for (int port = 0; port < 2; port++) begin
    int want = r.ports[port] ? 1 : 0;
    string why = "";
    if (seen_out[1+port].size() != want)
      why = $sformatf("%0d frames, %0d expected", seen_out[1+port].size(), want);
    else if (want == 1) why = frame_diff(1 + port, seen_out[1+port][0], r.form);
    if (why != "") begin
      ok = 0;
      if (report) check(0, $sformatf("%s: %s", port ? "m_b" : "m_a", why));
    end
  end
  return ok;
endfunction

// Counters that tell the outcome apart, read and held against the model
task automatic review_gen_counters();
  reg_check(FR_REG_CNT_BASE + 12'(4 * FR_CNT_GEN_LEN_ERR));
  reg_check(FR_REG_CNT_BASE + 12'(4 * FR_CNT_GEN_UNMATCHED));
  reg_check(FR_REG_CNT_BASE + 12'(4 * FR_CNT_GEN_FRAMES));
  reg_check(FR_REG_STREAM + 12'(8));
  reg_check(FR_REG_STREAM + 12'(12));
  reg_check(FR_REG_GEN_TABLE);
  reg_check(FR_REG_GEN_TABLE + 12'(8));
endtask

int review_len_err;
int review_unmatched;
bit review_calibrating;

// One frame of length octets, with the install of entry 0 at edge k + offset.
// calibration is the offset seen when the frame may start at the write.
task automatic review_gen_trial(int length, int offset, bit valid, int calibration,
                                output int seen);
  frtb_frame f;
  longint base;
  int beats = beats_of(length);
  int kind;
  int ambiguous_before;
  bit [31:0] value;
  review_outcome want;
  review_outcome other;
  string what;

  // Old stream: mask A and B, and one frame committed so that it goes on with 1
  install_gen(0, gen_da[0], gen_vlan[0], gen_vid[0], 2'b11);
  send_gen(host_frame(0, 60));
  dir_drain(10);
  dir_wait_out();

  // New entry staged: the same key with mask A, installed at the chosen edge
  reg_write(FR_REG_GEN_DA_HI, 32'(gen_da[0][47:32]));
  reg_write(FR_REG_GEN_DA_LO, gen_da[0][31:0]);
  reg_write(FR_REG_GEN_VLAN,
            32'(gen_vid[0]) | 32'(gen_vlan[0]) << FR_VLAN_PRESENT | 32'(2'b01) << FR_VLAN_MASK_LSB);
  seen_out[1].delete();
  seen_out[2].delete();
  f = host_frame(0, length);
  base = cycle + beats + 80;
  f.not_before = base + calibration - offset;
  kind = review_gen_class(offset, beats);

  // The free case is checked here against both outcomes
  if (kind == REVIEW_FREE) begin
    compare_out[1] = 0;
    compare_out[2] = 0;
  end
  keep_seen = 1;
  ambiguous_before = model.ambiguous;
  send_gen(f);
  wait_until(base);
  reg_write(FR_REG_GEN_INSTALL, 32'(valid) << FR_INSTALL_VALID);
  while (!u_src_gen.idle()) @(posedge clk);
  wait_cycles(4);
  seen = int'(review_install - review_gen_key);
  kind = review_gen_class(seen, beats);
  what = $sformatf(
      "%0d octets, install%s at lookup %s%0d (last beat at lookup + %0d)",
      length,
      valid ? "" : " with valid clear",
      seen < 0 ? "- " : "+ ",
      seen < 0 ? -seen : seen,
      beats - 4
  );
  if (!review_calibrating)
    check(seen == offset, $sformatf(
          "%s: the install comes at lookup + %0d as intended", what, offset));

  // The model's decision against the table
  want = review_expected(f, kind, valid);
  if (kind != REVIEW_FREE)
    check(
        model.last_gen_committed == !want.len_err &&
          (want.len_err || model.last_gen_ports == want.ports) &&
          (want.len_err || model.last_gen_length == want.form.len_field),
        $sformatf(
        "%s: the model gives the %s outcome (committed %0d, ports %b, length %0d)",
        what,
        review_class_name(
            kind
        ),
        model.last_gen_committed,
        model.last_gen_ports,
        model.last_gen_length
        ));
  if (trace) $display("%0d review: %s, %s", cycle, what, review_class_name(kind));

  if (kind != REVIEW_FREE) begin
    dir_wait_out();
    check(model.ambiguous == ambiguous_before, $sformatf(
          "%s: the model finds the outcome fixed", what));
    check(review_seen_is(want, 1), $sformatf(
          "%s: %s, %s on ports %b",
          what,
          review_class_name(
              kind
          ),
          want.len_err ? "dropped" : want.form.what,
          want.ports
          ));
  end else begin
    // Old stream or unmatched: whichever the ports show, the model follows
    bit as_old, as_unmatched;
    wait_cycles(beats + 60);
    other = review_expected(f, REVIEW_UNMATCHED, valid);
    want = review_expected(f, REVIEW_OLD, valid);
    as_old = review_seen_is(want, 0);
    as_unmatched = review_seen_is(other, 0);
    if (want.len_err) begin
      // both drop only above 2,000 octets; otherwise GEN_LEN_ERR tells them apart
      reg_read(FR_REG_CNT_BASE + 12'(4 * FR_CNT_GEN_LEN_ERR), value);
      if (as_old && as_unmatched) as_unmatched = 0;
      else if (as_old) as_old = value == model.port_cnt[FR_CNT_GEN_LEN_ERR];
    end
    check(as_old || as_unmatched, $sformatf(
          "%s: the old stream (%s on ports %b) or unmatched (%s on ports %b)",
          what,
          want.len_err ? "dropped" : want.form.what,
          want.ports,
          other.len_err ? "dropped" : other.form.what,
          other.ports
          ));
    $display("%s: %s, seen %s", run_name, what,
             as_old ? "as the old stream" : as_unmatched ? "as unmatched" : "as neither");
    // The model took the old stream; it is set to what was seen
    if (!want.len_err) begin
      model.expect_a.delete();
      model.expect_b.delete();
    end
    if (as_unmatched) begin
      if (want.len_err) model.port_cnt[FR_CNT_GEN_LEN_ERR]--;
      if (!other.len_err) model.port_cnt[FR_CNT_GEN_UNMATCHED]++;
      want = other;
    end
    for (int port = 0; port < 2; port++)
    if (want.ports[port]) model.port_cnt[port?FR_CNT_B_SENT : FR_CNT_A_SENT]++;
    model.ambiguous = ambiguous_before;
    compare_out[1]  = 1;
    compare_out[2]  = 1;
    gen_held.delete();
    gen_position = '{a_beats_seen, b_beats_seen};
  end
  keep_seen = 0;
  seen_out[1].delete();
  seen_out[2].delete();

  // Counters against the table and the model
  if (want.len_err) review_len_err++;
  else if (want.unmatched) review_unmatched++;
  dir_expect_port(FR_CNT_GEN_LEN_ERR, review_len_err, what);
  dir_expect_port(FR_CNT_GEN_UNMATCHED, review_unmatched, what);
  dir_expect_reg(FR_REG_STREAM + 12'(8), want.seq_after, {what, ", GEN_SEQ of stream 0"});
  dir_expect_reg(FR_REG_STREAM + 12'(12), want.sent_after, {what, ", GEN_SENT of stream 0"});
  review_gen_counters();
endtask

// Installs of generation entry 0 swept over the life of a frame that hit it:
// before the first beat, the first beats, the lookup, the middle, the last
// beat, the free edge after it, the commit and after
task automatic review_gen_install(int lengths[$], bit removal);
  int calibration;
  int seen;
  dir_quiet_setup();
  set_ctrl(1, 1, 1, 2'b10);
  wait_cycles(4);
  review_calibrating = 1;
  review_gen_trial(60, 0, 1, 0, calibration);
  review_calibrating = 0;
  $display("%s: a frame free to start at the write takes beat 3 %0d edges after the install",
           run_name, -calibration);
  foreach (lengths[i]) begin
    int n = beats_of(lengths[i]) - 4;
    int offsets[$] = '{-10, -4, -3, -2, -1, 0, 1, 2, n / 2, n - 1, n, n + 1, n + 2, n + 3, n + 4};
    foreach (offsets[j]) review_gen_trial(lengths[i], offsets[j], 1, calibration, seen);
    if (removal)
      foreach (offsets[j]) review_gen_trial(lengths[i], offsets[j], 0, calibration, seen);
  end
endtask

// DEFAULT_PORTS changed from A to B at edge e + offset, where edge e takes
// the last beat of an unmatched frame. The commit at e + 2 takes the value
// after e + 1, so B up to offset 1, A from offset 3, and offset 2 is free.
// timing is the offset seen for a 60-octet frame free to start at the write.
task automatic review_default_trial(int length, int offset, int timing, output int seen);
  frtb_frame f;
  longint base;
  int beats = beats_of(length);
  int ambiguous_before;
  review_outcome want = new();
  review_outcome other = new();
  string what;
  set_ctrl(1, 1, 1, 2'b01);
  wait_cycles(4);
  seen_out[1].delete();
  seen_out[2].delete();
  f = dir_unmatched(length);
  base = cycle + beats + 80;
  f.not_before = base + timing - offset + 14 - (beats - 1);
  keep_seen = 1;
  ambiguous_before = model.ambiguous;
  if (offset == 2) begin
    compare_out[1] = 0;
    compare_out[2] = 0;
  end
  send_gen(f);
  wait_until(base);
  set_ctrl(1, 1, 1, 2'b10);
  while (!u_src_gen.idle()) @(posedge clk);
  wait_cycles(4);
  seen = int'(review_ctrl - review_gen_last);
  what = $sformatf(
      "%0d-octet unmatched frame, DEFAULT_PORTS written at last beat %s%0d",
      length,
      seen < 0 ? "- " : "+ ",
      seen < 0 ? -seen : seen
  );
  if (!review_calibrating)
    check(seen == offset, $sformatf(
          "%s: the write comes at last beat + %0d as intended", what, offset));
  want.ports  = seen <= 2 ? 2'b10 : 2'b01;
  want.form   = review_gen_form(f, 0, 0);
  other.ports = 2'b01;
  other.form  = want.form;
  if (seen != 2) begin
    dir_wait_out();
    check(model.ambiguous == ambiguous_before, {what, ": the model finds the outcome fixed"});
    check(review_seen_is(want, 1), $sformatf("%s: sent on ports %b", what, want.ports));
  end else begin
    bit on_new, on_old;
    wait_cycles(beats + 60);
    on_new = review_seen_is(want, 0);
    on_old = review_seen_is(other, 0);
    check(on_new || on_old, {what, ": sent on A or on B"});
    $display("%s: %s, seen on %s", run_name, what, on_new ? "B" : on_old ? "A" : "neither");
    // The model kept A; it is set to what was seen
    model.expect_a.delete();
    model.expect_b.delete();
    if (on_new) model.port_cnt[FR_CNT_B_SENT]++;
    else model.port_cnt[FR_CNT_A_SENT]++;
    model.ambiguous = ambiguous_before;
    compare_out[1]  = 1;
    compare_out[2]  = 1;
    gen_held.delete();
    gen_position = '{a_beats_seen, b_beats_seen};
  end
  keep_seen = 0;
  seen_out[1].delete();
  seen_out[2].delete();
endtask

task automatic review_gen_default();
  int timing;
  int seen;
  int lengths[3] = '{60, 5, 1};
  dir_quiet_setup();
  review_calibrating = 1;
  review_default_trial(60, 0, 0, timing);
  review_calibrating = 0;
  foreach (lengths[i])
    for (int offset = -3; offset <= 4; offset++)
      review_default_trial(lengths[i], offset, timing, seen);
  dir_expect_port(FR_CNT_GEN_UNMATCHED, 25, "every frame unmatched");
endtask

// STRIP written while passed frames wait for m_rcv, m_rcv_tready held low.
// The frames in m_rcv order are X (x_len octets, unmatched), mids (a
// positive length is a tagged frame of stream 0, a negative one an unmatched
// frame), then probes (tagged frames of stream 0). taken is the number of
// m_rcv beats taken before the write, or -1 for a write before any frame
// arrives. With late set, the frames after X arrive after the write. With
// review_overlap at 0 or more, the write is issued that many cycles after
// the taken beats start, so that it lands among them.
int review_seq;
int review_overlap = -1;

function automatic int review_head(int lengths[$], int taken);
  int beats = 0;
  foreach (lengths[i]) begin
    beats += beats_of(lengths[i] < 0 ? -lengths[i] : lengths[i]);
    if (taken < beats) return i;
  end
  return lengths.size();
endfunction

task automatic review_take_beats(int count);
  longint start_beats;
  @(negedge clk);
  start_beats = review_rcv_beats;
  if (count > 0) begin
    u_sink_rcv.hold_low = 0;
    repeat (count) @(negedge clk);
    u_sink_rcv.hold_low = 1;
    @(negedge clk);
  end
  wait_cycles(2);
  check(review_rcv_beats - start_beats == count, $sformatf(
        "%0d m_rcv beats taken before the write, %0d wanted", review_rcv_beats - start_beats, count
        ));
endtask

task automatic review_strip_case(string label, int x_len, int mids[$], int probes[$], int taken,
                                 bit late, bit old_strip);
  int lengths[$];
  bit with_tag[$];
  frtb_frame frames[$];
  int head;
  int first;
  string what;

  // Frames in m_rcv order
  lengths.push_back(-x_len);
  foreach (mids[i]) lengths.push_back(mids[i]);
  foreach (probes[i]) lengths.push_back(probes[i]);
  foreach (lengths[i]) begin
    with_tag.push_back(lengths[i] > 0);
    if (lengths[i] > 0) begin
      frames.push_back(dir_tagged(0, review_seq, lengths[i]));
      review_seq++;
    end else frames.push_back(dir_unmatched(-lengths[i]));
  end
  if (!late || taken < 0) first = lengths.size();
  else first = 1;
  head = taken < 0 ? -2 : review_head(lengths, taken);
  what = $sformatf("%s (STRIP %0d to %0d)", label, old_strip, !old_strip);

  set_ctrl(1, 1, old_strip, 2'b11);
  wait_cycles(4);
  u_sink_rcv.hold_low = 1;
  wait_cycles(4);
  seen_out[0].delete();
  keep_seen = 1;

  if (taken < 0) set_ctrl(1, 1, !old_strip, 2'b11);
  for (int i = 0; i < first; i++) send_a(frames[i]);
  if (taken >= 0) begin
    longint start_beats;
    dir_drain(60);
    check(m_rcv_tvalid === 1'b1, {what, ": X waits on m_rcv"});
    start_beats = review_rcv_beats;
    if (review_overlap < 0) begin
      review_take_beats(taken);
      set_ctrl(1, 1, !old_strip, 2'b11);
      check(review_rcv_beats == review_ctrl_beats, $sformatf(
            "%s: no m_rcv beat taken up to the write at edge %0d", what, review_ctrl));
    end else begin
      fork
        begin
          repeat (review_overlap) @(negedge clk);
          set_ctrl(1, 1, !old_strip, 2'b11);
        end
        review_take_beats(taken);
      join
      // the frame whose beat is taken at the write's edge is still in progress there
      head = review_head(lengths, int'(review_ctrl_beats - start_beats));
      what = $sformatf(
          "%s, %0d beats taken before the write%s",
          what,
          review_ctrl_beats - start_beats,
          review_ctrl_take ? " and one at its edge" : ""
      );
      $display("%s: %s", run_name, what);
    end
    for (int i = first; i < lengths.size(); i++) send_a(frames[i]);
  end
  dir_drain(20);
  u_sink_rcv.hold_low = 0;
  dir_wait_out();

  // Each frame's length on m_rcv from the STRIP row: the frame in progress
  // at the write and the one after it either value, later ones the new one
  check(seen_out[0].size() == lengths.size(), $sformatf(
        "%s: %0d of %0d frames left m_rcv", what, seen_out[0].size(), lengths.size()));
  foreach (seen_out[0][i]) begin
    int length = lengths[i] < 0 ? -lengths[i] : lengths[i];
    int got = seen_out[0][i].user[0][13:0];
    int want_old = (with_tag[i] && old_strip) ? length - FR_RTAG_LEN : length;
    int want_new = (with_tag[i] && !old_strip) ? length - FR_RTAG_LEN : length;
    if (i >= lengths.size()) break;
    if (i < head)
      check(got == want_old, $sformatf(
            "%s: frame %0d (%0d octets%s) leaves as %0d octets, %0d expected",
            what,
            i,
            length,
            with_tag[i] ? ", tagged" : "",
            got,
            want_old
            ));
    else if (i <= head + 1)
      check(got == want_old || got == want_new, $sformatf(
            "%s: frame %0d (%0d octets%s) leaves as %0d octets, %0d or %0d expected",
            what,
            i,
            length,
            with_tag[i] ? ", tagged" : "",
            got,
            want_old,
            want_new
            ));
    else
      check(got == want_new, $sformatf(
            "%s: frame %0d (%0d octets%s) leaves as %0d octets, %0d expected",
            what,
            i,
            length,
            with_tag[i] ? ", tagged" : "",
            got,
            want_new
            ));
  end
  keep_seen = 0;
  seen_out[0].delete();
endtask

task automatic review_strip_wait(bit reverse);
  bit old_strip = !reverse;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);

  // X's first beat taken: X + 3 starts after X and X + 1
  review_strip_case("X of 16 octets in progress, X + 3 of 26", 16, '{-4, -4}, '{26}, 1, 0,
                    old_strip);
  review_strip_case("X in progress, more probes", 16, '{-4, -4}, '{26, 27, 31, 200}, 1, 0,
                    old_strip);

  // The write before X arrives, with X presented but not taken, and later in X
  review_strip_case("write before X", 16, '{-4, -4}, '{26, 30}, -1, 0, old_strip);
  review_strip_case("X presented, none taken", 16, '{-4, -4}, '{26, 30}, 0, 0, old_strip);
  review_strip_case("X of 40 octets, 5 beats taken", 40, '{-4, -4}, '{26, 30}, 5, 0, old_strip);
  review_strip_case("X of 16 octets, its last beat taken", 16, '{-4, -4}, '{26, 30}, 4, 0,
                    old_strip);
  review_strip_case("X of 400 octets in progress", 400, '{-4, -4}, '{26}, 1, 0, old_strip);

  // Longer and shorter frames between X and the probes
  review_strip_case("tagged frames after X", 16, '{30, 60}, '{26, 100}, 1, 0, old_strip);
  review_strip_case("long tagged frames after X", 16, '{300, 1000}, '{26, 2000}, 1, 0, old_strip);
  review_strip_case("one-octet frames after X", 16, '{-1, -2, -3}, '{26}, 1, 0, old_strip);
  review_strip_case("one short frame after X", 16, '{-4}, '{26, 26}, 1, 0, old_strip);
  review_strip_case("no frame between X and the probes", 16, '{}, '{26, 26, 26}, 1, 0, old_strip);

  // The frames after X arrive after the write
  review_strip_case("X alone waits", 16, '{-4, -4}, '{26}, 1, 1, old_strip);
  review_strip_case("X alone waits, probes follow", 16, '{}, '{26, 26, 30}, 1, 1, old_strip);
endtask

// The write lands at each edge while the first six beats are taken: X of
// four beats, two one-beat frames, then the probes
task automatic review_strip_take(bit reverse);
  bit old_strip = !reverse;
  dir_quiet_setup();
  install_rcv(0, rcv_da[0], rcv_vlan[0], rcv_vid[0]);
  wait_cycles(4);
  for (int delay = 0; delay <= 8; delay++) begin
    review_overlap = delay;
    review_strip_case($sformatf("write issued %0d cycles into the take", delay), 16, '{-4, -4},
                      '{26, 26, 26}, 6, 0, old_strip);
    review_strip_case($sformatf("write issued %0d cycles into the take, tagged", delay), 16,
                      '{30, 24}, '{26, 26}, 6, 0, old_strip);
  end
  review_overlap = -1;
endtask

task automatic run_review(input string name, output bit found);
  found = 1;
  case (name)
    "review_gen_install_short": review_gen_install('{60}, 1);
    "review_gen_install_limit": review_gen_install('{1993, 1994, 1995, 1998}, 0);
    "review_gen_install_max": review_gen_install('{2000, 2001}, 0);
    "review_strip_wait": review_strip_wait(0);
    "review_strip_wait_on": review_strip_wait(1);
    "review_gen_default": review_gen_default();
    "review_strip_take": review_strip_take(0);
    "review_strip_take_on": review_strip_take(1);
    default: found = 0;
  endcase
endtask
