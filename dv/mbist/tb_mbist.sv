// Memory BIST subsystem testbench

module tb_mbist;
  import sc_mbist_pkg::*;
  import sc_mbist_seq_pkg::*;
  import sc_mbist_fuse_pkg::*;
  import sc_mbist_ctl_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_apb_pkg::*;
  import sc_mbist_model_pkg::*;

  import "DPI-C" function longint tb_mbist_map_apply(
    input int mem,
    input int kind,
    input int fuse,
    input int faulty_spares,
    input longint seed,
    input int rtl_handle,
    input int ref_handle
  );

  localparam int ALL_MEMS = (1 << NUM_MEMS) - 1;
  localparam longint RUN_LIMIT = 2_000_000;

  // Run control latency as specified: the first operation comes 4 cycles
  // after the grant (apply, start, sequencer), and done rises when the path
  // has been handed back after the last operation
  localparam int FIRST_OP_LATENCY = 4;

  // From the last operation to the interrupt: the read latency and the
  // compare, the report, the release request, the hand-back of the stub and
  // the interrupt flop of the register file
  function automatic int done_latency();
    return READ_LATENCY + 5 + release_delay;
  endfunction

  typedef enum int {
    STUB_NORMAL,
    STUB_NO_ACK,
    STUB_REFUSE
  } stub_mode_e;

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;

  always #6.25 clk = ~clk;

  // Run configuration, written to the registers at each start
  logic         [      NUM_MEMS-1:0] mem_select = '1;
  algorithm_e                        algorithm = ALG_MARCH_C;
  algorithm_t                        user = '0;
  background_e                       background = BG_SOLID;
  logic                              row_fast = 1'b0;
  logic                              addr_down = 1'b0;
  logic                              repair_en = 1'b1;
  retention_t                        retention = 24'd16;
  logic         [WATCHDOG_WIDTH-1:0] watchdog = 24'd64;
  logic         [ TIMEOUT_WIDTH-1:0] quiesce_timeout = 16'd200;

  // Register contents read back over APB
  logic                              busy;
  logic                              done;
  logic                              fail;
  logic                              aborted;
  logic                              verify;
  logic                              refused;
  mem_result_e                       result                    [  NUM_MEMS];
  logic         [      NUM_MEMS-1:0] new_repair;
  logic         [      NUM_MEMS-1:0] overflow;
  fail_count_t                       count_run                 [  NUM_MEMS];
  fail_count_t                       count_verify              [  NUM_MEMS];
  logic         [      NUM_MEMS-1:0] staged_valid;
  repair_t                           repair_reg                [  NUM_MEMS];
  fuse_status_e                      fuse_status;
  logic                              fuse_crc_error;

  // APB4
  logic                              psel = 1'b0;
  logic                              penable = 1'b0;
  logic                              pwrite = 1'b0;
  logic         [APB_ADDR_WIDTH-1:0] paddr = '0;
  apb_data_t                         pwdata = '0;
  logic                              pready;
  apb_data_t                         prdata;
  logic                              pslverr;
  logic         [     APB_PAGES-1:0] page_valid;
  logic                              page_enable;
  apb_req_t                          page_req;
  apb_rsp_t                          page_rsp                  [ APB_PAGES];

  // Functional side
  logic                              mbist_start = 1'b0;
  logic                              wake_req = 1'b0;
  logic                              alarm = 1'b0;

  // Clock controller stub
  stub_mode_e                        stub_mode = STUB_NORMAL;
  int                                ack_delay = 6;
  int                                release_delay = 3;
  logic                              ack_drop = 1'b0;
  logic                              occ_req;
  logic                              occ_grant;
  logic                              occ_held;
  logic                              occ_refused;
  logic                              quiesce_ack;
  int                                stub_count;

  // Collars, memories and the sc_top flops around them
  mem_req_t                          test_req;
  logic         [      NUM_MEMS-1:0] test_select;
  mem_data_t    [      NUM_MEMS-1:0] test_rdata;
  repair_t                           repair                    [  NUM_MEMS];
  mem_req_t                          req_q;
  logic         [      NUM_MEMS-1:0] select_q;
  mem_data_t    [      NUM_MEMS-1:0] collar_rdata;
  repair_t      [      NUM_MEMS-1:0] repair_bus;

  // Fuse box
  logic                              fuse_req;
  fuse_addr_t                        fuse_addr;
  logic                              fuse_valid;
  fuse_word_t                        fuse_rdata;
  int                                fuse_words                [FUSE_WORDS];
  int                                fuse_wait = 3;

  logic                              irq;
  logic                              fault;
  logic         [ MB_CHECK_BITS-1:0] parity_error;
  fdm_mbist_t                        fdm_state;
  logic                              tdr_so;

  // The block sits on page 0 of the testbench's APB front end, and the other
  // pages refuse every transfer
  sc_apb_fe u_apb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      ('1),
      .i_pprot      ('0),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_page_valid (page_valid),
      .o_page_enable(page_enable),
      .o_page_req   (page_req),
      .i_page_rsp   (page_rsp)
  );

  for (genvar p = 1; p < APB_PAGES; p++) begin : g_empty_page
    assign page_rsp[p] = '{refused: 1'b1, rdata: '0};
  end

  sc_mbist u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_por_n       (por_n),
      .i_req_valid   (page_valid[0]),
      .i_req_enable  (page_enable),
      .i_req         (page_req),
      .o_rsp         (page_rsp[0]),
      .i_tck         (1'b0),
      .i_tap_reset   (1'b1),
      .i_tdr_select  (1'b0),
      .i_tdr_capture (1'b0),
      .i_tdr_shift   (1'b0),
      .i_tdr_update  (1'b0),
      .i_tdr_si      (1'b0),
      .o_tdr_so      (tdr_so),
      .i_mbist_start (mbist_start),
      .i_wake_req    (wake_req),
      .i_quiesce_ack (quiesce_ack),
      .i_alarm       (alarm),
      .o_occ_req     (occ_req),
      .i_occ_grant   (occ_grant),
      .i_occ_held    (occ_held),
      .i_occ_refused (occ_refused),
      .o_test_req    (test_req),
      .o_test_select (test_select),
      .i_test_rdata  (test_rdata),
      .o_repair      (repair),
      .o_fuse_req    (fuse_req),
      .o_fuse_addr   (fuse_addr),
      .i_fuse_valid  (fuse_valid),
      .i_fuse_rdata  (fuse_rdata),
      .o_irq         (irq),
      .o_fault       (fault),
      .o_parity_error(parity_error),
      .o_fdm_state   (fdm_state)
  );

  // Register the test ports as sc_top does
  always_ff @(posedge clk) begin
    req_q      <= test_req;
    select_q   <= test_select;
    test_rdata <= collar_rdata;
  end

  // Pack the repair words for the collars
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_repair
    assign repair_bus[m] = repair[m];
  end

  // Collars and model memories
  tb_mbist_collars u_collars (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_req   (req_q),
      .i_test_select(select_q),
      .o_test_rdata (collar_rdata),
      .i_repair     (repair_bus)
  );

  // Fuse box
  tb_mbist_fuse_box u_fuse (
      .i_clk  (clk),
      .i_por_n(por_n),
      .i_words(fuse_words),
      .i_wait (fuse_wait),
      .i_req  (fuse_req),
      .i_addr (fuse_addr),
      .o_valid(fuse_valid),
      .o_rdata(fuse_rdata)
  );

  // Clock controller and functional side: hold, acknowledge, grant, refuse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_held    <= 1'b0;
      occ_grant   <= 1'b0;
      occ_refused <= 1'b0;
      quiesce_ack <= 1'b0;
      stub_count  <= 0;
    end else if (stub_mode == STUB_REFUSE) begin
      occ_refused <= occ_req;
    end else if (!occ_req) begin
      occ_grant   <= 1'b0;
      quiesce_ack <= 1'b0;
      if (occ_held) begin
        if (stub_count >= release_delay) begin
          occ_held <= 1'b0;
        end else begin
          stub_count <= stub_count + 1;
        end
      end
    end else if (!occ_held) begin
      occ_held   <= 1'b1;
      stub_count <= 0;
    end else begin
      if (ack_drop) begin
        quiesce_ack <= 1'b0;
      end else if (stub_mode == STUB_NORMAL) begin
        if (stub_count >= ack_delay) begin
          quiesce_ack <= 1'b1;
        end else begin
          stub_count <= stub_count + 1;
        end
      end
      occ_grant <= quiesce_ack & ~ack_drop;
      if (quiesce_ack) stub_count <= 0;
    end
  end

  // Monitor the operations
  longint     cycle = 0;
  longint     op_count = 0;
  longint     op_first = -1;
  longint     op_last = -1;
  longint     mem_ops         [NUM_MEMS];
  longint     grant_rise = -1;
  longint     irq_rise = -1;
  fail_word_t rtl_fails       [       $];
  fail_word_t exp_fails       [       $];
  logic       grant_q = 1'b0;
  logic       irq_q = 1'b0;
  int         errors = 0;

  always @(posedge clk) begin
    if (occ_grant && !grant_q && grant_rise < 0) grant_rise = cycle;
    if (irq && !irq_q) irq_rise = cycle;
    if (test_req.enable) begin
      op_count++;
      if (op_first < 0) op_first = cycle;
      op_last = cycle;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (test_select[m]) mem_ops[m]++;
      end
      if (!$onehot(test_select)) begin
        $display("ERROR operation without exactly one test select");
        errors++;
      end
    end
    if (u_dut.u_core.fail_valid && u_dut.u_core.bira_enable) begin
      rtl_fails.push_back(u_dut.u_core.fail_word);
    end
    grant_q = occ_grant;
    irq_q   = irq;
    cycle++;
  end

  // Reference memories of the model
  int ref_handle[NUM_MEMS];
  longint exp_repair[NUM_MEMS];
  int exp_count[NUM_MEMS];
  int exp_verify_count[NUM_MEMS];
  int exp_overflow[NUM_MEMS];
  int exp_new[NUM_MEMS];
  mem_result_e exp_result[NUM_MEMS];
  string test_name;

  function automatic void check(input bit condition, input string what);
    if (!condition) begin
      $display("ERROR %0s: %0s", test_name, what);
      errors++;
    end
  endfunction

  // Inject one fault into the RTL memory and its reference
  function automatic void inject(input int mem, input int kind, input int row, input int col,
                                 input int bit_index, input int value);
    int status;
    status = u_collars.inject(mem, kind, row, col, bit_index, value);
    check(status >= 0, $sformatf("inject into memory %0d", mem));
    status =
        sc_mbist_mem_inject_fault(ref_handle[mem], kind, row, col, bit_index, value, 0, 0, 0, 0, 0);
    check(status >= 0, $sformatf("inject into reference %0d", mem));
  endfunction

  // Build the fuse record of four repair words with the model
  function automatic void program_fuse(input longint repairs[NUM_MEMS]);
    sc_mbist_fuse_build(repairs, fuse_words);
  endfunction

  // Expected outcome from the model's run control: run 1, the repair decision
  // of each memory, the soft repair and the verify run, or an abort after
  // abort_after operations
  int exp_verify_select;

  function automatic void model_expect(input int select, input longint initial_repair[NUM_MEMS],
                                       input longint abort_after = -1);
    int status;
    int mem, row, col, element, op;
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
        abort_after
    );
    check(status >= 0, "model run");
    exp_verify_select = sc_mbist_session_verify_select();
    for (int m = 0; m < NUM_MEMS; m++) begin
      exp_count[m] = sc_mbist_session_fail_count(m);
      exp_verify_count[m] = sc_mbist_session_verify_count(m);
      exp_overflow[m] = sc_mbist_session_overflow(m);
      exp_new[m] = sc_mbist_session_new_repair(m);
      exp_repair[m] = sc_mbist_session_repair(m);
      exp_result[m] = mem_result_e'(sc_mbist_session_result(m));
    end
    exp_fails.delete();
    for (longint i = 0; i < sc_mbist_session_fail_words(); i++) begin
      void'(sc_mbist_session_fail(i, mem, row, col, mask, element, op));
      exp_fails.push_back('{mem: mem_index_t'(mem), row: row_t'(row), col: col_t'(col),
                          mask: mem_data_t'(mask), element: element_index_t'(element),
                          op: op_index_t'(op)});
    end
  endfunction

  // One APB transfer on page 0
  task automatic apb(input bit write, input mb_word_t word, input apb_data_t wdata,
                     output apb_data_t rdata, output bit error);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_WIDTH'(word) << APB_WORD_LSB;
    pwdata  = wdata;
    @(posedge clk);
    #1;
    penable = 1'b1;
    while (!pready) begin
      @(posedge clk);
      #1;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input mb_word_t word, input apb_data_t wdata, input bit refused = 0);
    apb_data_t rdata;
    bit error;
    apb(1'b1, word, wdata, rdata, error);
    check(error == refused, $sformatf(
          "write of word %02h %0s", word, refused ? "not refused" : "refused"));
  endtask

  task automatic reg_read(input mb_word_t word, output apb_data_t rdata);
    bit error;
    apb(1'b0, word, '0, rdata, error);
    check(!error, $sformatf("read of word %02h refused", word));
  endtask

  // Read the status, results, counts and repair words
  task automatic read_status();
    apb_data_t data;
    apb_data_t high;
    reg_read(MB_STATUS, data);
    busy    = data[MB_STATUS_BUSY];
    done    = data[MB_STATUS_DONE];
    fail    = data[MB_STATUS_FAIL];
    aborted = data[MB_STATUS_ABORTED];
    verify  = data[MB_STATUS_VERIFY];
    refused = data[MB_STATUS_REFUSED];
    for (int m = 0; m < NUM_MEMS; m++) begin
      reg_read(MB_RESULT + mb_word_t'(m), data);
      result[m]     = mem_result_e'(data[MB_RESULT_RESULT+:3]);
      new_repair[m] = data[MB_RESULT_REPAIRED];
      overflow[m]   = data[MB_RESULT_OVERFLOW];
      reg_read(MB_FAIL_COUNT + mb_word_t'(m), data);
      count_run[m]    = data[15:0];
      count_verify[m] = data[31:16];
      reg_read(MB_REPAIR + mb_word_t'(2 * m), data);
      reg_read(MB_REPAIR + mb_word_t'(2 * m + 1), high);
      repair_reg[m]   = repair_t'({high[MB_REPAIR_HI_WIDTH-1:0], data});
      staged_valid[m] = high[MB_REPAIR_HI_PENDING];
    end
    reg_read(MB_FUSE_STATUS, data);
    fuse_status    = fuse_status_e'(data[1:0]);
    fuse_crc_error = data[MB_FUSE_STATUS_CRC];
  endtask

  task automatic read_result(input int mem);
    apb_data_t data;
    reg_read(MB_RESULT + mb_word_t'(mem), data);
    result[mem] = mem_result_e'(data[MB_RESULT_RESULT+:3]);
    reg_read(MB_STATUS, data);
    busy   = data[MB_STATUS_BUSY];
    verify = data[MB_STATUS_VERIFY];
  endtask

  // Write the run configuration and the user algorithm
  task automatic configure();
    apb_data_t data;
    data = '0;
    data[MB_CONFIG_SELECT+:NUM_MEMS] = mem_select;
    data[MB_CONFIG_ALGORITHM+:3] = algorithm;
    data[MB_CONFIG_BACKGROUND+:2] = background;
    data[MB_CONFIG_ROW_FAST] = row_fast;
    data[MB_CONFIG_ADDR_DOWN] = addr_down;
    data[MB_CONFIG_REPAIR_EN] = repair_en;
    reg_write(MB_CONFIG, data);
    reg_write(MB_RETENTION, apb_data_t'(retention));
    reg_write(MB_WATCHDOG, apb_data_t'(watchdog));
    reg_write(MB_QUIESCE_TIMEOUT, apb_data_t'(quiesce_timeout));
    if (algorithm == ALG_USER) begin
      reg_write(MB_USER_COUNT, apb_data_t'(user.count));
      for (int e = 0; e < int'(user.count); e++) begin
        reg_write(MB_USER_ELEMENT + mb_word_t'(e), apb_data_t'(user.elements[e]));
      end
    end
  endtask

  // Compare results, counts and repair words with the expected ones
  task automatic check_run(input bit counts_too);
    int shown = 0;
    read_status();
    if (counts_too) begin
      check(rtl_fails.size() == exp_fails.size(), $sformatf(
            "%0d fail words into the analyzers, model %0d", rtl_fails.size(), exp_fails.size()));
      for (int i = 0; i < rtl_fails.size() && i < exp_fails.size(); i++) begin
        if (rtl_fails[i] != exp_fails[i] && shown < 5) begin
          check(0, $sformatf("fail word %0d: %p, model %p", i, rtl_fails[i], exp_fails[i]));
          shown++;
        end
      end
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      check(result[m] == exp_result[m], $sformatf(
            "memory %0d result %0s, expected %0s", m, result[m].name(), exp_result[m].name()));
      if (counts_too) begin
        check(int'(count_run[m]) == exp_count[m], $sformatf(
              "memory %0d run 1 fails %0d, expected %0d", m, count_run[m], exp_count[m]));
        check(int'(count_verify[m]) == exp_verify_count[m], $sformatf(
              "memory %0d verify fails %0d, expected %0d", m, count_verify[m], exp_verify_count[m]
              ));
        check(longint'(repair[m]) == exp_repair[m], $sformatf(
              "memory %0d repair word %09h, expected %09h", m, repair[m], exp_repair[m]));
        check(repair_reg[m] == repair[m], $sformatf("memory %0d repair register", m));
        check(int'(new_repair[m]) == exp_new[m], $sformatf("memory %0d new repair flag", m));
        check(int'(overflow[m]) == (exp_overflow[m] != 0 && mem_select[m]), $sformatf(
              "memory %0d overflow flag", m));
      end
    end
    check(fail == any_fault_result(), "status FAIL");
    check(fault == any_fault_result(), "fault line");
  endtask

  function automatic bit any_fault_result();
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (exp_result[m] == MEM_FAIL || exp_result[m] == MEM_ABORTED_FAILS) return 1;
    end
    return 0;
  endfunction

  // Reset both domains and wait for the fuse load
  task automatic power_on();
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    por_n = 1'b1;
    rst_n = 1'b1;
    wait_fuse();
  endtask

  task automatic wait_fuse();
    apb_data_t data;
    int n = 0;
    do begin
      reg_read(MB_FUSE_STATUS, data);
      n++;
    end while (fuse_status_e'(data[1:0]) == FUSE_READING && n < 1000);
    fuse_status    = fuse_status_e'(data[1:0]);
    fuse_crc_error = data[MB_FUSE_STATUS_CRC];
    check(fuse_status != FUSE_READING, "fuse load did not end");
  endtask

  task automatic clear_monitor();
    op_count = 0;
    op_first = -1;
    op_last = -1;
    grant_rise = -1;
    irq_rise = -1;
    for (int m = 0; m < NUM_MEMS; m++) mem_ops[m] = 0;
    rtl_fails.delete();
  endtask

  // Start a run from the register or the pin
  task automatic start_run(input bit by_pin = 0);
    apb_data_t ctrl;
    configure();
    clear_monitor();
    ctrl = '0;
    ctrl[MB_CTRL_IRQ_EN] = 1'b1;
    if (by_pin) begin
      reg_write(MB_CTRL, ctrl);
      @(posedge clk);
      #1;
      mbist_start = 1'b1;
    end else begin
      ctrl[MB_CTRL_START] = 1'b1;
      reg_write(MB_CTRL, ctrl);
    end
    $display("[%0d] %0s: run started (select %b, %0s, %0s)", cycle, test_name, mem_select,
             algorithm.name(), by_pin ? "pin" : "register");
  endtask

  // Wait for the interrupt, then check DONE
  task automatic wait_done();
    longint n = 0;
    while (!irq && n < RUN_LIMIT) begin
      @(posedge clk);
      n++;
    end
    #1;
    mbist_start = 1'b0;
    check(irq, "no interrupt at the end of the run");
    read_status();
    check(done, "DONE not set after the interrupt");
    $display("[%0d] %0s: run done", cycle, test_name);
    reg_write(MB_IRQ, apb_data_t'(1) << MB_IRQ_DONE);
    wait_cycles(2);
    check(!irq, "interrupt cleared");
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_until_fail(input int mem);
    longint n = 0;
    do begin
      read_result(mem);
      n++;
    end while (result[mem] != MEM_FAIL && n < RUN_LIMIT / 16);
  endtask

  task automatic wait_verify();
    longint n = 0;
    do begin
      read_result(0);
      n++;
    end while (!verify && n < RUN_LIMIT / 16);
    check(verify, "verify run did not start");
  endtask

  task automatic pulse_ctrl(input int field);
    apb_data_t ctrl;
    ctrl = '0;
    ctrl[MB_CTRL_IRQ_EN] = 1'b1;
    ctrl[field] = 1'b1;
    reg_write(MB_CTRL, ctrl);
  endtask

  // Common end-of-run checks of the path
  task automatic check_released();
    check(!occ_req, "path request still high after done");
    check(test_select == '0, "test select high after done");
    check(!busy, "busy after done");
  endtask

  // Tests
  longint no_repair[NUM_MEMS] = '{default: 0};

  task automatic test_fault_free();
    longint ops;
    longint ops_mem;
    power_on();
    check(fuse_status == FUSE_BLANK, "blank box status");
    model_expect(ALL_MEMS, no_repair);
    start_run();
    wait_done();
    check_released();
    check_run(1);
    check(!fault, "fault line after a passing run");
    ops = sc_mbist_stream_ops(ALL_MEMS, int'(algorithm), int'(background), int'(row_fast),
                              int'(addr_down));
    check(op_count == ops, $sformatf("%0d operations, model %0d", op_count, ops));
    check(op_last - op_first + 1 == ops, $sformatf(
          "operations span %0d cycles, model %0d", op_last - op_first + 1, ops));
    for (int m = 0; m < NUM_MEMS; m++) begin
      ops_mem = sc_mbist_stream_ops(1 << m, int'(algorithm), int'(background), int'(row_fast),
                                    int'(addr_down));
      check(mem_ops[m] == ops_mem, $sformatf(
            "memory %0d: %0d operations, model %0d", m, mem_ops[m], ops_mem));
      check(ops_mem == 10 * sc_mbist_words(m), $sformatf("memory %0d: March C- is 10N", m));
    end
    check(op_first - grant_rise == FIRST_OP_LATENCY, $sformatf(
          "first operation %0d cycles after the grant", op_first - grant_rise));
    check(irq_rise - op_last == done_latency(), $sformatf(
          "interrupt %0d cycles after the last operation, specified %0d",
          irq_rise - op_last,
          done_latency()
          ));
    $display("%0s: %0d operations in %0d cycles from grant to interrupt", test_name, ops,
             irq_rise - grant_rise);
  endtask

  task automatic test_keyon_repair();
    longint fuse_repair[NUM_MEMS] = '{default: 0};
    longint parsed[NUM_MEMS];
    fuse_repair[1] = sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0);
    program_fuse(fuse_repair);
    check(sc_mbist_fuse_parse(fuse_words, parsed) >= 0, "model parses the record");
    power_on();
    check(fuse_status == FUSE_LOADED, "programmed box loaded");
    check(longint'(repair[1]) == fuse_repair[1], "fuse repair word in use");
    inject(1, FAULT_STUCK_AT, 100, 3, 5, 1);
    model_expect(ALL_MEMS, fuse_repair);
    check(exp_result[1] == MEM_REPAIRED, "model expects a repair");
    start_run(1);
    wait_done();
    check_released();
    check_run(1);
    check(!fault, "fault line after a repaired run");
  endtask

  task automatic test_overflow_fail();
    power_on();
    inject(2, FAULT_STUCK_AT, -1, -1, 3, 1);
    inject(2, FAULT_STUCK_AT, -1, -1, 7, 0);
    inject(2, FAULT_STUCK_AT, -1, -1, 11, 1);
    inject(0, FAULT_STUCK_AT, 5, 1, 2, 1);
    model_expect(ALL_MEMS, no_repair);
    check(exp_result[2] == MEM_FAIL && exp_overflow[2] != 0, "model expects an overflow");
    check(exp_result[0] == MEM_REPAIRED, "model repairs memory 0 beside the unrepairable one");
    start_run();
    wait_until_fail(2);
    check(result[2] == MEM_FAIL && busy, "FAIL latched while the run was busy");
    check(mem_ops[2] < sc_mbist_stream_ops(4, int'(algorithm), 0, 0, 0),
          "FAIL latched before the last operation of memory 2");
    wait_done();
    check_run(1);
    check(fault, "fault line after FAIL");
  endtask

  task automatic test_lw5_fuse_row();
    longint fuse_repair[NUM_MEMS] = '{default: 0};
    fuse_repair[0] = sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0);
    program_fuse(fuse_repair);
    power_on();
    // A cell of spare row 0, which stands in for row 37
    inject(0, FAULT_STUCK_AT, sc_mbist_rows(0), 2, 4, 1);
    model_expect(1, fuse_repair);
    mem_select = 4'b0001;
    start_run();
    wait_done();
    check_run(1);
    check(exp_count[0] != 0, "model sees the field fail");
    check(result[0] == MEM_REPAIRED, "memory 0 repaired");
  endtask

  task automatic test_faulty_spare();
    power_on();
    inject(3, FAULT_STUCK_AT, 10, 1, 0, 1);
    inject(3, FAULT_STUCK_AT, sc_mbist_rows(3), -1, 9, 1);
    mem_select = 4'b1000;
    model_expect(8, no_repair);
    check(exp_result[3] == MEM_FAIL && exp_verify_count[3] != 0, "model expects a failing verify");
    start_run();
    wait_done();
    check_run(1);
    check(fault, "fault line after a failing verify");
  endtask

  task automatic test_fuse_blank();
    for (int k = 0; k < FUSE_WORDS; k++) fuse_words[k] = 0;
    power_on();
    check(fuse_status == FUSE_BLANK, "blank status");
    check(!fuse_crc_error, "no CRC error on a blank box");
    for (int m = 0; m < NUM_MEMS; m++) check(repair[m] == '0, "no repair from a blank box");
    wait_cycles(2);
    check(!fault, "no fault line on a blank box");
  endtask

  task automatic test_fuse_corrupt();
    longint fuse_repair[NUM_MEMS] = '{default: 0};
    longint parsed[NUM_MEMS];
    fuse_repair[2] = sc_mbist_repair_make(1, 5, 1, 9, 1, 3, 0, 0);
    program_fuse(fuse_repair);
    fuse_words[3] ^= 16'h0100;
    check(sc_mbist_fuse_parse(fuse_words, parsed) < 0 || parsed[2] != fuse_repair[2],
          "model rejects the record");
    power_on();
    check(fuse_status == FUSE_CRC_ERROR, "CRC error status");
    check(fuse_crc_error, "CRC error flag");
    for (int m = 0; m < NUM_MEMS; m++) check(repair[m] == '0, "no repair from a corrupt record");
    wait_cycles(2);
    check(fault, "fault line on a corrupt record");
  endtask

  task automatic test_wake_overflow();
    power_on();
    inject(0, FAULT_STUCK_AT, 5, 1, 2, 1);
    inject(2, FAULT_STUCK_AT, -1, -1, 3, 1);
    inject(2, FAULT_STUCK_AT, -1, -1, 7, 0);
    inject(2, FAULT_STUCK_AT, -1, -1, 11, 1);
    mem_select = 4'b0101;
    model_expect(5, no_repair);
    check(exp_overflow[2] != 0, "model expects an overflow");
    start_run();
    wait_until_fail(2);
    check(busy, "overflow seen during the run");
    wake_req = 1'b1;
    wait_done();
    wake_req = 1'b0;
    check_released();
    check(aborted, "aborted flag");
    check(result[2] == MEM_FAIL, "FAIL kept through the abort");
    check(result[0] == MEM_ABORTED_FAILS, "fails of memory 0 reported under the abort");
    check(fault, "fault line");
    check(op_last < op_first + sc_mbist_stream_ops(5, int'(algorithm), 0, 0, 0) - 1,
          "run stopped early");
  endtask

  task automatic test_wake_fails();
    power_on();
    inject(0, FAULT_STUCK_AT, 5, 1, 2, 1);
    mem_select = 4'b0011;
    start_run();
    begin
      apb_data_t data;
      do reg_read(MB_FAIL_COUNT, data); while (data[15:0] == 0);
    end
    wake_req = 1'b1;
    wait_done();
    wake_req = 1'b0;
    check_released();
    check(aborted, "aborted flag");
    check(result[0] == MEM_ABORTED_FAILS, $sformatf("memory 0 %0s", result[0].name()));
    check(result[1] == MEM_ABORTED, $sformatf("memory 1 %0s", result[1].name()));
    check(fault, "fault line after fails under an abort");
  endtask

  task automatic test_wake_verify();
    power_on();
    inject(1, FAULT_STUCK_AT, 100, 3, 5, 1);
    mem_select = 4'b0011;
    model_expect(3, no_repair);
    check(exp_result[1] == MEM_REPAIRED, "model expects a repair");
    start_run();
    wait_verify();
    wait_cycles(100);
    wake_req = 1'b1;
    wait_done();
    wake_req = 1'b0;
    check_released();
    check(aborted, "aborted flag");
    check(result[0] == MEM_PASS, $sformatf("memory 0 %0s", result[0].name()));
    check(result[1] == MEM_ABORTED_FAILS, $sformatf("memory 1 %0s", result[1].name()));
    check(int'(count_run[1]) == exp_count[1], "run 1 fail count kept");
    check(fault, "fault line after an unverified repair");
  endtask

  task automatic test_quiesce_timeout();
    power_on();
    stub_mode = STUB_NO_ACK;
    quiesce_timeout = 16'd40;
    mem_select = 4'b0110;
    start_run();
    wait_done();
    check_released();
    check(!occ_held, "path handed back");
    check(aborted, "aborted flag");
    check(op_count == 0, "no operation without the acknowledge");
    for (int m = 0; m < NUM_MEMS; m++) begin
      check(result[m] == ((m == 1 || m == 2) ? MEM_ABORTED : MEM_NOT_RUN), $sformatf(
            "memory %0d %0s", m, result[m].name()));
    end
    check(!fault, "no fault line for an abort without fails");
  endtask

  task automatic test_refused();
    power_on();
    stub_mode = STUB_REFUSE;
    start_run();
    wait_done();
    check_released();
    check(refused, "refused flag");
    check(op_count == 0, "no operation when refused");
    for (int m = 0; m < NUM_MEMS; m++) check(result[m] == MEM_NOT_RUN, "no result when refused");
    check(!fault, "no fault line for a refusal");
    pulse_ctrl(MB_CTRL_CLEAR);
    read_status();
    check(!refused, "refused flag cleared");
  endtask

  task automatic test_core_reset();
    longint kept;
    power_on();
    inject(1, FAULT_STUCK_AT, 100, 3, 5, 1);
    mem_select = 4'b0010;
    model_expect(2, no_repair);
    start_run();
    wait_done();
    check_run(1);
    kept = longint'(repair[1]);
    check(result[1] == MEM_REPAIRED, "memory 1 repaired");

    // Reset the core alone while the repaired memory is in use
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
    check(longint'(repair[1]) == kept, "repair word kept through a core reset");
    read_status();
    check(repair_reg[1] == repair[1], "repair register kept through a core reset");
    check(result[1] == MEM_NOT_RUN, "results reset with the core");
    check(parity_error == '0, "no parity error after a core reset");

    // The kept repair covers the fail in the next run
    exp_repair[1] = kept;
    model_expect(2, '{0, kept, 0, 0});
    check(exp_result[1] == MEM_PASS, "model passes with the kept repair");
    start_run();
    wait_done();
    check_run(1);
  endtask

  task automatic test_staged_write();
    longint staged_word;
    power_on();
    mem_select  = 4'b0001;
    staged_word = sc_mbist_repair_make(0, 0, 1, 7, 0, 0, 1, 9);
    start_run();
    wait_cycles(200);
    read_status();
    check(busy, "run in progress");
    reg_write(MB_REPAIR + 4, apb_data_t'(staged_word));
    reg_write(MB_REPAIR + 5, apb_data_t'(staged_word >> 32));
    read_status();
    check(staged_valid[2], "staged word pending");
    check(repair[2] == '0, "staged word not applied during the run");
    wait_done();
    check(repair[2] == '0, "staged word not applied at the end of the run");
    mem_select = 4'b0100;
    model_expect(4, '{0, 0, staged_word, 0});
    start_run();
    wait_cycles(20);
    check(longint'(repair[2]) == staged_word, "staged word applied at the run start");
    read_status();
    check(!staged_valid[2], "staged word taken");
    wait_done();
    check_run(1);
  endtask

  task automatic set_user(input int count, input int elements[MBIST_MAX_ELEMENTS]);
    user = '0;
    user.count = 4'(count);
    for (int e = 0; e < MAX_ELEMENTS; e++) user.elements[e] = march_element_t'(elements[e]);
    sc_mbist_user_set(count, elements);
    algorithm = ALG_USER;
  endtask

  function automatic int encode(input bit down, input bit pause, input int count, input int ops);
    return (int'(pause) << 17) | (int'(down) << 16) | (count << 12) | ops;
  endfunction

  task automatic test_user_algorithm();
    int elements[MBIST_MAX_ELEMENTS] = '{default: 0};
    longint ops;
    int verify_select;
    // up(w1); down(r1, w0, r0); up(r0, w1); down(r1)
    elements[0] = encode(0, 0, 1, 'b11);
    elements[1] = encode(1, 0, 3, 'b00_10_01);
    elements[2] = encode(0, 0, 2, 'b11_00);
    elements[3] = encode(1, 0, 1, 'b01);
    set_user(4, elements);
    background = BG_ROW_STRIPE;
    row_fast   = 1'b1;
    power_on();
    inject(2, FAULT_STUCK_AT, 33, 2, 17, 0);
    inject(3, FAULT_TRANSITION, 4, 0, 40, 1);
    model_expect(ALL_MEMS, no_repair);
    start_run();
    wait_done();
    check_run(1);
    // Run 1 over every memory, then the verify run over the repaired ones
    ops = sc_mbist_stream_ops(ALL_MEMS, int'(ALG_USER), int'(background), 1, 0);
    verify_select = 0;
    for (int m = 0; m < NUM_MEMS; m++) verify_select |= exp_new[m] << m;
    check(verify_select == 'b1100, "model repairs memories 2 and 3");
    ops += sc_mbist_stream_ops(verify_select, int'(ALG_USER), int'(background), 1, 0);
    check(op_count == ops, $sformatf("%0d operations, model %0d", op_count, ops));
  endtask

  task automatic test_all_reads_fail();
    int elements[MBIST_MAX_ELEMENTS] = '{default: 0};
    longint ops;
    // up(w1); up(r0 x6): every read fails
    elements[0] = encode(0, 0, 1, 'b11);
    elements[1] = encode(0, 0, 6, 0);
    set_user(2, elements);
    mem_select = 4'b1001;
    power_on();
    model_expect(9, no_repair);
    check(exp_count[0] == 6 * sc_mbist_words(0) && exp_count[3] == 6 * sc_mbist_words(3),
          "model fails every read");
    start_run();
    wait_done();
    check_run(1);
    ops = sc_mbist_stream_ops(9, int'(ALG_USER), 0, 0, 0);
    check(op_count == ops && op_last - op_first + 1 == ops, "no stall with a fail on every read");
  endtask

  task automatic test_alarm();
    power_on();
    inject(0, FAULT_STUCK_AT, 5, 1, 2, 1);
    start_run();
    while (mem_ops[1] < 100) @(posedge clk);
    #1;
    alarm = 1'b1;
    wait_done();
    check_released();
    check(aborted, "aborted flag");
    for (int m = 0; m < NUM_MEMS; m++) begin
      check(result[m] != MEM_PASS && result[m] != MEM_REPAIRED, $sformatf(
            "memory %0d %0s under the alarm", m, result[m].name()));
    end
    check(result[0] == MEM_ABORTED_FAILS, "memory 0 failed before the alarm");
    check(fault, "fault line on the alarm");
  endtask

  task automatic test_stop();
    power_on();
    start_run();
    wait_cycles(300);
    pulse_ctrl(MB_CTRL_STOP);
    wait_done();
    check_released();
    check(aborted, "aborted flag");
    check(result[0] == MEM_ABORTED, "memory 0 aborted");
    check(result[3] == MEM_ABORTED, "memory 3 aborted");
    check(!fault, "no fault line for a stop without fails");
  endtask

  // A start during the fuse load waits for the loaded repair words
  task automatic test_start_fuse_load();
    longint fuse_repair[NUM_MEMS] = '{default: 0};
    fuse_repair[1] = sc_mbist_repair_make(1, 37, 0, 0, 1, 4, 0, 0);
    program_fuse(fuse_repair);
    fuse_wait = 40;
    inject(1, FAULT_STUCK_AT, 200, 1, 9, 0);
    model_expect(ALL_MEMS, fuse_repair);
    quiesce_timeout = 16'd4000;
    por_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(4);
    por_n = 1'b1;
    rst_n = 1'b1;
    begin
      apb_data_t data;
      reg_read(MB_FUSE_STATUS, data);
      check(fuse_status_e'(data[1:0]) == FUSE_READING, "fuse still reading at the start");
    end
    start_run();
    wait_done();
    check(fuse_status == FUSE_LOADED, "fuse loaded");
    check(!aborted, "run waited for the fuse load");
    check_run(1);
  endtask

  // Stage a repair word through the repair registers
  task automatic stage_repair(input int mem, input longint word);
    reg_write(MB_REPAIR + mb_word_t'(2 * mem), apb_data_t'(word));
    reg_write(MB_REPAIR + mb_word_t'(2 * mem + 1), apb_data_t'(word >> 32));
  endtask

  // Random fail maps of every kind, some from a fuse repair, some with faulty spares
  task automatic test_random_maps();
    longint initial_repair[NUM_MEMS];
    longint seed = 64'h5eed_0001;
    int maps = 0;
    int repaired = 0;
    int failed = 0;
    int runs_per_mem[NUM_MEMS] = '{6, 6, 10, 24};
    power_on();
    for (int m = 0; m < NUM_MEMS; m++) begin
      for (int k = 0; k < runs_per_mem[m]; k++) begin
        longint initial_word;
        int kind = k % 4;
        int fuse = (k / 4) % 2;
        int faulty = (k % 3) == 2;
        initial_word = tb_mbist_map_apply(m, kind, fuse, faulty, seed + longint'(maps),
                                          u_collars.model(m), ref_handle[m]);
        check(initial_word >= 0, "fail map applied");
        for (int n = 0; n < NUM_MEMS; n++) initial_repair[n] = longint'(repair[n]);
        initial_repair[m] = initial_word;
        stage_repair(m, initial_word);
        mem_select = NUM_MEMS'(1 << m);
        model_expect(1 << m, initial_repair);
        start_run();
        wait_done();
        check_run(1);
        maps++;
        if (exp_result[m] == MEM_REPAIRED) repaired++;
        if (exp_result[m] == MEM_FAIL) failed++;
        $display("%0s: memory %0d map %0d kind %0d fuse %0d faulty spares %0d: %0s", test_name, m,
                 k, kind, fuse, faulty, result[m].name());
      end
    end
    $display("%0s: %0d maps, %0d repaired, %0d failed", test_name, maps, repaired, failed);
    check(repaired > 0 && failed > 0, "maps give both outcomes");
  endtask

  // A sequencer held in its pause stops making progress: the watchdog aborts
  task automatic test_watchdog();
    longint quiet;
    power_on();
    algorithm  = ALG_CHECKERBOARD;
    retention  = 24'd300;
    watchdog   = 24'd64;
    mem_select = 4'b1000;

    // A pause longer than the watchdog is no stall
    model_expect(8, no_repair);
    start_run();
    wait_done();
    check_run(1);
    check(!aborted, "pause taken for a stall");

    // Hold the sequencer in its first pause
    start_run();
    while (op_count < longint'(sc_mbist_words(3))) @(posedge clk);
    repeat (4) @(posedge clk);
    force u_dut.u_core.u_seq.pause_left_r = '1;
    quiet = cycle;
    wait_done();
    release u_dut.u_core.u_seq.pause_left_r;
    check(aborted, "watchdog abort");
    check(result[3] == MEM_ABORTED, $sformatf("memory 3 %0s", result[3].name()));
    check(op_last < quiet, "no operation after the stall");
    check(irq_rise - op_last > 64 + 300, "watchdog waited for the pause and its limit");
    check_released();
  endtask

  // The functional side withdraws the acknowledge in mid-run
  task automatic test_ack_lost();
    longint lost;
    power_on();
    start_run();
    while (mem_ops[0] < 1000) @(posedge clk);
    #1;
    ack_drop = 1'b1;
    lost = cycle;
    wait_done();
    ack_drop = 1'b0;
    check(aborted, "abort on a lost acknowledge");
    check(op_last <= lost + 1, "operation after the acknowledge fell");
    check(result[0] == MEM_ABORTED && result[3] == MEM_ABORTED, "memories aborted");
    check_released();
  endtask

  // A wake request before the grant ends the run without an operation
  task automatic test_wake_quiesce();
    power_on();
    ack_delay = 40;
    start_run();
    wait_cycles(10);
    check(occ_req && !occ_grant, "request waiting for the acknowledge");
    wake_req = 1'b1;
    wait_done();
    wake_req = 1'b0;
    check(op_count == 0, "no operation after a wake in the handshake");
    check(aborted, "aborted flag");
    for (int m = 0; m < NUM_MEMS; m++) check(result[m] == MEM_ABORTED, "memory aborted");
    check(!fault, "no fault line");
    check_released();
    check(!occ_held, "path handed back");
  endtask

  // Single faults of every class under every built-in algorithm, one memory
  // and one part of the classes per test
  localparam int DETECT_CLASSES = 11;
  localparam int DETECT_PER_CLASS = 12;
  localparam int DETECT_ALGORITHMS = 4;
  localparam longint DETECT_SEED = 64'h5eed_0de7;
  localparam int DETECT_PARTS = 3;
  localparam int DETECT_PART_FIRST[DETECT_PARTS] = '{0, 4, 8};
  localparam int DETECT_PART_LAST[DETECT_PARTS] = '{3, 7, 10};

  // No march leaves a cell unwritten for longer than a whole March SS run,
  // and the checkerboard reads a cell one pass plus the pause after its write.
  // The retention faults hold a little longer than the first gap, and the
  // pause is set so that the second gap is a little longer than the hold,
  // with margins far above the few cycles by which the RTL reaches a pause
  // later than the model. The other classes do not depend on time, so their
  // runs use a short pause to keep the big memories fast.
  localparam longint DETECT_HOLD_MARGIN = 268;
  localparam longint DETECT_PAUSE_MARGIN = 356;
  localparam int DETECT_SHORT_RETENTION = 16;

  // The staged repair brings spare row 0 and spare IO 0 into use
  localparam int DETECT_SPARE_ROW_TARGET = 37;
  localparam int DETECT_SPARE_IO_TARGET = 21;

  int detect_mem = 3;

  function automatic longint detect_hold(input int mem);
    return longint'(sc_mbist_algorithm_ops_per_word(ALG_MARCH_SS)) * sc_mbist_words(mem) +
        DETECT_HOLD_MARGIN;
  endfunction

  function automatic int detect_retention(input int mem);
    return int'(detect_hold(mem) + DETECT_PAUSE_MARGIN - sc_mbist_words(mem));
  endfunction

  typedef struct {
    int kind;
    int row;
    int col;
    int bit_index;
    int value;
    int aggressor_row;
    int aggressor_col;
    int aggressor_bit;
    int aggressor_value;
    longint hold;
    int background;
    int row_fast;
    int addr_down;
    int place;
  } detect_fault_t;

  localparam int PLACE_MAIN = 0;
  localparam int PLACE_SPARE_ROW = 1;
  localparam int PLACE_SPARE_IO = 2;

  // Coupling pairs: same bit of neighbouring words in a row, neighbouring bits
  // where the row wraps from the last word to the next bit, neighbouring rows
  localparam int PAIR_NONE = 0;
  localparam int PAIR_ROW_WORDS = 1;
  localparam int PAIR_ROW_BITS = 2;
  localparam int PAIR_COLUMN = 3;

  string detect_class_names[DETECT_CLASSES] = '{
      "stuck-at",
      "transition",
      "address none",
      "address alias",
      "address multi",
      "inversion coupling",
      "idempotent coupling",
      "state coupling",
      "read destructive",
      "deceptive read",
      "retention"
  };
  string detect_algorithm_names[DETECT_ALGORITHMS] = '{
      "MATS+",
      "March C-",
      "March SS",
      "Checkerb."
  };
  string detect_place_names[3] = '{"main array", "spare row 0", "spare IO 0"};

  // Draw with splitmix64, so the faults do not depend on the simulator
  function automatic longint unsigned detect_next(inout longint unsigned state);
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic int detect_below(inout longint unsigned state, input int n);
    return int'(detect_next(state) % longint'(n));
  endfunction

  // A cell is live when the run reaches it: not a replaced row or bit, not an unused spare
  function automatic bit detect_live(input int row, input int bit_index);
    int rows = sc_mbist_rows(detect_mem);
    int width = sc_mbist_width(detect_mem);
    if (row == DETECT_SPARE_ROW_TARGET || row == rows + 1) return 0;
    if (bit_index == DETECT_SPARE_IO_TARGET || bit_index == width + 1) return 0;
    return row <= rows && bit_index <= width;
  endfunction

  // Draw one fault of a class at a live cell of the given place
  function automatic detect_fault_t detect_draw(inout longint unsigned state, input int cls,
                                                input int place);
    detect_fault_t f;
    int rows = sc_mbist_rows(detect_mem);
    int wpr = 1 << sc_mbist_col_bits(detect_mem);
    int width = sc_mbist_width(detect_mem);
    f = '{default: 0};
    f.kind = cls;
    f.place = place;

    // Pick the victim
    do begin
      f.row = detect_below(state, rows);
      f.bit_index = detect_below(state, width);
    end while (!detect_live(
        f.row, f.bit_index
    ));
    f.col = detect_below(state, wpr);
    if (place == PLACE_SPARE_ROW) f.row = rows;
    if (place == PLACE_SPARE_IO) f.bit_index = width;
    f.value = detect_below(state, 2);
    f.aggressor_value = detect_below(state, 2);
    if (cls == FAULT_RETENTION) f.hold = detect_hold(detect_mem);

    // Pick another live word, or a live physical neighbour
    if (cls == FAULT_ADDRESS_ALIAS || cls == FAULT_ADDRESS_MULTI) begin
      do begin
        f.aggressor_row = detect_below(state, rows);
        f.aggressor_col = detect_below(state, wpr);
      end while ((f.aggressor_row == f.row && f.aggressor_col == f.col) || !detect_live(
          f.aggressor_row, 0
      ));
    end
    if (cls >= FAULT_INVERSION && cls <= FAULT_STATE) begin
      int found;
      do begin
        found = sc_mbist_neighbour(
            detect_mem,
            f.row,
            f.col,
            f.bit_index,
            detect_below(
                state, 4
            ),
            f.aggressor_row,
            f.aggressor_col,
            f.aggressor_bit
        );
      end while (found == 0 || !detect_live(
          f.aggressor_row, f.aggressor_bit
      ));
    end
    return f;
  endfunction

  // Classify a coupling pair on the package geometry, independently of the model
  function automatic int detect_pair_kind(input detect_fault_t f);
    int wpr = 1 << GEOMETRY[detect_mem].col_bits;
    int victim_column = f.bit_index * wpr + f.col;
    int aggressor_column = f.aggressor_bit * wpr + f.aggressor_col;
    int step = aggressor_column - victim_column;
    if (f.row == f.aggressor_row && (step == 1 || step == -1)) begin
      return f.bit_index == f.aggressor_bit ? PAIR_ROW_WORDS : PAIR_ROW_BITS;
    end
    if (step == 0 && (f.aggressor_row - f.row == 1 || f.row - f.aggressor_row == 1)) begin
      return PAIR_COLUMN;
    end
    return PAIR_NONE;
  endfunction

  function automatic string detect_describe(input detect_fault_t f);
    string text;
    text = $sformatf(
        "memory %0d, %0s at (%0d, %0d, %0d) value %0d, %0s",
        detect_mem,
        detect_class_names[f.kind],
        f.row,
        f.col,
        f.bit_index,
        f.value,
        detect_place_names[f.place]
    );
    if (f.kind == FAULT_ADDRESS_ALIAS || f.kind == FAULT_ADDRESS_MULTI)
      text = {text, $sformatf(", aggressor word (%0d, %0d)", f.aggressor_row, f.aggressor_col)};
    if (f.kind >= FAULT_INVERSION && f.kind <= FAULT_STATE)
      text = {
        text,
        $sformatf(
            ", aggressor (%0d, %0d, %0d) value %0d",
            f.aggressor_row,
            f.aggressor_col,
            f.aggressor_bit,
            f.aggressor_value
        )
      };
    if (f.kind == FAULT_RETENTION) text = {text, $sformatf(", hold %0d", f.hold)};
    return {
      text,
      $sformatf(", background %0d, row-fast %0d, down %0d", f.background, f.row_fast, f.addr_down)
    };
  endfunction

  function automatic string detect_word(input fail_word_t word);
    return $sformatf(
        "(memory %0d, row %0d, col %0d, element %0d, op %0d, mask %h)",
        word.mem,
        word.row,
        word.col,
        word.element,
        word.op,
        word.mask
    );
  endfunction

  // Load the same contents and the fault into the memory behind the collar and the reference
  function automatic void detect_load(input detect_fault_t f, input longint contents);
    int handles[2] = '{u_collars.model(detect_mem), ref_handle[detect_mem]};
    foreach (handles[k]) begin
      sc_mbist_mem_reset(handles[k]);
      sc_mbist_mem_randomize(handles[k], contents);
      check(sc_mbist_mem_inject_fault(
            handles[k],
            f.kind,
            f.row,
            f.col,
            f.bit_index,
            f.value,
            f.aggressor_row,
            f.aggressor_col,
            f.aggressor_bit,
            f.aggressor_value,
            f.hold
            ) == 0, $sformatf("inject %0s", detect_describe(f)));
    end
  endfunction

  // Compare run 1 of one fault with the model: detection, count, fail words, first fail
  function automatic int detect_compare(input detect_fault_t f, input int alg,
                                        input apb_data_t first, input apb_data_t first_lo,
                                        input apb_data_t first_hi);
    int problems = 0;
    int rtl_detected = count_run[detect_mem] != 0;
    int model_detected = exp_count[detect_mem] != 0;
    string what = $sformatf("%0s, %0s", detect_describe(f), detect_algorithm_names[alg]);
    if (rtl_detected != model_detected) begin
      $display("MISMATCH %0s: expected %0s, seen %0s", what,
               model_detected ? "detected" : "not detected",
               rtl_detected ? "detected" : "not detected");
      problems++;
    end
    if (int'(count_run[detect_mem]) != exp_count[detect_mem]) begin
      $display("MISMATCH %0s: expected %0d failing reads, seen %0d", what, exp_count[detect_mem],
               count_run[detect_mem]);
      problems++;
    end
    if (rtl_fails.size() != exp_fails.size()) begin
      $display("MISMATCH %0s: expected %0d fail words, seen %0d", what, exp_fails.size(),
               rtl_fails.size());
      problems++;
    end
    for (int i = 0; i < rtl_fails.size() && i < exp_fails.size(); i++) begin
      if (rtl_fails[i] != exp_fails[i]) begin
        $display("MISMATCH %0s: fail word %0d expected %0s, seen %0s", what, i, detect_word(
                 exp_fails[i]), detect_word(rtl_fails[i]));
        problems++;
        break;
      end
    end
    if (first[MB_FIRST_VALID] != (exp_fails.size() != 0)) begin
      $display("MISMATCH %0s: first-fail valid %0d", what, first[MB_FIRST_VALID]);
      problems++;
    end else if (exp_fails.size() != 0) begin
      fail_word_t e = exp_fails[0];
      fail_word_t seen;
      seen.mem = mem_index_t'(first[MB_FIRST_MEM+:2]);
      seen.row = row_t'(first[MB_FIRST_ROW+:9]);
      seen.col = col_t'(first[MB_FIRST_COL+:3]);
      seen.element = element_index_t'(first[MB_FIRST_ELEMENT+:3]);
      seen.op = op_index_t'(first[MB_FIRST_OP+:3]);
      seen.mask = mem_data_t'({first_hi, first_lo});
      if (seen != e || first[MB_FIRST_VERIFY]) begin
        $display("MISMATCH %0s: first fail expected %0s, seen %0s", what, detect_word(e),
                 detect_word(seen));
        problems++;
      end
    end
    if (result[detect_mem] != exp_result[detect_mem] || fault != any_fault_result()) begin
      $display("MISMATCH %0s: expected result %0s, seen %0s with fault line %0d", what,
               exp_result[detect_mem].name(), result[detect_mem].name(), fault);
      problems++;
    end
    errors += problems;
    return problems;
  endfunction

  task automatic test_detection(input int mem, input int part);
    longint unsigned state = longint'(DETECT_SEED);
    longint repair_word;
    longint initial_repair[NUM_MEMS] = '{default: 0};
    int rtl_count[DETECT_ALGORITHMS][DETECT_CLASSES];
    int model_count[DETECT_ALGORITHMS][DETECT_CLASSES];
    int agree_count[DETECT_ALGORITHMS][DETECT_CLASSES];
    int pairs[4] = '{default: 0};
    bit same_geometry;
    int agree = 0;
    int compared = 0;
    int cases = 0;
    int status;
    longint started;
    apb_data_t first;
    apb_data_t first_lo;
    apb_data_t first_hi;
    string line;
    int first_class = DETECT_PART_FIRST[part-1];
    int last_class = DETECT_PART_LAST[part-1];
    detect_mem = mem;
    same_geometry = sc_mbist_words(mem) == int'(GEOMETRY[mem].words);
    same_geometry &= sc_mbist_width(mem) == int'(GEOMETRY[mem].width);
    same_geometry &= sc_mbist_col_bits(mem) == int'(GEOMETRY[mem].col_bits);
    check(same_geometry, "model geometry equals the package");
    if ($value$plusargs("seed=%d", status)) state = longint'(status);

    // Offset the seed by the memory, so memories 0 and 1 draw different faults
    state += longint'(mem);
    $display("%0s: memory %0d (%0d x %0d, %0d words per row), seed %0h, %0d faults per class",
             test_name, mem, sc_mbist_words(mem), sc_mbist_width(mem), 1 << sc_mbist_col_bits(mem),
             state, DETECT_PER_CLASS);
    $display("%0s: part %0d of %0d, classes %0s to %0s", test_name, part, DETECT_PARTS,
             detect_class_names[first_class], detect_class_names[last_class]);
    $display("%0s: retention pause %0d for the retention class, %0d otherwise, hold %0d",
             test_name, detect_retention(mem), DETECT_SHORT_RETENTION, detect_hold(mem));
    foreach (rtl_count[a, c]) begin
      rtl_count[a][c]   = 0;
      model_count[a][c] = 0;
      agree_count[a][c] = 0;
    end
    power_on();
    started = cycle;

    // Apply the repair that brings the spares into use
    repair_word =
        sc_mbist_repair_make(1, DETECT_SPARE_ROW_TARGET, 0, 0, 1, DETECT_SPARE_IO_TARGET, 0, 0);
    initial_repair[mem] = repair_word;
    stage_repair(mem, repair_word);
    mem_select = NUM_MEMS'(1 << mem);
    repair_en  = 1'b0;

    // Draw the faults of every class, so that each part sees those of a whole run
    for (int cls = 0; cls < DETECT_CLASSES; cls++) begin
      bit in_part = cls >= first_class && cls <= last_class;
      retention =
          retention_t'(cls == FAULT_RETENTION ? detect_retention(mem) : DETECT_SHORT_RETENTION);
      for (int i = 0; i < DETECT_PER_CLASS; i++) begin
        detect_fault_t f;
        int place = PLACE_MAIN;
        longint contents = longint'(detect_next(state));

        // Place one fault in six in a spare in use; address faults name whole words
        if (i % 6 == 5) begin
          place = (i % 12 == 11 && cls != FAULT_ADDRESS_NONE && cls != FAULT_ADDRESS_ALIAS &&
                   cls != FAULT_ADDRESS_MULTI) ? PLACE_SPARE_IO : PLACE_SPARE_ROW;
        end
        f = detect_draw(state, cls, place);
        f.background = i % 4;
        f.row_fast = (i / 4) % 2;
        f.addr_down = (i / 8) % 2;
        if (!in_part) continue;
        if (cls >= FAULT_INVERSION && cls <= FAULT_STATE) begin
          int kind = detect_pair_kind(f);
          pairs[kind]++;
          check(kind != PAIR_NONE, $sformatf("not a physical neighbour: %0s", detect_describe(f)));
        end

        for (int alg = 0; alg < DETECT_ALGORITHMS; alg++) begin
          int problems;
          algorithm  = algorithm_e'(alg);
          background = background_e'(f.background);
          row_fast   = 1'(f.row_fast);
          addr_down  = 1'(f.addr_down);
          detect_load(f, contents);
          model_expect(1 << mem, initial_repair);
          pulse_ctrl(MB_CTRL_CLEAR);
          start_run();
          wait_done();

          // Stop at a run that never ends, so that a hang costs one run limit, not one per run
          if (!done) begin
            check(0, $sformatf(
                  "run did not end: %0s, %0s", detect_describe(f), detect_algorithm_names[alg]));
            return;
          end
          read_status();
          check(longint'(repair[mem]) == repair_word, "repair word in use");
          check(!verify && !aborted, "run 1 alone, not aborted");
          reg_read(MB_FIRST_FAIL, first);
          reg_read(MB_FIRST_FAIL_MASK_LO, first_lo);
          reg_read(MB_FIRST_FAIL_MASK_HI, first_hi);
          problems = detect_compare(f, alg, first, first_lo, first_hi);
          compared++;
          if (problems == 0) begin
            agree++;
            agree_count[alg][cls]++;
          end else begin
            cases++;
          end
          rtl_count[alg][cls] += count_run[mem] != 0;
          model_count[alg][cls] += exp_count[mem] != 0;
        end
      end
      if (in_part) $display("[%0d] %0s: %0s done", cycle, test_name, detect_class_names[cls]);
    end

    // Print the detection table, RTL beside model, then the agreeing runs
    $display("%0s: memory %0d, detected / injected per class, RTL | model", test_name, mem);
    line = $sformatf("  %-20s", "class");
    for (int a = 0; a < DETECT_ALGORITHMS; a++)
      line = {line, $sformatf(" %15s", detect_algorithm_names[a])};
    $display("%0s", line);
    for (int c = first_class; c <= last_class; c++) begin
      line = $sformatf("  %-20s", detect_class_names[c]);
      for (int a = 0; a < DETECT_ALGORITHMS; a++) begin
        line = {
          line,
          $sformatf(
              "   %2d/%2d | %2d/%2d",
              rtl_count[a][c],
              DETECT_PER_CLASS,
              model_count[a][c],
              DETECT_PER_CLASS
          )
        };
      end
      $display("%0s", line);
    end
    $display("%0s: memory %0d, runs agreeing with the model / runs per class", test_name, mem);
    for (int c = first_class; c <= last_class; c++) begin
      line = $sformatf("  %-20s", detect_class_names[c]);
      for (int a = 0; a < DETECT_ALGORITHMS; a++) begin
        line = {line, $sformatf(" %9d/%2d", agree_count[a][c], DETECT_PER_CLASS)};
      end
      $display("%0s", line);
    end

    // List the classes March SS misses; every static class must be detected
    line = "";
    for (int c = first_class; c <= last_class; c++) begin
      if (rtl_count[ALG_MARCH_SS][c] < DETECT_PER_CLASS) line = {line, " ", detect_class_names[c]};
      if (c != FAULT_RETENTION) begin
        check(rtl_count[ALG_MARCH_SS][c] == DETECT_PER_CLASS, $sformatf(
              "March SS detects %0d of %0d %0s faults",
              rtl_count[ALG_MARCH_SS][c],
              DETECT_PER_CLASS,
              detect_class_names[c]
              ));
      end
    end
    $display("%0s: memory %0d, March SS misses:%0s", test_name, mem, line == "" ? " none" : line);

    if (first_class <= FAULT_STATE && last_class >= FAULT_INVERSION) begin
      $display(
          "%0s: memory %0d, coupling pairs: %0d in a row across words, %0d across bits, %0d across rows",
          test_name, mem, pairs[PAIR_ROW_WORDS], pairs[PAIR_ROW_BITS], pairs[PAIR_COLUMN]);
    end

    // The hold lies between the gaps: only the pauses expose a retention fault
    if (last_class >= FAULT_RETENTION) begin
      check(rtl_count[ALG_CHECKERBOARD][FAULT_RETENTION] == DETECT_PER_CLASS,
            "checkerboard misses a retention fault");
      for (int a = 0; a < ALG_CHECKERBOARD; a++) begin
        check(model_count[a][FAULT_RETENTION] == 0, $sformatf(
              "%0s sees a retention fault without a pause", detect_algorithm_names[a]));
      end
    end

    $display(
        "%0s: memory %0d, %0d of %0d runs agree with the model, %0d mismatching cases, %0d cycles",
        test_name, mem, agree, compared, cases, cycle - started);
    check(compared == DETECT_ALGORITHMS * (last_class - first_class + 1) * DETECT_PER_CLASS,
          "every run compared");
  endtask

  // Memory ends under the shared analyzer: every memory fails in its first
  // and its last read, so the fail words of two memories meet at each switch
  localparam int SWITCH_SELECTS[4] = '{4'b1111, 4'b0101, 4'b1001, 4'b1010};
  localparam int SWITCH_WINDOW = 8;

  string geometry_names[NUM_MEMS] = '{"4096x32", "4096x32", "2048x24", "256x64"};

  // up(r0): the first operation of a memory is a read, the last one too
  task automatic set_read_only();
    int elements[MBIST_MAX_ELEMENTS] = '{default: 0};
    elements[0] = encode(0, 0, 1, 'b00);
    set_user(1, elements);
  endtask

  // Clear a memory and its reference: contents 0, no fault
  function automatic void clear_memory(input int mem);
    sc_mbist_mem_reset(u_collars.model(mem));
    sc_mbist_mem_reset(ref_handle[mem]);
  endfunction

  // Clear a memory, then place stuck cells at its first and last word
  function automatic void load_ends(input int mem, input int first_bit, input longint last_bits);
    int last_row = sc_mbist_rows(mem) - 1;
    int last_col = (1 << sc_mbist_col_bits(mem)) - 1;
    clear_memory(mem);
    inject(mem, FAULT_STUCK_AT, 0, 0, first_bit, 1);
    for (int b = 0; b < sc_mbist_width(mem); b++) begin
      if (last_bits[b]) inject(mem, FAULT_STUCK_AT, last_row, last_col, b, 1);
    end
  endfunction

  // Order of the memories in a selection, as the pairs that meet at a switch
  function automatic string switch_pairs(input int select);
    string text = "";
    int previous = -1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!select[m]) continue;
      if (previous >= 0)
        text = {
          text,
          $sformatf(" %0d>%0d (%0s>%0s)", previous, m, geometry_names[previous], geometry_names[m])
        };
      previous = m;
    end
    return text;
  endfunction

  // A fail in the last read of each memory and one in the first read of the next
  task automatic test_switch_fails();
    int runs = 0;
    power_on();
    for (int config_index = 0; config_index < 3; config_index++) begin
      for (int s = 0; s < 4; s++) begin
        int select = SWITCH_SELECTS[s];
        if (config_index == 2) begin
          algorithm = ALG_MARCH_C;
          addr_down = 1'b0;
        end else begin
          set_read_only();
          addr_down = 1'(config_index);
        end
        mem_select = NUM_MEMS'(select);
        for (int m = 0; m < NUM_MEMS; m++) begin
          if (select[m]) load_ends(m, (3 * m + 1) % sc_mbist_width(m), longint'(64'h5) << (2 * m));
        end
        model_expect(select, no_repair);
        for (int m = 0; m < NUM_MEMS; m++) begin
          if (select[m])
            check(exp_result[m] == MEM_REPAIRED, $sformatf("model repairs memory %0d", m));
        end
        $display("[%0d] %0s: %0s, %0s, switches%0s", cycle, test_name, algorithm.name(),
                 addr_down ? "descending" : "ascending", switch_pairs(select));
        stage_none();
        start_run();
        wait_done();
        check_released();
        check_run(1);
        check_quiet();
        check(
            op_count == sc_mbist_session_ops(0) + sc_mbist_session_ops(1), $sformatf(
            "%0d operations, model %0d", op_count, sc_mbist_session_ops(0) + sc_mbist_session_ops(1)
            ));
        runs++;
      end
    end
    $display("%0s: %0d runs, %0d fail words compared in the last", test_name, runs,
             exp_fails.size());
  endtask

  // No check of the memory BIST may fire at a switch between memories
  function automatic void check_quiet();
    check(parity_error == '0, $sformatf("check bits %b of the memory BIST set", parity_error));
  endfunction

  // Return the repair words to no repair before the next run
  task automatic stage_none();
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (repair[m] != '0) stage_repair(m, 0);
    end
  endtask

  // A wake request in each cycle around the switch from one memory to the next
  task automatic test_switch_abort();
    int pairs[3][2] = '{'{0, 1}, '{1, 2}, '{2, 3}};
    int runs = 0;
    power_on();
    set_read_only();
    for (int p = 0; p < 3; p++) begin
      int first = pairs[p][0];
      int second = pairs[p][1];
      int select = (1 << first) | (1 << second);
      int last_row = sc_mbist_rows(first) - 1;
      int last_col = (1 << sc_mbist_col_bits(first)) - 1;
      longint first_ops = sc_mbist_stream_ops(1 << first, int'(ALG_USER), 0, 0, 0);
      mem_select = NUM_MEMS'(select);
      for (int run = 0; run < 4 * SWITCH_WINDOW + 2; run++) begin
        int offset = run / 2 - SWITCH_WINDOW;
        longint target;
        longint wake_cycle;

        // Every other run the first memory has no fail, so it passes once complete
        clear_memory(first);
        if (run % 2 == 0) inject(first, FAULT_STUCK_AT, last_row, last_col, 7, 1);
        clear_memory(second);
        inject(second, FAULT_STUCK_AT, 0, 0, 5, 1);
        stage_none();
        start_run();

        // Raise the wake request offset cycles after the last read of the first
        // memory, which stops the run after about first_ops + offset operations
        while (op_first < 0) @(posedge clk);
        target = op_first + first_ops - 3 + offset;
        while (cycle <= target) @(posedge clk);
        #1;
        wake_req   = 1'b1;
        wake_cycle = cycle;
        wait_done();
        wake_req = 1'b0;
        check_released();

        // The model runs the operations that the run issued, then the abort rule
        model_expect(select, no_repair, op_count);
        $display(
            "[%0d] %0s: memories %0d>%0d, wake %0d cycles after the last read, %0d and %0d operations (%0d after the wake): %0s %0s, model %0s %0s",
            cycle, test_name, first, second, offset, mem_ops[first], mem_ops[second],
            op_last - wake_cycle + 1, result[first].name(), result[second].name(),
            exp_result[first].name(), exp_result[second].name());
        check(aborted, "aborted flag");
        check(op_last <= wake_cycle + 2, $sformatf(
              "%0d operations after the wake request", op_last - wake_cycle + 1));
        check_run(1);
        check_quiet();
        runs++;
      end
    end
    $display("%0s: %0d aborts around a memory switch", test_name, runs);
  endtask

  // A fail word that names another memory than the one under analysis raises the analysis check
  task automatic test_analysis_check();
    bit seen = 0;
    bit analyzer_seen = 0;
    mem_index_t forced_mem;
    power_on();
    set_read_only();
    mem_select = 4'b0011;
    clear_memory(0);
    clear_memory(1);
    inject(1, FAULT_STUCK_AT, 20, 2, 6, 1);
    start_run();

    // Give the only fail word of memory 1 the index of memory 0 at the analyzer's input
    while (!(u_dut.u_core.u_bira.i_fail_valid && u_dut.u_core.u_bira.i_fail_mem == 1))
      @(negedge clk);
    check_quiet();
    force u_dut.u_core.u_bira.i_fail_mem = 0;
    #1;
    forced_mem = u_dut.u_core.u_bira.i_fail_mem;
    seen = parity_error[MB_CHECK_ANALYSIS];
    analyzer_seen = u_dut.u_core.u_bira.o_analysis_error;
    $display("[%0d] %0s: fail word of memory 1 at the analyzer given the index of memory %0d",
             cycle, test_name, forced_mem);
    @(negedge clk);
    release u_dut.u_core.u_bira.i_fail_mem;

    // The check must fire with the wrong word or within a few cycles of it
    repeat (8) begin
      seen |= parity_error[MB_CHECK_ANALYSIS];
      analyzer_seen |= u_dut.u_core.u_bira.o_analysis_error;
      @(negedge clk);
    end
    check(forced_mem == 0, "fail word index not forced");
    check(seen, $sformatf(
          "analysis check silent after a fail word of another memory (analyzer check output %0s)",
          analyzer_seen ? "raised" : "silent"
          ));
    wait_done();
    check_released();
    $display("%0s: analysis check %0s, memory 1 %0s with repair word %09h after its only fail word",
             test_name, seen ? "raised" : "silent", result[1].name(), repair[1]);
  endtask

  // An unrepairable memory keeps its fuse repair while the others are repaired and verified
  task automatic test_verify_split();
    longint fuse_repair[NUM_MEMS] = '{default: 0};
    longint ops;
    fuse_repair[0] = sc_mbist_repair_make(1, 77, 0, 0, 1, 30, 0, 0);
    program_fuse(fuse_repair);
    power_on();
    check(fuse_status == FUSE_LOADED, "programmed box loaded");
    inject(0, FAULT_STUCK_AT, -1, -1, 3, 1);
    inject(0, FAULT_STUCK_AT, -1, -1, 9, 0);
    inject(0, FAULT_STUCK_AT, -1, -1, 20, 1);
    inject(1, FAULT_STUCK_AT, 300, 6, 14, 0);
    inject(3, FAULT_STUCK_AT, 90, -1, -1, 1);
    model_expect(ALL_MEMS, fuse_repair);
    check(exp_result[0] == MEM_FAIL && exp_overflow[0] != 0, "model expects memory 0 to overflow");
    check(exp_repair[0] == fuse_repair[0], "model keeps the fuse repair of memory 0");
    check(
        exp_result[1] == MEM_REPAIRED && exp_result[2] == MEM_PASS && exp_result[3] == MEM_REPAIRED,
        "model repairs memories 1 and 3");
    check(exp_verify_select == 4'b1010, "model verifies memories 1 and 3");
    start_run();
    wait_done();
    check_released();
    check_run(1);
    check(!aborted, "run ended without an abort");
    check_quiet();
    check(longint'(repair[0]) == fuse_repair[0], "memory 0 keeps its fuse repair word");
    for (int m = 0; m < NUM_MEMS; m++) begin
      ops = sc_mbist_stream_ops(1 << m, int'(algorithm), 0, 0, 0);
      if (exp_verify_select[m]) ops *= 2;
      check(mem_ops[m] == ops, $sformatf(
            "memory %0d: %0d operations, model %0d with the verify run over memories %b",
            m,
            mem_ops[m],
            ops,
            exp_verify_select[3:0]
            ));
    end
    check(fault, "fault line after FAIL");
  endtask

  // Bounds of a flop flipped while idle, in edges after the flip: the path
  // request, STATUS.BUSY and the sequencer's busy flag are low again by the
  // first, and the sequencer's check error is set at the first
  localparam int FLIP_CLEAR_BOUND = 1;
  localparam int FLIP_CHECK_EDGE = 1;
  localparam int FLIP_WATCH_EDGES = 32;

  typedef enum int {
    FLIP_CTL_REQUEST,
    FLIP_CTL_BUSY,
    FLIP_SEQ_STATE
  } idle_flip_e;

  // Flip one run control or sequencer flop at a falling edge while both are
  // idle, then watch the path request, the busy flags, the check error and
  // the collar ports for a number of edges. A flag that is never low again
  // in the window reads as edge 0.
  task automatic flip_idle(input idle_flip_e target, output int request_low, output int busy_low,
                           output int seq_busy_low, output int check_edge, output bit quiet);
    bit request_at_flip;
    bit busy_at_flip;
    bit seq_busy_at_flip;
    request_low  = 0;
    busy_low     = 0;
    seq_busy_low = 0;
    check_edge   = 0;
    quiet        = 1'b1;

    // Flip the flop while every unit is idle
    @(negedge clk);
    check(u_dut.u_core.u_ctl.state_r == CTL_IDLE && u_dut.u_core.u_seq.state_r == SEQ_IDLE,
          "run control and sequencer idle before the flip");
    check(!occ_req && !occ_held && !u_dut.u_core.u_ctl.o_busy,
          "no request and no busy flag before the flip");
    $assertoff;
    unique case (target)
      FLIP_CTL_REQUEST: u_dut.u_core.u_ctl.request_r = ~u_dut.u_core.u_ctl.request_r;
      FLIP_CTL_BUSY: u_dut.u_core.u_ctl.busy_r = ~u_dut.u_core.u_ctl.busy_r;
      default: u_dut.u_core.u_seq.state_r = seq_state_e'(u_dut.u_core.u_seq.state_r ^ 3'b010);
    endcase
    #1;
    request_at_flip  = occ_req;
    busy_at_flip     = u_dut.u_core.u_ctl.o_busy;
    seq_busy_at_flip = u_dut.u_core.u_seq.state_r != SEQ_IDLE;
    $display("[%0d] %0s: %0s flipped, request %b, busy %b, sequencer state %b", cycle, test_name,
             target.name(), request_at_flip, busy_at_flip, u_dut.u_core.u_seq.state_r);
    check(request_at_flip || busy_at_flip || seq_busy_at_flip, "the flip reached no flag");

    // Note the first edge at which each flag is low again for good
    for (int edge_index = 1; edge_index <= FLIP_WATCH_EDGES; edge_index++) begin
      @(posedge clk);
      #1;
      if (occ_req) request_low = 0;
      else if (request_low == 0) request_low = edge_index;
      if (u_dut.u_core.u_ctl.o_busy) busy_low = 0;
      else if (busy_low == 0) busy_low = edge_index;
      if (u_dut.u_core.u_seq.o_busy || u_dut.u_core.u_seq.state_r != SEQ_IDLE) seq_busy_low = 0;
      else if (seq_busy_low == 0) seq_busy_low = edge_index;
      if (check_edge == 0 && parity_error[MB_CHECK_SEQ]) check_edge = edge_index;
      if (occ_grant || test_req.enable || test_select != '0 || irq) quiet = 1'b0;
    end
    $asserton;
    $display("%0s: request low at edge %0d, busy low at edge %0d, sequencer idle at edge %0d",
             test_name, request_low, busy_low, seq_busy_low);
    $display("%0s: sequencer check error at edge %0d", test_name, check_edge);
  endtask

  // STATUS and the results read as after the reset, and a run that follows
  // passes against the model
  task automatic check_flip_clean();
    read_status();
    check(!busy && !done && !aborted && !refused && !verify, "STATUS changed by the flip");
    for (int m = 0; m < NUM_MEMS; m++) begin
      check(result[m] == MEM_NOT_RUN, $sformatf("memory %0d %0s after the flip", m, result[m].name()
            ));
    end
    mem_select = 4'b1000;
    model_expect(8, no_repair);
    start_run();
    wait_done();
    check_released();
    check_run(1);
  endtask

  // The path request of the run control flipped high while idle
  task automatic test_idle_request_flip();
    int request_low;
    int busy_low;
    int seq_busy_low;
    int check_edge;
    bit quiet;
    power_on();
    wait_cycles(8);
    flip_idle(FLIP_CTL_REQUEST, request_low, busy_low, seq_busy_low, check_edge, quiet);
    check(request_low > 0 && request_low <= FLIP_CLEAR_BOUND, $sformatf(
          "path request low first at edge %0d after the flip, bound %0d",
          request_low,
          FLIP_CLEAR_BOUND
          ));
    check(busy_low > 0 && busy_low <= FLIP_CLEAR_BOUND, $sformatf(
          "busy low first at edge %0d after the flip, bound %0d", busy_low, FLIP_CLEAR_BOUND));
    check(quiet, "grant, operation or interrupt after the flip");
    check(!occ_held, "clock controller stub still holds the path");
    check_flip_clean();
  endtask

  // The busy flag behind STATUS.BUSY flipped high while idle
  task automatic test_idle_busy_flip();
    int request_low;
    int busy_low;
    int seq_busy_low;
    int check_edge;
    bit quiet;
    power_on();
    wait_cycles(8);
    flip_idle(FLIP_CTL_BUSY, request_low, busy_low, seq_busy_low, check_edge, quiet);
    check(busy_low > 0 && busy_low <= FLIP_CLEAR_BOUND, $sformatf(
          "busy low first at edge %0d after the flip, bound %0d", busy_low, FLIP_CLEAR_BOUND));
    check(request_low == 1, "path request raised by the flip");
    check(quiet, "grant, operation or interrupt after the flip");
    check_flip_clean();
  endtask

  // The sequencer state flipped from idle to an illegal code: back to idle
  // with the check error set, so the alarm is raised
  task automatic test_seq_state_flip();
    int request_low;
    int busy_low;
    int seq_busy_low;
    int check_edge;
    bit quiet;
    power_on();
    wait_cycles(8);
    flip_idle(FLIP_SEQ_STATE, request_low, busy_low, seq_busy_low, check_edge, quiet);
    check(seq_busy_low > 0 && seq_busy_low <= FLIP_CLEAR_BOUND, $sformatf(
          "sequencer busy or out of idle until edge %0d after the flip, bound %0d",
          seq_busy_low,
          FLIP_CLEAR_BOUND
          ));
    check(check_edge == FLIP_CHECK_EDGE, $sformatf(
          "sequencer check error first at edge %0d after the flip, expected %0d",
          check_edge,
          FLIP_CHECK_EDGE
          ));
    check(request_low == 1 && busy_low == 1, "path request or busy raised by the flip");
    check(quiet, "grant, operation or interrupt after the flip");
    check_flip_clean();
  endtask

  int detect_mem_arg;
  int detect_part_arg;
  bit detect_found;

  initial begin
    for (int m = 0; m < NUM_MEMS; m++) ref_handle[m] = sc_mbist_mem_create(m);
    for (int k = 0; k < FUSE_WORDS; k++) fuse_words[k] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fault_free";
    $display("tb_mbist: test %0s", test_name);
    case (test_name)
      "fault_free": test_fault_free();
      "keyon_repair": test_keyon_repair();
      "overflow_fail": test_overflow_fail();
      "lw5_fuse_row": test_lw5_fuse_row();
      "faulty_spare": test_faulty_spare();
      "fuse_blank": test_fuse_blank();
      "fuse_corrupt": test_fuse_corrupt();
      "wake_overflow": test_wake_overflow();
      "wake_fails": test_wake_fails();
      "wake_verify": test_wake_verify();
      "quiesce_timeout": test_quiesce_timeout();
      "refused": test_refused();
      "core_reset": test_core_reset();
      "staged_write": test_staged_write();
      "user_algorithm": test_user_algorithm();
      "all_reads_fail": test_all_reads_fail();
      "alarm": test_alarm();
      "stop": test_stop();
      "random_maps": test_random_maps();
      "watchdog": test_watchdog();
      "ack_lost": test_ack_lost();
      "wake_quiesce": test_wake_quiesce();
      "start_fuse_load": test_start_fuse_load();
      "idle_request_flip": test_idle_request_flip();
      "idle_busy_flip": test_idle_busy_flip();
      "seq_state_flip": test_seq_state_flip();
      "switch_fails": test_switch_fails();
      "switch_abort": test_switch_abort();
      "verify_split": test_verify_split();
      "analysis_check": test_analysis_check();
      // Call the detection test from one place, because Verilator inlines
      // each call of a task into the test process, and twelve copies would
      // make the C++ of the testbench too large to compile quickly
      default: begin
        detect_found = 1'b0;
        for (int m = 0; m < NUM_MEMS; m++) begin
          for (int p = 1; p <= 3; p++) begin
            if (test_name == $sformatf("detection_m%0d_%0d", m, p)) begin
              detect_found = 1'b1;
              detect_mem_arg = m;
              detect_part_arg = p;
            end
          end
        end
        if (detect_found) begin
          test_detection(detect_mem_arg, detect_part_arg);
        end else begin
          $display("ERROR unknown test %0s", test_name);
          errors++;
        end
      end
    endcase
    wait_cycles(4);
    if (errors == 0) $display("TEST PASSED: %0s", test_name);
    else $display("TEST FAILED: %0s, %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "tb_mbist: %0d errors", errors);
    $finish;
  end

endmodule
