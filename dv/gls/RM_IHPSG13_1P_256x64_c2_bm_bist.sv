// Checkpoint RAM macro for gate-level simulation

`timescale 1ns / 10ps

module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned WIDTH = 64;
  localparam int unsigned ADDR_WIDTH = 8;

  typedef logic [WIDTH-1:0] word_t;

  typedef struct packed {
    logic                  men;
    logic                  wen;
    logic                  ren;
    logic [ADDR_WIDTH-1:0] addr;
    word_t                 din;
    word_t                 bm;
  } port_t;

  // No initial contents: a word reads X until it is written
  word_t memory[WORDS];
  word_t dout_r;
  port_t func_sample;
  port_t bist_sample;
  bit    func_sampled;
  bit    bist_sampled;

  assign A_DOUT = dout_r;

  // Sample the inputs at the falling clock edge. The netlist flops change
  // these inputs in the same time step as the rising edge when there are no
  // cell delays, so a sample at the rising edge would race with them.
  always @(negedge A_CLK) begin
    func_sample  = '{A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM};
    func_sampled = 1'b1;
  end

  always @(negedge A_BIST_CLK) begin
    bist_sample  = '{A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};
    bist_sampled = 1'b1;
  end

  // Flag an input change in the low phase, which the falling-edge sample would miss
  always @(A_MEN or A_WEN or A_REN or A_ADDR or A_DIN or A_BM) begin
    if (func_sampled && $time > 0 && A_CLK === 1'b0 && A_BIST_EN === 1'b0)
      $fatal(1, "%m: input changed at %0t while A_CLK is low", $time);
  end

  // Mark unknown every bit that a write with an unknown enable or address may have changed
  function automatic void corrupt(input logic [ADDR_WIDTH-1:0] addr, input word_t bm);
    word_t touched;
    for (int b = 0; b < WIDTH; b++) touched[b] = bm[b] !== 1'b0;
    if ($isunknown(addr)) begin
      for (int w = 0; w < WORDS; w++) memory[w] = (memory[w] & ~touched) | (touched & 'x);
    end else begin
      memory[addr] = (memory[addr] & ~touched) | (touched & 'x);
    end
  endfunction

  // One clock edge of the selected port
  task automatic port_edge(input port_t port);
    logic  write;
    logic  read;
    word_t written;
    write = port.men & port.wen;
    read  = port.men & port.ren;

    if (write === 1'b1 && !$isunknown(port.addr)) begin
      written = (memory[port.addr] & ~port.bm) | (port.din & port.bm);
      memory[port.addr] = written;
      if (read === 1'b1) dout_r <= written;
      else if (read !== 1'b0) dout_r <= 'x;
      return;
    end

    if (write !== 1'b0) begin
      corrupt(port.addr, port.bm);
      if (read !== 1'b0) dout_r <= 'x;
      return;
    end

    // Read with the write enable known low
    if (read === 1'b1 && !$isunknown(port.addr)) dout_r <= memory[port.addr];
    else if (read !== 1'b0) dout_r <= 'x;
  endtask

  // An unknown port select may have written anywhere
  task automatic unknown_select();
    for (int w = 0; w < WORDS; w++) memory[w] = 'x;
    dout_r <= 'x;
  endtask

  always @(posedge A_CLK) begin
    if (A_BIST_EN === 1'b0) port_edge(func_sample);
    else if (A_BIST_EN !== 1'b1) unknown_select();
  end

  always @(posedge A_BIST_CLK) begin
    if (A_BIST_EN === 1'b1) port_edge(bist_sample);
    else if (A_BIST_EN !== 1'b0) unknown_select();
  end

endmodule
