// PHY side of the line: rate strobe, word queue and noise between strobes
module mms_tb_phy (
    input  logic                  clk,
    input  longint unsigned       edge_no,
    output logic           [31:0] xgmii_rxd,
    output logic           [ 3:0] xgmii_rxc,
    output logic                  xgmii_rx_dv
);
  import mms_tb_pkg::*;

  // {mark[1:0], control[3:0], data[31:0]}; a mark tags a word whose timing is measured
  // (1 express start word, 2 verify terminate word, 3 respond terminate word)
  typedef bit [37:0] word_t;

  word_t line_q[$];
  int period = 1;
  int phase = 0;
  int count;
  longint unsigned words_taken;
  bit trace;
  bit trace_data;
  longint unsigned start_edges[$];
  longint unsigned verify_edges[$];
  longint unsigned respond_edges[$];

  function automatic word_t idle_word();
    return {2'b00, 4'hF, {4{CH_IDLE}}};
  endfunction

  initial begin
    xgmii_rxd = 32'h0707_0707;
    xgmii_rxc = 4'hF;
    xgmii_rx_dv = 1'b0;
  end

  // The word driven now is sampled at the next edge, numbered edge_no + 1
  always @(posedge clk) begin
    word_t word;
    count = (count + 1) % period;
    if (count == phase) begin
      word = line_q.size() ? line_q.pop_front() : idle_word();
      xgmii_rxd <= word[31:0];
      xgmii_rxc <= word[35:32];
      xgmii_rx_dv <= 1'b1;
      words_taken++;
      if (trace && (word[35:32] != 0 || trace_data)) begin
        $display("line %0d: %h %h", edge_no + 1, word[35:32], word[31:0]);
        trace_data = word[35:32] == 4'h1 && word[7:0] == CH_START;
      end
      case (word[37:36])
        2'd1: start_edges.push_back(edge_no + 1);
        2'd2: verify_edges.push_back(edge_no + 1);
        2'd3: respond_edges.push_back(edge_no + 1);
        default: ;
      endcase
    end else begin
      xgmii_rxd <= rnd();
      xgmii_rxc <= rnd();
      xgmii_rx_dv <= 1'b0;
    end
  end

  function automatic bit empty();
    return line_q.size() == 0;
  endfunction

endmodule
