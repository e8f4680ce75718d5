// APB3 master of the replication and elimination testbench
`timescale 1ns / 1ps
module mms_frtb_apb (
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

  // The response is taken at the edge, and the bus is driven at the falling
  // edge with blocking assignments, so that no simulator's ordering of a task
  // against the edge matters.
  always @(posedge clk)
    if (psel && penable && pready === 1'b1) begin
      if ($isunknown({prdata, pslverr})) unknown_reads++;
      captured_data  = prdata;
      captured_error = pslverr;
      completed++;
    end

  // The setup phase is sampled at the first rising edge after the call
  task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                         output bit [31:0] rdata, output bit error);
    int count_before;
    if ($realtime != last_end) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : mms_frtb_pkg::rnd();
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
