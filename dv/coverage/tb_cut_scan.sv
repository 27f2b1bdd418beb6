// Scan-stitched netlist under an LBIST session's loads, unloads written out

`timescale 1ns / 1ps

module tb_cut_scan;

  localparam int unsigned NUM_CHAINS = 128;

  logic                   clk;
  logic                   scan_en;
  logic  [NUM_CHAINS-1:0] chain_si;
  logic  [NUM_CHAINS-1:0] chain_so;
  logic  [NUM_CHAINS-1:0] slice;
  string                  load_file;
  int                     loads;
  string                  unload_file;
  int                     patterns;
  int                     chain_length;
  int                     unload;
  int                     unknown_bits;

  sc_cut_scan_wrap #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_wrap (
      .i_clk     (clk),
      .i_scan_en (scan_en),
      .i_chain_si(chain_si),
      .o_chain_so(chain_so)
  );

  // Give one clock pulse, inputs change away from the rising edge
  task automatic pulse();
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  endtask

  initial begin
    clk          = 1'b0;
    scan_en      = 1'b1;
    chain_si     = '0;
    unknown_bits = 0;
    if (!$value$plusargs(
            "loads=%s", load_file
        ) || !$value$plusargs(
            "unloads=%s", unload_file
        ) || !$value$plusargs(
            "patterns=%d", patterns
        ) || !$value$plusargs(
            "length=%d", chain_length
        )) begin
      $display("ERROR: +loads, +unloads, +patterns and +length are needed");
      $finish;
    end
    loads  = $fopen(load_file, "r");
    unload = $fopen(unload_file, "w");
    if (loads == 0 || unload == 0) begin
      $display("ERROR: cannot open %s or %s", load_file, unload_file);
      $finish;
    end
    $display("tb_cut_scan: %0d patterns of %0d shifts from %s", patterns, chain_length, load_file);

    // Each load shifts out the previous response; the last one is the flush
    for (int load = 0; load <= patterns; load++) begin
      scan_en = 1'b1;
      for (int position = 0; position < chain_length; position++) begin
        #1;
        if (load > 0 && $isunknown(chain_so)) begin
          unknown_bits++;
        end
        $fdisplay(unload, "%032h", chain_so);
        if ($fscanf(loads, "%h\n", slice) != 1 || $isunknown(slice)) begin
          $display("ERROR: slice %0d of %s is missing", load * chain_length + position, load_file);
          $finish;
        end
        chain_si = slice;
        pulse();
      end
      if (load < patterns) begin
        scan_en = 1'b0;
        pulse();
      end
      if (load % 1024 == 0) begin
        $display("tb_cut_scan: load %0d", load);
      end
    end
    $fclose(loads);
    $fclose(unload);
    if (unknown_bits != 0) begin
      $display("ERROR: %0d unload slices carried unknown bits", unknown_bits);
    end else begin
      $display("tb_cut_scan: wrote %s", unload_file);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
