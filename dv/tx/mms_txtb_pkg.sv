// Codes, frames and helpers of the transmit testbench
`timescale 1ns / 1ps
package mms_txtb_pkg;

  import "DPI-C" function int unsigned mms_crc32(
    input int unsigned crc,
    input byte unsigned data[],
    input int len
  );

  typedef byte unsigned octets_t[$];

  // Clause 99 and XGMII codes
  localparam byte unsigned SMD_E = 8'hD5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
  localparam byte unsigned PREAMBLE = 8'h55;
  localparam byte unsigned CH_IDLE = 8'h07;
  localparam byte unsigned CH_START = 8'hFB;
  localparam byte unsigned CH_TERM = 8'hFD;
  localparam byte unsigned CH_ERROR = 8'hFE;
  localparam int unsigned MCRC_MASK = 32'hFFFF_0000;
  localparam bit [35:0] IDLE_WORD = {4'hF, 32'h0707_0707};
  localparam bit [35:0] START_WORD = {4'h1, 32'h5555_55FB};
  localparam bit [35:0] ERROR_END_WORD = {4'hF, 32'h0707_FDFE};

  // Register map
  localparam bit [11:0] R_ID = 12'h000;
  localparam bit [11:0] R_CTRL = 12'h004;
  localparam bit [11:0] R_CMD = 12'h008;
  localparam bit [11:0] R_VERIFY_TIME = 12'h00C;
  localparam bit [11:0] R_VERIFY_LIMIT = 12'h010;
  localparam bit [11:0] R_START_WORDS = 12'h014;
  localparam bit [11:0] R_STATUS = 12'h018;
  localparam bit [11:0] R_HOLD_ADVANCE = 12'h01C;
  localparam bit [11:0] R_RELEASE_ADVANCE = 12'h020;
  localparam bit [11:0] R_GATE_CTRL = 12'h040;
  localparam bit [11:0] R_ADMIN_BASE_NS = 12'h044;
  localparam bit [11:0] R_ADMIN_BASE_SEC = 12'h048;
  localparam bit [11:0] R_ADMIN_CYCLE_TIME = 12'h04C;
  localparam bit [11:0] R_ADMIN_LIST_LEN = 12'h050;
  localparam bit [11:0] R_CNT_BASE = 12'h100;
  localparam bit [11:0] R_LIST_BASE = 12'h200;

  localparam bit [31:0] CTRL_TX_EN = 32'h1;
  localparam bit [31:0] CTRL_PRE_EN = 32'h2;
  localparam bit [31:0] CTRL_VERIFY_DIS = 32'h4;

  localparam int VSTAT_DISABLED = 0;
  localparam int VSTAT_INITIAL = 1;
  localparam int VSTAT_VERIFYING = 2;
  localparam int VSTAT_SUCCEEDED = 3;
  localparam int VSTAT_FAILED = 4;

  // Counters in register order
  typedef enum int {
    C_EXP_FRAMES,
    C_PRE_WHOLE,
    C_PRE_PREEMPTED,
    C_FRAG,
    C_HOLD,
    C_VERIFY,
    C_RESPOND,
    C_EXP_UNDERRUN,
    C_PRE_UNDERRUN,
    C_EXP_LEN_ERR,
    C_PRE_LEN_ERR,
    C_EXP_ABORT,
    C_PRE_ABORT,
    C_COMMIT_REFUSED,
    C_PRE_ABANDONED,
    C_TIME_JUMPS,
    C_NUM
  } counter_e;

  localparam int EXP = 0;
  localparam int PRE = 1;

  typedef enum int {
    K_E,
    K_S,
    K_C,
    K_V,
    K_R,
    K_NONE
  } kind_e;
  typedef enum int {
    END_FCS,
    END_MCRC,
    END_ABORT,
    END_ERROR,
    END_CUT,
    END_BAD
  } end_e;

  function automatic byte unsigned smd_s(int x);
    byte unsigned codes[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
    return codes[x&3];
  endfunction

  function automatic byte unsigned smd_c(int x);
    byte unsigned codes[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
    return codes[x&3];
  endfunction

  // Index of a code in a four-code table, -1 if absent
  function automatic int code_index(byte unsigned code, bit continuation);
    for (int i = 0; i < 4; i++) if ((continuation ? smd_c(i) : smd_s(i)) == code) return i;
    return -1;
  endfunction

  // Seeded generator, shared by the testbenches, with this bench's own seed mixing
  import mms_tb_random_pkg::*;
  export mms_tb_random_pkg::rnd;
  export mms_tb_random_pkg::rnd_range;
  export mms_tb_random_pkg::chance;

  function automatic void rng_seed(int unsigned seed);
    rng_seed_with(seed, 32'h6A09_E667, 64'hBB67_AE85_84CA_A73B);
  endfunction

  // zlib crc32 over count octets of q from index from. Verilator passes no
  // dynamic array to an open-array argument, so the octets go in fixed chunks.
  function automatic int unsigned crc_of(const ref octets_t q, input int from, input int count,
                                         input int unsigned seed = 0);
    byte unsigned chunk[256];
    int unsigned crc = seed;
    int done = 0;
    while (done < count) begin
      int n = (count - done > 256) ? 256 : count - done;
      for (int i = 0; i < n; i++) chunk[i] = q[from+done+i];
      crc = mms_crc32(crc, chunk, n);
      done += n;
    end
    return crc;
  endfunction

  function automatic int keep_octets(bit [3:0] keep);
    case (keep)
      4'h1: return 1;
      4'h3: return 2;
      4'h7: return 3;
      4'hF: return 4;
      default: return 0;
    endcase
  endfunction

  // One client frame with its beats and what happened to them
  class txtb_frame;
    int id;
    int cls;
    int epoch;
    octets_t data;
    int len_field;
    bit abort;
    bit [31:0] beat_data[$];
    bit [3:0] beat_keep[$];
    bit beat_last[$];
    bit [15:0] beat_user[$];
    longint take_edge[$];
    int lerr_beat = -1;
    int pause_beat = -1;
    int pause_cycles;
    longint not_before;
    // filled by the scoreboard
    int sent_octets;
    int fragments;
    bit started;
    bit finished;
    bit abandoned;
    bit broken;
    bit whole_e;
    longint last_word_cycle = -1;
    longint w0_cycle = -1;
    longint w0_taken = -1;
    longint offer_edge = -1;

    // Beats for the octets in data, last beat at the end, length field L
    function void build(int length);
      int count = data.size();
      len_field = length;
      beat_data.delete();
      beat_keep.delete();
      beat_last.delete();
      beat_user.delete();
      for (int i = 0; i < count; i += 4) begin
        bit [31:0] word = '0;
        int n = (count - i >= 4) ? 4 : count - i;
        for (int lane = 0; lane < n; lane++) word[8*lane+:8] = data[i+lane];
        beat_data.push_back(word);
        beat_keep.push_back(4'((1 << n) - 1));
        beat_last.push_back(i + 4 >= count);
        beat_user.push_back(i == 0 ? 16'(length & 16'h3FFF) : 16'(rnd()) & 16'h7FFF);
      end
      set_abort(abort);
      find_length_error();
    endfunction

    function void set_abort(bit value);
      int last = beat_user.size() - 1;
      abort = value;
      if (last >= 0) beat_user[last][15] = value;
      // tuser[14] and the bits of other beats are ignored by the block
      if (last >= 0) beat_user[last][14] = rnd() & 1;
    endfunction

    // First length-error beat, by the rules of the client stream
    function void find_length_error();
      int total = 0;
      lerr_beat = -1;
      foreach (beat_data[i]) begin
        bit last = beat_last[i];
        if (i == 0 && beat_user[0][13:0] == 0) lerr_beat = i;
        else if (!last && beat_keep[i] != 4'hF) lerr_beat = i;
        else if (last && keep_octets(beat_keep[i]) == 0) lerr_beat = i;
        else begin
          total += keep_octets(beat_keep[i]);
          if (last && total != beat_user[0][13:0]) lerr_beat = i;
          if (!last && total >= beat_user[0][13:0]) lerr_beat = i;
        end
        if (lerr_beat >= 0) break;
      end
    endfunction

    function int beats();
      return beat_data.size();
    endfunction

    // Beats that carry line data: up to the length-error beat or the last beat
    function int used_beats();
      return (lerr_beat >= 0) ? lerr_beat : beats();
    endfunction

    function bit dropped();
      return lerr_beat == 0;
    endfunction

    function int padded_length();
      return (len_field < 60) ? 60 : len_field;
    endfunction

    // Octets on the line in order, padding included, for a frame without length error
    function octets_t line_data();
      octets_t q;
      for (int i = 0; i < len_field && i < data.size(); i++) q.push_back(data[i]);
      while (q.size() < padded_length()) q.push_back(8'h00);
      return q;
    endfunction

    // Octet i of the line data; beats past the length carry their own octets
    function byte unsigned line_octet(int i);
      if (i < data.size() && i < len_field) return data[i];
      if (lerr_beat >= 0 && i < data.size()) return data[i];
      return 8'h00;
    endfunction

    function longint taken(int beat);
      return (beat < take_edge.size()) ? take_edge[beat] : -1;
    endfunction

    function string name();
      string kind = "preemptable";
      if (cls == EXP) kind = "express";
      return $sformatf("%s frame %0d (L %0d)", kind, id, len_field);
    endfunction
  endclass

  // One mPacket as the line monitor decoded it
  class txtb_mpacket;
    kind_e kind = K_NONE;
    int frame_no;
    int frag_no;
    octets_t data;
    end_e end_kind;
    int unsigned trailer;
    int term_lane;
    longint decision[$];  // decision cycle of each word, W0 first
    int taken_step[$];  // step index at which each word was taken
    longint w0_taken_cycle;
    longint term_taken_cycle;

    function longint w0_decision();
      return decision[0];
    endfunction

    function longint last_decision();
      return decision[decision.size()-1];
    endfunction

    function string name();
      string k[6] = '{"SMD-E", "SMD-S", "SMD-C", "verify", "respond", "headless"};
      return $sformatf(
          "%s mPacket (x %0d, f %0d, %0d data octets) chosen in cycle %0d",
          k[kind],
          frame_no,
          frag_no,
          data.size(),
          decision[0]
      );
    endfunction
  endclass

endpackage
