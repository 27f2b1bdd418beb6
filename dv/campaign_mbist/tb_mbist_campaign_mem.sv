// Memory side of the memory BIST campaign: collars, memories and fuse box

module tb_mbist_campaign_mem
  import sc_mbist_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_cut_clk,
    input  logic                      i_rst_n,
    input  logic                      i_por_n,
    input  logic                      i_quiesce_ack,
    input  mem_req_t                  i_test_req,
    input  logic       [NUM_MEMS-1:0] i_test_select,
    output mem_data_t  [NUM_MEMS-1:0] o_test_rdata,
    input  repair_t    [NUM_MEMS-1:0] i_repair,
    input  logic                      i_fuse_req,
    input  fuse_addr_t                i_fuse_addr,
    output logic                      o_fuse_valid,
    output fuse_word_t                o_fuse_rdata
);

  // Fuse record and the box's wait per word, set by the campaign
  int fuse_words[FUSE_WORDS];
  int fuse_wait;
  int fuse_count;

  // Set by the campaign while a run is traced
  bit counting;
  longint ops;
  longint stray_selects;

  initial begin
    foreach (fuse_words[k]) fuse_words[k] = 0;
    fuse_wait     = 2;
    fuse_count    = 0;
    counting      = 1'b0;
    ops           = 0;
    stray_selects = 0;
    o_fuse_valid  = 1'b0;
    o_fuse_rdata  = '0;
  end

  // Collars and memories, clocked from the CUT clock as in the back end
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    logic      mem_en;
    logic      mem_we;
    mem_addr_t mem_addr;
    mem_data_t mem_wdata;
    mem_data_t mem_rdata;
    repair_t   mem_repair;
    mem_data_t func_rdata;

    sc_mbist_collar u_collar (
        .i_clk        (i_cut_clk),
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
        .i_clk   (i_cut_clk),
        .i_en    (mem_en),
        .i_we    (mem_we),
        .i_addr  (mem_addr),
        .i_wdata (mem_wdata),
        .o_rdata (mem_rdata),
        .i_repair(mem_repair)
    );
  end

  // Handles of the memory models behind the collars
  function automatic void handles(output int handle[NUM_MEMS]);
    handle[0] = g_mem[0].u_mem.handle;
    handle[1] = g_mem[1].u_mem.handle;
    handle[2] = g_mem[2].u_mem.handle;
    handle[3] = g_mem[3].u_mem.handle;
  endfunction

  // Answer fuse reads after a wait
  always_ff @(posedge i_clk) begin
    o_fuse_valid <= 1'b0;
    if (!i_por_n) begin
      fuse_count <= 0;
    end else if (i_fuse_req && !o_fuse_valid) begin
      if (fuse_count >= fuse_wait) begin
        o_fuse_valid <= 1'b1;
        o_fuse_rdata <= fuse_word_t'(fuse_words[i_fuse_addr]);
        fuse_count   <= 0;
      end else begin
        fuse_count <= fuse_count + 1;
      end
    end
  end

  // Count the test operations and the selects without the acknowledge
  always @(posedge i_clk) begin
    if (counting) begin
      if (i_test_req.enable && i_test_select != '0) ops++;
      if (i_test_select != '0 && !i_quiesce_ack) stray_selects++;
    end
  end

endmodule
