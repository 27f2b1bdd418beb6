// Pins of sc_top for the testbenches

interface sc_top_if (
    input logic clk
);
  // Icarus gives a file without a time unit its default of 1 s, which would
  // round the 1 ns input delay of the requester to zero
  timeunit 1ns; timeprecision 1ps;

  `include "sc_top_pins.svh"

  // APB4 requester settings, set by the testbench
  string       apb_name = "apb";
  int unsigned apb_wait_limit = 16;
  bit          apb_log = 1'b0;

  // APB4 requester counts
  int unsigned apb_transfers = 0;
  int unsigned apb_wait_states = 0;

  // Drive the idle bus
  function automatic void apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endfunction

  // Move to 1 ns after the next rising edge
  task automatic apb_align();
    @(posedge clk);
    #1ns;
  endtask

  // Drive the setup phase now, then return in the middle of the first access cycle
  task automatic apb_start(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, input logic [2:0] prot);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = prot;
    @(posedge clk);
    #1ns;
    penable = 1'b1;
    @(negedge clk);
  endtask

  // Return in the middle of the access cycle that has PREADY high, and fail
  // the test past the wait-state limit or on an unknown response
  task automatic apb_wait_ready(output int unsigned waits);
    string kind;
    kind = "read";
    if (pwrite) kind = "write";
    waits = 0;
    while (pready !== 1'b1) begin
      if (pready !== 1'b0 || waits == apb_wait_limit)
        $fatal(
            1,
            "%s: APB %s of %h: PREADY %b after %0d wait states",
            apb_name,
            kind,
            paddr,
            pready,
            waits
        );
      waits++;
      @(negedge clk);
    end
    if (pslverr !== 1'b0 && pslverr !== 1'b1)
      $fatal(1, "%s: APB %s of %h: PSLVERR %b", apb_name, kind, paddr, pslverr);
    if (!pwrite && pslverr === 1'b0 && $isunknown(prdata))
      $fatal(1, "%s: APB read of %h: PRDATA %h", apb_name, paddr, prdata);
    apb_wait_states += waits;
  endtask

  // End the transfer at the next rising edge and leave the bus idle 1 ns after it
  task automatic apb_end();
    @(posedge clk);
    #1ns;
    apb_idle();
    apb_transfers++;
  endtask

  // Whole transfer from now, with an optional label for the log
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                              output int unsigned waits, input string what = "");
    string kind;
    string label;
    string outcome;
    apb_start(write, addr, wdata, strb, 3'b000);
    apb_wait_ready(waits);
    rdata = prdata;
    error = pslverr;
    if (apb_log) begin
      kind  = "read";
      label = "";
      if (write) kind = "write";
      if (what != "") label = {" (", what, ")"};
      if (write) outcome = $sformatf("<= %h", wdata);
      else outcome = $sformatf("-> %h", rdata);
      if (error) outcome = {outcome, " refused"};
      $display("%s: APB %s %h%s %s", apb_name, kind, addr, label, outcome);
    end
    apb_end();
  endtask

  // Write a full word that must be accepted
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    int unsigned waits;
    apb_transfer(1'b1, addr, data, 4'hf, rdata, error, waits);
    if (error) $fatal(1, "%s: APB write of %h <= %h refused", apb_name, addr, data);
  endtask

  // Read a word that must be accepted
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input string what = "");
    logic error;
    int unsigned waits;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error, waits, what);
    if (error) $fatal(1, "%s: APB read of %h refused", apb_name, addr);
  endtask

  // Read a word and compare the bits of mask with the expected value
  task automatic apb_read_expect(input logic [11:0] addr, input logic [31:0] mask,
                                 input logic [31:0] expected, input string what);
    logic [31:0] value;
    apb_read(addr, value, what);
    if ((value & mask) !== (expected & mask))
      $fatal(1, "%s: %s reads %h, expected %h (mask %h)", apb_name, what, value, expected, mask);
  endtask
endinterface
