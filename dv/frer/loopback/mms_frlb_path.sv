// Line path of the loopback, from a near egress to a far line port
module mms_frlb_path #(
    parameter int PORT = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        edge_no,
    // near egress
    output logic                   m_tready,
    // far port
    output logic                   s_tvalid,
    input  logic                   s_tready,
    output logic            [31:0] s_tdata,
    output logic            [ 3:0] s_tkeep,
    output logic                   s_tlast,
    output logic            [71:0] s_tuser
);
  import mms_tb_pkg::*;
  import mms_frlb_pkg::*;

  int ready_percent = 100;
  int delay_min = 0;
  int delay_max = 0;
  int reorder_percent = 0;
  int gap_percent = 0;

  int dropped;
  int damaged;
  int doubled;
  int reordered;
  int copies_sent;

  // Copies waiting, each with its release edge
  mms_frlb_pkg::frlb_frame waiting[$];
  longint unsigned release_edge[$];
  longint unsigned last_release;

  mms_frlb_pkg::frlb_frame current;
  int beat;
  int beats;
  bit took;

  initial begin
    s_tvalid = 1'b0;
    s_tdata  = '0;
    s_tkeep  = '0;
    s_tlast  = 1'b0;
    s_tuser  = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_tready <= 1'b0;
    else if (ready_percent >= 100) m_tready <= 1'b1;
    else m_tready <= chance(ready_percent);
  end

  function automatic byte unsigned bad_status();
    byte unsigned codes[8] = '{
        ST_FCS,
        ST_RUNT,
        ST_OVERSIZE,
        ST_PHY,
        ST_TRUNC,
        ST_ASM,
        ST_UNCONF,
        ST_FCS | ST_PHY
    };
    return codes[rnd_range(0, 7)];
  endfunction

  function automatic void enqueue(mms_frlb_pkg::frlb_frame f);
    longint unsigned at = edge_no + longint'(rnd_range(delay_min, delay_max));
    if (at < last_release) at = last_release;
    last_release = at;
    waiting.push_back(f);
    release_edge.push_back(at);
    // swap with the copy ahead, which keeps its release edge
    if (chance(reorder_percent) && waiting.size() >= 2) begin
      mms_frlb_pkg::frlb_frame ahead = waiting[waiting.size()-2];
      waiting[waiting.size()-2] = f;
      waiting[waiting.size()-1] = ahead;
      reordered++;
    end
  endfunction

  // A frame taken from the near egress, with its host index known
  function automatic void accept(mms_frlb_pkg::frlb_frame f, bit impair);
    impair_e what = impair ? decide(f.host_index, PORT) : KEEP;
    mms_frlb_pkg::frlb_frame copy = f.copy();
    copy.status = ST_GOOD;
    case (what)
      DROP: dropped++;
      BAD: begin
        copy.status = bad_status();
        damaged++;
        enqueue(copy);
      end
      DOUBLE: begin
        doubled++;
        enqueue(copy);
        enqueue(f.copy());
      end
      default: enqueue(copy);
    endcase
  endfunction

  function automatic bit idle();
    return waiting.size() == 0 && current == null;
  endfunction

  always @(posedge clk) begin
    took = s_tvalid && s_tready === 1'b1;
    if (!rst_n) begin
      current = null;
      waiting.delete();
      release_edge.delete();
    end else if (took) begin
      beat++;
      if (beat == beats) current = null;
    end
  end

  // Beats at the falling edge, held while stalled, with random pauses inside a frame
  always @(negedge clk) begin
    if (!rst_n) s_tvalid = 1'b0;
    else if (!s_tvalid || took) begin
      if (current == null && waiting.size() > 0 && release_edge[0] <= edge_no) begin
        current = waiting.pop_front();
        void'(release_edge.pop_front());
        current.timestamp = {PORT ? 8'hB0 : 8'hA0, 24'd0, 32'(copies_sent)};
        copies_sent++;
        beat  = 0;
        beats = (current.data.size() + 3) / 4;
      end
      if (current != null && !(beat > 0 && chance(gap_percent))) begin
        int first;
        int count;
        first = 4 * beat;
        count = current.data.size() - first;
        if (count > 4) count = 4;
        s_tvalid = 1'b1;
        s_tdata  = 32'(rnd());
        for (int i = 0; i < count; i++) s_tdata[8*i+:8] = current.data[first+i];
        s_tkeep = 4'((1 << count) - 1);
        s_tlast = beat == beats - 1;
        s_tuser = {current.timestamp, s_tlast ? current.status : 8'h00};
      end else begin
        s_tvalid = 1'b0;
        s_tdata  = 32'(rnd());
        s_tkeep  = 4'(rnd());
        s_tlast  = 1'(rnd());
        s_tuser  = {8'(rnd()), 64'(rnd())};
      end
    end
  end

endmodule
