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

  // Set by the campaign while a run is traced
  bit counting;
  longint ops;
  longint stray_selects;

  initial begin
    foreach (fuse_words[k]) fuse_words[k] = 0;
    fuse_wait     = 2;
    counting      = 1'b0;
    ops           = 0;
    stray_selects = 0;
  end

  // Collars and memories, clocked from the CUT clock as in the back end
  tb_mbist_collars u_collars (
      .i_clk        (i_cut_clk),
      .i_rst_n      (i_rst_n),
      .i_test_req   (i_test_req),
      .i_test_select(i_test_select),
      .o_test_rdata (o_test_rdata),
      .i_repair     (i_repair)
  );

  // Hand out the model handles
  function automatic void handles(output int model_handle[NUM_MEMS]);
    foreach (model_handle[m]) model_handle[m] = u_collars.model(m);
  endfunction

  // Fuse box
  tb_mbist_fuse_box u_fuse (
      .i_clk  (i_clk),
      .i_por_n(i_por_n),
      .i_words(fuse_words),
      .i_wait (fuse_wait),
      .i_req  (i_fuse_req),
      .i_addr (i_fuse_addr),
      .o_valid(o_fuse_valid),
      .o_rdata(o_fuse_rdata)
  );

  // Count the test operations and the selects without the acknowledge
  always @(posedge i_clk) begin
    if (counting) begin
      if (i_test_req.enable && i_test_select != '0) ops++;
      if (i_test_select != '0 && !i_quiesce_ack) stray_selects++;
    end
  end

endmodule
