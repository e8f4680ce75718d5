// Frames, streams, impairments and the end-to-end scoreboard of the replication loopback
package mms_frlb_pkg;
  import mms_tb_pkg::*;

  `include "mms_frer_defs.vh"

  localparam int PORT_A = 0;
  localparam int PORT_B = 1;
  localparam int UNMATCHED = -1;
  localparam int MAX_STREAMS = FR_STREAMS;

  // What a path does to one copy
  typedef enum int {
    KEEP,
    DROP,
    BAD,
    DOUBLE
  } impair_e;

  class frlb_frame;
    octets_t data;
    int length_field;
    bit abort;
    byte unsigned status = ST_GOOD;
    bit [63:0] timestamp;
    int host_index = -1;
    int port;
    longint unsigned first_edge;
    longint unsigned last_edge;

    function frlb_frame copy();
      frlb_frame result = new();
      result.data = data;
      result.length_field = length_field;
      result.abort = abort;
      result.status = status;
      result.timestamp = timestamp;
      result.host_index = host_index;
      result.port = port;
      return result;
    endfunction
  endclass

  // Frame header as the block parses it
  typedef struct {
    bit keyed;
    bit [47:0] da;
    bit vlan;
    bit [11:0] vid;
    bit has_tag;
    bit enc_err;
    bit [15:0] seq;
  } header_t;

  function automatic header_t parse(octets_t data);
    header_t h;
    int p;
    h = '{default: 0};
    if (data.size() >= 14) begin
      h.keyed = 1;
      for (int i = 0; i < 6; i++) h.da = {h.da[39:0], data[i]};
    end
    h.vlan = data.size() >= 16 && data[12] == 8'h81 && data[13] == 8'h00;
    if (h.vlan) h.vid = {data[14][3:0], data[15]};
    p = h.vlan ? 16 : 12;
    h.has_tag = data.size() >= p + 2 && data[p] == 8'hF1 && data[p+1] == 8'hC1;
    h.enc_err = h.has_tag && data.size() < p + FR_RTAG_LEN;
    if (h.has_tag && !h.enc_err) h.seq = {data[p+4], data[p+5]};
    return h;
  endfunction

  // Streams, the same entries in the generation table of the near block and
  // the recovery table of the far one
  int stream_count;
  bit [47:0] stream_da[MAX_STREAMS];
  bit stream_vlan[MAX_STREAMS];
  bit [11:0] stream_vid[MAX_STREAMS];
  bit [1:0] stream_mask[MAX_STREAMS];
  int hist_len[MAX_STREAMS];
  bit [1:0] default_ports = 2'b01;

  function automatic int lookup(header_t h);
    if (!h.keyed) return UNMATCHED;
    for (int i = 0; i < stream_count; i++)
    if (stream_da[i] == h.da && stream_vlan[i] == h.vlan && (!h.vlan || stream_vid[i] == h.vid))
      return i;
    return UNMATCHED;
  endfunction

  // Frame with the R-TAG inserted after SA or the VLAN tag
  function automatic octets_t tag_frame(octets_t data, bit [15:0] seq);
    octets_t result;
    int p = parse(data).vlan ? 16 : 12;
    for (int i = 0; i < p; i++) result.push_back(data[i]);
    result.push_back(8'hF1);
    result.push_back(8'hC1);
    result.push_back(8'h00);
    result.push_back(8'h00);
    result.push_back(seq[15:8]);
    result.push_back(seq[7:0]);
    for (int i = p; i < data.size(); i++) result.push_back(data[i]);
    return result;
  endfunction

  // Host frame of a stream, never tagged and never carrying a VLAN TPID by accident
  function automatic octets_t stream_frame(int stream, int length);
    octets_t data = random_octets(length);
    for (int i = 0; i < 6; i++) data[i] = stream_da[stream][47-8*i-:8];
    if (stream_vlan[stream]) begin
      data[12] = 8'h81;
      data[13] = 8'h00;
      data[14] = {4'(rnd()), stream_vid[stream][11:8]};
      data[15] = stream_vid[stream][7:0];
      if (length > 16 && data[16] == 8'hF1) data[16] = 8'h00;
    end else if (data[12] == 8'h81 || data[12] == 8'hF1) data[12] = 8'h00;
    return data;
  endfunction

  // Frame whose key matches no stream
  function automatic octets_t unmatched_frame(int length);
    octets_t data = random_octets(length);
    if (length >= 6) data[0] = 8'h0E;
    if (length > 12 && (data[12] == 8'h81 || data[12] == 8'hF1)) data[12] = 8'h00;
    return data;
  endfunction

  // Impairments: at most one path harms a given frame
  int loss_percent = 5;
  int bad_percent = 5;
  int double_percent = 5;
  int fixed_victim = -1;
  impair_e impairment[int][2];

  function automatic impair_e decide(int host_index, int port);
    if (!impairment.exists(host_index)) begin
      int victim = fixed_victim >= 0 ? fixed_victim : rnd_range(0, 1);
      int pick = rnd_range(0, 99);
      impairment[host_index][0] = KEEP;
      impairment[host_index][1] = KEEP;
      if (pick < loss_percent) impairment[host_index][victim] = DROP;
      else if (pick < loss_percent + bad_percent) impairment[host_index][victim] = BAD;
      else if (pick < loss_percent + bad_percent + double_percent)
        impairment[host_index][victim] = DOUBLE;
      if (fixed_victim < 0 && chance(double_percent)) begin
        if (impairment[host_index][1-victim] == KEEP) impairment[host_index][1-victim] = DOUBLE;
      end
    end
    return impairment[host_index][port];
  endfunction

  // Host frame of every frame each egress sends, in order, and whether a path may harm it
  int egress_host[2][$];
  bit impairable[$];

  // Frames handed between the monitors and the checkers
  frlb_frame tapped[2][$];
  frlb_frame closed[2][$];
  frlb_frame received[$];

  // Results
  int passed_checks;
  int failed_checks;
  longint unsigned now_edge;
  int fail_display_limit = 40;

  function automatic void check(bit condition, string what);
    if (condition) passed_checks++;
    else begin
      failed_checks++;
      if (failed_checks <= fail_display_limit) $display("%0d FAIL %s", now_edge, what);
    end
  endfunction

  function automatic string describe(octets_t seen, octets_t expected);
    int first = -1;
    for (int i = 0; i < seen.size() && i < expected.size(); i++)
    if (seen[i] != expected[i]) begin
      first = i;
      break;
    end
    return $sformatf(
        "%0d octets, %0d expected, first difference at octet %0d",
        seen.size(),
        expected.size(),
        first
    );
  endfunction

  // Vector recovery of one stream, IEEE 802.1CB-2017, 7.4.3.4
  class frlb_recovery;
    bit take_any = 1;
    bit [15:0] recov_seq;
    bit [31:0] history;
    int length = 32;
    int unsigned counter[FR_RC_NUM];

    function bit tagged_frame(bit [15:0] seq);
      int delta;
      bit [31:0] window;
      window = (length >= 32) ? '1 : (32'd1 << length) - 1;
      if (take_any) begin
        take_any  = 0;
        recov_seq = seq;
        history   = 1;
        counter[FR_RC_PASSED]++;
        return 1;
      end
      delta = int'($signed(16'(seq - recov_seq)));
      if (delta >= length || delta <= -length) begin
        counter[FR_RC_ROGUE]++;
        return 0;
      end
      if (delta <= 0) begin
        if (history[-delta]) begin
          counter[FR_RC_DISCARDED]++;
          return 0;
        end
        history[-delta] = 1'b1;
        counter[FR_RC_OUT_OF_ORDER]++;
        counter[FR_RC_PASSED]++;
        return 1;
      end
      for (int i = length - delta; i < length; i++) if (!history[i]) counter[FR_RC_LOST]++;
      if (delta != 1) counter[FR_RC_OUT_OF_ORDER]++;
      history   = ((history << delta) | 32'd1) & window;
      recov_seq = seq;
      counter[FR_RC_PASSED]++;
      return 1;
    endfunction
  endclass

  // End to end: host frames, the copies each egress must send, the far block's decisions
  class frlb_board;
    octets_t host_data[$];
    int host_stream[$];
    bit [15:0] host_seq[$];
    int seq_to_host[int];
    int next_seq[MAX_STREAMS];
    frlb_frame egress_expected[2][$];
    int egress_seen[2];
    frlb_recovery recovery[MAX_STREAMS];
    frlb_frame rcv_expected[$];
    int rcv_count[$];
    int inversions;
    int strict_order;
    int last_host_index[MAX_STREAMS];
    int far_frames[2];
    int far_bad[2];
    int far_unmatched[2];
    int frames_received;
    bit verbose;

    function new();
      for (int i = 0; i < MAX_STREAMS; i++) begin
        recovery[i] = new();
        last_host_index[i] = -1;
      end
    endfunction

    function void set_history(int stream, int length);
      recovery[stream].length = length;
    endfunction

    // A frame offered on s_gen of the near block
    function int host_frame(octets_t data);
      int index = host_data.size();
      int stream = lookup(parse(data));
      bit [1:0] mask;
      host_data.push_back(data);
      host_stream.push_back(stream);
      host_seq.push_back(16'(next_seq[stream<0?0 : stream]));
      rcv_count.push_back(0);
      if (verbose) $display("host frame %0d: %0d octets, stream %0d", index, data.size(), stream);
      if (stream >= 0) begin
        seq_to_host[stream*65536+next_seq[stream]] = index;
        next_seq[stream] = (next_seq[stream] + 1) % 65536;
        mask = stream_mask[stream];
      end else mask = default_ports;
      impairable.push_back(stream >= 0);
      for (int port = 0; port < 2; port++)
      if (mask[port]) begin
        frlb_frame f = new();
        egress_host[port].push_back(index);
        f.data = stream >= 0 ? tag_frame(data, host_seq[index]) : data;
        f.host_index = index;
        egress_expected[port].push_back(f);
      end
      return index;
    endfunction

    // A frame taken from m_a or m_b of the near block
    function void egress_frame(int port, frlb_frame f);
      string name = port == PORT_A ? "m_a" : "m_b";
      frlb_frame expected;
      egress_seen[port]++;
      if (egress_expected[port].size() == 0) begin
        check(0, $sformatf("%s: frame %0d not expected", name, egress_seen[port]));
        return;
      end
      expected = egress_expected[port].pop_front();
      f.host_index = expected.host_index;
      if (verbose)
        $display(
            "%s frame of host frame %0d, %0d octets, beats taken at edges %0d to %0d",
            name,
            f.host_index,
            f.data.size(),
            f.first_edge,
            f.last_edge
        );
      check(f.data == expected.data, $sformatf(
            "%s frame %0d (host %0d): %s",
            name,
            egress_seen[port],
            expected.host_index,
            describe(
                f.data, expected.data
            )
            ));
      check(f.length_field == expected.data.size(), $sformatf(
            "%s frame %0d: length field %0d, %0d expected",
            name,
            egress_seen[port],
            f.length_field,
            expected.data.size()
            ));
      check(!f.abort, $sformatf("%s frame %0d: abort set", name, egress_seen[port]));
    endfunction

    // Host frame a far copy belongs to, from its tag or, untagged, from its
    // contents, since a path may reorder untagged frames too
    bit claimed[2][int];

    function int identify(int port, frlb_frame f);
      header_t h = parse(f.data);
      int stream = lookup(h);
      if (stream >= 0 && h.has_tag && !h.enc_err) begin
        if (seq_to_host.exists(stream * 65536 + h.seq)) return seq_to_host[stream*65536+h.seq];
        return -1;
      end
      foreach (host_data[i])
      if (host_stream[i] < 0 && default_ports[port] && !claimed[port].exists(
              i
          ) && host_data[i] == f.data) begin
        claimed[port][i] = 1;
        return i;
      end
      return -1;
    endfunction

    // A copy whose last beat the far block took; ports in order A then B at one edge
    function void far_close(int port, frlb_frame f);
      header_t h = parse(f.data);
      int stream = lookup(h);
      int index;
      bit pass;
      far_frames[port]++;
      if (f.status != ST_GOOD) begin
        far_bad[port]++;
        return;
      end
      index = identify(port, f);
      check(index >= 0, $sformatf("port %s: copy of no host frame arrived", port ? "B" : "A"));
      if (index < 0) return;
      if (stream >= 0 && h.has_tag) begin
        check(f.data == tag_frame(host_data[index], host_seq[index]), $sformatf(
              "port %s copy of host frame %0d: %s",
              port ? "B" : "A",
              index,
              describe(
                  f.data, tag_frame(host_data[index], host_seq[index])
              )
              ));
        pass = recovery[stream].tagged_frame(h.seq);
      end else begin
        check(f.data == host_data[index], $sformatf(
              "port %s untagged copy of host frame %0d: %s",
              port ? "B" : "A",
              index,
              describe(
                  f.data, host_data[index]
              )
              ));
        pass = 1;
        far_unmatched[port]++;
      end
      if (verbose)
        $display(
            "%0d far %s closed host frame %0d, timestamp %016x: %s",
            now_edge,
            port ? "B" : "A",
            index,
            f.timestamp,
            pass ? "pass" : "discard"
        );
      if (pass) begin
        frlb_frame expected = new();
        expected.host_index = index;
        expected.data = host_data[index];
        expected.timestamp = f.timestamp;
        rcv_expected.push_back(expected);
      end
    endfunction

    // A frame taken from m_rcv of the far block
    function void rcv_frame(frlb_frame f);
      frlb_frame expected;
      int stream;
      frames_received++;
      if (rcv_expected.size() == 0) begin
        check(0, $sformatf(
              "m_rcv frame %0d not expected (%0d octets)", frames_received, f.data.size()));
        return;
      end
      expected = rcv_expected.pop_front();
      rcv_count[expected.host_index]++;
      check(f.data == expected.data, $sformatf(
            "m_rcv frame %0d (host %0d): %s",
            frames_received,
            expected.host_index,
            describe(
                f.data, expected.data
            )
            ));
      check(f.length_field == expected.data.size(), $sformatf(
            "m_rcv frame %0d: length field %0d, %0d expected",
            frames_received,
            f.length_field,
            expected.data.size()
            ));
      check(f.timestamp == expected.timestamp, $sformatf(
            "m_rcv frame %0d: timestamp %016x, the first good copy had %016x",
            frames_received,
            f.timestamp,
            expected.timestamp
            ));
      stream = host_stream[expected.host_index];
      if (stream >= 0) begin
        if (expected.host_index < last_host_index[stream]) begin
          inversions++;
          if (verbose)
            $display(
                "%0d m_rcv: host frame %0d of stream %0d (timestamp %016x) after host frame %0d",
                now_edge,
                expected.host_index,
                stream,
                expected.timestamp,
                last_host_index[stream]
            );
        end else last_host_index[stream] = expected.host_index;
      end
    endfunction

    function bit all_received();
      foreach (rcv_count[i]) if (rcv_count[i] == 0) return 0;
      return 1;
    endfunction

    // Every host frame exactly once; with strict order, in host order within each stream
    function void finish();
      int missing = 0;
      int doubled = 0;
      foreach (rcv_count[i]) begin
        if (rcv_count[i] == 0) begin
          missing++;
          if (missing <= 5)
            $display(
                "host frame %0d (stream %0d, seq %0d) never left m_rcv",
                i,
                host_stream[i],
                host_seq[i]
            );
        end
        if (rcv_count[i] > 1) doubled++;
      end
      check(missing == 0, $sformatf(
            "%0d of %0d host frames missing at m_rcv", missing, host_data.size()));
      check(doubled == 0, $sformatf("%0d host frames left m_rcv twice", doubled));
      check(rcv_expected.size() == 0, $sformatf(
            "%0d passed copies never left m_rcv", rcv_expected.size()));
      for (int port = 0; port < 2; port++)
      check(egress_expected[port].size() == 0, $sformatf(
            "%0d frames never left %s", egress_expected[port].size(), port ? "m_b" : "m_a"));
      if (strict_order)
        check(inversions == 0, $sformatf(
              "%0d frames left m_rcv ahead of an earlier one of their stream", inversions));
      $display(
          "%0d host frames, %0d far copies on A and %0d on B (%0d and %0d bad), %0d order inversions",
          host_data.size(), far_frames[0], far_frames[1], far_bad[0], far_bad[1], inversions);
    endfunction
  endclass

endpackage
