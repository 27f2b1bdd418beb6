// Repairable memory model behind a collar

// Storage, repair and faults live in the C memory model. Every clock edge
// advances the model by one cycle: an access does it itself, an idle cycle
// calls sc_mbist_mem_idle, so retention faults count real cycles.
module tb_mbist_mem
  import sc_mbist_pkg::*;
  import sc_mbist_model_pkg::*;
#(
    parameter int unsigned MEM = 0,
    parameter int unsigned ADDR_WIDTH = MEM_ADDR_WIDTH,
    parameter int unsigned DATA_WIDTH = MEM_DATA_WIDTH
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic    [ADDR_WIDTH-1:0] i_addr,
    input  logic    [DATA_WIDTH-1:0] i_wdata,
    output logic    [DATA_WIDTH-1:0] o_rdata,
    input  repair_t                  i_repair
);

  int handle = -1;

  // Create the model before the first edge
  initial begin
    handle = sc_mbist_mem_create(int'(MEM));
    if (handle < 0) $fatal(1, "tb_mbist_mem: no model for memory %0d", MEM);
  end

  final begin
    if (handle >= 0) sc_mbist_mem_destroy(handle);
  end

  // Apply the repair word, then access the model; read data holds until the next read
  always_ff @(posedge i_clk) begin
    sc_mbist_mem_set_repair(handle, longint'(i_repair));
    if (i_en && i_we) begin
      sc_mbist_mem_write(handle, int'(i_addr), longint'(i_wdata));
    end else if (i_en) begin
      o_rdata <= DATA_WIDTH'(sc_mbist_mem_read(handle, int'(i_addr)));
    end else begin
      sc_mbist_mem_idle(handle, 64'sd1);
    end
  end

  // Parameter checks
  if (MEM >= NUM_MEMS) begin : g_bad_mem
    $error("tb_mbist_mem: MEM out of range");
  end

  // The address reaches every word of the memory
  initial begin
    assert (2 ** ADDR_WIDTH >= GEOMETRY[MEM].words)
    else $fatal(1, "tb_mbist_mem: address too narrow for memory %0d", MEM);
  end

endmodule
