// Ring generator and phase shifter

// o_slice and o_mask_bits are the phase shifter outputs of the current state.
module sc_ring
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_clear,
    input logic                     i_seed_load,
    input logic    [RING_WIDTH-1:0] i_seed,
    input logic                     i_step,
    input nibble_t                  i_inject,

    output logic   [RING_WIDTH-1:0] o_state,
    output slice_t                  o_slice,
    output mask_t                   o_mask_bits
);

  import sc_tables_pkg::*;

  logic [RING_WIDTH-1:0] ring_r;
  logic [RING_WIDTH-1:0] ring_step;
  logic [RING_WIDTH-1:0] ring_nxt;
  logic [  PS_WIDTH-1:0] phase;

  // Rotate, add feedback from the old state, then inject
  always_comb begin
    ring_step = {ring_r[RING_WIDTH-2:0], ring_r[RING_WIDTH-1]};
    for (int unsigned tap = 0; tap < RING_FEEDBACK_COUNT; tap++) begin
      ring_step[RING_FEEDBACK_DST[tap]] ^= ring_r[RING_FEEDBACK_SRC[tap]];
    end
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      ring_step ^= RING_INJECTOR_MASK[k] & {RING_WIDTH{i_inject[k]}};
    end
  end

  // Clear wins over seed load, and seed load over step
  always_comb begin
    ring_nxt = ring_r;
    if (i_clear) begin
      ring_nxt = '0;
    end else if (i_seed_load) begin
      ring_nxt = i_seed;
    end else if (i_step) begin
      ring_nxt = ring_step;
    end
  end

  // Register the state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
    end else begin
      ring_r <= ring_nxt;
    end
  end

  // Compute the phase shifter outputs
  for (genvar o = 0; o < PS_WIDTH; o++) begin : g_phase
    assign phase[o] = ^(ring_r & PS_ROW[o]);
  end

  assign o_state     = ring_r;
  assign o_slice     = phase[NUM_CHAINS-1:0];
  assign o_mask_bits = phase[NUM_CHAINS+:NUM_GROUPS];

  // Check the table shape
  if (PS_OUTPUT_COUNT != PS_WIDTH || PS_WIDTH != NUM_CHAINS + NUM_GROUPS) begin : g_bad_width
    $error("phase shifter table does not match the chain and group count");
  end
  for (genvar o = 0; o < PS_WIDTH; o++) begin : g_row_check
    if ($countones(PS_ROW[o]) != int'(PS_TAP_COUNT)) begin : g_bad_row
      $error("phase shifter row %0d has the wrong tap count", o);
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check the priority of clear, seed load and step
  a_clear_first :
  assert property (i_clear |=> ring_r == '0);

  a_seed_over_step :
  assert property (!i_clear && i_seed_load |=> ring_r == $past(i_seed));

  a_step :
  assert property (!i_clear && !i_seed_load && i_step |=> ring_r == $past(ring_step));

  a_hold :
  assert property (!i_clear && !i_seed_load && !i_step |=> $stable(ring_r));

  // The step is invertible, so a free-running ring never reaches zero
  a_nonzero_kept :
  assert property (!i_clear && !i_seed_load && i_step && i_inject == '0 && ring_r != '0
      |=> ring_r != '0);
`endif

endmodule
