// Top-level memory BIST tests

package sc_tb_mbist_tests_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_lbist_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_cw_tests_pkg::*;
  import sc_tb_release_tests_pkg::*;
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_mbist_model_pkg::*;
  import sc_tb_mbist_pkg::*;

  // TAP model, which the retargeter follows
  import "DPI-C" function void sc_tap_model_init(input int idcode);
  import "DPI-C" function void sc_tap_model_trst();
  import "DPI-C" function void sc_tap_model_rise(
    input int tms,
    input int tdi
  );
  import "DPI-C" function void sc_tap_model_fall(input int bsr_tdo);

  // Network model and PDL retargeter
  import "DPI-C" function int sc_ijtag_model_load(input string cases_dir);
  import "DPI-C" function void sc_ijtag_model_attach(
    input int segment,
    input int attached
  );
  import "DPI-C" function longint unsigned sc_ijtag_int_word(
    input int segment,
    input int tag,
    input int write,
    input int word,
    input int unsigned data
  );
  import "DPI-C" function int sc_ijtag_rt_open(input string pdl_path);
  import "DPI-C" function int sc_ijtag_rt_next();
  import "DPI-C" function int sc_ijtag_rt_value();
  import "DPI-C" function int sc_ijtag_rt_length();
  import "DPI-C" function int sc_ijtag_rt_tdi(input int bit_index);
  import "DPI-C" function int sc_ijtag_rt_expect(input int bit_index);
  import "DPI-C" function int sc_ijtag_rt_care(input int bit_index);
  import "DPI-C" function string sc_ijtag_rt_message();
  import "DPI-C" function int sc_ijtag_rt_line();
  import "DPI-C" function int sc_ijtag_rt_scans();

  // Retargeter operations
  localparam int RT_END = 0;
  localparam int RT_IR = 1;
  localparam int RT_DR = 2;
  localparam int RT_TMS_RESET = 3;
  localparam int RT_TRST = 4;
  localparam int RT_CHECK = 9;
  localparam int RT_MESSAGE = 10;
  localparam int RT_IDLE = 11;

  localparam string IJTAG_CASES = "dv/tests/cases";

  // Request to flip one SIB update cell, which tb_top carries out by a force
  int flip_sib_request = -1;
  bit flip_sib_done = 1'b0;
  bit flip_cells_restored = 1'b0;
  bit flip_fault_injected = 1'b0;

  // Request to flip the clock controller's quiesce request in the first cycle
  // after a memory BIST release, which tb_top carries out, and what it saw at
  // the edges after the flip (edge 1 ends the cycle of the flip, 0 for not
  // within FLIP_QUIESCE_EDGES)
  localparam int FLIP_QUIESCE_EDGES = 16;
  bit flip_quiesce_request = 1'b0;
  bit flip_quiesce_done = 1'b0;
  bit flip_quiesce_in_release;
  bit flip_quiesce_seen;
  int flip_quiesce_req_low_edge;
  int flip_quiesce_busy_low_edge;
  int flip_quiesce_alarm_edge;

  class mbist_test extends release_test;
    localparam logic [11:0] MB_PAGE_BASE = 12'h100;
    localparam int ALL_MEMS = (1 << NUM_MEMS) - 1;
    localparam int RUN_LIMIT = 800_000;
    localparam int POLL_LIMIT = 200_000;
    localparam int POWER_ON_CYCLES = 8;
    localparam int CUT_RESET_CYCLES = 24;

    // LBIST register fields, from the register map
    localparam logic [31:0] LB_START = 32'h1 << sc_lbist_pkg::LB_CTRL_START;
    localparam logic [31:0] LB_IRQ_EN = 32'h1 << sc_lbist_pkg::LB_CTRL_IRQ_EN;
    localparam logic [31:0] LB_MODE_DOUBLE = 32'h1 << 16;
    localparam logic [31:0] LB_MODE_ENABLE = 32'h1 << 31;

    // Run configuration, written to the registers before each start
    logic                [NUM_MEMS-1:0] mem_select;
    algorithm_e                         algorithm;
    background_e                        background;
    bit                                 row_fast;
    bit                                 addr_down;
    bit                                 repair_en;
    int                                 retention;
    int                                 watchdog;
    int                                 quiesce_timeout;

    // Reference memories and the model's outcome of the last run
    int                                 ref_handle        [NUM_MEMS];
    longint                             exp_repair        [NUM_MEMS];
    int                                 exp_count         [NUM_MEMS];
    int                                 exp_verify_count  [NUM_MEMS];
    int                                 exp_overflow      [NUM_MEMS];
    int                                 exp_new           [NUM_MEMS];
    mem_result_e                        exp_result        [NUM_MEMS];
    int                                 exp_verify_select;
    bit                                 exp_first_valid;
    bit                                 exp_first_verify;
    fail_word_t                         exp_first;

    // Register contents read back
    bit                                 busy;
    bit                                 done;
    bit                                 fail;
    bit                                 aborted;
    bit                                 alarm_flag;
    bit                                 verify;
    bit                                 refused;
    bit                                 parity;
    mem_result_e                        result            [NUM_MEMS];
    bit                                 new_repair        [NUM_MEMS];
    bit                                 overflow          [NUM_MEMS];
    int                                 count_run         [NUM_MEMS];
    int                                 count_verify      [NUM_MEMS];
    longint                             repair_reg        [NUM_MEMS];
    bit                                 staged_valid      [NUM_MEMS];
    fuse_status_e                       fuse_status;
    bit                                 fuse_crc_error;

    // LBIST session of the test
    longint                             lbist_signature;
    int                                 lbist_patterns;

    virtual sc_tb_mem_if                mif;
    int                                 errors;
    longint                             no_repair         [NUM_MEMS];

    function new(virtual sc_top_if vif, virtual sc_tb_mem_if mif, tap_bfm tap, bit long_chains,
                 int lengths[NUM_CHAINS]);
      super.new(vif, tap, long_chains, lengths);
      this.mif = mif;
      mif.por_n = 1'b0;
      mif.mbist_start = 1'b0;
      foreach (ref_handle[m]) ref_handle[m] = sc_mbist_mem_create(m);
      foreach (no_repair[m]) no_repair[m] = 0;
      errors = 0;
    endfunction

    // Release the power-on reset with the first core reset, then run the test
    task run(input string name);
      bit memory_test;
      memory_test = name.len() > 6 && name.substr(0, 5) == "mbist_";
      if (memory_test) func_check_lines = 1'b0;
      fork
        begin
          @(posedge vif.rst_n);
          mif.por_n = 1'b1;
        end
      join_none
      super.run(name);
    endtask

    virtual task run_more(input string name);
      case (name)
        "mbist_pass": test_pass();
        "mbist_repair": test_repair();
        "mbist_unrepairable": test_unrepairable();
        "mbist_keyon": test_keyon();
        "mbist_lbist_refused": test_lbist_refused();
        "mbist_refused": test_mbist_refused();
        "mbist_core_reset": test_core_reset();
        "mbist_staged": test_staged();
        "mbist_abort_overflow": test_abort_overflow();
        "mbist_abort_fails": test_abort_fails();
        "mbist_fuse_row": test_fuse_row();
        "mbist_fuse_status": test_fuse_status();
        "mbist_ijtag": test_ijtag();
        "mbist_faulty_spare": test_faulty_spare();
        "mbist_wake_overflow": test_wake_overflow();
        "mbist_quiesce_timeout": test_quiesce_timeout();
        "mbist_start_tie": test_start_tie();
        "mbist_user_algorithm": test_user_algorithm();
        "mbist_all_reads_fail": test_all_reads_fail();
        "mbist_alarm": test_alarm();
        "mbist_quiesce_flip": test_quiesce_flip();
        "mbist_rate": test_rate();
        "mbist_ijtag_record": test_ijtag_record();
        "mbist_each_result": test_each_result();
        default: begin
          super.run_more(name);
          return;
        end
      endcase
      finish_test();
    endtask

    // ------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------

    function void check(input bit ok, input string what);
      if (!ok) begin
        $display("ERROR %s: %s", test_name, what);
        errors++;
      end
    endfunction

    // No alarm anywhere, then stop on any error
    task finish_test();
      status_t status;
      read_status(status);
      check(!status.alarm, "TAP STATUS alarm set");
      read_mbist_status();
      check(!alarm_flag, "memory BIST STATUS.ALARM set");
      check(!parity, "memory BIST STATUS.PARITY set");
      if (errors != 0 || stream_errors != 0)
        $fatal(1, "%s: %0d errors, %0d stream errors", test_name, errors, stream_errors);
      $display("%s: %0d operations at the memory pins checked against the model", test_name,
               total_ops);
    endtask

    // ------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------

    // One APB4 transfer without the LBIST register model
    task apb_raw(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                 output logic [31:0] rdata, output bit error);
      logic refused;
      int unsigned waits;
      vif.apb_align();
      vif.apb_transfer(write, addr, wdata, 4'hf, rdata, refused, waits);
      error = refused;
    endtask

    task mb_write(input mb_word_t word, input logic [31:0] data, input bit refused = 1'b0);
      logic [31:0] rdata;
      bit error;
      apb_raw(1'b1, MB_PAGE_BASE | (12'(word) << 2), data, rdata, error);
      check(error == refused, $sformatf(
            "memory BIST write of word %02h <= %h %s", word, data, refused ? "accepted" : "refused"
            ));
    endtask

    task mb_read(input mb_word_t word, output logic [31:0] data);
      bit error;
      apb_raw(1'b0, MB_PAGE_BASE | (12'(word) << 2), '0, data, error);
      check(!error, $sformatf("memory BIST read of word %02h refused", word));
    endtask

    task lb_write(input int word, input logic [31:0] data);
      logic [31:0] rdata;
      bit error;
      apb_raw(1'b1, 12'(word << 2), data, rdata, error);
      check(!error, $sformatf("LBIST write of word %02h <= %h refused", word, data));
    endtask

    task lb_read(input int word, output logic [31:0] data);
      bit error;
      apb_raw(1'b0, 12'(word << 2), '0, data, error);
      check(!error, $sformatf("LBIST read of word %02h refused", word));
    endtask

    task wait_cycles(input int count);
      repeat (count) @(posedge vif.clk);
      #1ns;
    endtask

    // ------------------------------------------------------------------
    // Memories and the model
    // ------------------------------------------------------------------

    // Inject one fault into the memory behind the collar and into its reference
    function void inject(input int mem, input int kind, input int row, input int col,
                         input int bit_index, input int value, input int aggressor_row = 0,
                         input int aggressor_col = 0, input int aggressor_bit = 0,
                         input int aggressor_value = 0);
      int status;
      status = sc_mbist_mem_inject_fault(
          mem_handle[mem],
          kind,
          row,
          col,
          bit_index,
          value,
          aggressor_row,
          aggressor_col,
          aggressor_bit,
          aggressor_value,
          0
      );
      check(status >= 0, $sformatf("fault into memory %0d", mem));
      status = sc_mbist_mem_inject_fault(
          ref_handle[mem],
          kind,
          row,
          col,
          bit_index,
          value,
          aggressor_row,
          aggressor_col,
          aggressor_bit,
          aggressor_value,
          0
      );
      check(status >= 0, $sformatf("fault into reference memory %0d", mem));
      $display("%s: fault kind %0d in memory %0d at row %0d column %0d bit %0d", test_name, kind,
               mem, row, col, bit_index);
    endfunction

    // Program the fuse box with the model's record of four repair words
    function void program_fuse(input longint repairs[NUM_MEMS]);
      sc_mbist_fuse_build(repairs, fuse_words);
    endfunction

    function void blank_fuse();
      foreach (fuse_words[k]) fuse_words[k] = 0;
    endfunction

    // Expected outcome from the model's run control: run 1, the repair decision
    // of each memory, the soft repair and the verify run
    function void model_expect(input int select, input longint initial_repair[NUM_MEMS]);
      int status;
      int verify, mem, row, col, element, op;
      longint mask;
      status = sc_mbist_session(
          ref_handle,
          select,
          int'(algorithm),
          int'(background),
          int'(row_fast),
          int'(addr_down),
          longint'(retention),
          int'(repair_en),
          initial_repair,
          -1
      );
      check(status >= 0, "model run");
      exp_verify_select = sc_mbist_session_verify_select();
      exp_first_valid = sc_mbist_session_first_fail(verify, mem, row, col, mask, element, op) != 0;
      exp_first_verify = verify != 0;
      exp_first = '{
          mem: mem_index_t'(mem),
          row: row_t'(row),
          col: col_t'(col),
          mask: mem_data_t'(mask),
          element: element_index_t'(element),
          op: op_index_t'(op)
      };
      for (int m = 0; m < NUM_MEMS; m++) begin
        exp_count[m]        = sc_mbist_session_fail_count(m);
        exp_verify_count[m] = sc_mbist_session_verify_count(m);
        exp_overflow[m]     = sc_mbist_session_overflow(m);
        exp_new[m]          = sc_mbist_session_new_repair(m);
        exp_repair[m]       = sc_mbist_session_repair(m);
        exp_result[m]       = mem_result_e'(sc_mbist_session_result(m));
        $display("%s: model memory %0d: %0s, %0d fails, %0d in the verify run, repair %09h",
                 test_name, m, exp_result[m].name(), exp_count[m], exp_verify_count[m],
                 exp_repair[m]);
      end
    endfunction

    function bit any_fault_result();
      foreach (exp_result[m])
      if (exp_result[m] == MEM_FAIL || exp_result[m] == MEM_ABORTED_FAILS) return 1'b1;
      return 1'b0;
    endfunction

    // Repair words at the sc_top pins
    function longint pin_repair(input int mem);
      return longint'(mif.mem_repair[mem]);
    endfunction

    // ------------------------------------------------------------------
    // Memory BIST control
    // ------------------------------------------------------------------

    // Both resets together, as at power-on, then wait for the fuse load
    task power_on();
      @(posedge vif.clk);
      #1ns;
      mif.por_n = 1'b0;
      vif.rst_n = 1'b0;
      wait_cycles(POWER_ON_CYCLES);
      mif.por_n = 1'b1;
      vif.rst_n = 1'b1;
      tap.power_on_done();
      wait_cycles(CUT_RESET_CYCLES);
      wait_fuse();
      $display("%s: power-on done, fuse status %0s", test_name, fuse_status.name());
    endtask

    task wait_fuse();
      logic [31:0] data;
      int polls;
      polls = 0;
      do begin
        mb_read(MB_FUSE_STATUS, data);
        polls++;
      end while (fuse_status_e'(data[1:0]) == FUSE_READING && polls < 1000);
      fuse_status    = fuse_status_e'(data[1:0]);
      fuse_crc_error = data[MB_FUSE_STATUS_CRC];
      check(fuse_status != FUSE_READING, "fuse load did not end");
    endtask

    task read_mbist_status();
      logic [31:0] data;
      mb_read(MB_STATUS, data);
      busy       = data[MB_STATUS_BUSY];
      done       = data[MB_STATUS_DONE];
      fail       = data[MB_STATUS_FAIL];
      aborted    = data[MB_STATUS_ABORTED];
      alarm_flag = data[MB_STATUS_ALARM];
      verify     = data[MB_STATUS_VERIFY];
      refused    = data[MB_STATUS_REFUSED];
      parity     = data[MB_STATUS_PARITY];
    endtask

    // Status, results, counts, repair words and fuse status
    task read_results();
      logic [31:0] data;
      logic [31:0] high;
      read_mbist_status();
      for (int m = 0; m < NUM_MEMS; m++) begin
        mb_read(MB_RESULT + mb_word_t'(m), data);
        result[m]     = mem_result_e'(data[MB_RESULT_RESULT+:3]);
        new_repair[m] = data[MB_RESULT_REPAIRED];
        overflow[m]   = data[MB_RESULT_OVERFLOW];
        mb_read(MB_FAIL_COUNT + mb_word_t'(m), data);
        count_run[m]    = int'(data[15:0]);
        count_verify[m] = int'(data[31:16]);
        mb_read(MB_REPAIR + mb_word_t'(2 * m), data);
        mb_read(MB_REPAIR + mb_word_t'(2 * m + 1), high);
        repair_reg[m]   = longint'({high[MB_REPAIR_HI_WIDTH-1:0], data});
        staged_valid[m] = high[MB_REPAIR_HI_PENDING];
      end
      mb_read(MB_FUSE_STATUS, data);
      fuse_status    = fuse_status_e'(data[1:0]);
      fuse_crc_error = data[MB_FUSE_STATUS_CRC];
    endtask

    task read_result(input int mem);
      logic [31:0] data;
      mb_read(MB_RESULT + mb_word_t'(mem), data);
      result[mem] = mem_result_e'(data[MB_RESULT_RESULT+:3]);
    endtask

    // Write the run configuration
    task configure();
      logic [31:0] data;
      data = '0;
      data[MB_CONFIG_SELECT+:NUM_MEMS] = mem_select;
      data[MB_CONFIG_ALGORITHM+:3] = algorithm;
      data[MB_CONFIG_BACKGROUND+:2] = background;
      data[MB_CONFIG_ROW_FAST] = row_fast;
      data[MB_CONFIG_ADDR_DOWN] = addr_down;
      data[MB_CONFIG_REPAIR_EN] = repair_en;
      mb_write(MB_CONFIG, data);
      mb_write(MB_RETENTION, 32'(retention));
      mb_write(MB_WATCHDOG, 32'(watchdog));
      mb_write(MB_QUIESCE_TIMEOUT, 32'(quiesce_timeout));
    endtask

    // Register reset values, as a run from the pin at key-on finds them
    function void reset_config();
      mem_select      = '1;
      algorithm       = ALG_MARCH_C;
      background      = BG_SOLID;
      row_fast        = 1'b0;
      addr_down       = 1'b0;
      repair_en       = 1'b1;
      retention       = int'(MB_RETENTION_RESET);
      watchdog        = int'(MB_WATCHDOG_RESET);
      quiesce_timeout = int'(MB_QUIESCE_RESET);
    endfunction

    // Expect the model's request stream: run 1, then the verify run
    function void plan_stream();
      stream_clear();
      stream_config(int'(algorithm), int'(background), int'(row_fast), int'(addr_down));
      stream_expect(int'(mem_select));
      if (exp_verify_select != 0) stream_expect(exp_verify_select);
    endfunction

    // Start a run from the registers or from i_mbist_start, after model_expect
    task start_run(input bit by_pin = 1'b0, input bit write_config = 1'b1);
      logic [31:0] ctrl;
      if (write_config) configure();
      plan_stream();
      mbist_window = 1'b1;
      ctrl = '0;
      ctrl[MB_CTRL_IRQ_EN] = 1'b1;
      if (by_pin) begin
        mb_write(MB_CTRL, ctrl);
        @(posedge vif.clk);
        #1ns;
        mif.mbist_start = 1'b1;
      end else begin
        ctrl[MB_CTRL_START] = 1'b1;
        mb_write(MB_CTRL, ctrl);
      end
      $display("%s: memory BIST run started from %s, select %b, %0s", test_name,
               by_pin ? "i_mbist_start" : "CTRL.START", mem_select, algorithm.name());
    endtask

    // Wait for the interrupt, check DONE and clear the interrupt
    task wait_done(input bit pin_held = 1'b0);
      int cycles;
      cycles = 0;
      while (vif.irq !== 1'b1 && cycles < RUN_LIMIT) begin
        @(posedge vif.clk);
        cycles++;
      end
      #1ns;
      if (!pin_held) mif.mbist_start = 1'b0;
      check(vif.irq === 1'b1, $sformatf("no interrupt within %0d cycles", RUN_LIMIT));
      mbist_window = 1'b0;
      read_results();
      check(done, "STATUS.DONE clear after the interrupt");
      check(!busy, "STATUS.BUSY set after the interrupt");
      check(mif.mem_test_select == '0, "a test select high after the run");
      $display("%s: memory BIST done after %0d cycles", test_name, cycles);
      mb_write(MB_IRQ, 32'h1 << MB_IRQ_DONE);
      wait_cycles(2);
      check(vif.irq === 1'b0, "o_irq high after IRQ.DONE was cleared");
    endtask

    // Compare the run's report with the model's outcome
    task check_run(input bit complete = 1'b1);
      logic [31:0] first;
      logic [31:0] mask_low;
      logic [31:0] mask_high;
      for (int m = 0; m < NUM_MEMS; m++) begin
        check(result[m] == exp_result[m], $sformatf(
              "memory %0d result %0s, model %0s", m, result[m].name(), exp_result[m].name()));
        check(count_run[m] == exp_count[m], $sformatf(
              "memory %0d: %0d fails in run 1, model %0d", m, count_run[m], exp_count[m]));
        check(count_verify[m] == exp_verify_count[m], $sformatf(
              "memory %0d: %0d fails in the verify run, model %0d",
              m,
              count_verify[m],
              exp_verify_count[m]
              ));
        check(pin_repair(m) == exp_repair[m], $sformatf(
              "memory %0d: o_mem_repair %09h, model %09h", m, pin_repair(m), exp_repair[m]));
        check(repair_reg[m] == pin_repair(m), $sformatf(
              "memory %0d: REPAIR reads %09h, o_mem_repair %09h", m, repair_reg[m], pin_repair(m)));
        check(int'(new_repair[m]) == exp_new[m], $sformatf(
              "memory %0d: RESULT new repair %0d, model %0d", m, new_repair[m], exp_new[m]));
        check(overflow[m] == (exp_overflow[m] != 0 && mem_select[m]), $sformatf(
              "memory %0d: RESULT overflow %0d, model %0d", m, overflow[m], exp_overflow[m]));
      end
      check(fail == any_fault_result(), $sformatf("STATUS.FAIL %0d", fail));
      check(vif.fault === any_fault_result(), $sformatf("o_fault %b", vif.fault));

      // First-fail record
      mb_read(MB_FIRST_FAIL, first);
      mb_read(MB_FIRST_FAIL_MASK_LO, mask_low);
      mb_read(MB_FIRST_FAIL_MASK_HI, mask_high);
      check(first[MB_FIRST_VALID] == exp_first_valid, $sformatf(
            "FIRST_FAIL valid %0d, model %0d", first[MB_FIRST_VALID], exp_first_valid));
      if (exp_first_valid && first[MB_FIRST_VALID])
        check(
            first[MB_FIRST_MEM+:MEM_INDEX_WIDTH] == exp_first.mem &&
              first[MB_FIRST_ROW+:ROW_WIDTH] == exp_first.row &&
              first[MB_FIRST_COL+:COL_WIDTH] == exp_first.col &&
              first[MB_FIRST_ELEMENT+:ELEMENT_INDEX_WIDTH] == exp_first.element &&
              first[MB_FIRST_OP+:OP_INDEX_WIDTH] == exp_first.op &&
              first[MB_FIRST_VERIFY] == exp_first_verify &&
              {mask_high, mask_low} == exp_first.mask,
            $sformatf(
            "FIRST_FAIL %h mask %h, model %p in the %s",
            first,
            {
              mask_high, mask_low
            },
            exp_first,
            exp_first_verify ? "verify run" : "run 1"
            ));

      // Operations at the pins
      if (complete) begin
        check(stream_complete(), $sformatf(
              "%0d operations at the pins, the model's stream has %0d more", op_count, stream_left
              ));
        for (int m = 0; m < NUM_MEMS; m++) begin
          longint ops;
          ops = mem_select[m] ? sc_mbist_stream_ops(1 << m, int'(algorithm), int'(background),
                                                    int'(row_fast), int'(addr_down)) : 0;
          if (exp_verify_select[m])
            ops += sc_mbist_stream_ops(
                1 << m, int'(algorithm), int'(background), int'(row_fast), int'(addr_down)
            );
          check(mem_ops[m] == ops, $sformatf(
                "memory %0d: %0d operations at the pins, model %0d", m, mem_ops[m], ops));
        end
      end
      $display("%s: results %0s %0s %0s %0s", test_name, result[0].name(), result[1].name(),
               result[2].name(), result[3].name());
    endtask

    // Stage a repair word through REPAIR_LO and REPAIR_HI
    task stage_repair(input int mem, input longint word);
      mb_write(MB_REPAIR + mb_word_t'(2 * mem), 32'(word));
      mb_write(MB_REPAIR + mb_word_t'(2 * mem + 1), 32'(word >> 32));
    endtask

    // The record for the tester against the model's record of the repair words in use
    task check_fuse_record();
      int words[MBIST_FUSE_WORDS];
      longint repairs[NUM_MEMS];
      logic [31:0] data;
      foreach (repairs[m]) repairs[m] = pin_repair(m);
      sc_mbist_fuse_build(repairs, words);
      for (int k = 0; k < MB_FUSE_RECORD_WORDS; k++) begin
        mb_read(MB_FUSE_RECORD + mb_word_t'(k), data);
        check(int'(data[15:0]) == words[2*k], $sformatf(
              "FUSE_RECORD word %0d %04h, model %04h", 2 * k, data[15:0], words[2*k]));
        if (2 * k + 1 < MBIST_FUSE_WORDS)
          check(int'(data[31:16]) == words[2*k+1], $sformatf(
                "FUSE_RECORD word %0d %04h, model %04h", 2 * k + 1, data[31:16], words[2*k+1]));
      end
      $display("%s: fuse record read back, CRC %04h", test_name, words[MBIST_FUSE_WORDS-1]);
    endtask

    task wait_ops(input longint count);
      int cycles;
      cycles = 0;
      while (op_count < count && cycles < POLL_LIMIT) begin
        @(posedge vif.clk);
        cycles++;
      end
      #1ns;
      check(op_count >= count, $sformatf("only %0d operations seen", op_count));
    endtask

    // ------------------------------------------------------------------
    // LBIST
    // ------------------------------------------------------------------

    // Session 0 with the model's signature as EXPECT, its loads queued at the CUT
    task lbist_program(input longint seed, input int patterns, input bit double_pulse);
      int windows;
      chain_image image;
      logic [31:0] mode;
      int base;
      windows = sc_lbist_model_run(seed, patterns, int'(load_length), 0, int'(double_pulse), 0);
      check(windows >= 1, "LBIST model run refused");
      check(sc_lbist_model_x_leak() == 0, "unknown bits reach the LBIST model's MISR");
      lbist_signature = sc_lbist_model_signature();
      lbist_patterns  = patterns;
      cut.expected_loads.delete();
      for (int p = 0; p < patterns; p++) begin
        image = new();
        image.pattern = p;
        foreach (image.bits[c]) begin
          image.bits[c] = '0;
          for (int k = 0; k < lengths[c]; k++)
          image.bits[c][k] = 1'(sc_lbist_model_load_bit(p, c, k));
        end
        cut.expected_loads.push_back(image);
      end
      capture_pulses_expected = double_pulse ? 2 : 1;
      load_report_interval = 32;
      base = int'(sc_lbist_pkg::LB_SESSION_BASE);
      mode = 32'(load_length) | (double_pulse ? LB_MODE_DOUBLE : 32'h0) | LB_MODE_ENABLE;
      lb_write(base + int'(sc_lbist_pkg::LB_SEED_LO), seed[31:0]);
      lb_write(base + int'(sc_lbist_pkg::LB_SEED_HI), seed[63:32]);
      lb_write(base + int'(sc_lbist_pkg::LB_PATTERNS), 32'(patterns - 1));
      lb_write(base + int'(sc_lbist_pkg::LB_MODE), mode);
      lb_write(base + int'(sc_lbist_pkg::LB_MASK), 32'h0);
      lb_write(base + int'(sc_lbist_pkg::LB_EXPECT_LO), lbist_signature[31:0]);
      lb_write(base + int'(sc_lbist_pkg::LB_EXPECT_HI), lbist_signature[63:32]);
      $display("%s: LBIST session 0, %0d patterns, L = %0d, model signature %h", test_name,
               patterns, load_length, lbist_signature);
    endtask

    task lbist_start(input bit by_pin, input bit irq_enable);
      if (by_pin) begin
        lb_write(int'(sc_lbist_pkg::LB_CTRL), irq_enable ? LB_IRQ_EN : 32'h0);
        lbist_start_pin = 1'b1;
        wait_cycles(4);
        lbist_start_pin = 1'b0;
      end else begin
        lb_write(int'(sc_lbist_pkg::LB_CTRL), LB_START | (irq_enable ? LB_IRQ_EN : 32'h0));
      end
      $display("%s: LBIST run started from %s", test_name, by_pin ? "i_lbist_start" : "CTRL.START");
    endtask

    // Wait for IRQ.DONE of the run, then compare session 0's result. IRQ.DONE
    // is cleared after every run, so an earlier run never satisfies the wait.
    task lbist_finish(input int result_code, input int cause_code, input bit check_signature);
      logic [31:0] status;
      logic [31:0] irq;
      logic [31:0] report;
      logic [31:0] low;
      logic [31:0] high;
      int polls;
      polls = 0;
      do begin
        wait_cycles(32);
        lb_read(int'(sc_lbist_pkg::LB_IRQ), irq);
        polls++;
      end while (!irq[sc_lbist_pkg::LB_IRQ_DONE] && polls < POLL_LIMIT / 32);
      check(irq[sc_lbist_pkg::LB_IRQ_DONE], "LBIST run not done");
      lb_read(int'(sc_lbist_pkg::LB_STATUS), status);
      check(status[sc_lbist_pkg::LB_STATUS_DONE], "LBIST STATUS.DONE clear after IRQ.DONE");
      check(!status[sc_lbist_pkg::LB_STATUS_BUSY], "LBIST still busy after IRQ.DONE");
      lb_read(int'(sc_lbist_pkg::LB_SESSION_BASE) + int'(sc_lbist_pkg::LB_RESULT), report);
      check(
          int'(report[3:0]) == result_code && int'(report[6:4]) == cause_code, $sformatf(
          "LBIST session 0 RESULT %h, expected result %h cause %0d", report, result_code, cause_code
          ));
      if (check_signature) begin
        lb_read(int'(sc_lbist_pkg::LB_SIGNATURE_LO), low);
        lb_read(int'(sc_lbist_pkg::LB_SIGNATURE_HI), high);
        check({high, low} == lbist_signature, $sformatf(
              "LBIST signature %h, model %h", {high, low}, lbist_signature));
        check(cut.expected_loads.size() == 0, $sformatf(
              "%0d LBIST loads never reached the CUT", cut.expected_loads.size()));
      end
      lb_write(int'(sc_lbist_pkg::LB_IRQ), 32'h1 << sc_lbist_pkg::LB_IRQ_DONE);
      $display("%s: LBIST session 0 RESULT %h", test_name, report);
    endtask

    // ------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------

    // Every memory fault-free, started from the APB page
    task test_pass();
      reset_config();
      blank_fuse();
      power_on();
      check(fuse_status == FUSE_BLANK, "blank fuse box status");
      model_expect(ALL_MEMS, no_repair);
      foreach (exp_result[m]) check(exp_result[m] == MEM_PASS, "model expects PASS");
      start_run();
      wait_done();
      check_run();
      for (int m = 0; m < NUM_MEMS; m++)
        check(mem_ops[m] == 10 * sc_mbist_words(m), $sformatf("memory %0d: March C- is 10N", m));
    endtask

    // Repairable faults of several kinds in memories 2 and 3
    task test_repair();
      reset_config();
      mem_select = 4'b1100;
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, -1, -1, 17, 1);
      inject(2, FAULT_STUCK_AT, 300, 2, 4, 0);
      inject(3, FAULT_TRANSITION, 40, 0, 33, 1);
      inject(3, FAULT_STUCK_AT, 90, -1, -1, 0);
      model_expect(int'(mem_select), no_repair);
      check(exp_result[2] == MEM_REPAIRED && exp_result[3] == MEM_REPAIRED,
            "model expects both memories repaired");
      start_run();
      wait_done();
      check_run();
      check_fuse_record();
    endtask

    // Three stuck IOs in memory 3: FAIL latched in the run, while the single
    // stuck cell of memory 2 gets its soft repair and verify run
    task test_unrepairable();
      reset_config();
      mem_select = 4'b1100;
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, 500, 1, 9, 1);
      inject(3, FAULT_STUCK_AT, -1, -1, 3, 1);
      inject(3, FAULT_STUCK_AT, -1, -1, 30, 0);
      inject(3, FAULT_STUCK_AT, -1, -1, 61, 1);
      model_expect(int'(mem_select), no_repair);
      check(exp_result[3] == MEM_FAIL && exp_overflow[3] != 0, "model expects an overflow");
      check(exp_result[2] == MEM_REPAIRED && exp_verify_select == 4'b0100,
            "model repairs memory 2 beside the unrepairable memory 3");
      fault_allowed = 1'b1;
      start_run();
      wait_done();
      check_run();
      check(vif.fault === 1'b1, "o_fault low after FAIL");
    endtask

    // Key-on: power-on with a programmed fuse box, the memory BIST from its
    // pin with the reset configuration, then LBIST from its pin
    task test_keyon();
      longint fuse_repair[NUM_MEMS];
      reset_config();
      foreach (fuse_repair[m]) fuse_repair[m] = 0;
      fuse_repair[1] = sc_mbist_repair_make(1, 37, 0, 0, 1, 6, 0, 0);
      program_fuse(fuse_repair);
      power_on();
      check(fuse_status == FUSE_LOADED, "programmed fuse box loaded");
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == fuse_repair[m], $sformatf(
              "memory %0d: o_mem_repair %09h after the fuse load, record %09h",
              m,
              pin_repair(
                  m
              ),
              fuse_repair[m]
              ));
      inject(0, FAULT_STUCK_AT, 100, 3, 5, 1);
      inject(1, FAULT_STUCK_AT, 200, -1, -1, 0);
      inject(2, FAULT_STUCK_AT, -1, -1, 11, 0);
      inject(3, FAULT_STUCK_AT, 17, 1, 60, 1);
      model_expect(ALL_MEMS, fuse_repair);
      foreach (exp_result[m]) check(exp_result[m] == MEM_REPAIRED, "model repairs every memory");
      start_run(1'b1, 1'b0);
      wait_done(1'b1);

      // The pin still high starts nothing more
      begin
        longint ops;
        ops = op_count;
        wait_cycles(200);
        read_mbist_status();
        check(!busy && op_count == ops, "i_mbist_start held high started another run");
        mif.mbist_start = 1'b0;
      end
      check_run();

      // LBIST after the memory BIST
      lbist_program(64'h5eed_0000_1a2b_3c4d, 64, 1'b1);
      lbist_start(1'b1, 1'b1);
      lbist_finish(int'(sc_lbist_pkg::RES_PASS), int'(sc_lbist_pkg::CAUSE_NONE), 1'b1);
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == exp_repair[m], $sformatf("memory %0d: repair word after LBIST", m));
    endtask

    // LBIST from both starts and the tester's ownership request while the memory BIST runs
    task test_lbist_refused();
      status_t status;
      reset_config();
      mem_select = 4'b0010;
      blank_fuse();
      power_on();
      model_expect(int'(mem_select), no_repair);
      lbist_program(64'h0000_0000_0bad_cafe, 16, 1'b0);
      start_run();
      wait_ops(2000);

      lbist_start(1'b0, 1'b0);
      lbist_finish(int'(sc_lbist_pkg::RES_ABORTED), int'(sc_lbist_pkg::CAUSE_REFUSED), 1'b0);
      read_mbist_status();
      check(busy, "memory BIST no longer busy after the LBIST refusal");

      lbist_start(1'b1, 1'b0);
      lbist_finish(int'(sc_lbist_pkg::RES_ABORTED), int'(sc_lbist_pkg::CAUSE_REFUSED), 1'b0);

      $display("%s: tester asks for the path through CONFIG", test_name);
      tap.config_write(CFG_CTRL, CTRL_ATE_EN);
      read_status(status);
      check(!status.owned, "the tester owns the path while the memory BIST runs");
      check(status.refused, "TAP STATUS.REFUSED clear after the refused request");
      tap.config_write(CFG_CTRL, 32'h0);
      read_mbist_status();
      check(busy, "memory BIST no longer busy after the tester's request");

      wait_done();
      check_run();
      check(cut.expected_loads.size() == 16, "the CUT saw an LBIST load");
    endtask

    // The memory BIST from both starts while LBIST runs, then LBIST passes
    task test_mbist_refused();
      reset_config();
      mem_select = 4'b1000;
      blank_fuse();
      power_on();
      lbist_program(64'h0123_4567_89ab_cdef, 96, 1'b1);
      lbist_start(1'b0, 1'b0);
      wait (vif.scan_en === 1'b1);
      wait_cycles(200);

      // Register start
      foreach (exp_result[m]) exp_result[m] = MEM_NOT_RUN;
      stream_clear();
      configure();
      mb_write(MB_CTRL, (32'h1 << MB_CTRL_START) | (32'h1 << MB_CTRL_IRQ_EN));
      wait_done();
      check(refused, "memory BIST STATUS.REFUSED clear");
      foreach (result[m]) check(result[m] == MEM_NOT_RUN, "a result after the refusal");
      check(op_count == 0, "memory operations after the refusal");
      check(vif.fault === 1'b0, "o_fault after the refusal");
      mb_write(MB_CTRL, (32'h1 << MB_CTRL_CLEAR) | (32'h1 << MB_CTRL_IRQ_EN));
      read_mbist_status();
      check(!refused, "STATUS.REFUSED not cleared by CTRL.CLEAR");

      // Pin start
      @(posedge vif.clk);
      #1ns;
      mif.mbist_start = 1'b1;
      wait_done();
      check(refused, "memory BIST STATUS.REFUSED clear after the pin start");
      foreach (result[m]) check(result[m] == MEM_NOT_RUN, "a result after the refusal");
      check(op_count == 0, "memory operations after the refusal");

      lbist_finish(int'(sc_lbist_pkg::RES_PASS), int'(sc_lbist_pkg::CAUSE_NONE), 1'b1);
      for (int m = 0; m < NUM_MEMS; m++) check(pin_repair(m) == 0, "repair word changed");
    endtask

    // A core reset after a soft repair keeps it, a power-on reset reloads the fuse box
    task test_core_reset();
      longint kept;
      longint fuse_repair[NUM_MEMS];
      longint initial_repair[NUM_MEMS];
      reset_config();
      mem_select = 4'b1000;
      blank_fuse();
      power_on();
      inject(3, FAULT_STUCK_AT, 20, 1, 40, 0);
      model_expect(8, no_repair);
      check(exp_result[3] == MEM_REPAIRED, "model repairs memory 3");
      start_run();
      wait_done();
      check_run();
      kept = pin_repair(3);

      // Core reset alone
      $display("%s: core reset with the soft repair in use", test_name);
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      for (int i = 0; i < 8; i++) begin
        wait_cycles(1);
        check(pin_repair(3) == kept, "o_mem_repair changed during the core reset");
      end
      vif.rst_n = 1'b1;
      wait_cycles(CUT_RESET_CYCLES);
      check(pin_repair(3) == kept, "o_mem_repair changed after the core reset");
      read_results();
      check(repair_reg[3] == kept, "REPAIR register after the core reset");
      check(result[3] == MEM_NOT_RUN, "RESULT not reset by the core reset");
      check(!parity, "STATUS.PARITY after the core reset");

      // The kept repair covers the fail
      foreach (initial_repair[m]) initial_repair[m] = 0;
      initial_repair[3] = kept;
      model_expect(8, initial_repair);
      check(exp_result[3] == MEM_PASS, "model passes with the kept repair");
      start_run();
      wait_done();
      check_run();

      // Power-on reset with a programmed box: the record replaces the soft repair
      foreach (fuse_repair[m]) fuse_repair[m] = 0;
      fuse_repair[3] = sc_mbist_repair_make(0, 0, 1, 20, 0, 0, 0, 0);
      fuse_repair[0] = sc_mbist_repair_make(1, 3, 0, 0, 0, 0, 1, 31);
      program_fuse(fuse_repair);
      power_on();
      check(fuse_status == FUSE_LOADED, "fuse record loaded");
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == fuse_repair[m], $sformatf(
              "memory %0d: o_mem_repair %09h after the power-on reset, record %09h",
              m,
              pin_repair(
                  m
              ),
              fuse_repair[m]
              ));
      model_expect(8, fuse_repair);
      check(exp_result[3] == MEM_PASS, "model passes with the fuse repair");
      start_run();
      wait_done();
      check_run();
    endtask

    // Repair writes are staged and applied at the start of the next run
    task test_staged();
      longint idle_word;
      longint busy_word;
      longint initial_repair[NUM_MEMS];
      reset_config();
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, 7, 1, 3, 1);
      idle_word = sc_mbist_repair_make(0, 0, 1, 99, 0, 0, 0, 0);
      busy_word = sc_mbist_repair_make(1, 7, 0, 0, 0, 0, 1, 20);

      // Staged while idle: held until the run starts
      stage_repair(3, idle_word);
      wait_cycles(20);
      read_results();
      check(staged_valid[3], "staged word of memory 3 not pending");
      check(pin_repair(3) == 0, "staged word applied while idle");

      mem_select = 4'b1000;
      foreach (initial_repair[m]) initial_repair[m] = 0;
      initial_repair[3] = idle_word;
      model_expect(8, initial_repair);
      start_run();
      wait_ops(100);
      check(pin_repair(3) == idle_word, "staged word of memory 3 not applied at the run start");

      // Staged during the run: held until the next run
      stage_repair(2, busy_word);
      read_results();
      check(busy, "run ended before the staged write");
      check(staged_valid[2], "staged word of memory 2 not pending");
      check(pin_repair(2) == 0, "staged word applied during the run");
      wait_done();
      check_run();
      check(staged_valid[2], "staged word of memory 2 taken by the run it arrived in");
      check(pin_repair(2) == 0, "staged word applied at the end of the run");

      // The next run applies it, so the fault at row 7 is covered
      mem_select = 4'b0100;
      initial_repair[2] = busy_word;
      model_expect(4, initial_repair);
      check(exp_result[2] == MEM_PASS, "model passes memory 2 with the staged word");
      start_run();
      wait_ops(10);
      check(pin_repair(2) == busy_word, "staged word of memory 2 not applied at the run start");
      wait_done();
      check_run();
      check(!staged_valid[2], "staged word still pending");
    endtask

    // Every sub-analyzer of memory 2 overflows, then a wake request aborts the run
    task test_abort_overflow();
      reset_config();
      mem_select = 4'b1100;
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, -1, -1, 2, 1);
      inject(2, FAULT_STUCK_AT, -1, -1, 13, 0);
      inject(2, FAULT_STUCK_AT, -1, -1, 22, 1);
      model_expect(int'(mem_select), no_repair);
      check(exp_overflow[2] != 0, "model expects an overflow");
      fault_allowed = 1'b1;
      start_run();
      begin
        int polls;
        polls = 0;
        do begin
          read_result(2);
          polls++;
        end while (result[2] != MEM_FAIL && polls < POLL_LIMIT / 8);
      end
      read_mbist_status();
      check(result[2] == MEM_FAIL && busy, "FAIL not latched while the run was busy");
      check(mem_ops[2] < 10 * sc_mbist_words(2), "FAIL latched only at the end of memory 2");
      $display("%s: FAIL latched after %0d operations, wake request", test_name, mem_ops[2]);
      wake_request = 1'b1;
      wait_done();
      wake_request = 1'b0;
      check(aborted, "STATUS.ABORTED clear");
      check(result[2] == MEM_FAIL, $sformatf("memory 2 %0s after the abort", result[2].name()));
      check(result[3] == MEM_ABORTED, $sformatf("memory 3 %0s after the abort", result[3].name()));
      check(mem_ops[3] == 0, "memory 3 tested after the abort");
      check(vif.fault === 1'b1, "o_fault low after FAIL and abort");
      check(fail, "STATUS.FAIL clear");
    endtask

    // Aborts after repairable fails: in run 1, and during the verify run
    task test_abort_fails();
      reset_config();
      blank_fuse();
      power_on();
      fault_allowed = 1'b1;

      // Wake request in run 1 after the first fail
      mem_select = 4'b0100;
      inject(2, FAULT_STUCK_AT, 40, 0, 6, 1);
      model_expect(4, no_repair);
      start_run();
      begin
        logic [31:0] data;
        int polls;
        polls = 0;
        do begin
          mb_read(MB_FAIL_COUNT + 2, data);
          polls++;
        end while (data[15:0] == 0 && polls < POLL_LIMIT / 8);
      end
      wake_request = 1'b1;
      wait_done();
      wake_request = 1'b0;
      check(aborted, "STATUS.ABORTED clear");
      check(result[2] == MEM_ABORTED_FAILS, $sformatf(
            "memory 2 %0s after fails and an abort", result[2].name()));
      check(pin_repair(2) == 0, "repair word changed by an aborted run 1");
      check(vif.fault === 1'b1, "o_fault low after ABORTED WITH FAILS");
      check(fail, "STATUS.FAIL clear after ABORTED WITH FAILS");

      // Wake request in the verify run
      mem_select = 4'b1000;
      inject(3, FAULT_STUCK_AT, 60, 1, 44, 0);
      model_expect(8, no_repair);
      check(exp_result[3] == MEM_REPAIRED, "model repairs memory 3");
      start_run();
      begin
        int polls;
        polls = 0;
        do begin
          read_mbist_status();
          polls++;
        end while (!verify && polls < POLL_LIMIT / 8);
      end
      check(verify, "verify run did not start");
      wait_cycles(100);
      wake_request = 1'b1;
      wait_done();
      wake_request = 1'b0;
      check(aborted, "STATUS.ABORTED clear");
      check(result[3] == MEM_ABORTED_FAILS, $sformatf(
            "memory 3 %0s after an abort of the verify run", result[3].name()));
      check(count_run[3] == exp_count[3], "run 1 fail count of memory 3");
      check(pin_repair(3) == exp_repair[3], $sformatf(
            "soft repair %09h not kept after the abort, model %09h", pin_repair(3), exp_repair[3]));
      check(vif.fault === 1'b1, "o_fault low after ABORTED WITH FAILS");
    endtask

    // A field fail at the fuse-repaired row takes a spare IO
    task test_fuse_row();
      longint fuse_repair[NUM_MEMS];
      longint parsed[NUM_MEMS];
      reset_config();
      mem_select = 4'b1000;
      foreach (fuse_repair[m]) fuse_repair[m] = 0;
      fuse_repair[3] = sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0);
      program_fuse(fuse_repair);
      check(sc_mbist_fuse_parse(fuse_words, parsed
            ) == int'(FUSE_LOADED) && parsed[3] == fuse_repair[3], "model parses its own record");
      power_on();
      check(fuse_status == FUSE_LOADED, "fuse record loaded");
      check(pin_repair(3) == fuse_repair[3], "fuse repair word in use");
      check_fuse_record();

      // Spare row 0 stands in for row 37
      inject(3, FAULT_STUCK_AT, sc_mbist_rows(3), 1, 12, 1);
      model_expect(8, fuse_repair);
      check(exp_count[3] != 0, "model sees the field fail");
      check(exp_result[3] == MEM_REPAIRED, "model repairs memory 3");
      check(sc_mbist_repair_field(exp_repair[3], 4) != 0, "model repairs with a spare IO");
      start_run();
      wait_done();
      check_run();
      check_fuse_record();
    endtask

    // Blank box, corrupt record, programmed record
    task test_fuse_status();
      longint fuse_repair[NUM_MEMS];
      longint parsed[NUM_MEMS];
      logic [31:0] data;

      // Blank box
      blank_fuse();
      power_on();
      read_results();
      check(fuse_status == FUSE_BLANK, $sformatf("blank box gives %0s", fuse_status.name()));
      check(!fuse_crc_error, "CRC error on a blank box");
      for (int m = 0; m < NUM_MEMS; m++) check(pin_repair(m) == 0, "repair from a blank box");
      wait_cycles(4);
      check(vif.fault === 1'b0, "o_fault after a blank box");
      check_fuse_record();

      // Record with a flipped data bit
      foreach (fuse_repair[m]) fuse_repair[m] = 0;
      fuse_repair[2] = sc_mbist_repair_make(1, 5, 1, 9, 1, 3, 0, 0);
      program_fuse(fuse_repair);
      fuse_words[3] ^= 16'h0100;
      check(sc_mbist_fuse_parse(fuse_words, parsed) == int'(FUSE_CRC_ERROR),
            "model takes the corrupt record");
      fault_allowed = 1'b1;
      power_on();
      read_results();
      check(fuse_status == FUSE_CRC_ERROR, $sformatf("corrupt record gives %0s", fuse_status.name()
            ));
      check(fuse_crc_error, "FUSE_STATUS CRC flag clear");
      mb_read(MB_STATUS, data);
      check(fuse_status_e'(data[MB_STATUS_FUSE+:2]) == FUSE_CRC_ERROR, "STATUS fuse field");
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == 0, $sformatf("memory %0d repaired from a corrupt record", m));
      wait_cycles(4);
      check(vif.fault === 1'b1, "o_fault low after a CRC error");

      // Corrupt marker
      program_fuse(fuse_repair);
      fuse_words[0] = 16'h5a3d;
      check(sc_mbist_fuse_parse(fuse_words, parsed) == int'(FUSE_CRC_ERROR),
            "model takes the corrupt marker");
      power_on();
      check(fuse_status == FUSE_CRC_ERROR, "corrupt marker status");
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == 0, $sformatf("memory %0d repaired from a corrupt marker", m));
      wait_cycles(4);
      check(vif.fault === 1'b1, "o_fault low after a corrupt marker");

      // Programmed record
      program_fuse(fuse_repair);
      power_on();
      fault_allowed = 1'b0;
      check(fuse_status == FUSE_LOADED, $sformatf("record gives %0s", fuse_status.name()));
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == fuse_repair[m], $sformatf(
              "memory %0d: o_mem_repair %09h, record %09h", m, pin_repair(m), fuse_repair[m]));
      wait_cycles(4);
      check(vif.fault === 1'b0, "o_fault after a good record");
      check_fuse_record();
    endtask

    // ------------------------------------------------------------------
    // Instrument network
    // ------------------------------------------------------------------

    // Step the TAP model on the pins, as the retargeter checks its own
    // network state against the model's after every operation
    task tap_model_follow();
      sc_tap_model_init(int'(IDCODE_DEFAULT));
      sc_tap_model_trst();
      fork
        forever begin
          @(posedge vif.tck);
          if (vif.trst_n === 1'b1) sc_tap_model_rise(int'(vif.tms), int'(vif.tdi));
        end
        forever begin
          @(negedge vif.tck);
          if (vif.trst_n === 1'b1) sc_tap_model_fall(0);
        end
        forever begin
          @(negedge vif.trst_n);
          sc_tap_model_trst();
        end
      join_none
    endtask

    // Execute the retargeter's operations, up to the note that hands control
    // back to the test or to the end of the file
    task ijtag_execute(input string stop_note = "");
      int op;
      int length;
      int wrong;
      logic [255:0] data_in;
      logic [255:0] data_out;
      logic [IR_WIDTH-1:0] captured;
      forever begin
        op = sc_ijtag_rt_next();
        if (op == RT_END) return;
        length = sc_ijtag_rt_length();
        case (op)
          RT_MESSAGE: begin
            $display("%s: PDL note: %s", test_name, sc_ijtag_rt_message());
            if (stop_note != "" && sc_ijtag_rt_message() == stop_note) return;
          end
          RT_IR: begin
            tap.ir_scan(IR_WIDTH'(sc_ijtag_rt_value()), captured);
            check(captured == IR_CAPTURE, $sformatf("Capture-IR %h", captured));
          end
          RT_DR: begin
            if (length > 256) $fatal(1, "%s: %0d-bit scan is too long", test_name, length);
            data_in = '0;
            for (int i = 0; i < length; i++) data_in[i] = 1'(sc_ijtag_rt_tdi(i));
            tap.dr_scan(length, data_in, data_out);
            wrong = 0;
            for (int i = 0; i < length; i++)
            if (sc_ijtag_rt_care(i) != 0 && data_out[i] !== 1'(sc_ijtag_rt_expect(i))) wrong++;
            check(wrong == 0, $sformatf(
                  "PDL line %0d: %0d of %0d scanned bits differ from the model",
                  sc_ijtag_rt_line(),
                  wrong,
                  length
                  ));
          end
          RT_IDLE: tap.idle(length);
          // The SIB and instrument state inside sc_top is compared by the TAP-level tests
          RT_CHECK: ;
          RT_TMS_RESET: begin
            repeat (5) tap.clock_tms(1'b1);
            tap.clock_tms(1'b0);
            tap.current_ir = IR_IDCODE;
          end
          RT_TRST: tap.trst_pulse(4);
          default:
          $fatal(1, "%s: retargeter operation %0d: %s", test_name, op, sc_ijtag_rt_message());
        endcase
      end
    endtask

    // A run started through SIB_MBIST, a staged word written through it, and
    // scans that pass through and close the TDR after that write
    task test_ijtag();
      string path;
      longint staged_word;
      longint initial_repair[NUM_MEMS];
      longint kept[NUM_MEMS];
      reset_config();
      mem_select = 4'b1000;
      blank_fuse();
      power_on();
      inject(3, FAULT_STUCK_AT, 70, 0, 50, 1);
      model_expect(8, no_repair);
      check(exp_result[3] == MEM_REPAIRED, "model repairs memory 3");
      plan_stream();

      if (sc_ijtag_model_load(IJTAG_CASES) != 0)
        $fatal(1, "%s: instrument descriptions not loaded", test_name);
      sc_ijtag_model_attach(0, 1);
      path = {IJTAG_CASES, "/top_mbist_run.pdl"};
      if (sc_ijtag_rt_open(path) != 0) $fatal(1, "%s: %s", test_name, sc_ijtag_rt_message());
      vif.trst_n = 1'b0;
      tap_model_follow();
      tap.trst_pulse(4);

      // Configuration and START through the TDR
      mbist_window = 1'b1;
      ijtag_execute("the run ends");
      wait_done();
      check_run();

      // Staged word through the TDR, applied by a run from the register page
      ijtag_execute("memory 2 runs from the register page");
      staged_word = sc_mbist_repair_make(1, 300, 0, 0, 1, 21, 0, 0);
      read_results();
      check(staged_valid[2], "staged word from the TDR not pending");
      check(repair_reg[2] == 0 && pin_repair(2) == 0, "staged word applied while idle");
      foreach (initial_repair[m]) initial_repair[m] = pin_repair(m);
      initial_repair[2] = staged_word;
      mem_select = 4'b0100;
      model_expect(4, initial_repair);
      start_run();
      wait_done();
      check_run();
      check(!staged_valid[2], "staged word still pending after the run");

      // Scans through the open TDR and the one that closes it issue nothing
      foreach (kept[m]) kept[m] = pin_repair(m);
      stream_clear();
      ijtag_execute();
      $display("%s: %0d scans retargeted", test_name, sc_ijtag_rt_scans());
      wait_cycles(100);
      read_results();
      check(!busy && op_count == 0, "a scan through the TDR started a run");
      check(vif.irq === 1'b0, "o_irq after the scans through the TDR");
      for (int m = 0; m < NUM_MEMS; m++) begin
        check(!staged_valid[m], $sformatf("memory %0d: a scan through the TDR staged a word", m));
        check(pin_repair(m) == kept[m], $sformatf("memory %0d: repair word changed", m));
      end
      check(result[2] == MEM_PASS, "memory 2 result changed by the scans");
    endtask

    // ------------------------------------------------------------------
    // Spares, aborts, algorithms, alarm and the tester's readout
    // ------------------------------------------------------------------

    // Two cell fails of row 150 take spare row 0, whose own bit 9 is stuck,
    // so the verify run fails
    task test_faulty_spare();
      reset_config();
      mem_select = 4'b0100;
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, 150, 2, 5, 0);
      inject(2, FAULT_STUCK_AT, 150, 3, 17, 1);
      inject(2, FAULT_STUCK_AT, sc_mbist_rows(2), -1, 9, 1);
      model_expect(4, no_repair);
      check(exp_result[2] == MEM_FAIL && exp_verify_count[2] != 0 && exp_new[2] != 0,
            "model expects a soft repair whose verify run fails");
      fault_allowed = 1'b1;
      start_run();
      wait_done();
      check_run();
      check(vif.fault === 1'b1, "o_fault low after a failing verify run");
      check(fail, "STATUS.FAIL clear after a failing verify run");
    endtask

    // Repairable fails in memory 2, then every sub-analyzer of memory 3
    // overflows and a wake request aborts the run
    task test_wake_overflow();
      reset_config();
      mem_select = 4'b1100;
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, 77, 1, 8, 1);
      inject(3, FAULT_STUCK_AT, -1, -1, 4, 1);
      inject(3, FAULT_STUCK_AT, -1, -1, 25, 0);
      inject(3, FAULT_STUCK_AT, -1, -1, 50, 1);
      model_expect(int'(mem_select), no_repair);
      check(exp_count[2] != 0 && exp_overflow[2] == 0, "model sees repairable fails in memory 2");
      check(exp_overflow[3] != 0, "model expects memory 3 to overflow");
      fault_allowed = 1'b1;
      start_run();
      begin
        int polls;
        polls = 0;
        do begin
          read_result(3);
          polls++;
        end while (result[3] != MEM_FAIL && polls < POLL_LIMIT / 8);
      end
      read_mbist_status();
      check(result[3] == MEM_FAIL && busy, "FAIL of memory 3 not latched while the run was busy");
      $display("%s: FAIL latched after %0d operations of memory 3, wake request", test_name,
               mem_ops[3]);
      wake_request = 1'b1;
      wait_done();
      wake_request = 1'b0;
      check(aborted, "STATUS.ABORTED clear");
      check(result[3] == MEM_FAIL, $sformatf("memory 3 %0s after the abort", result[3].name()));
      check(result[2] == MEM_ABORTED_FAILS, $sformatf(
            "memory 2 %0s after fails and an abort", result[2].name()));
      check(count_run[2] == exp_count[2], $sformatf(
            "memory 2: %0d fails in run 1, model %0d", count_run[2], exp_count[2]));
      check(mem_ops[2] == 10 * sc_mbist_words(2), "memory 2 not tested completely");
      check(mem_ops[3] < 10 * sc_mbist_words(3), "memory 3 tested to its end after the wake");
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == 0, $sformatf("memory %0d: repair word changed by the abort", m));
      check(vif.fault === 1'b1, "o_fault low after FAIL and ABORTED WITH FAILS");
      check(fail, "STATUS.FAIL clear");
    endtask

    // No acknowledge: the quiesce timeout aborts the run before any operation
    task test_quiesce_timeout();
      int request_cycles;
      bit counting;
      reset_config();
      mem_select = 4'b0110;
      quiesce_timeout = 40;
      blank_fuse();
      power_on();
      foreach (exp_result[m]) exp_result[m] = MEM_NOT_RUN;
      exp_verify_select = 0;
      quiesce_force_low = 1'b1;
      request_cycles = 0;
      counting = 1'b1;
      fork
        while (counting) begin
          @(posedge vif.clk);
          if (vif.quiesce_req === 1'b1) request_cycles++;
        end
      join_none
      start_run();
      wait_done();
      counting = 1'b0;
      $display("%s: o_quiesce_req high for %0d cycles, QUIESCE_TIMEOUT %0d", test_name,
               request_cycles, quiesce_timeout);
      check(aborted, "STATUS.ABORTED clear after the timeout");
      check(op_count == 0, $sformatf("%0d operations without the acknowledge", op_count));
      for (int m = 0; m < NUM_MEMS; m++)
        check(result[m] == (mem_select[m] ? MEM_ABORTED : MEM_NOT_RUN), $sformatf(
              "memory %0d %0s after the timeout", m, result[m].name()));
      check(
          request_cycles >= quiesce_timeout && request_cycles <= quiesce_timeout + 4, $sformatf(
          "o_quiesce_req high for %0d cycles with a timeout of %0d", request_cycles, quiesce_timeout
          ));
      check(vif.quiesce_req === 1'b0, "o_quiesce_req still high after the timeout");
      check(!fail && vif.fault === 1'b0, "fault reported for an abort without fails");
      quiesce_force_low = 1'b0;

      // The path is free again: the same run with the acknowledge passes
      model_expect(int'(mem_select), no_repair);
      start_run();
      wait_done();
      check_run();
    endtask

    // i_lbist_start and i_mbist_start rise in the same cycle: the memory BIST
    // takes the path and the LBIST run is refused
    task test_start_tie();
      logic [31:0] ctrl;
      reset_config();
      mem_select = 4'b1000;
      blank_fuse();
      power_on();
      inject(3, FAULT_STUCK_AT, 33, 1, 40, 1);
      model_expect(int'(mem_select), no_repair);
      check(exp_result[3] == MEM_REPAIRED, "model repairs memory 3");
      lbist_program(64'h0000_0000_7e1e_5eed, 16, 1'b0);
      configure();
      plan_stream();
      ctrl = '0;
      ctrl[MB_CTRL_IRQ_EN] = 1'b1;
      mb_write(MB_CTRL, ctrl);
      lb_write(int'(sc_lbist_pkg::LB_CTRL), 32'h0);
      mbist_window = 1'b1;

      // The functional-side model drives i_lbist_start 1 ns after the next edge
      @(posedge vif.clk);
      #1ns;
      lbist_start_pin = 1'b1;
      @(posedge vif.clk);
      #1ns;
      mif.mbist_start = 1'b1;
      #1ns;
      check(vif.lbist_start === 1'b1 && mif.mbist_start === 1'b1,
            "i_lbist_start and i_mbist_start not high in the same cycle");
      $display("%s: i_lbist_start and i_mbist_start rise together", test_name);
      wait_cycles(4);
      lbist_start_pin = 1'b0;

      lbist_finish(int'(sc_lbist_pkg::RES_ABORTED), int'(sc_lbist_pkg::CAUSE_REFUSED), 1'b0);
      wait_done();
      check(!refused, "memory BIST STATUS.REFUSED set, the memory BIST lost the tie");
      check_run();
      check(cut.expected_loads.size() == 16, "the CUT saw an LBIST load");

      // Both pins low again, LBIST alone now passes
      lbist_start(1'b1, 1'b0);
      lbist_finish(int'(sc_lbist_pkg::RES_PASS), int'(sc_lbist_pkg::CAUSE_NONE), 1'b1);
      check(pin_repair(3) == exp_repair[3], "repair word changed by the LBIST session");
    endtask

    // User algorithm element, in the encoding of the user algorithm registers
    function int user_element(input bit down, input bit pause, input int count, input int ops);
      return (int'(pause) << 17) | (int'(down) << 16) | (count << 12) | ops;
    endfunction

    // Load the user algorithm into the model and into the registers
    task load_user(input int count, input int elements[MBIST_MAX_ELEMENTS]);
      sc_mbist_user_set(count, elements);
      mb_write(MB_USER_COUNT, 32'(count));
      for (int e = 0; e < count; e++) mb_write(MB_USER_ELEMENT + mb_word_t'(e), 32'(elements[e]));
      algorithm = ALG_USER;
    endtask

    // up(w0); up(r0, w1, r1); pause, down(r1, w0); up(r0), column stripes, row-fast
    task test_user_algorithm();
      int elements[MBIST_MAX_ELEMENTS];
      longint ops;
      reset_config();
      mem_select = 4'b0110;
      background = BG_COLUMN_STRIPE;
      row_fast   = 1'b1;
      retention  = 60;
      blank_fuse();
      power_on();
      foreach (elements[e]) elements[e] = 0;
      elements[0] = user_element(0, 0, 1, 'b10);
      elements[1] = user_element(0, 0, 3, 'b01_11_00);
      elements[2] = user_element(1, 1, 2, 'b10_01);
      elements[3] = user_element(0, 0, 1, 'b00);
      load_user(4, elements);
      inject(1, FAULT_STUCK_AT, 410, 2, 19, 1);
      inject(2, FAULT_TRANSITION, 45, 3, 7, 0);
      model_expect(int'(mem_select), no_repair);
      check(exp_result[1] == MEM_REPAIRED && exp_result[2] == MEM_REPAIRED,
            "model repairs memories 1 and 2 under the user algorithm");
      start_run();
      wait_done();
      check_run();
      ops = 0;
      for (int m = 0; m < NUM_MEMS; m++) ops += mem_ops[m];
      check(ops == 2 * 7 * longint'(sc_mbist_words(1) + sc_mbist_words(2)), $sformatf(
            "%0d operations, 7 per word in both runs expected", ops));
    endtask

    // up(w1); up(r0 x6): every read fails, with no stall and exact counts
    task test_all_reads_fail();
      int elements[MBIST_MAX_ELEMENTS];
      reset_config();
      mem_select = 4'b1010;
      blank_fuse();
      power_on();
      foreach (elements[e]) elements[e] = 0;
      elements[0] = user_element(0, 0, 1, 'b11);
      elements[1] = user_element(0, 0, 6, 'b00_00_00_00_00_00);
      load_user(2, elements);
      model_expect(int'(mem_select), no_repair);
      check(exp_count[1] == 6 * sc_mbist_words(1) && exp_count[3] == 6 * sc_mbist_words(3),
            "model fails every read");
      fault_allowed = 1'b1;
      start_run();
      wait_done();
      check_run();
      $display("%s: %0d operations from cycle %0d to %0d", test_name, op_count, first_op_cycle,
               last_op_cycle);
      check(last_op_cycle - first_op_cycle + 1 == op_count, $sformatf(
            "%0d operations spread over %0d cycles", op_count, last_op_cycle - first_op_cycle + 1));
    endtask

    // Flip a SIB update cell during a run: its parity raises the alarm, which
    // aborts the run with no PASS or REPAIRED
    task test_alarm();
      status_t status;
      longint ops_after;
      int cycles;
      reset_config();
      blank_fuse();
      power_on();
      inject(0, FAULT_STUCK_AT, 300, 3, 12, 0);
      model_expect(ALL_MEMS, no_repair);
      check(exp_result[0] == MEM_REPAIRED, "model repairs memory 0");
      start_run();
      cycles = 0;
      while (mem_ops[1] < 500 && cycles < RUN_LIMIT) begin
        @(posedge vif.clk);
        cycles++;
      end
      #1ns;
      check(mem_ops[1] >= 500, "memory 1 not reached");
      check(vif.fault === 1'b0, "o_fault high before the flip");

      $display("%s: flip the update cell of SIB 3 in memory 1's test", test_name);
      fault_allowed = 1'b1;
      flip_fault_injected = 1'b1;
      flip_sib_request = 3;
      wait (flip_sib_done);
      tap.idle(1);
      cycles = 0;
      while (vif.fault !== 1'b1 && cycles < 200) begin
        @(posedge vif.clk);
        #1ns;
        cycles++;
      end
      check(vif.fault === 1'b1, "o_fault low 200 cycles after the parity error");
      wait_cycles(4);
      ops_after = op_count;
      $display("%s: o_fault after %0d cycles, %0d operations", test_name, cycles, op_count);

      // Restore the cell with a TAP reset; the alarm stays latched
      flip_sib_request = -1;
      wait (!flip_sib_done);
      tap.trst_pulse(4);
      flip_cells_restored = 1'b1;
      wait_done();
      check(op_count == ops_after, $sformatf(
            "%0d operations later than 4 cycles after o_fault rose", op_count - ops_after));
      check(aborted, "STATUS.ABORTED clear after the alarm");
      check(alarm_flag, "memory BIST STATUS.ALARM clear under the alarm");
      check(fail, "STATUS.FAIL clear under the alarm");
      check(result[0] == MEM_ABORTED_FAILS, $sformatf(
            "memory 0 %0s, fails seen before the alarm", result[0].name()));
      for (int m = 1; m < NUM_MEMS; m++)
        check(result[m] == MEM_ABORTED, $sformatf(
              "memory %0d %0s under the alarm", m, result[m].name()));
      check(count_run[0] == exp_count[0], $sformatf(
            "memory 0: %0d fails in run 1, model %0d", count_run[0], exp_count[0]));
      for (int m = 0; m < NUM_MEMS; m++)
        check(pin_repair(m) == 0, $sformatf("memory %0d: repair word under the alarm", m));
      read_status(status);
      check(status.alarm, "TAP STATUS alarm clear");

      // Clear the alarm with a core reset
      core_reset(8);
      wait_cycles(CUT_RESET_CYCLES);
      check(vif.fault === 1'b0, "o_fault high after the core reset");
      flip_fault_injected = 1'b0;
      fault_allowed = 1'b0;

      // A run after the reset passes memory 1
      mem_select = 4'b0010;
      model_expect(2, no_repair);
      start_run();
      wait_done();
      check_run();
    endtask

    // Bounds of a flipped quiesce request in edges after the flip, as in the
    // LBIST testbench (tb_lbist_tests_pkg)
    localparam int FLIP_REQ_EDGE = 1;
    localparam int FLIP_BUSY_BOUND = 3;
    localparam int FLIP_ALARM_EDGE = 2;

    // The quiesce request flipped high in the first cycle after the release
    // of a memory BIST run, while the run control waits for the clock
    // controller to hand the path back. The flip must be undone at the next
    // edge and reported by the alarm, the run must end with the model's
    // results, and after a core reset the path must be free for the next run.
    task test_quiesce_flip();
      reset_config();
      blank_fuse();
      power_on();
      mem_select = 4'b0010;
      model_expect(2, no_repair);
      check(exp_result[1] == MEM_PASS, "model passes memory 1");
      fault_allowed = 1'b1;
      flip_fault_injected = 1'b1;
      flip_quiesce_request = 1'b1;
      start_run();
      wait_done();
      wait (flip_quiesce_done);
      flip_quiesce_request = 1'b0;

      check(flip_quiesce_in_release, "the flip did not meet the release of a busy run");
      check(flip_quiesce_seen, "o_quiesce_req did not follow the flip");
      $display("%s: o_quiesce_req low at edge %0d, busy low at edge %0d, alarm at edge %0d",
               test_name, flip_quiesce_req_low_edge, flip_quiesce_busy_low_edge,
               flip_quiesce_alarm_edge);
      check(flip_quiesce_req_low_edge == FLIP_REQ_EDGE, $sformatf(
            "o_quiesce_req low first at edge %0d after the flip, expected %0d",
            flip_quiesce_req_low_edge,
            FLIP_REQ_EDGE
            ));
      check(flip_quiesce_busy_low_edge > 0 && flip_quiesce_busy_low_edge <= FLIP_BUSY_BOUND,
            $sformatf(
            "STATUS.BUSY low first at edge %0d after the flip, expected 1 to %0d",
            flip_quiesce_busy_low_edge,
            FLIP_BUSY_BOUND
            ));
      check(flip_quiesce_alarm_edge == FLIP_ALARM_EDGE, $sformatf(
            "alarm first at edge %0d after the flip, expected %0d",
            flip_quiesce_alarm_edge,
            FLIP_ALARM_EDGE
            ));

      // The run had ended, so its results stand and only the alarm is added
      for (int m = 0; m < NUM_MEMS; m++)
        check(result[m] == exp_result[m], $sformatf(
              "memory %0d result %0s, model %0s", m, result[m].name(), exp_result[m].name()));
      check(fail == any_fault_result(), $sformatf("STATUS.FAIL %0d", fail));
      check(alarm_flag, "memory BIST STATUS.ALARM clear after the flip");
      check(vif.fault === 1'b1, "o_fault low after the flip");
      check(vif.quiesce_req === 1'b0, "o_quiesce_req high after the run");

      // Clear the alarm with a core reset and run again on a free path
      core_reset(8);
      wait_cycles(CUT_RESET_CYCLES);
      check(vif.fault === 1'b0, "o_fault high after the core reset");
      flip_fault_injected = 1'b0;
      fault_allowed = 1'b0;
      model_expect(2, no_repair);
      start_run();
      wait_done();
      check_run();
    endtask

    // March C- and March SS over the four memories: one operation per cycle,
    // and the latencies before the first and after the last operation
    task test_rate();
      algorithm_e algorithms[2] = '{ALG_MARCH_C, ALG_MARCH_SS};
      int per_word[2] = '{10, 22};
      longint lead[2];
      longint tail[2];
      reset_config();
      blank_fuse();
      power_on();
      foreach (algorithms[a]) begin
        longint cycle;
        longint ack_cycle;
        longint first_cycle;
        longint last_cycle;
        longint irq_cycle;
        longint ops;
        bit watching;
        algorithm = algorithms[a];
        model_expect(ALL_MEMS, no_repair);
        cycle = 0;
        ack_cycle = -1;
        first_cycle = -1;
        last_cycle = -1;
        irq_cycle = -1;
        ops = 0;
        watching = 1'b1;
        fork
          // Sample at the falling edge, where the acknowledge that the
          // functional side drives 1 ns after a rising edge has settled
          while (watching) begin
            @(negedge vif.clk);
            cycle++;
            if (ack_cycle < 0 && vif.quiesce_req === 1'b1 && vif.quiesce_ack === 1'b1)
              ack_cycle = cycle;
            if (mif.mem_test_req.enable === 1'b1) begin
              if (first_cycle < 0) first_cycle = cycle;
              last_cycle = cycle;
              ops++;
            end
            if (irq_cycle < 0 && vif.irq === 1'b1) irq_cycle = cycle;
          end
        join_none
        start_run();
        wait_done();
        watching = 1'b0;
        check_run();
        for (int m = 0; m < NUM_MEMS; m++)
        check(mem_ops[m] == per_word[a] * sc_mbist_words(m), $sformatf(
              "memory %0d: %0d operations, %0d per word expected", m, mem_ops[m], per_word[a]));
        check(last_cycle - first_cycle + 1 == ops, $sformatf(
              "%0d operations over %0d cycles", ops, last_cycle - first_cycle + 1));
        lead[a] = first_cycle - ack_cycle;
        tail[a] = irq_cycle - last_cycle;
        $display(
            "%s: %0s, %0d operations (%0d per word) in %0d cycles, first %0d cycles after the acknowledge, interrupt %0d cycles after the last",
            test_name, algorithm.name(), ops, per_word[a], last_cycle - first_cycle + 1, lead[a],
            tail[a]);
      end
      check(lead[0] == lead[1] && tail[0] == tail[1], "latency differs between the algorithms");
    endtask

    // Accepted tag of the memory BIST TDR, for the scans of the test itself
    bit tdr_tag;

    // Reset the TAP, load IJTAG and open SIB_MBIST: the TDR is then bits 1
    // to 48 of a 50-bit scan, between SIB_MBIST (bit 0) and SIB_EXT (bit 49)
    task tdr_open();
      logic [IR_WIDTH-1:0] captured;
      logic [255:0] data_in;
      logic [255:0] data_out;
      tap.trst_pulse(4);
      tap.ir_scan(IR_IJTAG, captured);
      check(captured == IR_CAPTURE, $sformatf("Capture-IR %h", captured));
      data_in = 256'b01;
      tap.dr_scan(2, data_in, data_out);
      tdr_tag = 1'b0;
    endtask

    // One scan of the TDR, with the word and its check field from the
    // network model. With issue clear the accepted tag is shifted back and
    // the scan issues nothing. Returns the captured TDR.
    task tdr_scan(input bit issue, input bit write, input mb_word_t word, input logic [31:0] data,
                  output logic [47:0] captured);
      logic [255:0] data_in;
      logic [255:0] data_out;
      logic [ 47:0] tdr;
      bit           tag;
      tag = issue ? ~tdr_tag : tdr_tag;
      tdr = 48'(sc_ijtag_int_word(0, int'(tag), int'(write), int'(word), data));
      data_in = '0;
      data_in[0] = 1'b1;
      data_in[48:1] = tdr;
      tap.dr_scan(50, data_in, data_out);
      captured = data_out[48:1];
      check(data_out[0] === 1'b1 && data_out[49] === 1'b0, $sformatf(
            "SIB_MBIST %b SIB_EXT %b captured", data_out[0], data_out[49]));
      check(captured[36] === 1'b0, "TDR rejected the word of the last scan");
      if (issue) tdr_tag = ~tdr_tag;
      tap.idle(2 * sc_ijtag_pkg::IJTAG_INT_SETTLE[0]);
    endtask

    // Write one word through the TDR and check that it was taken
    task tdr_write(input mb_word_t word, input logic [31:0] data);
      logic [47:0] captured;
      tdr_scan(1'b1, 1'b1, word, data, captured);
      tdr_scan(1'b0, 1'b0, '0, '0, captured);
      check(captured[32] && !captured[33] && captured[39] == tdr_tag, $sformatf(
            "TDR write of word %02h: done %b refused %b tag %b",
            word,
            captured[32],
            captured[33],
            captured[39]
            ));
    endtask

    // Read one word through the TDR
    task tdr_read(input mb_word_t word, output logic [31:0] data);
      logic [47:0] captured;
      tdr_scan(1'b1, 1'b0, word, '0, captured);
      tdr_scan(1'b0, 1'b0, '0, '0, captured);
      check(captured[32] && !captured[33] && captured[39] == tdr_tag, $sformatf(
            "TDR read of word %02h: done %b refused %b tag %b",
            word,
            captured[32],
            captured[33],
            captured[39]
            ));
      data = captured[31:0];
    endtask

    task tdr_expect(input mb_word_t word, input logic [31:0] expected, input string what);
      logic [31:0] data;
      tdr_read(word, data);
      check(data == expected, $sformatf(
            "TDR %s (word %02h) %h, model %h", what, word, data, expected));
    endtask

    // Results, fail counts, repair words and fuse record through the TDR
    task tdr_readout();
      int words[MBIST_FUSE_WORDS];
      logic [31:0] value;
      for (int m = 0; m < NUM_MEMS; m++) begin
        value = '0;
        value[MB_RESULT_RESULT+:3] = exp_result[m];
        value[MB_RESULT_REPAIRED] = exp_new[m] != 0;
        value[MB_RESULT_OVERFLOW] = exp_overflow[m] != 0 && mem_select[m];
        tdr_expect(MB_RESULT + mb_word_t'(m), value, $sformatf("RESULT of memory %0d", m));
        value = {16'(exp_verify_count[m]), 16'(exp_count[m])};
        tdr_expect(MB_FAIL_COUNT + mb_word_t'(m), value, $sformatf("FAIL_COUNT of memory %0d", m));
        tdr_expect(MB_REPAIR + mb_word_t'(2 * m), exp_repair[m][31:0], $sformatf(
                   "REPAIR_LO of memory %0d", m));
        tdr_expect(MB_REPAIR + mb_word_t'(2 * m + 1), 32'(exp_repair[m] >> 32), $sformatf(
                   "REPAIR_HI of memory %0d", m));
      end
      sc_mbist_fuse_build(exp_repair, words);
      for (int k = 0; k < MB_FUSE_RECORD_WORDS; k++) begin
        value[15:0]  = 16'(words[2*k]);
        value[31:16] = 2 * k + 1 < MBIST_FUSE_WORDS ? 16'(words[2*k+1]) : 16'h0;
        tdr_expect(MB_FUSE_RECORD + mb_word_t'(k), value, $sformatf("FUSE_RECORD %0d", k));
      end
      $display("%s: results, counts, repair words and fuse record read through the TDR", test_name);
    endtask

    // A tester run through SIB_MBIST alone: configuration and start, the
    // results, repair words and fuse record read back, then a soft repair
    // written through the TDR and a run that applies it
    task test_ijtag_record();
      logic [31:0] data;
      logic [31:0] config_word;
      logic [47:0] captured;
      longint staged_word;
      longint initial_repair[NUM_MEMS];
      reset_config();
      mem_select = 4'b1100;
      blank_fuse();
      power_on();
      inject(2, FAULT_STUCK_AT, 400, -1, -1, 1);
      inject(3, FAULT_STUCK_AT, -1, -1, 37, 0);
      inject(1, FAULT_STUCK_AT, 222, 5, 30, 1);
      model_expect(int'(mem_select), no_repair);
      check(exp_result[2] == MEM_REPAIRED && exp_result[3] == MEM_REPAIRED,
            "model repairs memories 2 and 3");

      // Open the TDR and check the scan layout on VERSION
      tdr_open();
      tdr_expect(MB_VERSION, MB_VERSION_VALUE, "VERSION");

      // Configure and start through the TDR
      config_word = '0;
      config_word[MB_CONFIG_SELECT+:NUM_MEMS] = mem_select;
      config_word[MB_CONFIG_ALGORITHM+:3] = algorithm;
      config_word[MB_CONFIG_REPAIR_EN] = 1'b1;
      tdr_write(MB_CONFIG, config_word);
      tdr_expect(MB_CONFIG, config_word, "CONFIG");
      plan_stream();
      mbist_window = 1'b1;
      tdr_write(MB_CTRL, (32'h1 << MB_CTRL_START) | (32'h1 << MB_CTRL_IRQ_EN));
      $display("%s: run started through the TDR", test_name);
      wait_done();
      check_run();
      tdr_readout();

      // Soft repair of memory 1 written through the TDR, applied by the next run
      staged_word = sc_mbist_repair_make(1, 222, 0, 0, 0, 0, 0, 0);
      foreach (initial_repair[m]) initial_repair[m] = exp_repair[m];
      initial_repair[1] = staged_word;
      tdr_write(MB_REPAIR + 2, staged_word[31:0]);
      tdr_write(MB_REPAIR + 3, 32'(staged_word >> 32));
      tdr_expect(MB_REPAIR + 3, 32'h1 << MB_REPAIR_HI_PENDING, "REPAIR_HI of memory 1, pending");
      check(pin_repair(1) == 0, "staged word applied while idle");
      mem_select = 4'b0010;
      model_expect(2, initial_repair);
      check(exp_result[1] == MEM_PASS, "model passes memory 1 with the staged word");
      config_word[MB_CONFIG_SELECT+:NUM_MEMS] = mem_select;
      tdr_write(MB_CONFIG, config_word);
      plan_stream();
      mbist_window = 1'b1;
      tdr_write(MB_CTRL, (32'h1 << MB_CTRL_START) | (32'h1 << MB_CTRL_IRQ_EN));
      wait_done();
      check_run();
      tdr_readout();

      // Scans that shift the accepted tag back issue nothing
      stream_clear();
      for (int i = 0; i < 4; i++) tdr_scan(1'b0, 1'b1, MB_CTRL, 32'h1, captured);
      wait_cycles(100);
      read_results();
      check(!busy && op_count == 0, "a scan with the accepted tag started a run");
      check(vif.irq === 1'b0, "o_irq after the scans with the accepted tag");
      tdr_read(MB_STATUS, data);
      check(!data[MB_STATUS_BUSY], "STATUS.BUSY through the TDR");
    endtask

    // One memory of each result in one run: PASS, REPAIRED, FAIL by overflow
    // from a fuse repair, and FAIL in the verify run through a faulty spare row
    task test_each_result();
      longint fuse_repair[NUM_MEMS];
      int record[MBIST_FUSE_WORDS];
      logic [31:0] data;
      reset_config();
      foreach (fuse_repair[m]) fuse_repair[m] = 0;
      fuse_repair[2] = sc_mbist_repair_make(1, 400, 0, 0, 0, 0, 1, 12);
      program_fuse(fuse_repair);
      power_on();
      check(fuse_status == FUSE_LOADED, "programmed fuse box loaded");
      inject(1, FAULT_STUCK_AT, 321, 5, 30, 1);
      inject(1, FAULT_STUCK_AT, 322, 0, 2, 0);
      inject(2, FAULT_STUCK_AT, -1, -1, 1, 1);
      inject(2, FAULT_STUCK_AT, -1, -1, 6, 0);
      inject(2, FAULT_STUCK_AT, -1, -1, 19, 1);
      inject(3, FAULT_STUCK_AT, 60, 1, 33, 0);
      inject(3, FAULT_STUCK_AT, sc_mbist_rows(3), -1, 41, 1);
      model_expect(ALL_MEMS, fuse_repair);
      check(exp_result[0] == MEM_PASS, "model passes memory 0");
      check(exp_result[1] == MEM_REPAIRED, "model repairs memory 1");
      check(exp_result[2] == MEM_FAIL && exp_overflow[2] != 0 && exp_repair[2] == fuse_repair[2],
            "model fails memory 2 by overflow with its fuse repair kept");
      check(exp_result[3] == MEM_FAIL && exp_new[3] != 0 && exp_verify_count[3] != 0,
            "model fails memory 3 in the verify run");
      check(exp_verify_select == 4'b1010, "model verifies memories 1 and 3");
      fault_allowed = 1'b1;
      start_run();
      wait_done();
      check_run();
      check(vif.fault === 1'b1, "o_fault low after FAIL");

      // The record for the tester, against the model's record of its repair words
      sc_mbist_session_fuse(record);
      for (int k = 0; k < MB_FUSE_RECORD_WORDS; k++) begin
        mb_read(MB_FUSE_RECORD + mb_word_t'(k), data);
        check(int'(data[15:0]) == record[2*k], $sformatf(
              "FUSE_RECORD word %0d %04h, model %04h", 2 * k, data[15:0], record[2*k]));
        if (2 * k + 1 < MBIST_FUSE_WORDS)
          check(int'(data[31:16]) == record[2*k+1], $sformatf(
                "FUSE_RECORD word %0d %04h, model %04h", 2 * k + 1, data[31:16], record[2*k+1]));
      end
      $display("%s: fuse record read back over APB, CRC %04h", test_name,
               record[MBIST_FUSE_WORDS-1]);
    endtask

  endclass

endpackage
