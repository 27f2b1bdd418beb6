// Multi-flop synchronizer

module sc_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit ASYNC_RESET = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;
  logic [STAGES-1:0][WIDTH-1:0] stage_nxt;

  // Shift the chain
  always_comb begin
    stage_nxt[0] = i_d;
    for (int unsigned i = 1; i < STAGES; i++) begin
      stage_nxt[i] = stage_r[i-1];
    end
  end

  // Register with the selected reset style
  if (ASYNC_RESET) begin : g_async
    always_ff @(posedge i_clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        for (int unsigned i = 0; i < STAGES; i++) begin
          stage_r[i] <= RESET_VALUE;
        end
      end else begin
        stage_r <= stage_nxt;
      end
    end
  end else begin : g_sync
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int unsigned i = 0; i < STAGES; i++) begin
          stage_r[i] <= RESET_VALUE;
        end
      end else begin
        stage_r <= stage_nxt;
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "sc_sync: STAGES must be at least 2");
  end

  property p_follows;
    @(posedge i_clk) 1'b1 ##1 (o_q == $past(
        stage_r[STAGES-2]
    )) || (o_q == RESET_VALUE);
  endproperty
  a_follows :
  assert property (p_follows);
`endif

endmodule
