// Memories, collars and fuse box at the memory BIST ports

module sc_tb_mem_side
  import sc_pkg::*;
  import sc_mbist_pkg::*;
(
    input logic i_clk,
    input logic i_cut_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // Memory test ports of sc_top
    input  mem_req_t                 i_mem_test_req,
    input  logic      [NUM_MEMS-1:0] i_mem_test_select,
    output mem_data_t [NUM_MEMS-1:0] o_mem_test_rdata,
    input  repair_t   [NUM_MEMS-1:0] i_mem_repair,

    // Fuse box read port
    input  logic       i_fuse_req,
    input  fuse_addr_t i_fuse_addr,
    output logic       o_fuse_valid,
    output fuse_word_t o_fuse_rdata,

    // Scan path and fault line, for the checks
    input logic                  i_scan_en,
    input logic [NUM_CHAINS-1:0] i_chain_si,
    input logic                  i_quiesce_req,
    input logic                  i_quiesce_ack,
    input logic                  i_fault
);

  // The collars and memories run on o_cut_clk, which rises a few delta
  // cycles after i_clk. Their inputs and outputs therefore cross through
  // copies taken in the low phase of i_clk, which gives the timing of a
  // balanced clock tree without a race between the two clocks.
  mem_req_t                 req_half;
  logic      [NUM_MEMS-1:0] select_half;
  repair_t   [NUM_MEMS-1:0] repair_half;
  mem_data_t [NUM_MEMS-1:0] collar_rdata;
  logic                     window_half;
  logic                     fault_allowed_half;

  always @(negedge i_clk) begin
    req_half           <= i_mem_test_req;
    select_half        <= i_mem_test_select;
    repair_half        <= i_mem_repair;
    o_mem_test_rdata   <= collar_rdata;
    window_half        <= sc_tb_mbist_pkg::mbist_window;
    fault_allowed_half <= sc_tb_mbist_pkg::fault_allowed;
  end

  // Collars and memory models
  tb_mbist_collars u_collars (
      .i_clk        (i_cut_clk),
      .i_rst_n      (i_rst_n),
      .i_test_req   (req_half),
      .i_test_select(select_half),
      .o_test_rdata (collar_rdata),
      .i_repair     (repair_half)
  );

  // Publish the model handles for the tests once the models exist
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_publish
    initial begin
      wait (u_collars.g_mem[m].u_mem.handle >= 0);
      sc_tb_mbist_pkg::mem_handle[m] = u_collars.g_mem[m].u_mem.handle;
    end
  end

  // Fuse box with the record of the tests, all ones past its end
  tb_mbist_fuse_box #(
      .BEYOND_RECORD('1)
  ) u_fuse (
      .i_clk  (i_clk),
      .i_por_n(i_por_n),
      .i_words(sc_tb_mbist_pkg::fuse_words),
      .i_wait (sc_tb_mbist_pkg::fuse_wait),
      .i_req  (i_fuse_req),
      .i_addr (i_fuse_addr),
      .o_valid(o_fuse_valid),
      .o_rdata(o_fuse_rdata)
  );

  // Count the words answered
  always_ff @(posedge i_clk) begin
    if (o_fuse_valid) sc_tb_mbist_pkg::fuse_reads++;
  end

  // Cycles since the power-on reset was released, for the checks
  int unsigned por_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) por_cycles <= 0;
    else if (por_cycles < 8) por_cycles <= por_cycles + 1;
  end

  // Compare each operation at the pins with the model's stream, once the
  // core reset has reached the output flops
  longint      cycle = 0;
  int unsigned reset_edges = 0;

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n && reset_edges < 2) reset_edges++;
    if (i_rst_n && reset_edges >= 2 && i_mem_test_req.enable) begin
      if (!$onehot(i_mem_test_select)) begin
        sc_tb_mbist_pkg::stream_error(
            $sformatf("cycle %0d: operation with test select %b", cycle, i_mem_test_select));
      end else begin
        sc_tb_mbist_pkg::stream_take($clog2(i_mem_test_select), int'(i_mem_test_req.addr),
                                     i_mem_test_req.write, longint'(i_mem_test_req.wdata), cycle);
      end
    end
  end

  // Scan enable low and chain inputs zero while the memory BIST tests or holds the path
  a_scan_quiet_in_mbist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mem_test_select != '0 || i_mem_test_req.enable || window_half) |->
      !i_scan_en && i_chain_si == '0)
  else
    $fatal(
        1,
        "mem side: o_scan_en %b o_chain_si %h while the memory BIST holds the path",
        i_scan_en,
        i_chain_si
    );

  // A test select is high only in the cycle after one with the path held
  // under the quiesce handshake
  a_select_needs_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_test_select != '0 |-> $past(
      i_quiesce_ack
  ) && $past(
      i_quiesce_req
  ))
  else $fatal(1, "mem side: a test select high without the quiesce handshake the cycle before");

  // Operations only to a selected memory
  a_enable_selects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_test_req.enable |-> $onehot(
      i_mem_test_select
  ))
  else $fatal(1, "mem side: a test request without exactly one test select");

  // The fault line stays low unless the test expects it
  a_no_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_allowed_half) !i_fault)
  else $fatal(1, "mem side: o_fault rose in a test that expects no fault");

  // The fuse request and its address hold until the box answers
  a_fuse_hold :
  assert property (@(posedge i_clk) disable iff (!i_por_n || por_cycles < 4)
      i_fuse_req && !o_fuse_valid |=> i_fuse_req && $stable(
      i_fuse_addr
  ))
  else $fatal(1, "mem side: the fuse request or address changed before the answer");

  a_fuse_addr :
  assert property (@(posedge i_clk) disable iff (!i_por_n || por_cycles < 4)
      i_fuse_req |-> int'(i_fuse_addr) < FUSE_WORDS)
  else $fatal(1, "mem side: fuse address %0d outside the record", i_fuse_addr);

endmodule
