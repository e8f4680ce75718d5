// 10 Gb/s line from a transmitter to a receiver, with a delay and chosen losses
module mms_frsys_line #(
    parameter int PORT = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] txd,
    input  logic [ 3:0] txc,
    output logic [31:0] rxd,
    output logic [ 3:0] rxc
);
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  localparam logic [35:0] IDLE_WORD = {4'hF, 32'h0707_0707};

  int delay = 2;
  int express_packets;
  int lost;
  int damaged;

  logic [35:0] words[$];
  bit previous_start;
  bit dropping;
  int data_word;
  impair_e action;

  initial begin
    rxd = 32'h0707_0707;
    rxc = 4'hF;
  end

  function automatic bit ends_packet(logic [35:0] word);
    for (int i = 0; i < 4; i++) if (word[32+i] && word[8*i+:8] inside {CH_TERM, CH_ERROR}) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    logic [35:0] word;
    word = {txc, txd};
    if (!rst_n) begin
      words.delete();
      previous_start = 0;
      dropping = 0;
      data_word = -1;
    end else begin
      // W1 of an express mPacket: its frame is the next one the egress sent. A
      // lost mPacket turns to idle words, a damaged one has a DA bit flipped.
      if (previous_start && !word[32] && word[31:24] == SMD_E && word[23:16] == PREAMBLE) begin
        int host;
        host = express_packets < egress_host[PORT].size() ? egress_host[PORT][express_packets] : -1;
        express_packets++;
        action = (host >= 0 && impairable[host]) ? decide(host, PORT) : KEEP;
        if (action == DROP) begin
          dropping = 1;
          lost++;
          words[words.size()-1] = IDLE_WORD;
        end else if (action == BAD) begin
          damaged++;
          data_word = 0;
        end
      end else if (data_word >= 0) begin
        data_word++;
        // flip one DA bit of the first data word, so the FCS check fails
        if (data_word == 1) begin
          word[0]   = ~word[0];
          data_word = -1;
        end
      end
      previous_start = word[32] && word[7:0] == CH_START;
      if (dropping) begin
        if (ends_packet(word)) dropping = 0;
        word = IDLE_WORD;
      end
      words.push_back(word);
    end
  end

  always @(negedge clk) begin
    if (words.size() > delay) {rxc, rxd} = words.pop_front();
    else {rxc, rxd} = IDLE_WORD;
  end

endmodule
