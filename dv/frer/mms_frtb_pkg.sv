// Frames, the seeded generator and the path model of the replication and elimination testbench
`timescale 1ns / 1ps
package mms_frtb_pkg;

  `include "mms_frer_defs.vh"

  typedef byte unsigned octets_t[$];

  // Seeded generator, shared by the testbenches, with this bench's own seed mixing
  import mms_tb_random_pkg::*;
  export mms_tb_random_pkg::rnd;
  export mms_tb_random_pkg::rnd_range;
  export mms_tb_random_pkg::chance;

  function automatic void rng_seed(int unsigned seed);
    rng_seed_with(seed, 32'h6A09_E667, 64'hD1B5_4A32_D192_ED03);
  endfunction

  // Own generator of one source or sink, seeded from +seed= and its instance name
  class frtb_random extends mms_tb_random;
    function new(string path);
      super.new(name_hash(path), plusarg_seed(), 64'hA54F_F53A_5F1D_36F1);
    endfunction

    static function bit [31:0] name_hash(string path);
      bit [31:0] hash = 32'h811C_9DC5;
      int start = 0;
      foreach (path[i]) if (path[i] == ".") start = i + 1;
      for (int i = start; i < path.len(); i++) hash = (hash ^ path[i]) * 32'h0100_0193;
      return hash;
    endfunction

    static function int unsigned plusarg_seed();
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      return seed;
    endfunction
  endclass

  function automatic int beats_of(int octets);
    return (octets + 3) / 4;
  endfunction

  // One frame as a source sends it or a monitor saw it
  class frtb_frame;
    int id;
    byte unsigned data[$];
    bit [7:0] status = 8'h01;
    bit [63:0] ts;
    bit abort;
    int len_field = -1;
    // a beat sent with a tkeep that breaks the format (s_gen only)
    int bad_keep_beat = -1;
    bit [3:0] bad_keep;
    longint not_before;
    // the last beat waits for this cycle
    longint last_not_before;
    // what the talker meant, for messages only
    int stream = -1;
    int seq = -1;
    // edges at which a monitor saw the beats taken
    longint first_edge;
    longint key_edge;
    longint last_edge;

    function automatic int beats();
      return beats_of(data.size());
    endfunction

    function automatic bit [31:0] beat_data(int b);
      bit [31:0] word = '0;
      for (int lane = 0; lane < 4; lane++)
      if (4 * b + lane < data.size()) word[8*lane+:8] = data[4*b+lane];
      return word;
    endfunction

    function automatic bit [3:0] beat_keep(int b);
      int left = data.size() - 4 * b;
      if (left >= 4) return 4'hF;
      return 4'((1 << left) - 1);
    endfunction

    function automatic frtb_frame copy();
      frtb_frame f = new();
      f.id = id;
      f.data = data;
      f.status = status;
      f.ts = ts;
      f.abort = abort;
      f.len_field = len_field;
      f.bad_keep_beat = bad_keep_beat;
      f.bad_keep = bad_keep;
      f.stream = stream;
      f.seq = seq;
      return f;
    endfunction

    function automatic string describe();
      return $sformatf("frame %0d (%0d octets, stream %0d, seq %0d)", id, data.size(), stream, seq);
    endfunction
  endclass

  // Null stream identification key of a frame: {DA, VLAN present, VID}
  function automatic bit [FR_KEY_W-1:0] make_key(bit [47:0] da, bit vlan, bit [11:0] vid);
    return {da, vlan, vlan ? vid : 12'd0};
  endfunction

  function automatic bit frame_vlan(const ref byte unsigned data[$]);
    return data.size() >= 16 && data[12] == 8'h81 && data[13] == 8'h00;
  endfunction

  function automatic bit [FR_KEY_W-1:0] frame_key(const ref byte unsigned data[$]);
    bit [47:0] da;
    bit vlan = frame_vlan(data);
    for (int i = 0; i < 6; i++) da[47-8*i-:8] = data[i];
    return make_key(da, vlan, vlan ? {data[14][3:0], data[15]} : 12'd0);
  endfunction

  // Frame with a header of our choice and random payload; length counts the
  // VLAN tag and the R-TAG
  function automatic frtb_frame build_frame(bit [47:0] da, bit vlan, bit [11:0] vid, bit has_tag,
                                            bit [15:0] seq, int length);
    frtb_frame f = new();
    for (int i = 0; i < length; i++) f.data.push_back(8'(rnd()));
    for (int i = 0; i < 6 && i < length; i++) f.data[i] = da[47-8*i-:8];
    if (vlan) begin
      if (length > 12) f.data[12] = 8'h81;
      if (length > 13) f.data[13] = 8'h00;
      if (length > 14) f.data[14] = {f.data[14][7:4], vid[11:8]};
      if (length > 15) f.data[15] = vid[7:0];
    end else if (length > 13 && f.data[12] == 8'h81 && f.data[13] == 8'h00) f.data[13] = 8'h01;
    if (has_tag) begin
      int p = vlan ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
      byte unsigned tag[6] = '{8'hF1, 8'hC1, 8'h00, 8'h00, seq[15:8], seq[7:0]};
      for (int i = 0; i < 6; i++) if (p + i < length) f.data[p+i] = tag[i];
      f.seq = seq;
    end else begin
      int p = vlan ? FR_RTAG_POS_VLAN : FR_RTAG_POS;
      if (p + 1 < length && f.data[p] == 8'hF1 && f.data[p+1] == 8'hC1) f.data[p+1] = 8'hC2;
    end
    f.ts = {rnd(), rnd()};
    return f;
  endfunction

  // One line path: delay, loss, duplication, reordering and bad status
  // Cover notes from the model, the path models and the monitors. The cover
  // module of the coverage build turns notes on and drains them after every edge.
  localparam int NOTE_DECISION = 0;
  localparam int NOTE_RX_DROP = 1;
  localparam int NOTE_GEN_DROP = 2;
  localparam int NOTE_RCV_OUT = 3;
  localparam int NOTE_GEN_OUT = 4;
  localparam int NOTE_RESET = 5;
  localparam int NOTE_INSTALL = 6;
  localparam int NOTE_DISCARD = 7;
  localparam int NOTE_PATH = 8;

  // Decisions of a receive frame event
  localparam int DEC_UNMATCHED = 0;
  localparam int DEC_TAKE_ANY = 1;
  localparam int DEC_IN_ORDER = 2;
  localparam int DEC_AHEAD = 3;
  localparam int DEC_BEHIND = 4;
  localparam int DEC_DUPLICATE = 5;
  localparam int DEC_ROGUE = 6;
  localparam int DEC_TAGLESS_PASS = 7;
  localparam int DEC_TAGLESS = 8;
  localparam int DEC_ENC_ERR = 9;

  typedef struct {
    int kind;
    int a;
    int b;
    int c;
    int d;
  } frtb_note;

  bit notes_on;
  frtb_note notes[$];

  function automatic void cover_note(int kind, int a = 0, int b = 0, int c = 0, int d = 0);
    frtb_note n;
    if (!notes_on) return;
    n.kind = kind;
    n.a = a;
    n.b = b;
    n.c = c;
    n.d = d;
    notes.push_back(n);
  endfunction

  class frtb_path;
    string name;
    bit enabled = 1;
    int delay_min = 0;
    int delay_max = 0;
    int loss_percent = 0;
    int dup_percent = 0;
    int reorder_percent = 0;
    int reorder_max = 4;
    int far_percent = 0;
    int far_min = 40;
    int far_max = 80;
    int bad_percent = 0;
    int frames_in;
    int lost;
    int duplicated;
    int reordered;
    int far_reordered;
    int made_bad;

    // Frames waiting for their release, in release order of their slot
    frtb_frame held[$];
    longint due[$];
    int held_back[$];

    function new(string name);
      this.name = name;
    endfunction

    // Delays keep the path's order; only held-back frames overtake
    longint last_due;

    function automatic void insert(frtb_frame f, longint at, int back);
      if (back == 0) begin
        if (at < last_due) at = last_due;
        last_due = at;
      end
      held.push_back(f);
      due.push_back(at);
      held_back.push_back(back);
    endfunction

    // A frame handed to the path at cycle now
    function automatic void offer(frtb_frame f, longint now);
      frtb_frame copy_frame;
      if (!enabled) return;
      frames_in++;
      if (chance(loss_percent)) begin
        lost++;
        cover_note(NOTE_PATH, name == "B", 1);
        return;
      end
      copy_frame = f.copy();
      copy_frame.ts = {rnd(), rnd()};
      if (chance(bad_percent)) begin
        copy_frame.status = 8'(rnd()) & 8'hFE;
        made_bad++;
        cover_note(NOTE_PATH, name == "B", 2);
      end
      if (chance(far_percent)) begin
        insert(copy_frame, now, rnd_range(far_min, far_max));
        far_reordered++;
        cover_note(NOTE_PATH, name == "B", 3);
      end else if (chance(reorder_percent)) begin
        insert(copy_frame, now, rnd_range(1, reorder_max));
        reordered++;
        cover_note(NOTE_PATH, name == "B", 4);
      end else begin
        insert(copy_frame, now + rnd_range(delay_min, delay_max), 0);
        cover_note(NOTE_PATH, name == "B", 0);
      end
      if (chance(dup_percent)) begin
        frtb_frame twin = f.copy();
        twin.ts = {rnd(), rnd()};
        insert(twin, now + rnd_range(delay_min, delay_max) + rnd_range(0, 200), 0);
        duplicated++;
        cover_note(NOTE_PATH, name == "B", 5);
      end
    endfunction

    // Frames due by now, oldest first. A frame held back by k waits until k
    // later frames have left the path, or until the path has been quiet.
    function automatic void release_due(longint now, bit flush, ref frtb_frame out[$]);
      int i = 0;
      while (i < held.size()) begin
        if (held_back[i] == 0 && due[i] <= now) begin
          out.push_back(held[i]);
          held.delete(i);
          due.delete(i);
          held_back.delete(i);
          for (int j = 0; j < held.size(); j++) if (held_back[j] > 0) held_back[j]--;
        end else if (held_back[i] > 0 && (flush || now - due[i] > 20_000)) begin
          held_back[i] = 0;
          due[i] = now;
        end else i++;
      end
    endfunction

    function automatic bit empty();
      return held.size() == 0;
    endfunction

    function automatic string summary();
      return $sformatf(
          "path %s: %0d in, %0d lost, %0d duplicated, %0d reordered, %0d far, %0d bad",
          name,
          frames_in,
          lost,
          duplicated,
          reordered,
          far_reordered,
          made_bad
      );
    endfunction
  endclass

endpackage
