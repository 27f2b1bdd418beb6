// Functional-side and CUT pins of the LBIST testbench

interface tb_lbist_if (
    input logic clk
);
  logic [3:0] chan;
  logic quiesce_req;
  logic quiesce_ack;
  logic wake_req;
  logic lbist_start;
  logic scan_en;
  logic cut_clk;
  logic cut_rst_n;
  logic fault;
  logic irq;
endinterface
