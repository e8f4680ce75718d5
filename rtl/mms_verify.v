// Verify and respond processes. With preemption and verification enabled and
// the link up, we ask merge for a verify mPacket, time VERIFY_TIME clock cycles
// from its start and retry up to VERIFY_LIMIT mPackets until a respond comes
// back. Received verify mPackets raise one respond request until merge starts
// a respond. Both requests wait while the gate schedule holds the line.
module mms_verify (
    input  wire        clk,
    input  wire        rst_n,
    // configuration
    input  wire        cfg_pre_en,
    input  wire        cfg_verify_dis,
    input  wire [25:0] cfg_verify_time,
    input  wire [ 7:0] cfg_verify_limit,
    // link and local receiver
    input  wire        link_up,
    input  wire        vr_verify_rcvd,
    input  wire        vr_respond_rcvd,
    // hold and merge
    input  wire        gcl_hold,
    input  wire        merge_verify_start,
    input  wire        merge_respond_start,
    output wire        vfy_verify_req,
    output wire        vfy_respond_req,
    output wire        vfy_p_active,
    output wire [ 2:0] vfy_status
);

  // The shared header holds definitions for every unit, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [VSTAT_W-1:0] vfy_status_q;
  reg [VSTAT_W-1:0] status_next;
  reg vfy_verify_q;
  reg verify_next;
  reg vfy_respond_q;
  reg vfy_p_active_q;
  reg vfy_timer_run_q;
  reg [VERIFY_TIME_W-1:0] vfy_timer_q;
  reg [VERIFY_LIMIT_W-1:0] vfy_sent_q;

  wire disabled = !cfg_pre_en || cfg_verify_dis;
  wire verifying = vfy_status_q == VSTAT_VERIFYING;
  wire verify_start = verifying && vfy_verify_q && merge_verify_start;

  // A time of 0 or 1 both end in the first cycle after the start
  wire expired = vfy_timer_run_q && (vfy_timer_q[VERIFY_TIME_W-1:1] == {(VERIFY_TIME_W - 1) {1'b0}});
  wire retry_allowed = vfy_sent_q < cfg_verify_limit;

  // Status
  always @(*) begin
    status_next = vfy_status_q;
    verify_next = vfy_verify_q && !verify_start;

    if (disabled) begin
      status_next = VSTAT_DISABLED;
      verify_next = 1'b0;
    end else if (!link_up) begin
      status_next = VSTAT_INITIAL;
      verify_next = 1'b0;
    end else begin
      case (vfy_status_q)
        VSTAT_DISABLED: status_next = VSTAT_INITIAL;
        VSTAT_INITIAL: begin
          status_next = VSTAT_VERIFYING;
          verify_next = 1'b1;
        end
        // A respond in the timer's last cycle still counts
        VSTAT_VERIFYING: begin
          if (vr_respond_rcvd) begin
            status_next = VSTAT_SUCCEEDED;
            verify_next = 1'b0;
          end else if (expired && retry_allowed) begin
            verify_next = 1'b1;
          end else if (expired) begin
            status_next = VSTAT_FAILED;
            verify_next = 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfy_status_q <= VSTAT_INITIAL;
      vfy_verify_q <= 1'b0;
    end else begin
      vfy_status_q <= status_next;
      vfy_verify_q <= verify_next;
    end
  end

  // Response timer and verify count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfy_timer_run_q <= 1'b0;
      vfy_timer_q     <= {VERIFY_TIME_W{1'b0}};
      vfy_sent_q      <= {VERIFY_LIMIT_W{1'b0}};
    end else begin
      if (status_next != VSTAT_VERIFYING) begin
        vfy_timer_run_q <= 1'b0;
      end else if (verify_start) begin
        vfy_timer_run_q <= 1'b1;
      end else if (expired) begin
        vfy_timer_run_q <= 1'b0;
      end

      // The count runs on its own flag only and keeps the status decode off
      // its carry chain. Whatever it holds once stopped is reloaded at the
      // next start.
      if (verify_start) begin
        vfy_timer_q <= cfg_verify_time;
      end else if (vfy_timer_run_q) begin
        vfy_timer_q <= vfy_timer_q - 1'b1;
      end

      if (vfy_status_q != VSTAT_VERIFYING) begin
        vfy_sent_q <= {VERIFY_LIMIT_W{1'b0}};
      end else if (verify_start) begin
        vfy_sent_q <= vfy_sent_q + 1'b1;
      end
    end
  end

  // Respond request, where a verify in the start cycle raises a new one.
  // Only a respond start clears it, so a request taken before the link fell
  // or preemption was disabled is still answered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfy_respond_q <= 1'b0;
    end else begin
      vfy_respond_q <= (vfy_respond_q && !merge_respond_start) ||
          (vr_verify_rcvd && cfg_pre_en && link_up);
    end
  end

  // p_active is registered like the status, so a link change reaches merge
  // no earlier than the cycle after it was sampled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vfy_p_active_q <= 1'b0;
    end else begin
      vfy_p_active_q <= cfg_pre_en && link_up &&
          ((status_next == VSTAT_SUCCEEDED) || cfg_verify_dis);
    end
  end

  assign vfy_verify_req  = vfy_verify_q && !gcl_hold;
  assign vfy_respond_req = vfy_respond_q && !gcl_hold;
  assign vfy_p_active    = vfy_p_active_q;
  assign vfy_status      = vfy_status_q;

endmodule
