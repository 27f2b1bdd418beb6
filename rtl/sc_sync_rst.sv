// Reset indication from the other clock domain

module sc_sync_rst #(
    parameter int unsigned STAGES = 2,
    parameter bit ASYNC_RESET = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_peer_rst_n,
    output logic o_peer_reset
);

  // Level 1 means the peer is out of reset as seen by that stage
  logic              first_r;
  logic [STAGES-1:1] level_r;
  logic [STAGES-1:0] level;

  assign level = {level_r, first_r};

  // The peer reset clears the first stage asynchronously, so a pulse shorter
  // than a cycle of i_clk is still seen. The later stages keep the assertion
  // and the release synchronous to i_clk.
  if (ASYNC_RESET) begin : g_async
    logic first_clear_n;

    assign first_clear_n = i_rst_n & i_peer_rst_n;

    always_ff @(posedge i_clk or negedge first_clear_n) begin
      if (!first_clear_n) begin
        first_r <= 1'b0;
      end else begin
        first_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        level_r <= '0;
      end else begin
        level_r <= level[STAGES-2:0];
      end
    end
  end else begin : g_sync
    always_ff @(posedge i_clk or negedge i_peer_rst_n) begin
      if (!i_peer_rst_n) begin
        first_r <= 1'b0;
      end else if (!i_rst_n) begin
        first_r <= 1'b0;
      end else begin
        first_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        level_r <= '0;
      end else begin
        level_r <= level[STAGES-2:0];
      end
    end
  end

  assign o_peer_reset = ~level[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "sc_sync_rst: STAGES must be at least 2");
  end

  property p_assert_through_chain;
    @(posedge i_clk) !level[STAGES-2] |=> o_peer_reset;
  endproperty
  a_assert_through_chain :
  assert property (p_assert_through_chain);

  property p_release_through_chain;
    @(posedge i_clk) o_peer_reset ##1 !o_peer_reset |-> $past(
        level[STAGES-2]
    );
  endproperty
  a_release_through_chain :
  assert property (p_release_through_chain);
`endif

endmodule
