// Transmit controller. At each mPacket boundary, once the gap is over, it picks
// an express frame, a respond, a verify, the continuation of a preempted frame
// or a new preemptable frame, and then issues one line command per step into
// the t1 register. A preemptable fragment is broken after a data word from
// flags that were registered one word ahead, so the step decision compares no
// wide counts.
module mms_merge (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        step,
    // configuration, verify process and gate schedule
    input  wire        cfg_tx_en,
    input  wire [ 1:0] cfg_add_frag,
    input  wire        link_up,
    input  wire        vfy_p_active,
    input  wire        vfy_verify_req,
    input  wire        vfy_respond_req,
    input  wire        gcl_hold,
    // express buffer head
    input  wire        exp_offer,
    input  wire        exp_valid,
    input  wire [31:0] exp_data,
    input  wire [ 2:0] exp_bytes,
    input  wire        exp_first,
    input  wire        exp_last,
    input  wire        exp_abort,
    input  wire        exp_len_err,
    input  wire [13:0] exp_len,
    output wire        merge_exp_pop,
    output wire        merge_exp_flush,
    // preemptable buffer head
    input  wire        pre_offer,
    input  wire        pre_valid,
    input  wire [31:0] pre_data,
    input  wire [ 2:0] pre_bytes,
    input  wire        pre_first,
    input  wire        pre_last,
    input  wire        pre_abort,
    input  wire        pre_len_err,
    input  wire [13:0] pre_len,
    output wire        merge_pre_pop,
    output wire        merge_pre_flush,
    // t1 command
    output reg  [ 2:0] merge_kind_t1,
    output reg  [31:0] merge_data_t1,
    output reg  [ 2:0] merge_bytes_t1,
    output reg         merge_last_t1,
    output reg  [ 1:0] merge_end_t1,
    output reg         merge_crc_pre_t1,
    output reg         merge_crc_init_t1,
    // verify process
    output wire        merge_verify_start,
    output wire        merge_respond_start,
    // counter events
    output reg         merge_cnt_exp_frame,
    output reg         merge_cnt_pre_whole,
    output reg         merge_cnt_pre_preempted,
    output reg         merge_cnt_frag,
    output reg         merge_cnt_verify,
    output reg         merge_cnt_respond,
    output reg  [ 1:0] merge_cnt_underrun,
    output reg  [ 1:0] merge_cnt_len_err,
    output reg  [ 1:0] merge_cnt_abort,
    output reg         merge_cnt_abandoned,
    // worst-case hold and release figures in words
    output reg  [ 7:0] merge_hold_advance,
    output reg  [ 7:0] merge_release_advance
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sequencer states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_HDR1 = 3'd1;
  localparam [STATE_W-1:0] ST_DATA = 3'd2;
  localparam [STATE_W-1:0] ST_VR = 3'd3;
  localparam [STATE_W-1:0] ST_END = 3'd4;
  localparam [STATE_W-1:0] ST_TERM = 3'd5;

  // mPacket formats
  localparam integer FMT_W = 3;
  localparam [FMT_W-1:0] FMT_EXP = 3'd0;
  localparam [FMT_W-1:0] FMT_WHOLE = 3'd1;
  localparam [FMT_W-1:0] FMT_START = 3'd2;
  localparam [FMT_W-1:0] FMT_CONT = 3'd3;
  localparam [FMT_W-1:0] FMT_VERIFY = 3'd4;
  localparam [FMT_W-1:0] FMT_RESPOND = 3'd5;

  // Break rule in words and octets. A fragment must carry 15 + 16 x addFragSize
  // words before it may break, and the frame must hold at least 64 octets from
  // the current word on, so 60 follow it.
  localparam integer MIN_W = 6;
  localparam [MIN_W-1:0] MIN_BASE_WORDS = 6'd15;
  localparam [TX_LEN_W-1:0] TAIL_REST = 14'd64;
  localparam [TX_LEN_W-1:0] PAD_LEN = 14'd60;
  localparam [TX_LEN_W-1:0] TAIL_REST_NEXT = 14'd68;
  localparam [TX_LEN_W-1:0] WORD_OCTETS = 14'd4;
  localparam integer WORDS_W = 4;
  localparam [WORDS_W-1:0] PAD_LAST_WORD = 4'd14;
  localparam [WORDS_W-1:0] VR_LAST_WORD = 4'd14;
  localparam [TX_BYTES_W-1:0] FULL_WORD = 3'd4;

  // Gap after the terminate word: two idle words, or three with the deficit
  localparam integer GAP_W = 2;
  localparam [GAP_W-1:0] GAP_SHORT = 2'd2;
  localparam [GAP_W-1:0] GAP_LONG = 2'd3;
  localparam [1:0] LANE_ERROR_TERM = 2'd1;

  // Figures of the implemented rules, in words at one word per step. The worst
  // hold is a fragment of 119 + 64 x addFragSize octets, which cannot break,
  // decided in the step before hold: its second header word, 30 + 16 x
  // addFragSize data words and its end word, then four steps to the pins.
  // Release is the four steps from a decision to the pins.
  localparam [7:0] HOLD_ADVANCE_BASE = 8'd35;
  localparam [7:0] RELEASE_ADVANCE = 8'd4;

  // Sequencer
  reg [STATE_W-1:0] merge_state;
  reg [FMT_W-1:0] merge_fmt;
  reg [GAP_W-1:0] merge_gap_left;
  reg [1:0] merge_deficit;
  reg [7:0] merge_smd;
  reg [7:0] merge_frag_code;
  reg [1:0] merge_frame_count;
  reg [1:0] merge_frag_count;
  reg merge_preempted;
  reg [WORDS_W-1:0] merge_vr_count;

  // Frame and fragment progress
  reg [TX_LEN_W-1:0] merge_rest;
  reg merge_tail_ok;
  reg [MIN_W-1:0] merge_min_left;
  reg merge_min_ok;
  reg merge_breakable;
  reg merge_short;
  reg [WORDS_W-1:0] merge_word_count;
  reg merge_in_pad;
  reg merge_pad_abort;
  reg merge_first_word;

  // Trailer of the mPacket being ended
  reg [END_KIND_W-1:0] merge_end_kind;
  reg merge_end_term;
  reg [1:0] merge_end_lane;

  // A recent flush of the preemptable buffer
  reg merge_pre_flush_q;

  // Next values
  reg [STATE_W-1:0] state_next;
  reg [FMT_W-1:0] fmt_next;
  reg [GAP_W-1:0] gap_left_next;
  reg [1:0] deficit_next;
  reg [7:0] smd_next;
  reg [7:0] frag_code_next;
  reg [1:0] frame_count_next;
  reg [1:0] frag_count_next;
  reg preempted_next;
  reg [WORDS_W-1:0] vr_count_next;
  reg [TX_LEN_W-1:0] rest_next;
  reg tail_ok_next;
  reg [MIN_W-1:0] min_left_next;
  reg min_ok_next;
  reg breakable_next;
  reg short_next;
  reg [WORDS_W-1:0] word_count_next;
  reg in_pad_next;
  reg pad_abort_next;
  reg first_word_next;
  reg [END_KIND_W-1:0] end_kind_next;
  reg end_term_next;
  reg [1:0] end_lane_next;

  reg [CMD_KIND_W-1:0] kind_next;
  reg [TX_DATA_W-1:0] data_next;
  reg [TX_BYTES_W-1:0] bytes_next;
  reg last_next;
  reg [END_KIND_W-1:0] end_next;
  reg crc_pre_next;
  reg crc_init_next;

  reg exp_pop;
  reg exp_flush;
  reg pre_pop;
  reg pre_flush;
  reg verify_start;
  reg respond_start;
  reg cnt_exp_frame;
  reg cnt_pre_whole;
  reg cnt_pre_preempted;
  reg cnt_frag;
  reg [1:0] cnt_underrun;
  reg [1:0] cnt_len_err;
  reg [1:0] cnt_abort;
  reg cnt_abandoned;

  // Head of the buffer that the current frame comes from
  wire use_pre = merge_fmt == FMT_WHOLE || merge_fmt == FMT_START || merge_fmt == FMT_CONT;
  wire fmt_fragment = merge_fmt == FMT_START || merge_fmt == FMT_CONT;
  wire head_valid = use_pre ? pre_valid : exp_valid;
  wire [TX_DATA_W-1:0] head_data = use_pre ? pre_data : exp_data;
  wire [TX_BYTES_W-1:0] head_bytes = use_pre ? pre_bytes : exp_bytes;
  wire head_last = use_pre ? pre_last : exp_last;
  wire head_abort = use_pre ? pre_abort : exp_abort;
  wire head_len_err = use_pre ? pre_len_err : exp_len_err;
  wire head_class = use_pre;

  wire link_lost = !link_up;
  wire abandon_fragment = fmt_fragment && link_lost &&
      (merge_state == ST_HDR1 || merge_state == ST_DATA);
  wire exp_ready = exp_offer && exp_valid && exp_first;
  // A new preemptable frame waits one cycle after a flush, because the
  // buffer's registered offer may still show the flushed frame then.
  wire pre_ready = pre_offer && pre_valid && pre_first && !merge_pre_flush_q;

  // Unused lanes of a short last word go out as zero
  reg [TX_DATA_W-1:0] head_masked;
  always @* begin
    case (head_bytes)
      3'd1: head_masked = {24'd0, head_data[7:0]};
      3'd2: head_masked = {16'd0, head_data[15:0]};
      3'd3: head_masked = {8'd0, head_data[23:0]};
      default: head_masked = head_data;
    endcase
  end

  // Header codes
  function [7:0] smd_s_code(input [1:0] count);
    case (count)
      2'd0: smd_s_code = C99_SMD_S0;
      2'd1: smd_s_code = C99_SMD_S1;
      2'd2: smd_s_code = C99_SMD_S2;
      default: smd_s_code = C99_SMD_S3;
    endcase
  endfunction

  function [7:0] smd_c_code(input [1:0] count);
    case (count)
      2'd0: smd_c_code = C99_SMD_C0;
      2'd1: smd_c_code = C99_SMD_C1;
      2'd2: smd_c_code = C99_SMD_C2;
      default: smd_c_code = C99_SMD_C3;
    endcase
  endfunction

  function [7:0] frag_code(input [1:0] count);
    case (count)
      2'd0: frag_code = C99_FRAG_0;
      2'd1: frag_code = C99_FRAG_1;
      2'd2: frag_code = C99_FRAG_2;
      default: frag_code = C99_FRAG_3;
    endcase
  endfunction

  // Step decision
  always @* begin
    state_next        = merge_state;
    fmt_next          = merge_fmt;
    gap_left_next     = merge_gap_left;
    deficit_next      = merge_deficit;
    smd_next          = merge_smd;
    frag_code_next    = merge_frag_code;
    frame_count_next  = merge_frame_count;
    frag_count_next   = merge_frag_count;
    preempted_next    = merge_preempted;
    vr_count_next     = merge_vr_count;
    rest_next         = merge_rest;
    tail_ok_next      = merge_tail_ok;
    min_left_next     = merge_min_left;
    min_ok_next       = merge_min_ok;
    breakable_next    = merge_breakable;
    short_next        = merge_short;
    word_count_next   = merge_word_count;
    in_pad_next       = merge_in_pad;
    pad_abort_next    = merge_pad_abort;
    first_word_next   = merge_first_word;
    end_kind_next     = merge_end_kind;
    end_term_next     = merge_end_term;
    end_lane_next     = merge_end_lane;

    kind_next         = CMD_IDLE;
    data_next         = {TX_DATA_W{1'b0}};
    bytes_next        = {TX_BYTES_W{1'b0}};
    last_next         = 1'b0;
    end_next          = END_FCS;
    crc_pre_next      = 1'b0;
    crc_init_next     = 1'b0;

    exp_pop           = 1'b0;
    exp_flush         = 1'b0;
    pre_pop           = 1'b0;
    pre_flush         = 1'b0;
    verify_start      = 1'b0;
    respond_start     = 1'b0;
    cnt_exp_frame     = 1'b0;
    cnt_pre_whole     = 1'b0;
    cnt_pre_preempted = 1'b0;
    cnt_frag          = 1'b0;
    cnt_underrun      = 2'b00;
    cnt_len_err       = 2'b00;
    cnt_abort         = 2'b00;
    cnt_abandoned     = 1'b0;

    case (merge_state)
      ST_IDLE: begin
        if (merge_gap_left != {GAP_W{1'b0}}) begin
          gap_left_next = merge_gap_left - 1'b1;
        end else begin
          if (cfg_tx_en) begin
            if (exp_ready) begin
              if (exp_len_err) begin
                exp_pop                   = 1'b1;
                cnt_len_err[TX_CLASS_EXP] = 1'b1;
              end else begin
                kind_next  = CMD_HDR0;
                state_next = ST_HDR1;
                fmt_next   = FMT_EXP;
                smd_next   = C99_SMD_E;
              end
            end else if (vfy_respond_req && !gcl_hold) begin
              kind_next     = CMD_HDR0;
              state_next    = ST_HDR1;
              fmt_next      = FMT_RESPOND;
              smd_next      = C99_SMD_R;
              respond_start = 1'b1;
            end else if (vfy_verify_req && !gcl_hold) begin
              kind_next    = CMD_HDR0;
              state_next   = ST_HDR1;
              fmt_next     = FMT_VERIFY;
              smd_next     = C99_SMD_V;
              verify_start = 1'b1;
            end else if (merge_preempted && pre_valid && !gcl_hold && !link_lost) begin
              kind_next       = CMD_HDR0;
              state_next      = ST_HDR1;
              fmt_next        = FMT_CONT;
              smd_next        = smd_c_code(merge_frame_count - 1'b1);
              frag_code_next  = frag_code(merge_frag_count);
              frag_count_next = merge_frag_count + 1'b1;
              cnt_frag        = 1'b1;
            end else if (pre_ready && !gcl_hold && !merge_preempted) begin
              if (pre_len_err) begin
                pre_pop                   = 1'b1;
                cnt_len_err[TX_CLASS_PRE] = 1'b1;
              end else begin
                kind_next  = CMD_HDR0;
                state_next = ST_HDR1;
                if (vfy_p_active && !link_lost) begin
                  fmt_next         = FMT_START;
                  smd_next         = smd_s_code(merge_frame_count);
                  frame_count_next = merge_frame_count + 1'b1;
                  frag_count_next  = 2'd0;
                end else begin
                  fmt_next = FMT_WHOLE;
                  smd_next = C99_SMD_E;
                end
              end
            end
          end

          // Counts of whatever starts now. An express frame between two
          // fragments leaves the preemptable frame's octet count alone.
          if (kind_next == CMD_HDR0) begin
            min_left_next   = MIN_BASE_WORDS + {cfg_add_frag, 4'd0};
            min_ok_next     = 1'b0;
            breakable_next  = vfy_p_active;
            first_word_next = 1'b1;
            vr_count_next   = {WORDS_W{1'b0}};
            word_count_next = {WORDS_W{1'b0}};
            in_pad_next     = 1'b0;
            pad_abort_next  = 1'b0;
            if (fmt_next == FMT_CONT) begin
              short_next = 1'b0;
            end else if (fmt_next == FMT_EXP) begin
              short_next = exp_len < PAD_LEN;
            end else if (fmt_next == FMT_START || fmt_next == FMT_WHOLE) begin
              short_next   = pre_len < PAD_LEN;
              rest_next    = pre_len;
              tail_ok_next = pre_len >= TAIL_REST;
            end
          end
        end
      end

      ST_HDR1: begin
        if (abandon_fragment) begin
          kind_next      = CMD_END;
          end_next       = END_ERROR;
          pre_flush      = 1'b1;
          preempted_next = 1'b0;
          cnt_abandoned  = 1'b1;
          if (merge_fmt == FMT_CONT) cnt_pre_preempted = 1'b1;
          else cnt_pre_whole = 1'b1;
          state_next = ST_IDLE;
        end else begin
          kind_next = CMD_HDR1;
          if (merge_fmt == FMT_CONT)
            data_next = {merge_frag_code, merge_smd, C99_PREAMBLE, C99_PREAMBLE};
          else data_next = {merge_smd, C99_PREAMBLE, C99_PREAMBLE, C99_PREAMBLE};
          if (merge_fmt == FMT_VERIFY || merge_fmt == FMT_RESPOND) state_next = ST_VR;
          else state_next = ST_DATA;
        end
      end

      ST_DATA: begin
        if (abandon_fragment) begin
          kind_next      = CMD_END;
          end_next       = END_ERROR;
          // The buffer flushes up to the frame's last beat, which padding has already taken
          pre_flush      = !merge_in_pad;
          preempted_next = 1'b0;
          cnt_abandoned  = 1'b1;
          if (merge_fmt == FMT_CONT) cnt_pre_preempted = 1'b1;
          else cnt_pre_whole = 1'b1;
          state_next = ST_IDLE;
        end else if (merge_in_pad) begin
          kind_next       = CMD_DATA;
          bytes_next      = FULL_WORD;
          crc_pre_next    = fmt_fragment;
          word_count_next = merge_word_count + 1'b1;
          if (merge_word_count == PAD_LAST_WORD) begin
            last_next = 1'b1;
            end_next = merge_pad_abort ? END_ABORT : END_FCS;
            state_next = ST_END;
            cnt_abort[head_class] = merge_pad_abort;
            cnt_exp_frame = merge_fmt == FMT_EXP;
            cnt_pre_whole = merge_fmt == FMT_WHOLE || merge_fmt == FMT_START;
          end
        end else if (!head_valid || head_len_err) begin
          kind_next                = CMD_END;
          end_next                 = END_ERROR;
          exp_pop                  = !use_pre && head_valid;
          pre_pop                  = use_pre && head_valid;
          exp_flush                = !use_pre && !head_valid;
          pre_flush                = use_pre && !head_valid;
          cnt_underrun[head_class] = !head_valid;
          cnt_len_err[head_class]  = head_valid;
          preempted_next           = merge_preempted && !fmt_fragment;
          cnt_exp_frame            = merge_fmt == FMT_EXP;
          cnt_pre_whole            = merge_fmt == FMT_WHOLE || merge_fmt == FMT_START;
          cnt_pre_preempted        = merge_fmt == FMT_CONT;
          state_next               = ST_IDLE;
        end else begin
          kind_next       = CMD_DATA;
          bytes_next      = FULL_WORD;
          exp_pop         = !use_pre;
          pre_pop         = use_pre;
          crc_pre_next    = fmt_fragment;
          crc_init_next   = merge_first_word && merge_fmt != FMT_CONT;
          first_word_next = 1'b0;
          word_count_next = merge_word_count + 1'b1;
          min_ok_next     = merge_min_left <= 6'd2;
          if (merge_min_left != {MIN_W{1'b0}}) min_left_next = merge_min_left - 1'b1;
          if (use_pre) begin
            rest_next    = merge_rest - WORD_OCTETS;
            tail_ok_next = merge_rest >= TAIL_REST_NEXT;
          end
          data_next = head_last ? head_masked : head_data;

          if (merge_short) begin
            // A short frame always ends on its 15th word, which is full
            if (merge_word_count == PAD_LAST_WORD) begin
              last_next = 1'b1;
              end_next = head_abort ? END_ABORT : END_FCS;
              state_next = ST_END;
              cnt_abort[head_class] = head_abort;
              cnt_exp_frame = merge_fmt == FMT_EXP;
              cnt_pre_whole = merge_fmt == FMT_WHOLE || merge_fmt == FMT_START;
            end else if (head_last) begin
              in_pad_next    = 1'b1;
              pad_abort_next = head_abort;
            end
          end else if (head_last) begin
            bytes_next            = head_bytes;
            last_next             = 1'b1;
            end_next              = head_abort ? END_ABORT : END_FCS;
            preempted_next        = merge_preempted && !fmt_fragment;
            state_next            = ST_END;
            cnt_abort[head_class] = head_abort;
            cnt_exp_frame         = merge_fmt == FMT_EXP;
            cnt_pre_whole         = merge_fmt == FMT_WHOLE || merge_fmt == FMT_START;
            cnt_pre_preempted     = merge_fmt == FMT_CONT;
          end else if (fmt_fragment && merge_breakable && (exp_offer || gcl_hold) &&
                       merge_min_ok && merge_tail_ok) begin
            last_next      = 1'b1;
            end_next       = END_MCRC;
            preempted_next = 1'b1;
            state_next     = ST_END;
          end
        end
      end

      ST_VR: begin
        kind_next     = CMD_DATA;
        bytes_next    = FULL_WORD;
        crc_init_next = merge_vr_count == {WORDS_W{1'b0}};
        vr_count_next = merge_vr_count + 1'b1;
        if (merge_vr_count == VR_LAST_WORD) begin
          last_next  = 1'b1;
          end_next   = END_MCRC;
          state_next = ST_END;
        end
      end

      ST_END: begin
        kind_next = CMD_END;
        end_next  = merge_end_kind;
        if (merge_end_term) state_next = ST_TERM;
        else state_next = ST_IDLE;
      end

      ST_TERM: begin
        kind_next  = CMD_TERM;
        state_next = ST_IDLE;
      end

      default: state_next = ST_IDLE;
    endcase

    // A preempted frame that is not on the line is dropped on link loss in
    // any step, also between its fragments and after its break word
    if (merge_preempted && link_lost && !abandon_fragment) begin
      pre_flush         = 1'b1;
      preempted_next    = 1'b0;
      cnt_abandoned     = 1'b1;
      cnt_pre_preempted = 1'b1;
    end

    // Trailer of a last data word
    if (last_next) begin
      end_kind_next = end_next;
      end_term_next = bytes_next == FULL_WORD;
      end_lane_next = bytes_next[1:0];
    end

    // Gap and deficit idle count from the lane of the terminate
    if (state_next == ST_IDLE && merge_state != ST_IDLE) begin
      if (merge_state == ST_TERM) begin
        gap_left_next = GAP_SHORT;
      end else begin
        if (kind_next == CMD_END && end_next == END_ERROR && merge_state != ST_END) begin
          end_lane_next = LANE_ERROR_TERM;
        end else begin
          end_lane_next = merge_end_lane;
        end
        // The deficit wraps by 4 exactly when the longer gap is taken
        gap_left_next = ({1'b0, merge_deficit} + {1'b0, end_lane_next} > 3'd3) ? GAP_LONG : GAP_SHORT;
        deficit_next = merge_deficit + end_lane_next;
      end
    end
  end

  // Sequencer registers, loaded on steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_state       <= ST_IDLE;
      merge_fmt         <= FMT_EXP;
      merge_gap_left    <= {GAP_W{1'b0}};
      merge_deficit     <= 2'd0;
      merge_smd         <= 8'd0;
      merge_frag_code   <= 8'd0;
      merge_frame_count <= 2'd0;
      merge_frag_count  <= 2'd0;
      merge_preempted   <= 1'b0;
      merge_vr_count    <= {WORDS_W{1'b0}};
      merge_rest        <= {TX_LEN_W{1'b0}};
      merge_tail_ok     <= 1'b0;
      merge_min_left    <= {MIN_W{1'b0}};
      merge_min_ok      <= 1'b0;
      merge_breakable   <= 1'b0;
      merge_short       <= 1'b0;
      merge_word_count  <= {WORDS_W{1'b0}};
      merge_in_pad      <= 1'b0;
      merge_pad_abort   <= 1'b0;
      merge_first_word  <= 1'b0;
      merge_end_kind    <= END_FCS;
      merge_end_term    <= 1'b0;
      merge_end_lane    <= 2'd0;
      merge_kind_t1     <= CMD_IDLE;
      merge_data_t1     <= {TX_DATA_W{1'b0}};
      merge_bytes_t1    <= {TX_BYTES_W{1'b0}};
      merge_last_t1     <= 1'b0;
      merge_end_t1      <= END_FCS;
      merge_crc_pre_t1  <= 1'b0;
      merge_crc_init_t1 <= 1'b0;
    end else if (step) begin
      merge_state       <= state_next;
      merge_fmt         <= fmt_next;
      merge_gap_left    <= gap_left_next;
      merge_deficit     <= deficit_next;
      merge_smd         <= smd_next;
      merge_frag_code   <= frag_code_next;
      merge_frame_count <= frame_count_next;
      merge_frag_count  <= frag_count_next;
      merge_preempted   <= preempted_next;
      merge_vr_count    <= vr_count_next;
      merge_rest        <= rest_next;
      merge_tail_ok     <= tail_ok_next;
      merge_min_left    <= min_left_next;
      merge_min_ok      <= min_ok_next;
      merge_breakable   <= breakable_next;
      merge_short       <= short_next;
      merge_word_count  <= word_count_next;
      merge_in_pad      <= in_pad_next;
      merge_pad_abort   <= pad_abort_next;
      merge_first_word  <= first_word_next;
      merge_end_kind    <= end_kind_next;
      merge_end_term    <= end_term_next;
      merge_end_lane    <= end_lane_next;
      merge_kind_t1     <= kind_next;
      merge_data_t1     <= data_next;
      merge_bytes_t1    <= bytes_next;
      merge_last_t1     <= last_next;
      merge_end_t1      <= end_next;
      merge_crc_pre_t1  <= crc_pre_next;
      merge_crc_init_t1 <= crc_init_next;
    end
  end

  // Flush seen one cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_pre_flush_q <= 1'b0;
    else merge_pre_flush_q <= merge_pre_flush;
  end

  // Buffer and verify strobes, only in step cycles
  assign merge_exp_pop       = step && exp_pop;
  assign merge_exp_flush     = step && exp_flush;
  assign merge_pre_pop       = step && pre_pop;
  assign merge_pre_flush     = step && pre_flush;
  assign merge_verify_start  = step && verify_start;
  assign merge_respond_start = step && respond_start;

  // Counter events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_cnt_exp_frame     <= 1'b0;
      merge_cnt_pre_whole     <= 1'b0;
      merge_cnt_pre_preempted <= 1'b0;
      merge_cnt_frag          <= 1'b0;
      merge_cnt_verify        <= 1'b0;
      merge_cnt_respond       <= 1'b0;
      merge_cnt_underrun      <= 2'b00;
      merge_cnt_len_err       <= 2'b00;
      merge_cnt_abort         <= 2'b00;
      merge_cnt_abandoned     <= 1'b0;
    end else begin
      merge_cnt_exp_frame     <= step && cnt_exp_frame;
      merge_cnt_pre_whole     <= step && cnt_pre_whole;
      merge_cnt_pre_preempted <= step && cnt_pre_preempted;
      merge_cnt_frag          <= step && cnt_frag;
      merge_cnt_verify        <= step && verify_start;
      merge_cnt_respond       <= step && respond_start;
      merge_cnt_underrun      <= step ? cnt_underrun : 2'b00;
      merge_cnt_len_err       <= step ? cnt_len_err : 2'b00;
      merge_cnt_abort         <= step ? cnt_abort : 2'b00;
      merge_cnt_abandoned     <= step && cnt_abandoned;
    end
  end

  // Hold and release figures for the addFragSize in force
  always @* begin
    merge_hold_advance    = HOLD_ADVANCE_BASE + {2'b00, cfg_add_frag, 4'd0};
    merge_release_advance = RELEASE_ADVANCE;
  end

endmodule
