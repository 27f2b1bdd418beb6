// Single-port RAM, simulation model

module sc_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write, or read with one cycle of latency; the read data hold until the next read
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Check the controls and the address of every access
  a_enable_known :
  assert property (!$isunknown(i_en));

  a_access_known :
  assert property (i_en |-> !$isunknown({i_we, i_addr}));

  a_address_in_range :
  assert property (i_en |-> 32'(i_addr) < DEPTH);

  a_write_data_known :
  assert property (i_en && i_we |-> !$isunknown(i_wdata));
`endif

endmodule
