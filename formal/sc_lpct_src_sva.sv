// Stream nibble source assertions

module sc_lpct_src_sva
  import sc_pkg::*;
#(
    parameter int unsigned CHAN_FIFO_DEPTH = 16
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_chan_en,
    input logic    i_owned,
    input nibble_t i_chan,
    input logic    o_nib_valid,
    input nibble_t o_nib_data,
    input logic    i_nib_ready,
    input logic    o_src_tap,
    input logic    o_overrun,
    input logic    o_overflow
);

  localparam int unsigned PROGRESS_BOUND = CHAN_FIFO_DEPTH - 1;
  // Long enough for every nibble sampled while the TAP source is selected
  localparam int unsigned HISTORY = 4096;

  // Sampled nibbles by sequence number. A nibble may be lost when the
  // overflow flag follows its sample or the overrun flag rises while it
  // waits. Nibbles below gone_seq were cleared by reset or ownership.
  nibble_t history[HISTORY];
  bit flagged[HISTORY];
  bit phase = 1'b0;
  bit sampled_last = 1'b0;
  int unsigned sample_seq = 0;
  int unsigned take_seq = 0;
  int unsigned gone_seq = 0;
  int unsigned head_seq;
  int unsigned live_seq;
  int unsigned match_seq;
  int unsigned head_wait = 0;
  bit take_matched;
  bit take_skipped_live;

  // Checks per property, read by the testbench
  int unsigned hits_delivered = 0;
  int unsigned hits_flagged = 0;
  int unsigned hits_progress = 0;

  logic sample;
  logic take;

  assign sample = i_rst_n && phase && i_chan_en && i_owned;
  assign take   = o_nib_valid && i_nib_ready && !o_src_tap;

  // Find the delivered nibble: the oldest live one, or else a flagged one
  // ahead of it. The FIFO drops from its head, so the flagged nibbles still
  // in it are the newest ones, and the search runs backwards.
  always_comb begin
    head_seq = (take_seq > gone_seq) ? take_seq : gone_seq;
    live_seq = head_seq;
    while ((live_seq < sample_seq) && flagged[live_seq%HISTORY]) begin
      live_seq++;
    end
    match_seq = live_seq;
    take_matched = (live_seq < sample_seq) && (history[live_seq%HISTORY] == o_nib_data);
    take_skipped_live = 1'b0;
    for (int unsigned seq = live_seq; !take_matched && (seq > head_seq); seq--) begin
      if (history[(seq-1)%HISTORY] == o_nib_data) begin
        take_matched = 1'b1;
        match_seq = seq - 1;
      end
    end
    for (int unsigned seq = live_seq + 1; !take_matched && (seq < sample_seq); seq++) begin
      if (history[seq%HISTORY] == o_nib_data) begin
        take_skipped_live = 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    phase <= i_rst_n ? !phase : 1'b0;
    sampled_last <= sample;

    // Record each sampled nibble and the flags that excuse a loss
    if (sample) begin
      history[sample_seq%HISTORY] <= i_chan;
      flagged[sample_seq%HISTORY] <= 1'b0;
      sample_seq <= sample_seq + 1;
    end
    if (o_overflow && sampled_last) begin
      flagged[(sample_seq-1)%HISTORY] <= 1'b1;
      hits_flagged <= hits_flagged + 1;
    end
    if (o_overrun) begin
      for (int unsigned seq = head_seq; seq < sample_seq; seq++) begin
        flagged[seq%HISTORY] <= 1'b1;
      end
    end
    if (!i_rst_n || !i_owned) begin
      gone_seq <= sample_seq + (sample ? 1 : 0);
    end

    if (i_rst_n && take) begin
      take_seq <= match_seq + 1;
      hits_delivered <= hits_delivered + 1;
    end

    // Count cycles that a live nibble waits on the selected channel path
    if (i_rst_n && i_owned && !o_src_tap && i_nib_ready && (live_seq < sample_seq) &&
        !(take && (match_seq == live_seq))) begin
      head_wait <= head_wait + 1;
      hits_progress <= hits_progress + 1;
    end else begin
      head_wait <= 0;
    end
  end

  // Every nibble delivered from the channels was sampled and not yet delivered
  property p_no_phantom;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> take_matched;
  endproperty
  a_no_phantom :
  assert property (p_no_phantom)
  else $error("sc_lpct_src_sva: channel nibble never sampled, delivered twice or cleared");

  // Order kept and nothing lost without a flag
  property p_no_loss;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> !take_skipped_live;
  endproperty
  a_no_loss :
  assert property (p_no_loss)
  else $error("sc_lpct_src_sva: channel nibble lost without a flag");

  // A nibble reaches the receiver within PROGRESS_BOUND ready cycles
  property p_progress;
    @(posedge i_clk) disable iff (!i_rst_n) head_wait <= PROGRESS_BOUND;
  endproperty
  a_progress :
  assert property (p_progress)
  else $error("sc_lpct_src_sva: nibble waited %0d ready cycles", head_wait);

endmodule
