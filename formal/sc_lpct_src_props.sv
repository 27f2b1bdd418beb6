// Stream nibble source proof harness

module sc_lpct_src_props
  import sc_pkg::*;
#(
    parameter int unsigned CHAN_FIFO_DEPTH = 4,
    parameter logic [1:0] CHECKS = 2'b11
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_chan_en,
    input logic    i_owned,
    input logic    i_boundary,
    input nibble_t i_chan,
    input logic    i_tap_reset,
    input logic    i_fifo_valid,
    input nibble_t i_fifo_data,
    input logic    i_nib_ready
);

  localparam int unsigned PROGRESS_BOUND = CHAN_FIFO_DEPTH - 1;
  localparam int unsigned WAIT_WIDTH = $clog2(PROGRESS_BOUND + 2);

  // Property groups
  localparam int unsigned CHECK_NIBBLES = 0;
  localparam int unsigned CHECK_PROGRESS = 1;

  // Data values: filler, two watched nibbles and one that never arrives
  localparam nibble_t FIRST = 4'h1;
  localparam nibble_t SECOND = 4'h2;
  localparam nibble_t NEVER = 4'hf;

  // Ghost state
  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;
  logic phase_r = 1'b0;
  logic first_sampled_r = 1'b0;
  logic second_sampled_r = 1'b0;
  logic first_fresh_r = 1'b0;
  logic first_delivered_r = 1'b0;
  logic second_delivered_r = 1'b0;
  logic first_flagged_r = 1'b0;
  logic first_gone_r = 1'b0;
  logic second_gone_r = 1'b0;
  logic [WAIT_WIDTH-1:0] first_wait_r = '0;

  logic fifo_ready;
  logic nib_valid;
  nibble_t nib_data;
  logic src_tap;
  logic overrun;
  logic overflow;
  sc_fdm_pkg::fdm_src_t fdm_state;

  logic sample;
  logic take;
  logic first_pending;
  logic second_pending;
  logic first_dropped;

  sc_lpct_src #(
      .CHAN_FIFO_DEPTH(CHAN_FIFO_DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_chan_en   (i_chan_en),
      .i_owned     (i_owned),
      .i_boundary  (i_boundary),
      .i_chan      (i_chan),
      .i_tap_reset (i_tap_reset),
      .i_fifo_valid(i_fifo_valid),
      .i_fifo_data (i_fifo_data),
      .o_fifo_ready(fifo_ready),
      .o_nib_valid (nib_valid),
      .o_nib_data  (nib_data),
      .i_nib_ready (i_nib_ready),
      .o_src_tap   (src_tap),
      .o_overrun   (overrun),
      .o_overflow  (overflow),
      .o_fdm_state (fdm_state)
  );

  // The channels are sampled every second cycle from reset
  assign sample = rst_n_r && phase_r && i_chan_en && i_owned;
  assign take = nib_valid && i_nib_ready;
  assign first_pending = first_sampled_r && !first_delivered_r;
  assign second_pending = second_sampled_r && !second_delivered_r;

  // A sampled nibble may be lost only with a flag (overflow, or overrun while
  // it waits), or when ownership or reset clears the channel FIFO. It is gone
  // for good once a cycle without ownership or in reset has passed.
  assign first_dropped = first_flagged_r || first_gone_r || (first_pending && overrun) ||
      (first_fresh_r && overflow);

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r   <= i_rst_n && started_r;
    phase_r   <= rst_n_r ? !phase_r : 1'b0;

    if (sample && (i_chan == FIRST)) begin
      first_sampled_r <= 1'b1;
    end
    if (sample && (i_chan == SECOND)) begin
      second_sampled_r <= 1'b1;
    end
    first_fresh_r <= sample && (i_chan == FIRST);

    if (rst_n_r && take && !src_tap && (nib_data == FIRST)) begin
      first_delivered_r <= 1'b1;
    end
    if (rst_n_r && take && !src_tap && (nib_data == SECOND)) begin
      second_delivered_r <= 1'b1;
    end

    if ((first_pending && overrun) || (first_fresh_r && overflow)) begin
      first_flagged_r <= 1'b1;
    end
    if (first_pending && (!i_owned || !rst_n_r)) begin
      first_gone_r <= 1'b1;
    end
    if (second_pending && (!i_owned || !rst_n_r)) begin
      second_gone_r <= 1'b1;
    end

    // Count cycles that a live nibble waits on the selected channel path
    if (CHECKS[CHECK_PROGRESS] && first_pending && !first_dropped && !src_tap && i_owned &&
        rst_n_r && i_nib_ready && !(take && (nib_data == FIRST))) begin
      if (first_wait_r != '1) begin
        first_wait_r <= first_wait_r + 1'b1;
      end
    end else begin
      first_wait_r <= '0;
    end
  end

  // Environment
  always_comb begin
    // Start in reset
    if (!started_r) begin
      assume (!i_rst_n);
    end

    // Each watched value arrives once, FIRST before SECOND; the TAP FIFO
    // carries filler only
    if (sample && (i_chan == FIRST)) begin
      assume (!first_sampled_r);
    end
    if (sample && (i_chan == SECOND)) begin
      assume (first_sampled_r && !second_sampled_r);
    end
    assume (i_chan != NEVER);
    assume (i_fifo_data == 4'h0);
  end

  // Reachable cases, so that no proof above holds vacuously
  always_comb begin
    cover (rst_n_r && take && (nib_data == SECOND) && first_delivered_r);
    cover (rst_n_r && take && (nib_data == SECOND) && first_dropped && !first_delivered_r);
    cover (first_wait_r == WAIT_WIDTH'(PROGRESS_BOUND));
  end

  // Properties
  always_comb begin
    if (CHECKS[CHECK_NIBBLES] && rst_n_r && take && !src_tap) begin
      // Delivered once, and never after ownership or reset cleared it
      if (nib_data == FIRST) begin
        assert (first_pending && !first_gone_r);
      end
      if (nib_data == SECOND) begin
        assert (second_pending && !second_gone_r);
      end
      assert (nib_data != NEVER);

      // Order kept and nothing lost without a flag
      if (nib_data == FIRST) begin
        assert (!second_delivered_r);
      end
      if (nib_data == SECOND) begin
        assert (first_delivered_r || first_dropped);
      end
    end

    // A nibble reaches the receiver within PROGRESS_BOUND ready cycles
    if (CHECKS[CHECK_PROGRESS]) begin
      assert (first_wait_r <= WAIT_WIDTH'(PROGRESS_BOUND));
    end
  end

endmodule
