// Unload capture, per-chain length cut-off and group masking

// i_sample is high in the cycle whose closing edge shifts the CUT; the chain
// outputs and the unload tags are registered on that edge. The outputs are
// the masked bits of the registered unload.
module sc_xmask
  import sc_pkg::*;
#(
    parameter len_t CHAIN_LENGTHS[NUM_CHAINS] = '{default: len_t'(MAX_CHAIN_LEN)}
) (
    input logic i_clk,
    input logic i_rst_n,

    // Mask register
    input  logic  i_mask_write,
    input  mask_t i_mask_value,
    output mask_t o_mask,

    // Unload sample
    input logic   i_sample,
    input slice_t i_so,
    input len_t   i_index,
    input logic   i_has_response,
    input logic   i_last,

    output logic   o_valid,
    output slice_t o_data,
    output logic   o_has_response,
    output logic   o_last,

    // Fault detection
    output logic o_parity_error
);

  mask_t  mask_r;
  logic   mask_parity_r;
  mask_t  unload_mask_r;
  logic   valid_r;
  slice_t so_r;
  // The index is unused when every chain has the full length
  /* verilator lint_off UNUSEDSIGNAL */
  len_t   index_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   has_response_r;
  logic   last_r;
  slice_t length_keep;
  slice_t group_keep;

  // Write the mask register with its even parity bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r        <= '0;
      mask_parity_r <= 1'b0;
    end else if (i_mask_write) begin
      mask_r        <= i_mask_value;
      mask_parity_r <= ^i_mask_value;
    end
  end

  // Register the unload tags and latch the mask at the first shift.
  // A mask write in the same cycle as the first shift applies from the
  // next unload, because the unload takes the value before that edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= 1'b0;
      index_r        <= '0;
      has_response_r <= 1'b0;
      last_r         <= 1'b0;
      unload_mask_r  <= '1;
    end else begin
      valid_r <= i_sample;
      if (i_sample) begin
        index_r        <= i_index;
        has_response_r <= i_has_response;
        last_r         <= i_last;
        if (i_index == '0) begin
          unload_mask_r <= mask_r;
        end
      end
    end
  end

  // Sample the chain outputs
  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      so_r <= i_so;
    end
  end

  // Cut off the load that has passed through a short chain. A chain of the
  // full length is never cut because the index stays below MAX_CHAIN_LEN.
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_length
    if (CHAIN_LENGTHS[c] >= len_t'(MAX_CHAIN_LEN)) begin : g_full
      assign length_keep[c] = 1'b1;
    end else begin : g_short
      assign length_keep[c] = index_r < CHAIN_LENGTHS[c];
    end
  end

  // Expand the group mask
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign group_keep[g*GROUP_SIZE+:GROUP_SIZE] = {GROUP_SIZE{!unload_mask_r[g]}};
  end

  assign o_mask         = mask_r;
  assign o_valid        = valid_r;
  assign o_data         = so_r & length_keep & group_keep & {NUM_CHAINS{has_response_r}};
  assign o_has_response = has_response_r;
  assign o_last         = last_r;

  // Check the mask register against its parity bit
  assign o_parity_error = mask_parity_r ^ (^mask_r);

  // Check the chain lengths
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_length_check
    if (CHAIN_LENGTHS[c] == 0 || CHAIN_LENGTHS[c] > len_t'(MAX_CHAIN_LEN)) begin : g_bad_length
      $error("chain %0d length %0d is outside 1 to %0d", c, CHAIN_LENGTHS[c], MAX_CHAIN_LEN);
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check the mask register and the unload mask
  a_mask_parity :
  assert property (mask_parity_r == ^mask_r);

  a_mask_taken :
  assert property (i_sample && i_index == '0 |=> unload_mask_r == $past(mask_r));

  a_mask_held :
  assert property (!(i_sample && i_index == '0) |=> $stable(unload_mask_r));

  // Check the unload sample
  a_index_range :
  assert property (i_sample |-> i_index < len_t'(MAX_CHAIN_LEN));

  a_valid_follows_sample :
  assert property (##1 o_valid == $past(i_sample));

  // Check the forced zeros
  a_no_response_zero :
  assert property (o_valid && !o_has_response |-> o_data == '0);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_assert
    a_group_masked :
    assert property (o_valid && unload_mask_r[g] |-> o_data[g*GROUP_SIZE+:GROUP_SIZE] == '0);
  end
`endif

endmodule
