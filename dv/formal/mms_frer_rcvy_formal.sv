// Formal harness of mms_frer_rcvy: free frame events on both ports, installs,
// APB events and ticks, with a shadow record of one tracked stream
module mms_frer_rcvy_formal (
    input logic        clk,
    // frame events
    input logic        a_push_choice,
    input logic        a_valid_choice,
    input logic [24:0] a_data_choice,
    input logic        b_push_choice,
    input logic        b_valid_choice,
    input logic [24:0] b_data_choice,
    // installs
    input logic        inst_choice,
    input logic [ 3:0] inst_stream_choice,
    // APB events
    input logic        sw_choice,
    input logic [ 1:0] sw_op_choice,
    input logic [ 3:0] sw_stream_choice,
    input logic [ 2:0] sw_index_choice,
    // prescaler restart
    input logic        restart_choice
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_frer_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Largest history length of the tracked stream
  localparam [5:0] HIST_LIMIT = 6'd4;
  // Events that each port may have pushed and not yet issued
  localparam [1:0] PENDING_LIMIT = 2'd3;
  localparam integer ISSUE_TO_RESULT = 4;
  localparam integer RECORD_CNT_W = FR_RC_NUM * FR_CNT_W;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Constants chosen once per trace
  logic [3:0] track_k;
  logic [15:0] seq_k;
  logic [95:0] hist_len_k;
  logic [255:0] reset_ticks_k;
  logic [15:0] take_no_seq_k;
  logic [19:0] tick_cycles_k;
  always_ff @(posedge clk) begin
    track_k <= track_k;
    seq_k <= seq_k;
    hist_len_k <= hist_len_k;
    reset_ticks_k <= reset_ticks_k;
    take_no_seq_k <= take_no_seq_k;
    tick_cycles_k <= tick_cycles_k;
  end

  always_comb begin
    for (int stream = 0; stream < FR_STREAMS; stream++) begin
      assume (hist_len_k[stream*6+:6] >= FR_HIST_LEN_MIN && hist_len_k[stream*6+:6] <= FR_HIST_LEN_MAX);
    end
    assume (hist_len_k[track_k*6+:6] <= HIST_LIMIT);
    assume (tick_cycles_k != 20'd0);
  end

  wire [5:0] track_hist_len = hist_len_k[track_k*6+:6];
  wire [15:0] track_reset_ticks = reset_ticks_k[track_k*16+:16];
  wire track_take_no_seq = take_no_seq_k[track_k];

  // Install epochs, as the recovery table keeps them
  logic [31:0] epochs_q;
  wire install_valid = inst_choice;
  wire [3:0] install_stream = inst_stream_choice;
  wire track_install = install_valid && (install_stream == track_k);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epochs_q <= 32'd0;
    else if (install_valid) epochs_q[install_stream*2+:2] <= epochs_q[install_stream*2+:2] + 2'd1;
  end

  // The table epoch of the tracked stream after this edge
  wire [1:0] track_epoch_next = epochs_q[track_k*2+:2] + {1'b0, track_install};

  // Frame events. Each port pushes one event per closed frame and offers
  // the head event, with free fields, only while it has one.
  logic [1:0] a_pending_q;
  logic [1:0] b_pending_q;
  wire event_a_ready;
  wire event_b_ready;
  wire event_a_push = a_push_choice && (a_pending_q != PENDING_LIMIT);
  wire event_b_push = b_push_choice && (b_pending_q != PENDING_LIMIT);
  wire event_a_valid = a_valid_choice && (a_pending_q != 2'd0);
  wire event_b_valid = b_valid_choice && (b_pending_q != 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pending_q <= 2'd0;
      b_pending_q <= 2'd0;
    end else begin
      a_pending_q <= a_pending_q + {1'b0, event_a_push} - {1'b0, event_a_ready};
      b_pending_q <= b_pending_q + {1'b0, event_b_push} - {1'b0, event_b_ready};
    end
  end

  // An encoding error is always tagged
  always_comb begin
    assume (!a_data_choice[FR_EVENT_ENCODING_ERR] || a_data_choice[FR_EVENT_TAGGED]);
    assume (!b_data_choice[FR_EVENT_ENCODING_ERR] || b_data_choice[FR_EVENT_TAGGED]);
  end

  // APB events: held until sw_done and low for at least one cycle after it,
  // with fields that stay fixed. APB runs one access at a time, so no
  // install is made while an event is requested or in the cycle it starts.
  logic sw_valid_q;
  logic [1:0] sw_op_q;
  logic [3:0] sw_stream_q;
  logic [2:0] sw_index_q;
  wire sw_done;
  wire [31:0] sw_rdata;
  wire sw_start = sw_choice && !sw_valid_q && !install_valid;

  always_comb begin
    if (sw_start) assume (sw_op_choice != 2'd3);
    if (install_valid) assume (!sw_valid_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_valid_q  <= 1'b0;
      sw_op_q     <= 2'd0;
      sw_stream_q <= 4'd0;
      sw_index_q  <= 3'd0;
    end else if (sw_start) begin
      sw_valid_q  <= 1'b1;
      sw_op_q     <= sw_op_choice;
      sw_stream_q <= sw_stream_choice;
      sw_index_q  <= sw_index_choice;
    end else if (sw_done) begin
      sw_valid_q <= 1'b0;
    end
  end

  wire restart = restart_choice;

  wire decision_valid;
  wire decision_port;
  wire decision_pass;
  wire decision_matched;
  wire decision_encoding_err;

  mms_frer_rcvy dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .event_a_push         (event_a_push),
      .event_a_valid        (event_a_valid),
      .event_a_data         (a_data_choice),
      .event_a_ready        (event_a_ready),
      .event_b_push         (event_b_push),
      .event_b_valid        (event_b_valid),
      .event_b_data         (b_data_choice),
      .event_b_ready        (event_b_ready),
      .decision_valid       (decision_valid),
      .decision_port        (decision_port),
      .decision_pass        (decision_pass),
      .decision_matched     (decision_matched),
      .decision_encoding_err(decision_encoding_err),
      .rcv_epochs           (epochs_q),
      .install_valid        (install_valid),
      .install_stream       (install_stream),
      .cfg_hist_len         (hist_len_k),
      .cfg_reset_ticks      (reset_ticks_k),
      .cfg_take_no_seq      (take_no_seq_k),
      .cfg_tick_cycles      (tick_cycles_k),
      .cfg_tick_restart     (restart),
      .sw_valid             (sw_valid_q),
      .sw_op                (sw_op_q),
      .sw_stream            (sw_stream_q),
      .sw_index             (sw_index_q),
      .sw_done              (sw_done),
      .sw_rdata             (sw_rdata)
  );

  // Issued events, read by hierarchical name
  wire iss_frame = dut.iss_frame;
  wire iss_port = dut.iss_port;
  wire iss_sw = dut.iss_sw;
  wire iss_expiry = dut.iss_expiry;
  wire [3:0] iss_expiry_stream = dut.iss_expiry_stream;
  wire [1:0] iss_sw_op = dut.iss_sw_op;
  wire [3:0] iss_sw_stream = dut.iss_sw_stream;
  wire [2:0] iss_sw_index = dut.iss_sw_index;
  wire [24:0] iss_data = iss_port ? b_data_choice : a_data_choice;

  wire iss_hit = iss_data[FR_EVENT_HIT];
  wire [3:0] iss_stream = iss_data[FR_EVENT_STREAM_LSB+:FR_STREAM_W];
  wire [1:0] iss_epoch = iss_data[FR_EVENT_EPOCH_LSB+:FR_EPOCH_W];
  wire iss_tagged = iss_data[FR_EVENT_TAGGED];
  wire iss_enc_err = iss_data[FR_EVENT_ENCODING_ERR];
  wire [15:0] iss_seq = iss_data[FR_EVENT_SEQ_LSB+:FR_SEQ_W];

  `include "mms_frer_rcvy_recover.svh"

  // Shadow record of the tracked stream, after every event issued so far
  logic sh_take_any_q;
  logic [15:0] sh_recov_q;
  logic [31:0] sh_hist_q;
  logic [RECORD_CNT_W-1:0] sh_cnt_q;

  // Shadow timer, written at the edge three cycles after issue as the
  // engine writes its record
  logic [19:0] sh_count_q;
  logic sh_armed_q;
  logic [16:0] sh_remain_q;

  wire sh_tick = !restart && (sh_count_q + 20'd1 == tick_cycles_k);
  wire sh_due = sh_armed_q && (sh_remain_q == 17'd0);

  // Window of the tracked stream
  logic [31:0] track_window;
  always_comb for (int j = 0; j < 32; j++) track_window[j] = j < track_hist_len;

  // The tracked stream's events in the pipeline, by cycles since issue
  logic [ISSUE_TO_RESULT:1] tr_busy_q;
  logic [ISSUE_TO_RESULT:1] tr_exp_q;
  logic [ISSUE_TO_RESULT:1] tr_reload_q;
  logic [ISSUE_TO_RESULT:1] tr_disarm_q;

  // Every issued event, for the decision and answer checks
  logic [ISSUE_TO_RESULT:1] pl_frame_q;
  logic [ISSUE_TO_RESULT:1] pl_sw_q;
  logic [ISSUE_TO_RESULT:1] pl_port_q;
  logic [ISSUE_TO_RESULT:1] pl_known_q;
  logic [ISSUE_TO_RESULT:1] pl_pass_q;
  logic [ISSUE_TO_RESULT:1] pl_matched_q;
  logic [ISSUE_TO_RESULT:1] pl_enc_err_q;
  logic [ISSUE_TO_RESULT:1] pl_read_q;
  logic [31:0] pl_rdata_q[ISSUE_TO_RESULT:1];
  logic [ISSUE_TO_RESULT:1] pl_track_pass_q;
  logic [15:0] pl_seq_q[ISSUE_TO_RESULT:1];
  logic [ISSUE_TO_RESULT:1] pl_track_reset_q;

  // Record before the tracked event in flight
  logic sh_before_take_any_q;
  logic [15:0] sh_before_recov_q;
  logic [31:0] sh_before_hist_q;
  logic [RECORD_CNT_W-1:0] sh_before_cnt_q;

  // This cycle's issue applied to the shadow
  wire track_frame = iss_frame && iss_hit && (iss_stream == track_k);
  wire frame_matched = iss_hit && (iss_epoch == ((iss_stream == track_k) ? track_epoch_next :
      epochs_q[iss_stream*2+:2] + {1'b0, install_valid && (install_stream == iss_stream)}));
  wire track_matched = track_frame && frame_matched;
  wire track_sw = iss_sw && (iss_sw_stream == track_k);
  wire track_exp = iss_expiry && (iss_expiry_stream == track_k);

  // Installs reset the shadow before this cycle's event
  wire base_take_any = track_install ? 1'b1 : sh_take_any_q;
  wire [15:0] base_recov = track_install ? 16'd0 : sh_recov_q;
  wire [31:0] base_hist = track_install ? 32'd0 : sh_hist_q;
  wire [RECORD_CNT_W-1:0] base_cnt = track_install ? {RECORD_CNT_W{1'b0}} : sh_cnt_q;

  wire [RESULT_W-1:0] result = recover(
      base_take_any, base_recov, base_hist, track_hist_len, track_take_no_seq, iss_tagged, iss_seq
  );
  wire res_pass = result[RESULT_W-1];
  wire res_take_any = result[RESULT_W-2];
  wire [15:0] res_recov = result[RESULT_W-3-:16];
  wire [31:0] res_hist = result[RESULT_W-19-:32];
  wire [6:0] res_inc = result[12:6];
  wire [5:0] res_lost = result[5:0];

  // Counters after the event, LOST by the number lost
  logic [RECORD_CNT_W-1:0] res_cnt;
  always_comb begin
    for (int index = 0; index < FR_RC_NUM; index++) begin
      res_cnt[index*32+:32] = base_cnt[index*32+:32] + {31'd0, res_inc[index]};
    end
    res_cnt[FR_RC_LOST*32+:32] = base_cnt[FR_RC_LOST*32+:32] + {26'd0, res_lost};
  end

  // Answer of a read of the tracked stream
  wire [255:0] read_words = {{15'd0, base_take_any, base_recov}, base_cnt};
  wire [31:0] read_word = read_words[iss_sw_index*32+:32];

  // Expiry of the tracked stream, applied in its stage 2
  wire exp_apply = tr_exp_q[2] && tr_busy_q[2];
  wire exp_acts = exp_apply && sh_due;

  // Shadow record
  wire frame_update = track_matched && !iss_enc_err;
  wire sw_reset = track_sw && (iss_sw_op == FR_SW_RESET);
  wire sw_clear = track_sw && (iss_sw_op == FR_SW_CLEAR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_take_any_q <= 1'b1;
      sh_recov_q <= 16'd0;
      sh_hist_q <= 32'd0;
      sh_cnt_q <= {RECORD_CNT_W{1'b0}};
    end else if (frame_update) begin
      sh_take_any_q <= res_take_any;
      sh_recov_q <= res_recov;
      sh_hist_q <= res_hist;
      sh_cnt_q <= res_cnt;
    end else if (sw_reset) begin
      sh_take_any_q <= 1'b1;
      sh_recov_q <= base_recov;
      sh_hist_q <= 32'd0;
      sh_cnt_q <= base_cnt + ({{(RECORD_CNT_W - 1) {1'b0}}, 1'b1} << (FR_RC_RESETS * 32));
    end else if (sw_clear) begin
      sh_take_any_q <= base_take_any;
      sh_recov_q <= base_recov;
      sh_hist_q <= base_hist & track_window;
      sh_cnt_q <= {RECORD_CNT_W{1'b0}};
    end else if (exp_acts && !track_install) begin
      sh_take_any_q <= 1'b1;
      sh_hist_q <= 32'd0;
      sh_cnt_q <= sh_cnt_q + ({{(RECORD_CNT_W - 1) {1'b0}}, 1'b1} << (FR_RC_RESETS * 32));
    end else if (track_install) begin
      sh_take_any_q <= 1'b1;
      sh_recov_q <= 16'd0;
      sh_hist_q <= 32'd0;
      sh_cnt_q <= {RECORD_CNT_W{1'b0}};
    end
  end

  // Snapshot before the event, kept while it is in flight. An install in
  // flight resets both, because the event is ordered before it.
  wire track_issue = (track_frame && !iss_enc_err) || track_sw || track_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_before_take_any_q <= 1'b1;
      sh_before_recov_q <= 16'd0;
      sh_before_hist_q <= 32'd0;
      sh_before_cnt_q <= {RECORD_CNT_W{1'b0}};
    end else if (track_issue) begin
      sh_before_take_any_q <= base_take_any;
      sh_before_recov_q <= base_recov;
      sh_before_hist_q <= base_hist;
      sh_before_cnt_q <= base_cnt;
    end else if (track_install) begin
      sh_before_take_any_q <= 1'b1;
      sh_before_recov_q <= 16'd0;
      sh_before_hist_q <= 32'd0;
      sh_before_cnt_q <= {RECORD_CNT_W{1'b0}};
    end
  end

  // Tracked pipeline. Timer writes of an event are cancelled by an install
  // while it is in flight.
  wire issue_reload = frame_update && iss_tagged && res_pass;
  wire issue_disarm = sw_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_busy_q   <= '0;
      tr_exp_q    <= '0;
      tr_reload_q <= '0;
      tr_disarm_q <= '0;
    end else begin
      tr_busy_q <= {tr_busy_q[ISSUE_TO_RESULT-1:1], track_issue};
      tr_exp_q <= {tr_exp_q[ISSUE_TO_RESULT-1:1], track_exp};
      tr_reload_q <= {
        tr_reload_q[ISSUE_TO_RESULT-1:1] & ~{(ISSUE_TO_RESULT - 1) {track_install}}, issue_reload
      };
      tr_disarm_q <= {
        tr_disarm_q[ISSUE_TO_RESULT-1:1] & ~{(ISSUE_TO_RESULT - 1) {track_install}}, issue_disarm
      };
      // The expiry's disarm is known in its stage 2
      if (exp_acts && !track_install) tr_disarm_q[3] <= 1'b1;
    end
  end

  // Shadow timer of the tracked stream
  wire timer_reload = tr_reload_q[3];
  wire timer_disarm = tr_disarm_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_count_q  <= 20'd0;
      sh_armed_q  <= 1'b0;
      sh_remain_q <= 17'd0;
    end else begin
      sh_count_q <= (restart || sh_tick) ? 20'd0 : sh_count_q + 20'd1;
      if (track_install) begin
        sh_armed_q <= 1'b0;
      end else if (timer_reload) begin
        sh_armed_q  <= 1'b1;
        sh_remain_q <= {1'b0, track_reset_ticks} + 17'd1;
      end else if (timer_disarm) begin
        sh_armed_q <= 1'b0;
      end else if (sh_tick && sh_armed_q && sh_remain_q != 17'd0) begin
        sh_remain_q <= sh_remain_q - 17'd1;
      end
    end
  end

  // Expected results of every issued event
  wire known = !frame_matched || track_frame;
  wire expect_pass = !frame_matched || (!iss_enc_err && res_pass);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_frame_q <= '0;
      pl_sw_q <= '0;
      pl_port_q <= '0;
      pl_known_q <= '0;
      pl_pass_q <= '0;
      pl_matched_q <= '0;
      pl_enc_err_q <= '0;
      pl_read_q <= '0;
      pl_track_pass_q <= '0;
      pl_track_reset_q <= '0;
      for (int stage = 1; stage <= ISSUE_TO_RESULT; stage++) begin
        pl_rdata_q[stage] <= 32'd0;
        pl_seq_q[stage]   <= 16'd0;
      end
    end else begin
      pl_frame_q <= {pl_frame_q[ISSUE_TO_RESULT-1:1], iss_frame};
      pl_sw_q <= {pl_sw_q[ISSUE_TO_RESULT-1:1], iss_sw};
      pl_port_q <= {pl_port_q[ISSUE_TO_RESULT-1:1], iss_port};
      pl_known_q <= {pl_known_q[ISSUE_TO_RESULT-1:1], known};
      pl_pass_q <= {pl_pass_q[ISSUE_TO_RESULT-1:1], expect_pass};
      pl_matched_q <= {pl_matched_q[ISSUE_TO_RESULT-1:1], frame_matched};
      pl_enc_err_q <= {pl_enc_err_q[ISSUE_TO_RESULT-1:1], frame_matched && iss_enc_err};
      pl_read_q <= {pl_read_q[ISSUE_TO_RESULT-1:1], track_sw && (iss_sw_op == FR_SW_READ)};
      pl_track_pass_q <= {
        pl_track_pass_q[ISSUE_TO_RESULT-1:1], track_matched && !iss_enc_err && iss_tagged
      };
      pl_track_reset_q <= {pl_track_reset_q[ISSUE_TO_RESULT-1:1], sw_reset || track_exp};
      pl_rdata_q[1] <= read_word;
      pl_seq_q[1] <= iss_seq;
      for (int stage = 2; stage <= ISSUE_TO_RESULT; stage++) begin
        pl_rdata_q[stage] <= pl_rdata_q[stage-1];
        pl_seq_q[stage]   <= pl_seq_q[stage-1];
      end
    end
  end

  // Record of the tracked stream in the engine
  wire rtl_take_any = dut.rcvy_take_any_q[track_k];
  wire [15:0] rtl_recov = dut.rcvy_recov_seq_q[track_k*16+:16];
  wire [31:0] rtl_hist = dut.rcvy_hist_q[track_k*32+:32];
  wire [RECORD_CNT_W-1:0] rtl_cnt = dut.rcvy_cnt_q[track_k*RECORD_CNT_W+:RECORD_CNT_W];
  wire rtl_armed = dut.u_timer.tmr_armed_q[track_k];
  wire [16:0] rtl_remain = dut.u_timer.tmr_remain_q[track_k*17+:17];

  wire in_flight = |tr_busy_q[3:1];
  wire p_record = in_flight ?
      (rtl_take_any == sh_before_take_any_q) && (rtl_recov == sh_before_recov_q) &&
      (rtl_hist == sh_before_hist_q) && (rtl_cnt == sh_before_cnt_q) :
      (rtl_take_any == sh_take_any_q) && (rtl_recov == sh_recov_q) && (rtl_hist == sh_hist_q) &&
      (rtl_cnt == sh_cnt_q);

  // Decisions and answers four cycles after issue
  wire p_decision = !decision_valid || !pl_known_q[4] ||
      ((decision_pass == pl_pass_q[4]) && (decision_matched == pl_matched_q[4]) &&
       (decision_encoding_err == pl_enc_err_q[4]));
  wire p_answer = !(sw_done && pl_read_q[4]) || (sw_rdata == pl_rdata_q[4]);

  // Property 2: a sequence number passes once while it stays in the window.
  // The monitor follows the decisions themselves, and takes installs four
  // cycles late so that it sees them in issue order.
  logic [ISSUE_TO_RESULT:1] pl_install_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pl_install_q <= '0;
    else pl_install_q <= {pl_install_q[ISSUE_TO_RESULT-1:1], track_install};
  end

  logic once_passed_q;
  logic [15:0] once_difference;
  logic signed [16:0] once_distance;
  always_comb begin
    once_difference = seq_k - pl_seq_q[4];
    once_distance   = $signed({once_difference[15], once_difference});
  end
  wire once_pass = decision_valid && pl_track_pass_q[4] && decision_pass;
  wire once_base = !(pl_install_q[4] || pl_track_reset_q[4]) && once_passed_q;
  wire p_once = !(once_pass && once_base && pl_seq_q[4] == seq_k);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      once_passed_q <= 1'b0;
    end else if (once_pass && pl_seq_q[4] == seq_k) begin
      once_passed_q <= 1'b1;
    end else if (once_pass && once_distance <= -$signed({11'd0, track_hist_len})) begin
      once_passed_q <= 1'b0;
    end else begin
      once_passed_q <= once_base;
    end
  end

  // Property 3: one result per issued event, four cycles later, on its port
  wire p_timing = (decision_valid == pl_frame_q[4]) && (!decision_valid || decision_port == pl_port_q[4]) &&
      (sw_done == pl_sw_q[4]);
  wire p_sw_fields = !iss_sw || (sw_valid_q && iss_sw_op == sw_op_q &&
      iss_sw_stream == sw_stream_q && iss_sw_index == sw_index_q);

  // Property 4: never two events of one stream in stages 1 and 2
  wire p_interlock = !(dut.rcvy_s1_valid_q && dut.rcvy_s1_lock_q && dut.rcvy_s2_valid_q &&
      dut.rcvy_s2_lock_q && dut.rcvy_s1_stream_q == dut.rcvy_s2_stream_q);

  // Lemmas
  wire lemma_timer = (rtl_armed == sh_armed_q) && (!sh_armed_q || rtl_remain == sh_remain_q) &&
      (dut.u_timer.tmr_count_q == sh_count_q);
  wire [2:0] issue_kinds = {iss_frame, iss_sw, iss_expiry};
  wire [16:0] held_event = dut.u_issue.iss_held_event_q;
  wire [16:0] waiting_events = {dut.u_issue.iss_sw_wait_q, dut.u_issue.iss_expiry_wait_q};
  wire lemma_issue = ((issue_kinds & (issue_kinds - 3'd1)) == 3'd0) && (!dut.u_issue.iss_held_q ||
      ((held_event != 17'd0) && ((held_event & (held_event - 17'd1)) == 17'd0) &&
       ((held_event & ~waiting_events) == 17'd0)));
  // The expected results follow the engine's own stages
  wire [3:1] stage_valid = {dut.rcvy_s3_valid_q, dut.rcvy_s2_valid_q, dut.rcvy_s1_valid_q};
  wire [1:0] stage_kind[3:1];
  assign stage_kind[1] = dut.rcvy_s1_kind_q;
  assign stage_kind[2] = dut.rcvy_s2_kind_q;
  assign stage_kind[3] = dut.rcvy_s3_kind_q;
  wire [3:0] stage_stream[3:1];
  assign stage_stream[1] = dut.rcvy_s1_stream_q;
  assign stage_stream[2] = dut.rcvy_s2_stream_q;
  assign stage_stream[3] = dut.rcvy_s3_stream_q;
  wire [2:0] stage_index[3:1];
  assign stage_index[1] = dut.rcvy_s1_index_q;
  assign stage_index[2] = dut.rcvy_s2_index_q;
  assign stage_index[3] = dut.rcvy_s3_index_q;
  logic [3:1] stage_ok;
  always_comb begin
    for (int stage = 1; stage <= 3; stage++) begin
      stage_ok[stage] = (pl_frame_q[stage] == (stage_valid[stage] && stage_kind[stage] == 2'd0)) &&
          (pl_sw_q[stage] == (stage_valid[stage] && stage_kind[stage] == 2'd1)) &&
          (!pl_read_q[stage] || (pl_sw_q[stage] && stage_stream[stage] == track_k)) &&
          (!tr_exp_q[stage] || (stage_valid[stage] && stage_kind[stage] == 2'd2 &&
                                stage_stream[stage] == track_k));
    end
  end
  wire lemma_stages = &stage_ok && (!pl_read_q[1] || dut.rcvy_s1_op_q == FR_SW_READ) &&
      (!pl_read_q[2] || dut.rcvy_s2_op_q == FR_SW_READ) && (!pl_read_q[3] || dut.rcvy_s3_read_q) &&
      (pl_sw_q[4] == sw_done) && (pl_frame_q[4] == decision_valid);
  // An APB event in the engine is still requested, so no install meets it
  wire sw_wait = dut.u_issue.iss_sw_wait_q;
  wire sw_busy = dut.u_issue.iss_sw_busy_q;
  wire lemma_sw = (!(sw_wait || sw_busy) || sw_valid_q) && !(sw_wait && sw_busy) &&
      (pl_sw_q[3:1] == 3'd0 || sw_busy) && (!sw_done || sw_busy);
  // The record that stage 3 writes for the tracked stream is the shadow, and
  // a write is kept exactly when no install came after its stage 1
  wire lemma_write = !(dut.s3_write && dut.rcvy_s3_stream_q == track_k) ||
      ((dut.rcvy_s3_take_any_q == sh_take_any_q) && (dut.rcvy_s3_recov_q == sh_recov_q) &&
       (dut.rcvy_s3_hist_q == sh_hist_q) && (dut.s3_cnt_next == sh_cnt_q));
  wire [1:0] track_epoch = epochs_q[track_k*2+:2];
  wire lemma_epoch = (!(dut.rcvy_s2_valid_q && dut.rcvy_s2_stream_q == track_k) ||
      (dut.rcvy_s2_table_epoch_q + {1'b0, pl_install_q[1]} == track_epoch)) &&
      (!(dut.rcvy_s3_valid_q && dut.rcvy_s3_stream_q == track_k) ||
      (dut.rcvy_s3_table_epoch_q + {1'b0, pl_install_q[1]} + {1'b0, pl_install_q[2]} ==
       track_epoch));
  wire lemma_window = (sh_hist_q & ~track_window) == 32'd0 &&
      (sh_before_hist_q & ~track_window) == 32'd0;

  always_ff @(posedge clk) begin
    if (!init_q) begin
`ifdef CHECK_RECORD
      a_record : assert property (p_record);
      a_decision : assert property (p_decision);
      a_answer : assert property (p_answer);
`endif
`ifdef CHECK_ONCE
      a_once : assert property (p_once);
`endif
`ifdef CHECK_TIMING
      a_timing : assert property (p_timing);
      a_sw_fields : assert property (p_sw_fields);
`endif
`ifdef CHECK_INTERLOCK
      a_interlock : assert property (p_interlock);
`endif
`ifdef COVER_RECORD
      c_duplicate : cover (frame_update && res_inc[FR_RC_DISCARDED]);
      c_lost : cover (frame_update && res_lost != 6'd0);
      c_expiry : cover (exp_acts);
      c_read : cover (sw_done && pl_read_q[4] && sw_rdata != 32'd0);
`endif
`ifdef LEMMAS
      a_lemma_timer : assert (lemma_timer);
      a_lemma_window : assert (lemma_window);
      a_lemma_issue : assert (lemma_issue);
      a_lemma_stages : assert (lemma_stages);
      a_lemma_sw : assert (lemma_sw);
      a_lemma_write : assert (lemma_write);
      a_lemma_epoch : assert (lemma_epoch);
`endif
    end
  end

endmodule
