// sc_top without memory BIST

// Included in the body of a testbench that defines CHAIN_LENGTHS and the
// interface instance tb_if. The power-on reset falls at the start and ends
// with the first core reset, so later core resets leave the TAP domain alone.

  logic power_on_n;

  initial begin
    power_on_n = 1'b1;
    #(0.5ns);
    power_on_n = 1'b0;
    @(posedge tb_if.rst_n);
    power_on_n = 1'b1;
  end

  // Memory BIST ports: no collars and no fuse box
  sc_mbist_pkg::mem_req_t                                unused_mem_test_req;
  logic                     [sc_mbist_pkg::NUM_MEMS-1:0] unused_mem_test_select;
  sc_mbist_pkg::repair_t    [sc_mbist_pkg::NUM_MEMS-1:0] unused_mem_repair;
  logic                                                  unused_fuse_req;
  sc_mbist_pkg::fuse_addr_t                              unused_fuse_addr;

  sc_top #(
      .CHAIN_LENGTHS(CHAIN_LENGTHS)
  ) u_dut (
      .i_clk            (clk),
      .i_por_n          (power_on_n),
      .i_mbist_start    (1'b0),
      .o_mem_test_req   (unused_mem_test_req),
      .o_mem_test_select(unused_mem_test_select),
      .i_mem_test_rdata ('0),
      .o_mem_repair     (unused_mem_repair),
      .o_fuse_req       (unused_fuse_req),
      .o_fuse_addr      (unused_fuse_addr),
      .i_fuse_valid     (1'b0),
      .i_fuse_rdata     ('0),
      `include "sc_top_ports.svh"
  );
