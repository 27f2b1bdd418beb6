// Top-level power-up tests

package sc_tb_power_tests_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_tb_mbist_pkg::*;
  import sc_tb_mbist_tests_pkg::*;
  import sc_tb_apb_tests_pkg::*;

  class power_test extends apb_test;
    localparam int POWER_ON_RESET_CYCLES = 10;
    localparam int POWER_UP_CYCLES = 200;
    localparam int PIN_ERRORS_SHOWN = 8;

    // Values of the interface specification
    localparam logic [31:0] IDCODE_SPEC = 32'h1a5c_c54b;
    localparam int IDCODE_LENGTH = 32;
    localparam int LB_STATUS_WORD = 'h01;
    localparam logic [31:0] LB_STATUS_RESET = 32'h0;
    localparam int LB_STATUS_FAIL_BIT = 2;
    localparam int LB_STATUS_ALARM_BIT = 4;

    // LBIST session and memory BIST run after the power-up
    localparam longint POWER_UP_SEED = 64'h0b00_7000_c0de_5eed;
    localparam int POWER_UP_PATTERNS = 32;
    localparam int POWER_UP_MEMORY = 3;

    int pin_errors;

    function new(virtual sc_top_if vif, virtual sc_tb_mem_if mif, tap_bfm tap, bit long_chains,
                 int lengths[NUM_CHAINS]);
      super.new(vif, mif, tap, long_chains, lengths);
      pin_errors = 0;
    endfunction

    // The power-up test replaces the common start, which pulses TRST
    task run(input string name);
      if (name != "power_up") begin
        super.run(name);
        return;
      end
      test_name = name;
      seed_base = test_seed(test_name);
      $display("%s: start, short chains, L = %0d, TRST never asserted, TCK stopped", test_name,
               load_length);
      test_power_up();
      finish_test();
    endtask

    // TAP-side pins and the fault line, as the power-on reset leaves them
    function void check_pins(input string when);
      string seen;
      if (vif.tdo_en === 1'b0 && vif.bsr_capture === 1'b0 && vif.bsr_shift === 1'b0 &&
          vif.bsr_update === 1'b0 && vif.bsr_extest === 1'b0 && vif.ijtag_sel === '0 &&
          vif.ijtag_reset === 1'b1 && vif.fault === 1'b0)
        return;
      pin_errors++;
      if (pin_errors > PIN_ERRORS_SHOWN) return;
      seen = $sformatf(
          "tdo_en %b bsr capture %b shift %b update %b extest %b ijtag_sel %b ijtag_reset %b fault %b",
          vif.tdo_en,
          vif.bsr_capture,
          vif.bsr_shift,
          vif.bsr_update,
          vif.bsr_extest,
          vif.ijtag_sel,
          vif.ijtag_reset,
          vif.fault
      );
      $display("ERROR %s: %s: %s, expected tdo_en 0, bsr 0, ijtag_sel 0, ijtag_reset 1, fault 0",
               test_name, when, seen);
    endfunction

    // Power-on reset with TRST high and TCK low, then the idle pins
    task power_up_reset();
      blank_fuse();
      regs.start(vif);
      sc_model_reset();
      regs.sync_misr();
      sc_model_cut_clear();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, int'(lengths[c]));
      cut.clear();
      sb.clear_counts();

      // Assert both resets 1 ns after time 0. Verilator has no X, and a
      // reset that starts low has no falling edge for an asynchronous reset
      // to see, where a four-state simulator sees X to 0.
      vif.rst_n = 1'b1;
      mif.por_n = 1'b1;
      #1ns;
      if (vif.trst_n !== 1'b1 || vif.tck !== 1'b0 || vif.tms !== 1'b1)
        $fatal(
            1,
            "%s: TAP pins trst_n %b tck %b tms %b at power-up, expected 1 0 1",
            test_name,
            vif.trst_n,
            vif.tck,
            vif.tms
        );
      vif.rst_n = 1'b0;
      mif.por_n = 1'b0;
      repeat (POWER_ON_RESET_CYCLES) @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b1;
      mif.por_n = 1'b1;
      $display("%s: i_rst_n and i_por_n released after %0d cycles", test_name,
               POWER_ON_RESET_CYCLES);

      // Check the pins in every cycle with TCK stopped
      for (int cycle = 1; cycle <= POWER_UP_CYCLES; cycle++) begin
        @(negedge vif.clk);
        check_pins($sformatf("cycle %0d after the power-on reset", cycle));
      end
      $display("%s: %0d cycles after the power-on reset, %0d with a TAP pin or o_fault wrong",
               test_name, POWER_UP_CYCLES, pin_errors);
      check(pin_errors == 0, "TAP pins or o_fault not at their power-on values");
    endtask

    // Registers over APB4 before the first TCK
    task check_idle_registers();
      logic [31:0] status;
      lb_read(LB_STATUS_WORD, status);
      $display("%s: LBIST STATUS %h", test_name, status);
      check(!status[LB_STATUS_FAIL_BIT], "LBIST STATUS.FAIL set after the power-on reset");
      check(!status[LB_STATUS_ALARM_BIT], "LBIST STATUS.ALARM set after the power-on reset");
      check(status == LB_STATUS_RESET, $sformatf(
            "LBIST STATUS %h after the power-on reset, reset value %h", status, LB_STATUS_RESET));
      wait_fuse();
      check(fuse_status == FUSE_BLANK, "fuse status not blank after the power-on reset");
      read_mbist_status();
      check(!alarm_flag, "memory BIST STATUS.ALARM set after the power-on reset");
      check(!parity, "memory BIST STATUS.PARITY set after the power-on reset");
    endtask

    // Shift the data register from Test-Logic-Reset with the first TCK: the
    // IDCODE value, then the bits shifted in, 32 cycles later
    task check_idcode_path();
      logic [2*IDCODE_LENGTH-1:0] shifted_in;
      logic [2*IDCODE_LENGTH-1:0] shifted_out;
      bit tdo;
      int enable_errors;
      shifted_in = {$urandom(), $urandom()};
      enable_errors = 0;

      // Move to Shift-DR without a TMS-high clock
      tap.idle(1);
      tap.enter_shift_dr();
      #1ns;
      if (vif.tdo_en !== 1'b1) enable_errors++;
      for (int i = 0; i < 2 * IDCODE_LENGTH; i++) begin
        tap.clock(i == 2 * IDCODE_LENGTH - 1, shifted_in[i], tdo);
        shifted_out[i] = tdo;
        #1ns;
        if (vif.tdo_en !== (i < 2 * IDCODE_LENGTH - 1)) enable_errors++;
      end
      tap.clock_tms(1'b1);
      tap.clock_tms(1'b0);
      $display("%s: first DR scan from Test-Logic-Reset: %h, then %h", test_name,
               shifted_out[IDCODE_LENGTH-1:0], shifted_out[2*IDCODE_LENGTH-1:IDCODE_LENGTH]);
      check(shifted_out[IDCODE_LENGTH-1:0] == IDCODE_SPEC, $sformatf(
            "first DR scan shifted out %h, IDCODE %h", shifted_out[IDCODE_LENGTH-1:0], IDCODE_SPEC
            ));
      check(shifted_out[2*IDCODE_LENGTH-1:IDCODE_LENGTH] == shifted_in[IDCODE_LENGTH-1:0],
            $sformatf(
            "first DR scan is not 32 bits long: bits 63:32 %h, shifted in %h",
            shifted_out[2*IDCODE_LENGTH-1:IDCODE_LENGTH],
            shifted_in[IDCODE_LENGTH-1:0]
            ));
      check(enable_errors == 0, $sformatf(
            "o_tdo_en wrong at %0d falling edges of the DR scan", enable_errors));
      check(vif.tdo_en === 1'b0 && vif.bsr_extest === 1'b0 && vif.ijtag_sel === '0,
            "TAP pins after the DR scan");
    endtask

    task test_power_up();
      status_t status;
      power_up_reset();
      check_idle_registers();

      // Start TCK, still without TRST
      check_idcode_path();
      read_status(status);
      $display("%s: TAP STATUS alarm %b fail %b core_ready %b", test_name, status.alarm,
               status.fail, status.core_ready);
      check(!status.alarm && !status.fail, "TAP STATUS shows the alarm or fail");

      // LBIST session from the power-on state
      lbist_program(POWER_UP_SEED, POWER_UP_PATTERNS, 1'b0);
      lbist_start(1'b0, 1'b0);
      lbist_finish(int'(sc_lbist_pkg::RES_PASS), int'(sc_lbist_pkg::CAUSE_NONE), 1'b1);

      // Memory BIST run of the smallest memory, which raises o_irq
      func_check_lines = 1'b0;
      reset_config();
      mem_select = '0;
      mem_select[POWER_UP_MEMORY] = 1'b1;
      model_expect(int'(mem_select), no_repair);
      check(exp_result[POWER_UP_MEMORY] == MEM_PASS, "model expects PASS");
      start_run();
      wait_done();
      check_run();
      check(vif.fault === 1'b0, "o_fault high at the end");
    endtask

  endclass

endpackage
