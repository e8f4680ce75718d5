// Cover points of the replication and elimination testbench, bound into mms_frtb
module mms_frtb_cover (
    input logic clk
);
  import mms_frtb_pkg::*;

  // Delta classes against the history length H
  localparam int D_NEG_MIN = 0;
  localparam int D_NEG_FAR = 1;
  localparam int D_NEG_EDGE = 2;
  localparam int D_NEG_IN = 3;
  localparam int D_ZERO = 4;
  localparam int D_ONE = 5;
  localparam int D_POS_IN = 6;
  localparam int D_POS_EDGE = 7;
  localparam int D_POS_H = 8;
  localparam int D_POS_FAR = 9;

  function automatic int delta_class(int delta, int hist_len);
    if (delta == -32768) return D_NEG_MIN;
    if (delta <= -hist_len) return D_NEG_FAR;
    if (delta == -(hist_len - 1)) return D_NEG_EDGE;
    if (delta < 0) return D_NEG_IN;
    if (delta == 0) return D_ZERO;
    if (delta == 1) return D_ONE;
    if (delta < hist_len - 1) return D_POS_IN;
    if (delta == hist_len - 1) return D_POS_EDGE;
    if (delta == hist_len) return D_POS_H;
    return D_POS_FAR;
  endfunction

  int decision, port, hist_class, delta_kind;
  int drop_rule;
  bit vlan, tag_kept, matched;
  int last_size, ports;
  int reset_source;
  int install_table, install_during;
  int egress, discard_event;
  bit other_in_discard;
  int path, impairment;

  // Recovery decisions
  covergroup cg_frer_decision;
    cp_decision: coverpoint decision {
      bins unmatched = {DEC_UNMATCHED};
      bins take_any = {DEC_TAKE_ANY};
      bins in_order = {DEC_IN_ORDER};
      bins ahead = {DEC_AHEAD};
      bins behind = {DEC_BEHIND};
      bins duplicate = {DEC_DUPLICATE};
      bins rogue = {DEC_ROGUE};
      bins tagless_pass = {DEC_TAGLESS_PASS};
      bins tagless = {DEC_TAGLESS};
      bins enc_error = {DEC_ENC_ERR};
    }
    cp_port: coverpoint port {bins a = {0}; bins b = {1};}
    x_decision_port: cross cp_decision, cp_port;
  endgroup

  // A coverpoint of every delta class, for histories long enough to hold them all
  `define FRTB_DELTA_POINT(NAME, CLASS) \
    NAME: coverpoint delta_kind iff (hist_class == CLASS) { \
      bins neg_min = {D_NEG_MIN}; \
      bins neg_far = {D_NEG_FAR}; \
      bins neg_edge = {D_NEG_EDGE}; \
      bins neg_in = {D_NEG_IN}; \
      bins zero = {D_ZERO}; \
      bins one = {D_ONE}; \
      bins pos_in = {D_POS_IN}; \
      bins pos_edge = {D_POS_EDGE}; \
      bins pos_h = {D_POS_H}; \
      bins pos_far = {D_POS_FAR}; \
    }

  // One coverpoint per history length class, so that empty classes can be left out.
  // The classes are not instances of one covergroup with the class as an argument,
  // because the coverage build merges the bins of all instances of a covergroup.
  covergroup cg_frer_delta;
    h2: coverpoint delta_kind iff (hist_class == 0) {
      bins neg_min = {D_NEG_MIN};
      bins neg_far = {D_NEG_FAR};
      bins neg_edge = {D_NEG_EDGE};
      bins zero = {D_ZERO};
      bins one = {D_ONE};
      bins pos_h = {D_POS_H};
      bins pos_far = {D_POS_FAR};
      ignore_bins neg_in = {D_NEG_IN};  // with H = 2 the window behind holds delta -1 alone, its edge
      ignore_bins pos_in = {D_POS_IN, D_POS_EDGE};  // with H = 2 the window ahead holds delta 1 alone
    }
    `FRTB_DELTA_POINT(h3_to_31, 1)
    `FRTB_DELTA_POINT(h32, 2)
  endgroup

  `undef FRTB_DELTA_POINT

  // Receive and send drops
  covergroup cg_frer_rx_drop;
    cp_rule: coverpoint drop_rule {
      bins disabled = {0}; bins oversize = {1}; bins bad = {2}; bins no_room = {3};
    }
    cp_port: coverpoint port {bins a = {0}; bins b = {1};}
    x_rule_port: cross cp_rule, cp_port;
  endgroup

  covergroup cg_frer_gen_drop;
    cp_rule: coverpoint drop_rule {
      bins disabled = {0};
      bins abort = {1};
      bins length_zero = {2};
      bins length_over_2000 = {3};
      bins keep_middle = {4};
      bins keep_last = {5};
      bins length_differs = {6};
      bins matched_over_1994 = {7};
    }
  endgroup

  // Stripping on m_rcv and insertion on m_a and m_b
  covergroup cg_frer_strip;
    cp_vlan: coverpoint vlan;
    cp_size: coverpoint last_size {bins size[] = {[1 : 4]};}
    x_vlan_size: cross cp_vlan, cp_size;
  endgroup

  covergroup cg_frer_whole;
    cp_kind: coverpoint tag_kept {bins unmatched_or_untagged = {0}; bins tagged_strip_off = {1};}
  endgroup

  covergroup cg_frer_insert;
    cp_vlan: coverpoint vlan;
    cp_size: coverpoint last_size {bins size[] = {[1 : 4]};}
    x_vlan_size: cross cp_vlan, cp_size;
  endgroup

  // Egress masks of matched frames and DEFAULT_PORTS of unmatched ones
  covergroup cg_frer_ports;
    cp_matched: coverpoint matched {bins unmatched = {0}; bins matched = {1};}
    cp_ports: coverpoint ports {bins none = {0}; bins a = {1}; bins b = {2}; bins both = {3};}
    x_matched_ports: cross cp_matched, cp_ports;
  endgroup

  // Stream resets and clears
  covergroup cg_frer_reset;
    cp_source: coverpoint reset_source {
      bins timer = {0}; bins command_running = {1}; bins command_idle = {2}; bins clear = {3};
    }
  endgroup

  // Installs, between frames and while a frame that hit the entry arrives
  covergroup cg_frer_install;
    receive: coverpoint install_during iff (install_table == 0) {
      bins between = {0}; bins during_a = {1}; bins during_b = {2};
    }
    generation: coverpoint install_during iff (install_table == 1) {
      bins between = {0}; bins during_gen = {3};
    }
  endgroup

  // Discard mode of m_a and m_b
  covergroup cg_frer_discard;
    cp_egress: coverpoint egress {bins a = {1}; bins b = {2};}
    cp_event: coverpoint discard_event {
      bins enter_cut = {0}; bins enter_last = {1}; bins leave = {2};
    }
    x_egress_event: cross cp_egress, cp_event;
    cp_both: coverpoint other_in_discard iff (discard_event != 2) {bins both = {1};}
  endgroup

  // Impairments of the path models
  covergroup cg_frer_path;
    cp_path: coverpoint path {bins a = {0}; bins b = {1};}
    cp_impairment: coverpoint impairment {
      bins clean = {0};
      bins lost = {1};
      bins bad = {2};
      bins far_reorder = {3};
      bins near_reorder = {4};
      bins duplicated = {5};
    }
    x_path_impairment: cross cp_path, cp_impairment;
  endgroup

  cg_frer_decision cov_decision = new();
  cg_frer_delta cov_delta = new();
  cg_frer_rx_drop cov_rx_drop = new();
  cg_frer_gen_drop cov_gen_drop = new();
  cg_frer_strip cov_strip = new();
  cg_frer_whole cov_whole = new();
  cg_frer_insert cov_insert = new();
  cg_frer_ports cov_ports = new();
  cg_frer_reset cov_reset = new();
  cg_frer_install cov_install = new();
  cg_frer_discard cov_discard = new();
  cg_frer_path cov_path = new();

  initial notes_on = 1;

  // The bench writes its notes at the rising edge, so we take them at the falling one
  always @(negedge clk) begin
    frtb_note n;
    while (notes.size() != 0) begin
      n = notes.pop_front();
      case (n.kind)
        NOTE_DECISION: begin
          decision = n.a;
          port = n.d;
          cov_decision.sample();
          if (n.a inside {DEC_IN_ORDER, DEC_AHEAD, DEC_BEHIND, DEC_DUPLICATE, DEC_ROGUE}) begin
            hist_class = n.c == 2 ? 0 : n.c == 32 ? 2 : 1;
            delta_kind = delta_class(n.b, n.c);
            cov_delta.sample();
          end
        end
        NOTE_RX_DROP: begin
          drop_rule = n.a;
          port = n.b;
          cov_rx_drop.sample();
        end
        NOTE_GEN_DROP: begin
          drop_rule = n.a;
          cov_gen_drop.sample();
        end
        NOTE_RCV_OUT: begin
          vlan = n.b;
          tag_kept = n.c;
          last_size = n.d;
          if (n.a) cov_strip.sample();
          else cov_whole.sample();
        end
        NOTE_GEN_OUT: begin
          matched = n.a;
          ports = n.b;
          vlan = n.c;
          last_size = n.d;
          cov_ports.sample();
          if (n.a) cov_insert.sample();
        end
        NOTE_RESET: begin
          reset_source = n.a;
          cov_reset.sample();
        end
        NOTE_INSTALL: begin
          install_table  = n.a;
          install_during = n.b;
          cov_install.sample();
        end
        NOTE_DISCARD: begin
          egress = n.a;
          discard_event = n.b;
          other_in_discard = n.c;
          cov_discard.sample();
        end
        NOTE_PATH: begin
          path = n.a;
          impairment = n.b;
          cov_path.sample();
        end
        default: $error("mms_frtb_cover: unknown note kind %0d", n.kind);
      endcase
    end
  end
endmodule

bind mms_frtb mms_frtb_cover u_cover (.clk(clk));
