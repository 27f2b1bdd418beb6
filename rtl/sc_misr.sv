// 64-bit MISR with signature compare

module sc_misr
  import sc_pkg::*;
  import sc_lbist_pkg::WINDOW_PATTERNS;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_clear_signature,

    // Compacted unload
    input logic                 i_valid,
    input logic [CMP_WIDTH-1:0] i_data,
    input logic                 i_has_response,
    input logic                 i_last,

    // Compare against the expected signature
    input logic                  i_compare,
    input logic [MISR_WIDTH-1:0] i_expected,

    output logic   [MISR_WIDTH-1:0] o_signature,
    output logic                    o_compare_done,
    output logic                    o_fail,
    output count_t                  o_first_fail_index,
    output count_t                  o_mismatch_count,
    output count_t                  o_response_count,

    // LBIST checkpoints
    input  logic                  i_checkpoint_en,
    output logic                  o_unload_done,
    output logic                  o_checkpoint_valid,
    output logic [MISR_WIDTH-1:0] o_checkpoint
);

  localparam int unsigned INPUT_SPACING = MISR_WIDTH / CMP_WIDTH;
  localparam logic [MISR_WIDTH-1:0] FEEDBACK = MISR_POLY[MISR_WIDTH-1:0];
  localparam count_t COUNT_MAX = '1;
  localparam int unsigned WINDOW_WIDTH = $clog2(WINDOW_PATTERNS);
  localparam logic [WINDOW_WIDTH-1:0] WINDOW_LAST = WINDOW_WIDTH'(WINDOW_PATTERNS - 1);

  logic   [  MISR_WIDTH-1:0] signature_r;
  logic   [  MISR_WIDTH-1:0] signature_step;
  logic   [  MISR_WIDTH-1:0] signature_nxt;
  logic                      compare_done_r;
  logic                      compare_done_nxt;
  logic                      fail_r;
  logic                      fail_nxt;
  count_t                    first_fail_index_r;
  count_t                    first_fail_index_nxt;
  count_t                    mismatch_count_r;
  count_t                    mismatch_count_nxt;
  count_t                    response_count_r;
  count_t                    response_count_nxt;
  logic   [WINDOW_WIDTH-1:0] window_count_r;
  logic   [WINDOW_WIDTH-1:0] window_count_nxt;
  logic                      unload_done_r;
  logic                      checkpoint_valid_r;
  logic                      checkpoint_valid_nxt;
  logic   [  MISR_WIDTH-1:0] checkpoint_r;
  logic                      step;
  logic                      response_done;
  logic                      mismatch;

  assign step          = i_valid && i_has_response;
  assign response_done = step && i_last;

  // Compare the signature held in this cycle, before any step on its edge
  assign mismatch      = i_compare && signature_r != i_expected;

  // Shift with Galois feedback, then add the compactor outputs
  always_comb begin
    signature_step = {signature_r[MISR_WIDTH-2:0], 1'b0};
    if (signature_r[MISR_WIDTH-1]) begin
      signature_step ^= FEEDBACK;
    end
    for (int unsigned k = 0; k < CMP_WIDTH; k++) begin
      signature_step[k*INPUT_SPACING] ^= i_data[k];
    end
  end

  // Clear wins over a step, a count and a compare in the same cycle
  always_comb begin
    signature_nxt        = signature_r;
    compare_done_nxt     = compare_done_r;
    fail_nxt             = fail_r;
    first_fail_index_nxt = first_fail_index_r;
    mismatch_count_nxt   = mismatch_count_r;
    response_count_nxt   = response_count_r;
    if (i_clear) begin
      signature_nxt        = '0;
      compare_done_nxt     = 1'b0;
      fail_nxt             = 1'b0;
      first_fail_index_nxt = '0;
      mismatch_count_nxt   = '0;
      response_count_nxt   = '0;
    end else begin
      if (i_clear_signature) begin
        signature_nxt = '0;
      end else if (step) begin
        signature_nxt = signature_step;
      end
      if (response_done && response_count_r != COUNT_MAX) begin
        response_count_nxt = response_count_r + 1'b1;
      end
      if (i_compare) begin
        compare_done_nxt = 1'b1;
      end
      if (mismatch) begin
        fail_nxt = 1'b1;
        if (mismatch_count_r != COUNT_MAX) begin
          mismatch_count_nxt = mismatch_count_r + 1'b1;
        end
        if (!fail_r) begin
          first_fail_index_nxt = response_count_r;
        end
      end
    end
  end

  // Count the responses of a window; the last one closes a checkpoint
  always_comb begin
    window_count_nxt     = window_count_r;
    checkpoint_valid_nxt = 1'b0;
    if (i_clear || i_clear_signature) begin
      window_count_nxt = '0;
    end else if (response_done) begin
      window_count_nxt     = window_count_r + 1'b1;
      checkpoint_valid_nxt = i_checkpoint_en & (window_count_r == WINDOW_LAST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_count_r     <= '0;
      unload_done_r      <= 1'b0;
      checkpoint_valid_r <= 1'b0;
    end else begin
      window_count_r     <= window_count_nxt;
      unload_done_r      <= response_done;
      checkpoint_valid_r <= checkpoint_valid_nxt;
    end
  end

  // Checkpoint register, the signature that includes the window's last response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checkpoint_r <= '0;
    end else if (checkpoint_valid_nxt) begin
      checkpoint_r <= signature_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      signature_r        <= '0;
      compare_done_r     <= 1'b0;
      fail_r             <= 1'b0;
      first_fail_index_r <= '0;
      mismatch_count_r   <= '0;
      response_count_r   <= '0;
    end else begin
      signature_r        <= signature_nxt;
      compare_done_r     <= compare_done_nxt;
      fail_r             <= fail_nxt;
      first_fail_index_r <= first_fail_index_nxt;
      mismatch_count_r   <= mismatch_count_nxt;
      response_count_r   <= response_count_nxt;
    end
  end

  assign o_signature        = signature_r;
  assign o_compare_done     = compare_done_r;
  assign o_fail             = fail_r;
  assign o_first_fail_index = first_fail_index_r;
  assign o_mismatch_count   = mismatch_count_r;
  assign o_response_count   = response_count_r;
  assign o_unload_done      = unload_done_r;
  assign o_checkpoint_valid = checkpoint_valid_r;
  assign o_checkpoint       = checkpoint_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check the clear
  a_clear_signature :
  assert property (i_clear |=> signature_r == '0 && !compare_done_r && !fail_r);

  a_clear_counts :
  assert property (i_clear |=> first_fail_index_r == '0 && mismatch_count_r == '0
      && response_count_r == '0);

  // Check the hold without a response
  a_no_step_without_valid :
  assert property (!i_clear && !i_clear_signature && !(i_valid && i_has_response) |=> $stable(
      signature_r
  ));

  // Check the sticky fail and first index
  a_fail_sticky :
  assert property (fail_r && !i_clear |=> fail_r);

  a_first_index_kept :
  assert property (fail_r && !i_clear |=> $stable(first_fail_index_r));

  a_fail_needs_mismatch :
  assert property (!fail_r && !(i_compare && signature_r != i_expected) |=> !fail_r);

  a_fail_counted :
  assert property (fail_r |-> compare_done_r && mismatch_count_r != '0);

  // Check the counters
  a_response_count_monotonic :
  assert property (!i_clear |=> response_count_r >= $past(response_count_r));

  a_mismatch_count_monotonic :
  assert property (!i_clear |=> mismatch_count_r >= $past(mismatch_count_r));

  // Check the checkpoints
  a_checkpoint_enabled :
  assert property (checkpoint_valid_r |-> $past(i_checkpoint_en) && unload_done_r);

  a_checkpoint_is_signature :
  assert property (checkpoint_valid_r |-> checkpoint_r == signature_r);

  a_checkpoint_held :
  assert property (!checkpoint_valid_nxt |=> $stable(checkpoint_r));
`endif

endmodule
