// Collars and memory models on the memory BIST test port

module tb_mbist_collars
  import sc_mbist_pkg::*;
  import sc_mbist_model_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Test port, one select, read word and repair word per memory
    input  mem_req_t                 i_test_req,
    input  logic      [NUM_MEMS-1:0] i_test_select,
    output mem_data_t [NUM_MEMS-1:0] o_test_rdata,
    input  repair_t   [NUM_MEMS-1:0] i_repair
);

  // Place a collar with an idle functional port in front of each model
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    logic      mem_en;
    logic      mem_we;
    mem_addr_t mem_addr;
    mem_data_t mem_wdata;
    mem_data_t mem_rdata;
    repair_t   mem_repair;
    mem_data_t func_rdata;

    sc_mbist_collar u_collar (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_func_en    (1'b0),
        .i_func_we    (1'b0),
        .i_func_addr  ('0),
        .i_func_wdata ('0),
        .o_func_rdata (func_rdata),
        .i_test_select(i_test_select[m]),
        .i_test_req   (i_test_req),
        .o_test_rdata (o_test_rdata[m]),
        .i_repair     (i_repair[m]),
        .o_mem_en     (mem_en),
        .o_mem_we     (mem_we),
        .o_mem_addr   (mem_addr),
        .o_mem_wdata  (mem_wdata),
        .i_mem_rdata  (mem_rdata),
        .o_mem_repair (mem_repair)
    );

    tb_mbist_mem #(
        .MEM(m)
    ) u_mem (
        .i_clk   (i_clk),
        .i_en    (mem_en),
        .i_we    (mem_we),
        .i_addr  (mem_addr),
        .i_wdata (mem_wdata),
        .o_rdata (mem_rdata),
        .i_repair(mem_repair)
    );

    // Find the model handle of memory mem in this block or a lower one. It
    // reads the model itself, because the tests ask from time 0, before a
    // continuous assignment could carry the handle.
    if (m == 0) begin : g_find
      function automatic int handle(input int mem);
        return mem == m ? g_mem[m].u_mem.handle : -1;
      endfunction
    end else begin : g_find
      function automatic int handle(input int mem);
        return mem == m ? g_mem[m].u_mem.handle : g_mem[m-1].g_find.handle(mem);
      endfunction
    end
  end

  // Model handle of memory mem, -1 until the model exists
  function automatic int model(input int mem);
    return g_mem[NUM_MEMS-1].g_find.handle(mem);
  endfunction

  // Inject one fault into the model of memory mem
  function automatic int inject(input int mem, input int kind, input int row, input int col,
                                input int bit_index, input int value);
    return sc_mbist_mem_inject_fault(model(mem), kind, row, col, bit_index, value, 0, 0, 0, 0, 0);
  endfunction

  // Check that a model sits behind every collar once the reset is released
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_check
    a_model_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_mem[m].u_mem.handle >= 0)
    else $fatal(1, "tb_mbist_collars: no model behind collar %0d", m);
  end

endmodule
