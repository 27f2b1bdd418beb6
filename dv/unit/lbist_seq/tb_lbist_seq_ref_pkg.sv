// Reference arithmetic for the LBIST sequencer testbench

package tb_lbist_seq_ref_pkg;
  import sc_pkg::*;
  import sc_tables_pkg::PS_ROW;

  typedef logic [63:0] word_t;

  // Ring feedback taps as the specification lists them
  localparam int RING_TAPS = 8;
  localparam int RING_TAP_SRC[RING_TAPS] = '{43, 27, 53, 57, 25, 35, 43, 13};
  localparam int RING_TAP_DST[RING_TAPS] = '{10, 17, 25, 29, 36, 48, 60, 62};

  // Circuit under test: chain c is chain_cells(c) cells long, some chains short
  localparam int MAX_CELLS = 16;

  function automatic int chain_cells(int c);
    return (c % 4 == 1) ? 3 + (c % 13) : MAX_CELLS;
  endfunction

  function automatic len_t [NUM_CHAINS-1:0] chain_length_table();
    len_t [NUM_CHAINS-1:0] table_value;
    for (int c = 0; c < NUM_CHAINS; c++) table_value[c] = len_t'(chain_cells(c));
    return table_value;
  endfunction

  // A stuck-at defect on captures of patterns first..last of the runs in run_mask
  typedef struct {
    bit active;
    int chain;
    int position;
    bit value;
    int first;
    int last;
    int run_mask;
  } defect_t;

  // Step the ring without injection: rotate, then feedback from the old state
  function automatic word_t ring_next(word_t r);
    word_t n;
    n = {r[62:0], r[63]};
    for (int t = 0; t < RING_TAPS; t++) n[RING_TAP_DST[t]] ^= r[RING_TAP_SRC[t]];
    return n;
  endfunction

  // Compute phase shifter outputs 0 to 127
  function automatic slice_t phase_slice(word_t r);
    slice_t s;
    for (int o = 0; o < NUM_CHAINS; o++) s[o] = ^(r & PS_ROW[o]);
    return s;
  endfunction

  // Compactor column of chain c: the c-th 8-bit value of odd weight
  function automatic logic [7:0] compactor_column(int c);
    int found;
    found = 0;
    for (int v = 0; v < 256; v++) begin
      if ($countones(v[7:0]) % 2 == 1) begin
        if (found == c) return v[7:0];
        found++;
      end
    end
    return '0;
  endfunction

  // Step the MISR: shift in 0, feedback 0, 1, 3, 4 from bit 63, then bit 8k takes d[k]
  function automatic word_t misr_next(word_t m, logic [7:0] d);
    word_t n;
    n = m << 1;
    if (m[63]) begin
      n[0] ^= 1'b1;
      n[1] ^= 1'b1;
      n[3] ^= 1'b1;
      n[4] ^= 1'b1;
    end
    for (int k = 0; k < 8; k++) n[8*k] ^= d[k];
    return n;
  endfunction

  // Cells that a load of L shifts fills in chain c
  function automatic int used_cells(int c, int chain_len);
    return (chain_cells(c) < chain_len) ? chain_cells(c) : chain_len;
  endfunction

  typedef bit cut_state_t[NUM_CHAINS][MAX_CELLS];

  // Capture function of the testbench CUT: each cell mixes its neighbours
  function automatic void cut_capture(ref cut_state_t cells, input int chain_len,
                                      input defect_t defect, input int pattern, input int run);
    cut_state_t old_cells;
    old_cells = cells;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      int used;
      int left;
      int right;
      used  = used_cells(c, chain_len);
      left  = (c + 37) % NUM_CHAINS;
      right = (c + 5) % NUM_CHAINS;
      for (int k = 0; k < used; k++) begin
        bit a;
        bit b;
        a = old_cells[left][k%used_cells(left, chain_len)];
        b = old_cells[right][(k+1)%used_cells(right, chain_len)];
        cells[c][k] = old_cells[c][k] ^ (a & b) ^ old_cells[c][(k+1)%used] ^ ((3 * c + k) % 5 == 0);
      end
    end
    if (defect.active && pattern >= defect.first && pattern <= defect.last &&
        defect.run_mask[run] && defect.position < used_cells(
            defect.chain, chain_len
        )) begin
      cells[defect.chain][defect.position] = defect.value;
    end
  endfunction

  // Shift one slice into the CUT and return the bits it pushes out
  function automatic slice_t cut_shift(ref cut_state_t cells, input int chain_len,
                                       input slice_t scan_in);
    slice_t scan_out;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      int used;
      used = used_cells(c, chain_len);
      scan_out[c] = cells[c][used-1];
      for (int k = used - 1; k > 0; k--) cells[c][k] = cells[c][k-1];
      cells[c][0] = scan_in[c];
    end
    return scan_out;
  endfunction

  // Run one session as the specification describes it: N patterns and the
  // flush, first unload masked, a checkpoint after every 256th response
  function automatic void session_run(input word_t seed, input int patterns, input int chain_len,
                                      input mask_t group_mask, input bit double_pulse,
                                      input defect_t defect, input int run, output word_t signature,
                                      output word_t checkpoints[$]);
    cut_state_t       cells;
    word_t            ring;
    word_t            misr;
    int               responses;
    logic       [7:0] columns   [NUM_CHAINS];
    for (int c = 0; c < NUM_CHAINS; c++) columns[c] = compactor_column(c);
    for (int c = 0; c < NUM_CHAINS; c++) for (int k = 0; k < MAX_CELLS; k++) cells[c][k] = 0;
    checkpoints = {};
    ring = seed;
    misr = '0;
    responses = 0;
    for (int p = 0; p <= patterns; p++) begin
      for (int j = 0; j < chain_len; j++) begin
        slice_t unload;
        logic [7:0] compacted;
        unload = cut_shift(cells, chain_len, phase_slice(ring));
        ring   = ring_next(ring);
        if (p > 0) begin
          compacted = '0;
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if (j < chain_cells(c) && !group_mask[c/GROUP_SIZE] && unload[c]) begin
              compacted ^= columns[c];
            end
          end
          misr = misr_next(misr, compacted);
        end
      end
      if (p > 0) begin
        responses++;
        if (responses % 256 == 0) checkpoints.push_back(misr);
      end
      if (p < patterns) begin
        cut_capture(cells, chain_len, defect, p, run);
        if (double_pulse) cut_capture(cells, chain_len, defect, p, run);
      end
    end
    signature = misr;
  endfunction

endpackage
