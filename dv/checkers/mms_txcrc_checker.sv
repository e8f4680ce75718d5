// Bound assertions on the t1 commands into mms_txcrc, its CRC runs and the t2 commands
// Bound with .* to the ports and the two run registers of mms_txcrc
// The reset is asynchronous in the design and disables the assertions here
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mms_txcrc_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        step,
    input wire [ 2:0] merge_kind_t1,
    input wire [31:0] merge_data_t1,
    input wire [ 2:0] merge_bytes_t1,
    input wire        merge_last_t1,
    input wire [ 1:0] merge_end_t1,
    input wire        merge_crc_pre_t1,
    input wire        merge_crc_init_t1,
    input wire [ 2:0] txcrc_kind_t2,
    input wire [31:0] txcrc_data_t2,
    input wire [ 2:0] txcrc_bytes_t2,
    input wire        txcrc_last_t2,
    input wire [ 1:0] txcrc_end_t2,
    input wire [31:0] txcrc_trailer_t2,
    input wire [31:0] txcrc_local_state,
    input wire [31:0] txcrc_pre_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mms_tx_defs.vh"
  `include "mms_c99_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Command order on t1
  localparam [2:0] ORDER_GAP = 3'd0;
  localparam [2:0] ORDER_HEADER = 3'd1;
  localparam [2:0] ORDER_BODY = 3'd2;
  localparam [2:0] ORDER_END = 3'd3;
  localparam [2:0] ORDER_TERM = 3'd4;

  // Bytewise CRC-32, kept apart from the matrix form on purpose
  function automatic [31:0] chk_crc_bytes(input [31:0] state, input [31:0] data, input [2:0] bytes);
    reg [31:0] value;
    integer lane;
    integer bit_index;
    begin
      value = state;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (lane < bytes) begin
          value = value ^ {24'd0, data[8*lane+:8]};
          for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
            value = value[0] ? (value >> 1) ^ C99_CRC_POLY_REFL : value >> 1;
          end
        end
      end
      chk_crc_bytes = value;
    end
  endfunction

  // Our own runs and command order
  reg  [31:0] chk_local;
  reg  [31:0] chk_pre;
  reg  [ 2:0] chk_order;
  reg  [ 1:0] chk_end;
  reg         chk_first_data;
  reg         chk_full_tail;

  wire        data_word;
  wire        last_word;
  wire [31:0] chk_base;
  wire [31:0] chk_next;
  wire [31:0] chk_trailer;

  assign data_word = (merge_kind_t1 == CMD_DATA);
  assign last_word = data_word & merge_last_t1;
  assign chk_base = merge_crc_init_t1 ? C99_CRC_INIT : merge_crc_pre_t1 ? chk_pre : chk_local;
  assign chk_next = chk_crc_bytes(chk_base, merge_data_t1, merge_bytes_t1);
  assign chk_trailer = (merge_end_t1 == END_MCRC) ? ~chk_next ^ C99_MCRC_MASK : ~chk_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_local      <= C99_CRC_INIT;
      chk_pre        <= C99_CRC_INIT;
      chk_order      <= ORDER_GAP;
      chk_end        <= END_FCS;
      chk_first_data <= 1'b0;
      chk_full_tail  <= 1'b0;
    end else if (step) begin
      if (data_word) begin
        if (merge_crc_pre_t1) begin
          chk_pre <= chk_next;
        end else begin
          chk_local <= chk_next;
        end
      end
      chk_first_data <= (merge_kind_t1 == CMD_HDR1);
      case (merge_kind_t1)
        CMD_HDR0: chk_order <= ORDER_HEADER;
        CMD_HDR1: chk_order <= ORDER_BODY;
        CMD_DATA: chk_order <= merge_last_t1 ? ORDER_END : ORDER_BODY;
        CMD_END:
        chk_order <= (chk_order == ORDER_END && merge_end_t1 != END_ERROR && chk_full_tail) ?
            ORDER_TERM : ORDER_GAP;
        default: chk_order <= ORDER_GAP;
      endcase
      if (last_word) begin
        chk_end       <= merge_end_t1;
        chk_full_tail <= (merge_bytes_t1 == 3'd4);
      end
    end
  end

  // t1 commands
  a_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !$isunknown(
      {merge_kind_t1, merge_last_t1, merge_end_t1, merge_crc_pre_t1, merge_crc_init_t1}
  ))
  else $error("mms_txcrc: unknown bits on the t1 command");

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> merge_kind_t1 <= CMD_TERM)
  else $error("mms_txcrc: t1 command kind %0d", $sampled(merge_kind_t1));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) step && data_word |-> !$isunknown(
      {merge_data_t1, merge_bytes_t1}
  ))
  else $error("mms_txcrc: unknown data or byte count on a data command");

  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && data_word |-> merge_bytes_t1 >= 3'd1 && merge_bytes_t1 <= 3'd4)
  else $error("mms_txcrc: byte count %0d on a data command", $sampled(merge_bytes_t1));

  a_bytes_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && data_word && !merge_last_t1 |-> merge_bytes_t1 == 3'd4)
  else $error("mms_txcrc: %0d bytes on a data word that is not last", $sampled(merge_bytes_t1));

  a_mcrc_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && last_word && merge_end_t1 == END_MCRC |-> merge_bytes_t1 == 3'd4)
  else $error("mms_txcrc: mCRC after a last word of %0d bytes", $sampled(merge_bytes_t1));

  a_last_no_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && last_word |-> merge_end_t1 != END_ERROR)
  else $error("mms_txcrc: error end on a last data word, which has a trailer");

  // Command order
  a_order_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && chk_order == ORDER_GAP |-> merge_kind_t1 == CMD_IDLE || merge_kind_t1 == CMD_HDR0)
  else $error("mms_txcrc: command kind %0d outside an mPacket", $sampled(merge_kind_t1));

  a_order_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && chk_order == ORDER_HEADER |-> merge_kind_t1 == CMD_HDR1 ||
      (merge_kind_t1 == CMD_END && merge_end_t1 == END_ERROR))
  else $error("mms_txcrc: command kind %0d after the start word", $sampled(merge_kind_t1));

  a_order_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && chk_order == ORDER_BODY |-> merge_kind_t1 == CMD_DATA ||
      (merge_kind_t1 == CMD_END && merge_end_t1 == END_ERROR))
  else $error("mms_txcrc: command kind %0d inside an mPacket", $sampled(merge_kind_t1));

  a_trailer_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && chk_order == ORDER_END |-> merge_kind_t1 == CMD_END && merge_end_t1 == chk_end)
  else
    $error(
        "mms_txcrc: command kind %0d end %0d after a last data word with end %0d",
        $sampled(
            merge_kind_t1
        ),
        $sampled(
            merge_end_t1
        ),
        $sampled(
            chk_end
        )
    );

  a_term_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && chk_order == ORDER_TERM |-> merge_kind_t1 == CMD_TERM)
  else $error("mms_txcrc: command kind %0d where a terminate word is due", $sampled(merge_kind_t1));

  // Run restarts
  a_init_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && data_word && merge_crc_init_t1 |-> chk_first_data)
  else $error("mms_txcrc: run restarted on a data word that is not the first");

  a_local_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && data_word && chk_first_data && !merge_crc_pre_t1 |-> merge_crc_init_t1)
  else $error("mms_txcrc: local run not restarted on the first data word");

  // Runs against the bytewise CRC
  a_local_run :
  assert property (@(posedge clk) disable iff (!rst_n) txcrc_local_state == chk_local)
  else
    $error(
        "mms_txcrc: local run 0x%08h, bytewise CRC 0x%08h",
        $sampled(
            txcrc_local_state
        ),
        $sampled(
            chk_local
        )
    );

  a_pre_run :
  assert property (@(posedge clk) disable iff (!rst_n) txcrc_pre_state == chk_pre)
  else
    $error(
        "mms_txcrc: preemptable run 0x%08h, bytewise CRC 0x%08h",
        $sampled(
            txcrc_pre_state
        ),
        $sampled(
            chk_pre
        )
    );

  a_trailer_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && last_word |=> txcrc_trailer_t2 == $past(
      chk_trailer
  ))
  else
    $error(
        "mms_txcrc: trailer 0x%08h, expected 0x%08h", $sampled(txcrc_trailer_t2), $past(chk_trailer)
    );

  a_trailer_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && last_word) |=> $stable(
      txcrc_trailer_t2
  ))
  else $error("mms_txcrc: trailer changed without a last data word");

  // t2 register
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> txcrc_kind_t2 == $past(
      merge_kind_t1
  ) && txcrc_data_t2 == $past(
      merge_data_t1
  ) && txcrc_bytes_t2 == $past(
      merge_bytes_t1
  ) && txcrc_last_t2 == $past(
      merge_last_t1
  ) && txcrc_end_t2 == $past(
      merge_end_t1
  ))
  else $error("mms_txcrc: t2 command differs from the t1 command before it");

  a_step_only :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(
      {
        txcrc_kind_t2,
        txcrc_data_t2,
        txcrc_bytes_t2,
        txcrc_last_t2,
        txcrc_end_t2,
        txcrc_trailer_t2,
        txcrc_local_state,
        txcrc_pre_state
      }
  ))
  else $error("mms_txcrc: a register changed in a cycle without step");

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind mms_txcrc mms_txcrc_checker u_mms_txcrc_checker (.*);
