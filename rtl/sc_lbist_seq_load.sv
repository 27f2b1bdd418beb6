// LBIST load, capture, checkpoint and compare side

module sc_lbist_seq_load
  import sc_pkg::*;
  import sc_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input  lbist_state_e                     i_state,
    input  len_t                             i_chain_len,
    input  logic         [PATTERN_WIDTH-1:0] i_patterns_m1,
    input  logic         [   MISR_WIDTH-1:0] i_expected,
    input  logic                             i_seed_enter,
    input  logic                             i_seed_load,
    input  logic                             i_abort,
    input  logic                             i_rerun,
    input  logic                             i_owned,
    output logic                             o_shifted_last,
    output logic                             o_quiet,
    output logic                             o_table_mismatch,
    output logic                             o_final_ready,
    output logic                             o_final_match,
    output window_t                          o_window,
    output logic         [PATTERN_WIDTH-1:0] o_capture_count,
    output logic                             o_captured_all,

    // Clock controller
    output logic o_slice_valid,
    input  logic i_shift_pulse,
    output logic o_capture_start,
    input  logic i_capture_pulsed,
    input  logic i_capture_done,

    // Ring generator and chains
    output logic   o_ring_step,
    input  slice_t i_ring_slice,
    output slice_t o_chain_si,

    // Unload and mask
    output len_t o_unload_index,
    output logic o_unload_has_response,
    output logic o_unload_last,

    // MISR
    output logic                  o_checkpoint_en,
    input  logic [MISR_WIDTH-1:0] i_misr_signature,
    input  logic                  i_misr_unload_done,
    input  logic                  i_checkpoint_valid,
    input  logic [MISR_WIDTH-1:0] i_checkpoint,

    // Checkpoint table
    output logic                        o_ram_en,
    output logic [TABLE_ADDR_WIDTH-1:0] o_ram_addr,
    input  logic [      MISR_WIDTH-1:0] i_ram_rdata,

    // Fault detection partitions
    output sc_fdm_pkg::fdm_lb_seq_load_t o_fdm_state
);

  // A new session waits this many cycles after the last shift, so that no
  // unload of the previous one reaches the MISR after the signature clear
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_CYCLES + 1);

  // Signature compare in 16-bit slices, one register stage
  localparam int unsigned COMPARE_SLICE = 16;
  localparam int unsigned COMPARE_SLICES = MISR_WIDTH / COMPARE_SLICE;

  localparam int unsigned PENDING_WIDTH = 2;
  localparam logic [PENDING_WIDTH-1:0] PENDING_MAX = '1;
  localparam logic [PENDING_WIDTH-1:0] PENDING_ONE = 1;

  typedef logic [COMPARE_SLICES-1:0] compare_t;

  // Compare two signatures slice by slice
  function automatic compare_t compare_slices(input logic [MISR_WIDTH-1:0] a,
                                              input logic [MISR_WIDTH-1:0] b);
    compare_t equal;
    for (int unsigned k = 0; k < COMPARE_SLICES; k++) begin
      equal[k] = a[k*COMPARE_SLICE+:COMPARE_SLICE] == b[k*COMPARE_SLICE+:COMPARE_SLICE];
    end
    return equal;
  endfunction

  // Capture requests
  logic                         capture_start_r;
  logic                         capture_start_nxt;
  logic                         capture_pending_r;
  logic                         capture_pending_nxt;
  logic     [PATTERN_WIDTH-1:0] capture_count_r;
  logic     [PATTERN_WIDTH-1:0] capture_count_nxt;

  // Load side
  logic                         load_active_r;
  logic                         load_active_nxt;
  len_t                         load_index_r;
  len_t                         load_index_nxt;
  logic     [PATTERN_WIDTH-1:0] load_pattern_r;
  logic     [PATTERN_WIDTH-1:0] load_pattern_nxt;
  logic                         load_flush_r;
  logic                         load_flush_nxt;
  logic                         load_response_r;
  logic                         load_response_nxt;
  logic                         chain_valid_r;
  logic                         chain_valid_nxt;
  slice_t                       chain_r;
  len_t                         chain_index_r;
  logic                         chain_last_r;
  logic                         chain_last_nxt;
  logic                         chain_response_r;
  logic                         chain_response_nxt;
  logic     [PENDING_WIDTH-1:0] unload_pending_r;
  logic     [PENDING_WIDTH-1:0] unload_pending_nxt;
  logic     [  DRAIN_WIDTH-1:0] drain_r;
  logic     [  DRAIN_WIDTH-1:0] drain_nxt;

  // Checkpoints and signature compare
  window_t                      window_r;
  window_t                      window_nxt;
  logic                         ram_en_r;
  logic                         ram_en_nxt;
  window_t                      ram_addr_r;
  window_t                      ram_addr_nxt;
  logic                         table_read_r;
  logic                         table_equal_valid_r;
  compare_t                     table_equal_r;
  logic                         final_sample_r;
  logic                         final_equal_valid_r;
  logic                         final_equal_valid_nxt;
  compare_t                     final_equal_r;

  // Decoded conditions
  len_t                         last_index;
  window_t                      last_window;
  logic                         in_session;
  logic                         unloads_open;
  logic                         shifted;
  logic                         shifted_last;
  logic                         prime_now;
  logic                         load_start_ok;
  logic                         load_go;
  logic                         table_busy;
  logic                         table_mismatch;
  logic                         final_ready;
  logic                         flush_unload_done;
  logic                         checkpoint_compare;

  // Decode the running session
  assign last_index = i_chain_len - 1'b1;
  assign last_window = i_patterns_m1[PATTERN_WIDTH-1-:TABLE_ADDR_WIDTH];
  assign in_session = (i_state == LB_ST_SEED) | (i_state == LB_ST_SHIFT) |
      (i_state == LB_ST_CAPTURE) | (i_state == LB_ST_FLUSH) | (i_state == LB_ST_COMPARE);

  // Unloads of shifts made before an abort still reach the MISR after the run
  // has left the session and given up the path, so the checkpoint stays
  // enabled until the last one is in, and every checkpoint taken is counted
  assign unloads_open = unload_pending_r != '0;

  // Decode the load and shift handshake
  assign shifted = chain_valid_r & i_shift_pulse;
  assign shifted_last = shifted & chain_last_r;
  assign prime_now = (i_state == LB_ST_SEED) & ~i_seed_load;
  assign load_start_ok = prime_now | ((i_state == LB_ST_CAPTURE) & i_capture_done);

  // Decode the compares
  assign table_busy = ram_en_r | table_read_r | table_equal_valid_r;
  assign table_mismatch = i_rerun & in_session & table_equal_valid_r & ~(&table_equal_r);
  assign final_ready = (i_state == LB_ST_COMPARE) & final_equal_valid_r & ~table_busy;
  assign flush_unload_done = (i_state == LB_ST_COMPARE) & i_misr_unload_done &
      (unload_pending_r == PENDING_ONE);
  assign checkpoint_compare = i_checkpoint_valid & i_rerun & in_session & ~table_mismatch &
      (window_r != last_window);

  // Issue the next slice while the chain register is free
  assign load_go = load_active_r & ~i_abort & ~table_mismatch & (~chain_valid_r | shifted) &
      ((load_index_r != '0) ? ((i_state == LB_ST_SHIFT) | (i_state == LB_ST_FLUSH)) :
                              load_start_ok);

  // Request a capture after the last shift of a pattern. Count every
  // capture at its last pulse, also one that a stop or an abort lets finish
  // after the run has left the capture state, or that the release cuts short
  // in the rise settle.
  assign capture_start_nxt = (i_state == LB_ST_SHIFT) & shifted_last & ~i_abort & ~table_mismatch;
  assign capture_pending_nxt = (i_state != LB_ST_IDLE) &
      (capture_start_nxt | (capture_pending_r & ~i_capture_done));

  always_comb begin
    capture_count_nxt = capture_count_r;
    if (i_seed_enter) begin
      capture_count_nxt = '0;
    end else if (i_capture_pulsed) begin
      capture_count_nxt = capture_count_r + 1'b1;
    end
  end

  // Count the unloads that end with a response until the MISR has taken them
  always_comb begin
    unload_pending_nxt = unload_pending_r;
    if (i_state == LB_ST_IDLE) begin
      unload_pending_nxt = '0;
    end else if (shifted_last && chain_response_r && !i_misr_unload_done) begin
      if (unload_pending_r != PENDING_MAX) unload_pending_nxt = unload_pending_r + 1'b1;
    end else if (!(shifted_last && chain_response_r) && i_misr_unload_done) begin
      if (unload_pending_r != '0) unload_pending_nxt = unload_pending_r - 1'b1;
    end
  end

  // Track the unload drain
  assign drain_nxt = (chain_valid_r | i_shift_pulse) ? DRAIN_WIDTH'(DRAIN_CYCLES) :
      (drain_r != '0) ? drain_r - 1'b1 : drain_r;

  // Count slices, patterns and the flush of the load
  always_comb begin
    load_active_nxt    = load_active_r;
    load_index_nxt     = load_index_r;
    load_pattern_nxt   = load_pattern_r;
    load_flush_nxt     = load_flush_r;
    load_response_nxt  = load_response_r;
    chain_valid_nxt    = chain_valid_r;
    chain_last_nxt     = chain_last_r;
    chain_response_nxt = chain_response_r;

    if (i_seed_enter) begin
      load_active_nxt   = 1'b1;
      load_index_nxt    = '0;
      load_pattern_nxt  = '0;
      load_flush_nxt    = 1'b0;
      load_response_nxt = 1'b0;
    end else if (load_go) begin
      chain_valid_nxt    = 1'b1;
      chain_last_nxt     = load_index_r == last_index;
      chain_response_nxt = load_response_r;
      if (load_index_r == last_index) begin
        load_index_nxt    = '0;
        load_response_nxt = 1'b1;
        if (load_flush_r) begin
          load_active_nxt = 1'b0;
        end else if (load_pattern_r == i_patterns_m1) begin
          load_flush_nxt = 1'b1;
        end else begin
          load_pattern_nxt = load_pattern_r + 1'b1;
        end
      end else begin
        load_index_nxt = load_index_r + 1'b1;
      end
    end else if (shifted) begin
      chain_valid_nxt = 1'b0;
    end

    // Withdraw the slice on an abort or a stop. A shift already granted for
    // it still happens, so the data stay and the unload is marked empty.
    if ((i_abort || table_mismatch || !in_session) && !i_seed_enter) begin
      load_active_nxt = 1'b0;
      if (!load_go) begin
        chain_valid_nxt    = 1'b0;
        chain_last_nxt     = 1'b0;
        chain_response_nxt = 1'b0;
      end
    end
  end

  // Count checkpoints and read the table entry of each one in the re-run
  always_comb begin
    window_nxt   = window_r;
    ram_en_nxt   = 1'b0;
    ram_addr_nxt = ram_addr_r;
    if (i_seed_enter) begin
      window_nxt = '0;
    end else if (i_checkpoint_valid && window_r != last_window) begin
      window_nxt = window_r + 1'b1;
    end
    if (checkpoint_compare) begin
      ram_en_nxt   = 1'b1;
      ram_addr_nxt = window_r;
    end
  end

  // Hold the final compare until the decision takes it
  assign final_equal_valid_nxt = ~i_seed_enter & in_session & (final_sample_r |
      (final_equal_valid_r & ~final_ready));

  // Register the capture requests and the load side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_start_r   <= 1'b0;
      capture_pending_r <= 1'b0;
      capture_count_r   <= '0;
      load_active_r     <= 1'b0;
      load_index_r      <= '0;
      load_pattern_r    <= '0;
      load_flush_r      <= 1'b0;
      load_response_r   <= 1'b0;
      chain_valid_r     <= 1'b0;
      chain_r           <= '0;
      chain_index_r     <= '0;
      chain_last_r      <= 1'b0;
      chain_response_r  <= 1'b0;
      unload_pending_r  <= '0;
      drain_r           <= '0;
    end else begin
      capture_start_r   <= capture_start_nxt;
      capture_pending_r <= capture_pending_nxt;
      capture_count_r   <= capture_count_nxt;
      load_active_r     <= load_active_nxt;
      load_index_r      <= load_index_nxt;
      load_pattern_r    <= load_pattern_nxt;
      load_flush_r      <= load_flush_nxt;
      load_response_r   <= load_response_nxt;
      chain_valid_r     <= chain_valid_nxt;
      chain_last_r      <= chain_last_nxt;
      chain_response_r  <= chain_response_nxt;
      unload_pending_r  <= unload_pending_nxt;
      drain_r           <= drain_nxt;
      if (load_go) begin
        chain_r       <= i_ring_slice;
        chain_index_r <= load_index_r;
      end
    end
  end

  // Register the checkpoint and final compares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r            <= '0;
      ram_en_r            <= 1'b0;
      ram_addr_r          <= '0;
      table_read_r        <= 1'b0;
      table_equal_valid_r <= 1'b0;
      table_equal_r       <= '1;
      final_sample_r      <= 1'b0;
      final_equal_valid_r <= 1'b0;
      final_equal_r       <= '0;
    end else begin
      window_r            <= window_nxt;
      ram_en_r            <= ram_en_nxt;
      ram_addr_r          <= ram_addr_nxt;
      table_read_r        <= ram_en_r & ~i_seed_enter;
      table_equal_valid_r <= table_read_r & ~i_seed_enter;
      final_sample_r      <= flush_unload_done;
      final_equal_valid_r <= final_equal_valid_nxt;
      if (table_read_r) begin
        table_equal_r <= compare_slices(i_checkpoint, i_ram_rdata);
      end
      // Clear the final compare at every seed load, so that a compare flag
      // raised too early finds a mismatch and never a stale match
      if (final_sample_r) begin
        final_equal_r <= compare_slices(i_misr_signature, i_expected);
      end else if (i_seed_enter) begin
        final_equal_r <= '0;
      end
    end
  end

  // Drive the outputs
  assign o_shifted_last = shifted_last;
  assign o_quiet = ~capture_pending_r & ~chain_valid_r & (drain_r == '0);
  assign o_table_mismatch = table_mismatch;
  assign o_final_ready = final_ready;
  assign o_final_match = &final_equal_r;
  assign o_window = window_r;
  assign o_capture_count = capture_count_r;

  // The count already holds the capture whose window closes
  assign o_captured_all = (capture_count_r == i_patterns_m1 + 1'b1);

  assign o_slice_valid = chain_valid_r;
  assign o_capture_start = capture_start_r;
  assign o_ring_step = load_go;
  assign o_chain_si = chain_r;

  assign o_unload_index = chain_index_r;
  assign o_unload_has_response = chain_response_r;
  assign o_unload_last = chain_last_r;

  // The last window ends at the final signature, so no checkpoint is taken there
  assign o_checkpoint_en = (i_owned | unloads_open) & (window_r != last_window);

  assign o_ram_en = ram_en_r;
  assign o_ram_addr = ram_addr_r;

  // Expose the control flops
  assign o_fdm_state.capture = '{
          capture_start: capture_start_r,
          capture_pending: capture_pending_r,
          unload_pending: unload_pending_r,
          chain_last: chain_last_r,
          chain_response: chain_response_r
      };
  assign o_fdm_state.load = '{
          load_active: load_active_r,
          load_flush: load_flush_r,
          load_response: load_response_r,
          chain_valid: chain_valid_r,
          drain: drain_r
      };
  assign o_fdm_state.compare = '{
          ram_en: ram_en_r,
          table_read: table_read_r,
          table_equal_valid: table_equal_valid_r,
          final_sample: final_sample_r,
          final_equal_valid: final_equal_valid_r
      };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check the slice handshake
  a_slice_held :
  assert property (chain_valid_r && !i_shift_pulse && !i_abort && !table_mismatch && in_session
      |=> chain_valid_r && $stable(
      chain_r
  ) && $stable(
      chain_index_r
  ))
  else $error("slice changed before its shift");

  a_slice_index :
  assert property (chain_valid_r |-> chain_index_r <= last_index)
  else $error("slice index beyond the chain length");

  // Check the seed load and the unload bookkeeping
  a_seed_quiet :
  assert property (i_seed_load |-> !capture_pending_r && !chain_valid_r)
  else $error("session started with a load or capture in flight");

  a_unload_balance :
  assert property (i_misr_unload_done && i_state != LB_ST_IDLE |-> unload_pending_r != '0 ||
      (shifted_last && chain_response_r))
  else $error("MISR finished an unload that was not issued");

  // Check that every pulsed capture is counted
  a_pulsed_counted :
  assert property (i_capture_pulsed && !i_seed_enter |=> capture_count_r == $past(
      capture_count_r
  ) + 1'b1)
  else $error("pulsed capture missing from the pattern count");

  a_pulse_of_capture :
  assert property (i_capture_pulsed |-> capture_pending_r)
  else $error("capture pulse without a requested capture");

  // Check that every checkpoint of the session is taken and counted, also
  // one whose response enters the MISR after an abort
  a_checkpoint_taken :
  assert property (i_misr_unload_done && i_state != LB_ST_IDLE |-> $past(
      o_checkpoint_en
  ) || $past(
      window_r == last_window
  ))
  else $error("session response entered the MISR with the checkpoint disabled");

  a_checkpoint_counted :
  assert property (i_checkpoint_valid && !i_seed_enter && window_r != last_window |=> window_r == $past(
      window_r
  ) + 1'b1)
  else $error("checkpoint of the session not counted");
`endif

endmodule
