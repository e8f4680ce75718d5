// APB3 master
module mms_tb_apb (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);
  int accesses;
  int unknown_reads;
  int completed;
  bit [31:0] captured_data;
  bit captured_error;
  realtime last_end = -1.0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  // The response is taken at the clock edge in an always block, and the bus is
  // driven on the falling edge with blocking assignments. Simulators differ in
  // when a task resumes against the edge and in how they order two nonblocking
  // writes from one task, so neither is relied on.
  always @(posedge clk)
    if (psel && penable && pready === 1'b1) begin
      if ($isunknown({prdata, pslverr})) unknown_reads++;
      captured_data  = prdata;
      captured_error = pslverr;
      completed++;
    end

  // The setup phase is sampled at the first rising edge after the call. A call
  // made when the previous access has just ended follows it back to back.
  task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                         output bit [31:0] rdata, output bit error);
    int count_before;
    if ($realtime != last_end) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : mms_tb_random_pkg::rnd();
    @(negedge clk);
    penable = 1'b1;
    count_before = completed;
    do @(negedge clk); while (completed == count_before);
    rdata = captured_data;
    error = captured_error;
    psel = 1'b0;
    penable = 1'b0;
    last_end = $realtime;
    accesses++;
  endtask

endmodule
