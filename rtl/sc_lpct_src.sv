// Stream nibble source

// The channel FIFO absorbs the nibbles that arrive while a CONTROL header waits
// for the commit of the frame before it, which lasts at most one capture window.
module sc_lpct_src
  import sc_pkg::*;
#(
    parameter int unsigned CHAN_FIFO_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and ownership
    input logic i_chan_en,
    input logic i_owned,
    input logic i_boundary,

    // Channels
    input nibble_t i_chan,

    // TAP FIFO
    input  logic    i_tap_reset,
    input  logic    i_fifo_valid,
    input  nibble_t i_fifo_data,
    output logic    o_fifo_ready,

    // Receiver
    output logic    o_nib_valid,
    output nibble_t o_nib_data,
    input  logic    i_nib_ready,
    output logic    o_src_tap,

    // Events
    output logic o_overrun,
    output logic o_overflow,

    // Fault detection partition
    output sc_fdm_pkg::fdm_src_t o_fdm_state
);

  localparam int unsigned PTR_WIDTH = $clog2(CHAN_FIFO_DEPTH);

  logic                  phase_r;
  logic                  src_tap_r;
  logic                  src_tap_nxt;
  nibble_t               chan_mem_r  [CHAN_FIFO_DEPTH];
  logic    [PTR_WIDTH:0] wr_ptr_r;
  logic    [PTR_WIDTH:0] rd_ptr_r;
  logic                  chan_empty;
  logic                  chan_full;
  logic                  chan_sample;
  logic                  chan_push;
  logic                  chan_pop;
  logic                  chan_drop;
  logic                  tap_take;
  logic                  tap_drop;
  logic                  overrun_r;
  logic                  overflow_r;

  // Sample the channels every second cycle from reset
  assign chan_sample = phase_r & i_chan_en & i_owned;
  assign chan_empty = (wr_ptr_r == rd_ptr_r);
  assign chan_full   = (wr_ptr_r[PTR_WIDTH-1:0] == rd_ptr_r[PTR_WIDTH-1:0]) &
                       (wr_ptr_r[PTR_WIDTH] != rd_ptr_r[PTR_WIDTH]);
  assign chan_push = chan_sample & ~chan_full;

  // Route the selected source to the receiver
  assign o_nib_valid = src_tap_r ? (i_fifo_valid & i_owned & ~i_tap_reset) : ~chan_empty;
  assign o_nib_data = src_tap_r ? i_fifo_data : chan_mem_r[rd_ptr_r[PTR_WIDTH-1:0]];
  assign o_src_tap = src_tap_r;

  // Drain the source that is not selected
  assign tap_take = src_tap_r & i_owned & ~i_tap_reset & i_fifo_valid & i_nib_ready;
  assign tap_drop = i_fifo_valid & ~i_tap_reset & (~src_tap_r | ~i_owned);
  assign chan_drop = src_tap_r & ~chan_empty;
  assign chan_pop = ~chan_empty & (chan_drop | i_nib_ready);

  // TAP FIFO data is discarded while the TAP side is in reset, the FIFO realigns on release
  assign o_fifo_ready = i_tap_reset | tap_take | tap_drop;

  // Switch source between frames, never in a cycle that takes a nibble
  assign src_tap_nxt = (i_boundary & ~(o_nib_valid & i_nib_ready)) ? ~i_chan_en : src_tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r    <= 1'b0;
      src_tap_r  <= 1'b1;
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      overrun_r  <= 1'b0;
      overflow_r <= 1'b0;
    end else begin
      phase_r    <= ~phase_r;
      src_tap_r  <= src_tap_nxt;
      overrun_r  <= tap_drop | chan_drop;
      overflow_r <= chan_sample & chan_full;
      if (!i_owned) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (chan_push) wr_ptr_r <= wr_ptr_r + 1'b1;
        if (chan_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end
  end

  // Channel FIFO storage, data only
  always_ff @(posedge i_clk) begin
    if (chan_push) chan_mem_r[wr_ptr_r[PTR_WIDTH-1:0]] <= i_chan;
  end

  assign o_overrun = overrun_r;
  assign o_overflow = overflow_r;

  // Expose the control flops
  assign o_fdm_state = '{
          phase: phase_r,
          src_tap: src_tap_r,
          overrun: overrun_r,
          overflow: overflow_r
      };

  // Parameter check
  if (CHAN_FIFO_DEPTH < 2 || (1 << PTR_WIDTH) != CHAN_FIFO_DEPTH) begin : g_bad_depth
    $error("channel FIFO depth must be a power of two");
  end

`ifndef SYNTHESIS
  // Assertions
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_full |-> !chan_push);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_empty |-> !chan_pop);

  a_sample_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_sample |=> !chan_sample);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tap_take && chan_pop && !chan_drop));

  a_switch_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_tap_nxt != src_tap_r |-> i_boundary);

  a_overflow_needs_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r |-> $past(chan_full));
`endif

endmodule
