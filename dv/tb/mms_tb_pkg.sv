// Stimulus types and the link-partner mPacket builder for the top-level testbench
package mms_tb_pkg;

  import "DPI-C" function int unsigned mms_crc32_octet(
    input int unsigned crc,
    input byte unsigned octet
  );
  import "DPI-C" function int unsigned mms_hdr_value(input string name);

  // Clause 99 and XGMII codes, as the interface specification gives them
  localparam byte unsigned SMD_E = 8'hD5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
  localparam byte unsigned PREAMBLE = 8'h55;
  localparam byte unsigned CH_IDLE = 8'h07;
  localparam byte unsigned CH_START = 8'hFB;
  localparam byte unsigned CH_TERM = 8'hFD;
  localparam byte unsigned CH_ERROR = 8'hFE;
  localparam byte unsigned CH_SEQ = 8'h9C;
  localparam int unsigned MCRC_MASK = 32'hFFFF_0000;

  localparam byte unsigned ST_GOOD = 8'h01;
  localparam byte unsigned ST_FCS = 8'h02;
  localparam byte unsigned ST_RUNT = 8'h04;
  localparam byte unsigned ST_OVERSIZE = 8'h08;
  localparam byte unsigned ST_PHY = 8'h10;
  localparam byte unsigned ST_TRUNC = 8'h20;
  localparam byte unsigned ST_ASM = 8'h40;
  localparam byte unsigned ST_UNCONF = 8'h80;

  function automatic byte unsigned smd_s(int x);
    byte unsigned codes[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
    return codes[x & 3];
  endfunction

  function automatic byte unsigned smd_c(int x);
    byte unsigned codes[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
    return codes[x & 3];
  endfunction

  function automatic byte unsigned frag_count(int f);
    return smd_s(f);
  endfunction

  typedef byte unsigned octets_t[$];
  typedef bit [8:0] sym_t;  // {control, octet}
  typedef sym_t syms_t[$];

  // Counter indices, in register order
  typedef enum int {
    EXP_GOOD, EXP_FCS_ERR, EXP_RUNT, EXP_OVERSIZE, EXP_PHY_ERR, EXP_TRUNC, EXP_DROP,
    PRE_GOOD, PRE_FCS_ERR, PRE_RUNT, PRE_OVERSIZE, PRE_PHY_ERR, PRE_TRUNC, PRE_DROP,
    PRE_UNCONFIRMED, PRE_TIMEOUT, SMD_ERR, ASM_ERR, ASM_OK, FRAG_RX,
    VERIFY_GOOD, VERIFY_BAD, RESPOND_GOOD, RESPOND_BAD,
    ALIGN_ERR, CODE_ERR, BAD_PREAMBLE, SHORT, LINK_FAULT, NUM_COUNTERS
  } counter_e;

  // Seeded generator, shared by the testbenches, with this bench's own seed mixing
  import mms_tb_random_pkg::*;
  export mms_tb_random_pkg::rnd;
  export mms_tb_random_pkg::rnd_range;
  export mms_tb_random_pkg::chance;

  function automatic void rng_seed(int unsigned seed);
    rng_seed_with(seed, 32'h9E37_79B9, 64'hD1B5_4A32_D192_ED03);
  endfunction

  function automatic int unsigned crc32(octets_t octets, int unsigned start = 0);
    int unsigned crc = start;
    foreach (octets[i]) crc = mms_crc32_octet(crc, octets[i]);
    return crc;
  endfunction

  function automatic octets_t random_octets(int len);
    octets_t q;
    repeat (len) q.push_back(byte'(rnd()));
    return q;
  endfunction

  function automatic octets_t le32(int unsigned value);
    octets_t q;
    for (int i = 0; i < 4; i++) q.push_back(value[8*i+:8]);
    return q;
  endfunction

  // One mPacket as the link partner sends it
  class mms_mpacket;
    string kind;  // E, S, C, V, R or raw
    int frame_no;
    int frag_no;
    byte unsigned lane2 = PREAMBLE;
    byte unsigned lane3 = SMD_E;
    octets_t data;
    int unsigned trailer;
    bit has_trailer = 1;
    bit terminate = 1;
    syms_t syms;
    int burst_bits;  // length of the injected burst, 0 if none
    int burst_pos;   // bit offset from the first preamble octet
    bit burst_in_header;

    function void build();
      syms.delete();
      syms.push_back({1'b1, CH_START});
      repeat (5) syms.push_back({1'b0, PREAMBLE});
      syms.push_back({1'b0, lane2});
      syms.push_back({1'b0, lane3});
      foreach (data[i]) syms.push_back({1'b0, data[i]});
      if (has_trailer)
        for (int i = 0; i < 4; i++) syms.push_back({1'b0, trailer[8*i+:8]});
      if (terminate) syms.push_back({1'b1, CH_TERM});
    endfunction

    // Octets between the start and the terminate character
    function int octet_count();
      return syms.size() - 1 - (terminate ? 1 : 0);
    endfunction

    // Flip a burst of len wire bits (first and last always), octets sent lsb first
    function void inject_burst(int pos, int len);
      int span = octet_count() * 8;
      if (len > span) len = span;
      if (pos + len > span) pos = span - len;
      if (pos < 0) pos = 0;
      burst_bits = len;
      burst_pos = pos;
      burst_in_header = pos < 56;
      for (int b = 0; b < len; b++) begin
        int octet = 1 + (pos + b) / 8;
        int bit_no = (pos + b) % 8;
        if (b == 0 || b == len - 1 || rnd() % 2) syms[octet][bit_no] = ~syms[octet][bit_no];
      end
    endfunction
  endclass

  function automatic mms_mpacket express(octets_t data, bit mcrc = 0);
    mms_mpacket p = new();
    p.kind = "E";
    p.data = data;
    p.lane3 = SMD_E;
    p.trailer = crc32(data) ^ (mcrc ? MCRC_MASK : 0);
    p.build();
    return p;
  endfunction

  function automatic mms_mpacket verify_respond(bit respond, bit good = 1, int len = 60);
    mms_mpacket p = new();
    p.kind = respond ? "R" : "V";
    p.data = random_octets(len);
    p.lane3 = respond ? SMD_R : SMD_V;
    p.trailer = crc32(p.data) ^ (good ? MCRC_MASK : 0);
    p.build();
    return p;
  endfunction

  // Header and body given octet by octet, for the short and malformed cases
  function automatic mms_mpacket raw(byte unsigned lane2, byte unsigned lane3, octets_t body,
                                     bit terminate = 1);
    mms_mpacket p = new();
    p.kind = "raw";
    p.lane2 = lane2;
    p.lane3 = lane3;
    p.data = body;
    p.has_trailer = 0;
    p.terminate = terminate;
    p.build();
    return p;
  endfunction

  // Preempt a frame: sizes holds the data octets of each fragment, the last one included
  function automatic void fragment(octets_t payload, int frame_no, int sizes[$],
                                   ref mms_mpacket frags[$], input int first_count = 0);
    int unsigned run = 0;
    int offset = 0;
    frags.delete();
    foreach (sizes[i]) begin
      mms_mpacket p = new();
      octets_t piece;
      for (int k = 0; k < sizes[i]; k++) piece.push_back(payload[offset+k]);
      offset += sizes[i];
      run = crc32(piece, run);
      p.frame_no = frame_no;
      p.frag_no = (first_count + i - 1) & 3;
      p.kind = (i == 0) ? "S" : "C";
      p.lane2 = (i == 0) ? PREAMBLE : smd_c(frame_no);
      p.lane3 = (i == 0) ? smd_s(frame_no) : frag_count(p.frag_no);
      p.data = piece;
      p.trailer = run ^ ((i == sizes.size() - 1) ? 0 : MCRC_MASK);
      p.build();
      frags.push_back(p);
    end
  endfunction

  // Random legal cut points: 60 data octets at least in every fragment but the last
  function automatic void random_cuts(int length, int max_frags, int min_last, ref int sizes[$]);
    int left = length;
    sizes.delete();
    while (sizes.size() < max_frags - 1 && left >= 60 + min_last && chance(70)) begin
      int take = rnd_range(60, left - min_last);
      if (chance(50)) take = rnd_range(60, (left - min_last < 200) ? left - min_last : 200);
      sizes.push_back(take);
      left -= take;
    end
    sizes.push_back(left);
  endfunction

  // A frame as the client receives it
  class mms_frame;
    octets_t data;
    byte unsigned status;
    longint unsigned timestamp;
    longint unsigned first_edge;
    longint unsigned last_edge;
    int beats;
    bit [3:0] last_keep;
    int max_gap;
    int body_gap;  // largest gap before any beat but the last
    bit check_data = 1;
  endclass

  function automatic string hex_status(byte unsigned status);
    return $sformatf("0x%02x", status);
  endfunction

endpackage
