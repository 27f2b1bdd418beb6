// Memory BIST collar

module sc_mbist_collar
  import sc_mbist_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = MEM_ADDR_WIDTH,
    parameter int unsigned DATA_WIDTH = MEM_DATA_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Functional port
    input  logic                  i_func_en,
    input  logic                  i_func_we,
    input  logic [ADDR_WIDTH-1:0] i_func_addr,
    input  logic [DATA_WIDTH-1:0] i_func_wdata,
    output logic [DATA_WIDTH-1:0] o_func_rdata,

    // Test port
    input  logic      i_test_select,
    input  mem_req_t  i_test_req,
    output mem_data_t o_test_rdata,
    input  repair_t   i_repair,

    // Memory
    output logic                     o_mem_en,
    output logic                     o_mem_we,
    output logic    [ADDR_WIDTH-1:0] o_mem_addr,
    output logic    [DATA_WIDTH-1:0] o_mem_wdata,
    input  logic    [DATA_WIDTH-1:0] i_mem_rdata,
    output repair_t                  o_mem_repair
);

  logic                       select_r;
  logic                       select_nxt;
  logic                       enable_r;
  logic                       enable_nxt;
  logic                       write_r;
  logic                       write_nxt;
  logic      [ADDR_WIDTH-1:0] addr_r;
  logic      [DATA_WIDTH-1:0] wdata_r;
  logic                       read_r;
  logic                       read_nxt;
  mem_data_t                  rdata_r;
  mem_data_t                  rdata_nxt;

  // Register the test request of this collar only
  assign select_nxt = i_test_select;
  assign enable_nxt = i_test_select & i_test_req.enable;
  assign write_nxt  = i_test_select & i_test_req.enable & i_test_req.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= 1'b0;
      enable_r <= 1'b0;
      write_r  <= 1'b0;
    end else begin
      select_r <= select_nxt;
      enable_r <= enable_nxt;
      write_r  <= write_nxt;
    end
  end

  // Address and data load only with a request, so an idle collar does not
  // toggle with the broadcast bus
  always_ff @(posedge i_clk) begin
    if (enable_nxt) begin
      addr_r  <= i_test_req.addr[ADDR_WIDTH-1:0];
      wdata_r <= i_test_req.wdata[DATA_WIDTH-1:0];
    end
  end

  // Select the memory port
  always_comb begin
    if (select_r) begin
      o_mem_en    = enable_r;
      o_mem_we    = write_r;
      o_mem_addr  = addr_r;
      o_mem_wdata = wdata_r;
    end else begin
      o_mem_en    = i_func_en;
      o_mem_we    = i_func_we;
      o_mem_addr  = i_func_addr;
      o_mem_wdata = i_func_wdata;
    end
  end

  assign o_func_rdata = i_mem_rdata;
  assign o_mem_repair = i_repair;

  // Register the read data of a test read
  assign read_nxt = select_r & enable_r & ~write_r;
  assign rdata_nxt = read_r ? mem_data_t'(i_mem_rdata) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= 1'b0;
      rdata_r <= '0;
    end else begin
      read_r  <= read_nxt;
      rdata_r <= rdata_nxt;
    end
  end

  assign o_test_rdata = rdata_r;

  // Parameter check
  if (ADDR_WIDTH > MEM_ADDR_WIDTH || DATA_WIDTH > MEM_DATA_WIDTH) begin : g_bad_width
    $error("sc_mbist_collar: memory wider than the test request");
  end

`ifndef SYNTHESIS
  a_access_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |-> select_r)
  else $error("test access without the registered select");

  a_read_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> $past(select_r))
  else $error("test read data taken without the registered select");

  a_functional_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !select_r |-> o_mem_en == i_func_en && o_mem_we == i_func_we &&
      o_mem_addr == i_func_addr && o_mem_wdata == i_func_wdata)
  else $error("functional port changed while the test select is low");

  a_rdata_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(read_r) |-> rdata_r == '0)
  else $error("test read data not zero in a cycle without a test read");
`endif

endmodule
