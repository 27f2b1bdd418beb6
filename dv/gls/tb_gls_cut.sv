// Scan chains of the CUT for gate-level simulation

`timescale 1ns / 10ps

module tb_gls_cut #(
    parameter int CHAIN_LEN  = 4,
    parameter int MAX_IMAGES = 1024
) (
    input  logic         i_clk,
    input  logic         i_cut_clk,
    input  logic         i_scan_en,
    input  logic         i_cut_rst_n,
    input  logic         i_quiesce_req,
    input  logic [127:0] i_chain_si,
    output logic [127:0] o_chain_so
);

  localparam int CHAINS = 128;
  localparam int RIGHT_OFFSET = 1;
  localparam int OTHER_OFFSET = 37;

  typedef logic [CHAINS*CHAIN_LEN-1:0] image_t;

  // Cell k of chain c is bit c * CHAIN_LEN + k, cell 0 at the scan-in end
  image_t cells;
  image_t images[MAX_IMAGES];

  // Set by the test
  bit armed;
  int image_modulo;
  int pulses_expected;

  // Counts since the test last cleared them
  int shifts;
  int captures;
  int reset_pulses;

  logic scan_en_low_phase;
  logic cut_rst_n_low_phase;
  logic quiesce_req_low_phase;
  logic [CHAINS-1:0] chain_si_low_phase;
  bit test_mode;
  bit window_open;
  int window_pulses;

  initial begin
    armed = 1'b0;
    image_modulo = MAX_IMAGES;
    pulses_expected = 1;
    test_mode = 1'b0;
    window_open = 1'b0;
    window_pulses = 0;
    clear_counts();
  end

  function automatic void clear_counts();
    shifts = 0;
    captures = 0;
    reset_pulses = 0;
  endfunction

  function automatic void load_images(input string path);
    $readmemh(path, images);
  endfunction

  // Sample the scan inputs in the low phase, before the next CUT edge
  always @(negedge i_clk) begin
    scan_en_low_phase = i_scan_en;
    cut_rst_n_low_phase = i_cut_rst_n;
    quiesce_req_low_phase = i_quiesce_req;
    chain_si_low_phase = i_chain_si;
  end

  function automatic logic cell_value(input int chain, input int index);
    return index < CHAIN_LEN ? cells[chain*CHAIN_LEN+index] : 1'b0;
  endfunction

  function automatic void close_window();
    if (window_open && window_pulses != pulses_expected)
      $fatal(
          1, "cut: capture window with %0d pulses, expected %0d", window_pulses, pulses_expected
      );
    window_open = 1'b0;
  endfunction

  // Compare the loaded cells with the model's load of this capture
  function automatic void check_load();
    image_t expected;
    int index;
    int errors;
    index = captures % image_modulo;
    expected = images[index];
    errors = 0;
    for (int b = 0; b < CHAINS * CHAIN_LEN; b++) begin
      if (cells[b] !== expected[b]) begin
        if (errors < 4)
          $display(
              "cut: capture %0d chain %0d cell %0d is %b, model loaded %b",
              captures,
              b / CHAIN_LEN,
              b % CHAIN_LEN,
              cells[b],
              expected[b]
          );
        errors++;
      end
    end
    if (errors != 0)
      $fatal(
          1,
          "cut: capture %0d (image %0d) differs from the model in %0d cells",
          captures,
          index,
          errors
      );
  endfunction

  // Capture function of the reference model, a cell outside its chain reads 0
  function automatic void capture();
    image_t next;
    for (int c = 0; c < CHAINS; c++) begin
      for (int k = 0; k < CHAIN_LEN; k++) begin
        next[c*CHAIN_LEN+k] = cell_value(c, k) ^ (cell_value((c + RIGHT_OFFSET) % CHAINS, k + 1) &
                                                  cell_value((c + OTHER_OFFSET) % CHAINS, k));
      end
    end
    cells = next;
  endfunction

  function automatic void shift();
    for (int c = 0; c < CHAINS; c++) begin
      for (int k = CHAIN_LEN - 1; k > 0; k--) cells[c*CHAIN_LEN+k] = cells[c*CHAIN_LEN+k-1];
      cells[c*CHAIN_LEN] = chain_si_low_phase[c];
    end
    shifts++;
  endfunction

  // Act on a CUT pulse shortly after the edge, then drive the new scan-out
  always @(posedge i_clk) begin
    #1;
    if (!quiesce_req_low_phase) begin
      close_window();
      test_mode = 1'b0;
    end
    if (armed && i_cut_clk !== 1'b0 && i_cut_clk !== 1'b1)
      $fatal(1, "cut: o_cut_clk is %b at a clock edge", i_cut_clk);
    if (i_cut_clk === 1'b1) begin
      if (cut_rst_n_low_phase !== 1'b1) begin
        // A reset or functional pulse leaves the cells unknown
        close_window();
        test_mode = 1'b0;
        cells = 'x;
        reset_pulses++;
      end else if (quiesce_req_low_phase === 1'b1 && scan_en_low_phase === 1'b1) begin
        close_window();
        test_mode = 1'b1;
        shift();
      end else if (test_mode) begin
        if (!window_open) begin
          check_load();
          capture();
          captures++;
          window_open   = 1'b1;
          window_pulses = 0;
        end
        window_pulses++;
      end else begin
        cells = 'x;
      end
    end
    for (int c = 0; c < CHAINS; c++) o_chain_so[c] = cells[c*CHAIN_LEN+CHAIN_LEN-1];
  end

endmodule
