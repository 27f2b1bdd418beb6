// Memory BIST register file testbench

module tb_mbist_regs;
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_apb_pkg::*;
  import sc_tb_apb_pkg::*;

  localparam logic [63:0] STIMULUS_SEED = 64'h3b15_7e55_0000_0d0c;
  localparam int unsigned RANDOM_CYCLES = 300000;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned SAMPLE_DELAY = 5;
  localparam int unsigned WORDS = 64;
  localparam int unsigned PARITY_BITS = 18;

  typedef logic [31:0] data_t;
  typedef logic [5:0] word_t;

  // Word addresses and reset values from the register table of the specification
  localparam word_t W_CTRL = 6'h00;
  localparam word_t W_STATUS = 6'h01;
  localparam word_t W_IRQ = 6'h02;
  localparam word_t W_CONFIG = 6'h03;
  localparam word_t W_RETENTION = 6'h04;
  localparam word_t W_WATCHDOG = 6'h05;
  localparam word_t W_QUIESCE = 6'h06;
  localparam word_t W_USER_COUNT = 6'h07;
  localparam word_t W_ELEMENT0 = 6'h08;
  localparam word_t W_RESULT0 = 6'h10;
  localparam word_t W_FAIL_COUNT0 = 6'h14;
  localparam word_t W_REPAIR0 = 6'h18;
  localparam word_t W_FIRST = 6'h20;
  localparam word_t W_MASK_LO = 6'h21;
  localparam word_t W_MASK_HI = 6'h22;
  localparam word_t W_FUSE_STATUS = 6'h24;
  localparam word_t W_RECORD0 = 6'h28;
  localparam word_t W_VERSION = 6'h3f;
  localparam data_t VERSION = 32'h0001_0000;
  localparam data_t CONFIG_RESET = 32'h0001_001f;
  localparam data_t RETENTION_RESET = 32'd800_000;
  localparam data_t WATCHDOG_RESET = 32'h00ff_ffff;
  localparam data_t QUIESCE_RESET = 32'd1024;
  localparam data_t USER_COUNT_RESET = 32'd3;
  localparam data_t MATS_PLUS[3] = '{32'h0000_1002, 32'h0000_200c, 32'h0001_2009};

  // Clock, reset and DUT ports
  logic                                clk;
  logic                                rst_n;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic           [              11:0] paddr;
  data_t                               pwdata;
  logic           [               3:0] pstrb;
  logic           [               2:0] pprot;
  logic                                pready;
  data_t                               prdata;
  logic                                pslverr;
  logic                                tdr_req_valid;
  mb_access_req_t                      tdr_req;
  logic                                tdr_rsp_valid;
  mb_access_rsp_t                      tdr_rsp;
  logic                                start;
  logic                                stop;
  logic                                clear;
  mb_config_t                          run_config;
  algorithm_t                          user;
  mb_retention_t                       retention;
  mb_watchdog_t                        watchdog;
  mb_quiesce_t                         quiesce;
  logic                                irq_en;
  logic                                stage_write;
  mem_index_t                          stage_mem;
  repair_t                             stage_repair;
  logic                                busy;
  logic                                started;
  logic                                start_event;
  logic                                done;
  logic                                aborted;
  logic                                verify;
  mem_index_t                          mem;
  logic                                alarm;
  logic                                refused;
  mb_mem_report_t [      NUM_MEMS-1:0] reports;
  fail_count_t    [      NUM_MEMS-1:0] fail_count;
  fail_count_t    [      NUM_MEMS-1:0] verify_fail_count;
  logic                                first_valid;
  fail_word_t                          first_fail;
  logic                                first_verify;
  repair_t        [      NUM_MEMS-1:0] repair;
  logic           [      NUM_MEMS-1:0] staged_valid;
  logic                                repair_parity;
  fuse_status_e                        fuse_status;
  logic                                crc_error;
  fuse_word_t     [    FUSE_WORDS-1:0] record;
  logic                                irq;
  logic           [MB_PARITY_BITS-1:0] parity_error;
  logic                                stage_error;
  mb_regs_fdm_t                        fdm_state;

  // The page sits behind the APB front end. The testbench puts the register
  // file on page 0, and the other pages refuse every transfer.
  logic           [     APB_PAGES-1:0] page_valid;
  logic                                page_enable;
  apb_req_t                            page_req;
  apb_rsp_t                            page_rsp          [APB_PAGES];

  sc_apb_fe u_fe (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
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

  sc_mbist_regs u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_req_valid          (page_valid[0]),
      .i_req_enable         (page_enable),
      .i_req                (page_req),
      .o_rsp                (page_rsp[0]),
      .i_tdr_req_valid      (tdr_req_valid),
      .i_tdr_req            (tdr_req),
      .o_tdr_rsp_valid      (tdr_rsp_valid),
      .o_tdr_rsp            (tdr_rsp),
      .o_start              (start),
      .o_stop               (stop),
      .o_clear              (clear),
      .o_config             (run_config),
      .o_user               (user),
      .o_retention          (retention),
      .o_watchdog           (watchdog),
      .o_quiesce_timeout    (quiesce),
      .o_irq_en             (irq_en),
      .o_stage_write        (stage_write),
      .o_stage_mem          (stage_mem),
      .o_stage_repair       (stage_repair),
      .i_busy               (busy),
      .i_start_event        (start_event),
      .i_started            (started),
      .i_done               (done),
      .i_aborted            (aborted),
      .i_verify             (verify),
      .i_mem                (mem),
      .i_alarm              (alarm),
      .i_refused            (refused),
      .i_reports            (reports),
      .i_fail_count         (fail_count),
      .i_verify_fail_count  (verify_fail_count),
      .i_first_fail_valid   (first_valid),
      .i_first_fail         (first_fail),
      .i_first_fail_verify  (first_verify),
      .i_repair             (repair),
      .i_staged_valid       (staged_valid),
      .i_repair_parity_error(repair_parity),
      .i_fuse_status        (fuse_status),
      .i_fuse_crc_error     (crc_error),
      .i_fuse_record        (record),
      .o_irq                (irq),
      .o_parity_error       (parity_error),
      .o_stage_error        (stage_error),
      .o_fdm_state          (fdm_state)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // Stimulus generator
  logic [63:0] rng_state = STIMULUS_SEED;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic data_t rand32();
    return data_t'(rand64() >> 16);
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return (rand64() % 1000) < per_mille;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + int'(rand64() % (high - low + 1));
  endfunction

  // Reference model of the register map, written from the register table
  bit           m_irq_en;
  logic  [ 3:0] m_select;
  logic  [ 2:0] m_algorithm;
  logic  [ 1:0] m_background;
  bit           m_row_fast;
  bit           m_addr_down;
  bit           m_repair_en;
  logic  [23:0] m_retention;
  logic  [23:0] m_watchdog;
  logic  [15:0] m_quiesce;
  logic  [ 3:0] m_user_count;
  logic  [17:0] m_element           [       8];
  data_t        m_repair_lo         [NUM_MEMS];
  bit           m_done;
  bit           m_irq_done;

  // Expected pulses of the next cycle and of this one
  bit           m_start_next;
  bit           m_stop_next;
  bit           m_clear_next;
  bit           m_stage_next;
  logic  [ 1:0] m_stage_mem_next;
  logic  [33:0] m_stage_repair_next;
  bit           m_start_now;
  logic  [ 1:0] m_stage_mem;
  logic  [33:0] m_stage_repair;

  task automatic model_reset();
    m_irq_en     = 1'b0;
    m_select     = 4'hf;
    m_algorithm  = 3'd1;
    m_background = 2'd0;
    m_row_fast   = 1'b0;
    m_addr_down  = 1'b0;
    m_repair_en  = 1'b1;
    m_retention  = 24'd800_000;
    m_watchdog   = 24'hff_ffff;
    m_quiesce    = 16'd1024;
    m_user_count = 4'd3;
    for (int e = 0; e < 8; e++) m_element[e] = e < 3 ? MATS_PLUS[e][17:0] : '0;
    for (int m = 0; m < NUM_MEMS; m++) m_repair_lo[m] = '0;
    m_done              = 1'b0;
    m_irq_done          = 1'b0;
    m_start_next        = 1'b0;
    m_stop_next         = 1'b0;
    m_clear_next        = 1'b0;
    m_stage_next        = 1'b0;
    m_stage_mem_next    = '0;
    m_stage_repair_next = '0;
    m_start_now         = 1'b0;
    m_stage_mem         = '0;
    m_stage_repair      = '0;
  endtask

  function automatic bit model_listed(word_t word);
    return word <= 6'h22 || word == 6'h24 || (word >= 6'h28 && word <= 6'h2d) || word == 6'h3f;
  endfunction

  // A refusal: unlisted word, write to a read-only word, partial strobe,
  // guarded write while a run is in progress or starting, field out of range
  function automatic bit model_refused(word_t word, bit from_apb, bit write, data_t data,
                                       logic [3:0] strobe, bit guard);
    if (!model_listed(word)) return 1'b1;
    if (!write) return 1'b0;
    if (word == 6'h01 || (word >= 6'h10 && word <= 6'h17) || word >= 6'h20) return 1'b1;
    if (from_apb && strobe != 4'hf) return 1'b1;
    if (guard && word == 6'h00 && (data[0] || data[3])) return 1'b1;
    if (guard && word >= 6'h03 && word <= 6'h0f) return 1'b1;
    case (word)
      6'h03: return data[3:0] == 0 || data[6:4] > 4;
      6'h04, 6'h05: return data[23:0] == 0;
      6'h06: return data[15:0] == 0;
      6'h07: return data[3:0] == 0 || data[3:0] > 8;
      default: ;
    endcase
    if (word >= 6'h08 && word <= 6'h0f) return data[14:12] == 0 || data[14:12] > 6 || data[15];
    return 1'b0;
  endfunction

  function automatic data_t model_read(word_t word);
    data_t value;
    int m;
    bit any_fail;
    value = '0;
    any_fail = 1'b0;
    for (int n = 0; n < NUM_MEMS; n++) begin
      if (reports[n].result == 3'd3 || reports[n].result == 3'd5) any_fail = 1'b1;
    end
    if (word >= 6'h08 && word <= 6'h0f) return {14'd0, m_element[word-6'h08]};
    if (word >= 6'h10 && word <= 6'h13) begin
      m = int'(word - 6'h10);
      return {27'd0, reports[m].overflow, reports[m].repaired, 3'(reports[m].result)};
    end
    if (word >= 6'h14 && word <= 6'h17) begin
      m = int'(word - 6'h14);
      return {verify_fail_count[m], fail_count[m]};
    end
    if (word >= 6'h18 && word <= 6'h1f) begin
      m = int'(word - 6'h18) / 2;
      if (word[0]) return {staged_valid[m], 29'd0, repair[m][33:32]};
      return repair[m][31:0];
    end
    if (word >= 6'h28 && word <= 6'h2d) begin
      m = 2 * int'(word - 6'h28);
      return {m + 1 < FUSE_WORDS ? record[m+1] : 16'd0, record[m]};
    end
    case (word)
      6'h00: value = {29'd0, m_irq_en, 2'd0};
      6'h01:
      value = {
        20'd0,
        repair_parity,
        refused,
        2'(fuse_status),
        mem,
        verify,
        alarm,
        aborted,
        any_fail,
        m_done,
        busy
      };
      6'h02: value = {31'd0, m_irq_done};
      6'h03:
      value = {
        15'd0,
        m_repair_en,
        2'd0,
        m_addr_down,
        m_row_fast,
        2'd0,
        m_background,
        1'b0,
        m_algorithm,
        m_select
      };
      6'h04: value = {8'd0, m_retention};
      6'h05: value = {8'd0, m_watchdog};
      6'h06: value = {16'd0, m_quiesce};
      6'h07: value = {28'd0, m_user_count};
      6'h20:
      value = {
        10'd0,
        first_verify,
        first_fail.op,
        first_fail.element,
        first_fail.col,
        first_fail.row,
        first_fail.mem,
        first_valid
      };
      6'h21: value = first_fail.mask[31:0];
      6'h22: value = first_fail.mask[63:32];
      6'h24: value = {29'd0, crc_error, 2'(fuse_status)};
      6'h3f: value = VERSION;
      default: value = '0;
    endcase
    return value;
  endfunction

  // Apply an accepted write to the model
  task automatic model_write(word_t word, data_t data);
    int m;
    if (word >= 6'h08 && word <= 6'h0f) begin
      m_element[word-6'h08] = data[17:0];
      return;
    end
    if (word >= 6'h18 && word <= 6'h1f) begin
      m = int'(word - 6'h18) / 2;
      if (word[0]) begin
        m_stage_next        = 1'b1;
        m_stage_mem_next    = 2'(m);
        m_stage_repair_next = {data[1:0], m_repair_lo[m]};
      end else begin
        m_repair_lo[m] = data;
      end
      return;
    end
    case (word)
      6'h00: begin
        m_irq_en = data[2];
        if (data[0]) m_start_next = 1'b1;
        if (data[1]) m_stop_next = 1'b1;
        if (data[3]) m_clear_next = 1'b1;
      end
      6'h02:   if (data[0]) m_irq_done = 1'b0;
      6'h03: begin
        m_select     = data[3:0];
        m_algorithm  = data[6:4];
        m_background = data[9:8];
        m_row_fast   = data[12];
        m_addr_down  = data[13];
        m_repair_en  = data[16];
      end
      6'h04:   m_retention = data[23:0];
      6'h05:   m_watchdog = data[23:0];
      6'h06:   m_quiesce = data[15:0];
      6'h07:   m_user_count = data[3:0];
      default: ;
    endcase
  endtask

  // Progress counters
  int unsigned checks = 0;
  int unsigned apb_reads = 0;
  int unsigned apb_writes = 0;
  int unsigned apb_refusals = 0;
  int unsigned busy_refusals = 0;
  int unsigned tdr_accesses = 0;
  int unsigned tdr_reads = 0;
  int unsigned tdr_writes = 0;
  int unsigned tdr_refusals = 0;
  int unsigned tdr_meetings = 0;
  int unsigned tdr_same_word = 0;
  int unsigned stages = 0;
  int unsigned runs = 0;
  int unsigned irq_clears = 0;
  int unsigned resets = 0;
  int unsigned words_read_apb[WORDS];
  int unsigned words_read_tdr[WORDS];
  int unsigned words_written_apb[WORDS];
  int unsigned words_written_tdr[WORDS];

  task automatic fail_test(string message);
    $display("tb_mbist_regs: FAIL at %0t: %s", $time, message);
    $fatal(1, "%s", message);
  endtask

  // APB requester
  apb_schedule apb = new();
  bit          apb_random;
  data_t       last_read;
  bit          last_error;
  bit          apb_completed;
  bit          apb_verdict;
  data_t       apb_read_value;
  int unsigned apb_read_waits;

  // TDR requester: a request goes in any cycle or waits for an APB access phase
  typedef struct {
    mb_access_req_t req;
    bit             at_access;
  } tdr_transfer_t;

  tdr_transfer_t  tdr_queue        [$];
  bit             tdr_outstanding;
  bit             tdr_held;
  mb_access_req_t tdr_held_req;
  bit             tdr_ran;
  bit             tdr_expect_error;
  data_t          tdr_expect_data;
  int unsigned    tdr_gap;
  bit             tdr_random;
  data_t          tdr_last_read;
  bit             tdr_last_error;

  // Run control model
  bit             run_random;
  bit             run_manual;
  bit             start_seen;
  int             run_left;
  bit             done_next_low;
  int unsigned    cycle;
  int unsigned    reset_left;
  bit             parity_injected;

  // Compare the registered outputs with the model after each edge
  task automatic check_outputs();
    logic [17:0] element;
    if (!rst_n) return;
    if (start !== m_start_now) fail_test($sformatf("o_start %b, expected %b", start, m_start_now));
    if (stage_write) begin
      if (stage_mem !== m_stage_mem || stage_repair !== m_stage_repair) begin
        fail_test($sformatf(
                  "stage of memory %0d word %h, expected memory %0d word %h",
                  stage_mem,
                  stage_repair,
                  m_stage_mem,
                  m_stage_repair
                  ));
      end
    end
    checks++;
    if (parity_injected) return;
    if (run_config.mem_select !== m_select || 3'(run_config.algorithm) !== m_algorithm ||
        2'(run_config.background) !== m_background || run_config.row_fast !== m_row_fast ||
        run_config.addr_down !== m_addr_down || run_config.repair_en !== m_repair_en) begin
      fail_test($sformatf("o_config %h", run_config));
    end
    if (retention !== m_retention) fail_test("o_retention");
    if (watchdog !== m_watchdog) fail_test("o_watchdog");
    if (quiesce !== m_quiesce) fail_test("o_quiesce_timeout");
    if (user.count !== m_user_count || user.checkerboard !== 1'b0) fail_test("o_user count");
    for (int e = 0; e < 8; e++) begin
      element = user.elements[e];
      if (element !== m_element[e]) fail_test($sformatf("o_user element %0d", e));
    end
    if (parity_error !== '0) fail_test($sformatf("parity error %h", parity_error));
    if (stage_error !== 1'b0) fail_test("stage pulse differs from its copy");
    if (irq_en !== m_irq_en) fail_test("o_irq_en");
    if (irq !== (m_irq_done && m_irq_en)) fail_test($sformatf("o_irq %b", irq));
  endtask

  // Evaluate one cycle in the middle of the cycle: check the APB access
  // phase and the TDR access against the model, then apply the effects of
  // the next edge
  task automatic evaluate_cycle();
    bit apb_access;
    bit page_access;
    bit guard;
    bit tdr_now;
    mb_access_req_t tdr_exec_req;
    bit w1c;

    apb_access = psel && penable;

    // Expect PREADY low only in the first access cycle of a read outside
    // reset, so a read takes one wait state and a write none
    if (pready !== !(apb_access && rst_n && !pwrite && apb.access_cycle == 0)) begin
      fail_test($sformatf("PREADY %b in access cycle %0d of a %s", pready, apb.access_cycle,
                          pwrite ? "write" : "read"));
    end
    if (apb_access && rst_n && !pwrite && apb.access_cycle == 0) apb_read_waits++;
    apb_completed = apb_access && pready;
    if (!rst_n) begin
      if (apb_access && pslverr !== 1'b1) fail_test("access in reset not refused");
      model_reset();
      tdr_held = 1'b0;
      // A setup phase in reset is checked against the reset state
      if (psel && !penable) begin
        apb_verdict = paddr[11:8] != 0 || paddr[1:0] != 0 ||
            model_refused(paddr[7:2], 1'b1, pwrite, pwdata, pstrb, 1'b0);
      end
      return;
    end

    // The run guard: a run in progress or a START pulse on its way
    guard = busy || m_start_now;
    m_start_next = 1'b0;
    m_stop_next = 1'b0;
    m_clear_next = 1'b0;
    m_stage_next = 1'b0;
    w1c = 1'b0;

    // APB access phase: the page runs the access in the first access cycle
    // with the verdict of the setup phase, and the answer comes with PREADY
    page_access = apb_access && apb.access_cycle == 0 && paddr[11:8] == 0 && paddr[1:0] == 0;
    if (apb_completed) begin
      if (pslverr !== apb_verdict) begin
        fail_test($sformatf(
                  "PSLVERR %b for %s of %h data %h strobe %h, expected %b",
                  pslverr,
                  pwrite ? "write" : "read",
                  paddr,
                  pwdata,
                  pstrb,
                  apb_verdict
                  ));
      end
      last_error = pslverr;
      if (apb_verdict) apb_refusals++;
      if (!pwrite && !apb_verdict) begin
        if (prdata !== apb_read_value) begin
          fail_test($sformatf("APB read of %h gives %h, expected %h", paddr, prdata,
                              apb_read_value));
        end
        apb_reads++;
        words_read_apb[paddr[7:2]]++;
        last_read = prdata;
      end
      if (!pwrite && apb_verdict && prdata !== '0) fail_test("refused read with data");
    end
    if (page_access && !apb_verdict) begin
      word_t word;
      word = paddr[7:2];
      if (pwrite) begin
        apb_writes++;
        words_written_apb[word]++;
        if (word == W_IRQ && pwdata[0]) w1c = 1'b1;
        model_write(word, pwdata);
      end else begin
        apb_read_value = model_read(word);
      end
    end

    // TDR access: one that meets a page access runs in the next cycle, after
    // the APB access
    tdr_now = 1'b0;
    if (tdr_held && !page_access) begin
      tdr_now      = 1'b1;
      tdr_exec_req = tdr_held_req;
      tdr_held     = 1'b0;
    end else if (tdr_held) begin
      fail_test("TDR access held for two cycles");
    end else if (tdr_req_valid) begin
      if (page_access) begin
        tdr_held     = 1'b1;
        tdr_held_req = tdr_req;
        tdr_meetings++;
        if (tdr_req.word == paddr[7:2]) tdr_same_word++;
      end else begin
        tdr_now      = 1'b1;
        tdr_exec_req = tdr_req;
      end
    end
    if (tdr_now) begin
      tdr_accesses++;
      tdr_expect_error = model_refused(tdr_exec_req.word, 1'b0, tdr_exec_req.write,
                                       tdr_exec_req.wdata, 4'hf, guard);
      tdr_expect_data = (tdr_exec_req.write || tdr_expect_error) ? '0 :
          model_read(tdr_exec_req.word);
      tdr_ran = 1'b1;
      if (tdr_expect_error) tdr_refusals++;
      if (tdr_exec_req.write) tdr_writes++;
      else tdr_reads++;
      if (!tdr_expect_error) begin
        if (tdr_exec_req.write) begin
          words_written_tdr[tdr_exec_req.word]++;
          if (tdr_exec_req.word == W_IRQ && tdr_exec_req.wdata[0]) w1c = 1'b1;
          model_write(tdr_exec_req.word, tdr_exec_req.wdata);
        end else begin
          words_read_tdr[tdr_exec_req.word]++;
        end
      end
    end
    if (w1c) irq_clears++;

    // Setup phase: the page checks the transfer against the run guard of
    // the access phase, which a start event or a START written by the TDR
    // in this cycle raises
    if (psel && !penable) begin
      word_t word;
      word = paddr[7:2];
      apb_verdict = paddr[11:8] != 0 || paddr[1:0] != 0 ||
          model_refused(word, 1'b1, pwrite, pwdata, pstrb, guard || m_start_next || start_event);
      if (paddr[11:8] == 0 && paddr[1:0] == 0 && apb_verdict &&
          !model_refused(word, 1'b1, pwrite, pwdata, pstrb, 1'b0)) begin
        busy_refusals++;
      end
    end

    // Run control reports: a run end wins over CLEAR and over the W1C
    if (started || m_clear_next) m_done = 1'b0;
    if (done) begin
      m_done     = 1'b1;
      m_irq_done = 1'b1;
    end
  endtask

  // Check a TDR response after the edge: exactly one, in the cycle after the access ran
  task automatic check_tdr_response();
    if (!rst_n) return;
    if (tdr_rsp_valid !== tdr_ran) begin
      fail_test($sformatf("TDR response valid %b, expected %b", tdr_rsp_valid, tdr_ran));
    end
    if (tdr_ran) begin
      if (tdr_rsp.error !== tdr_expect_error) begin
        fail_test($sformatf("TDR error %b, expected %b", tdr_rsp.error, tdr_expect_error));
      end
      if (tdr_rsp.rdata !== tdr_expect_data) begin
        fail_test($sformatf("TDR read data %h, expected %h", tdr_rsp.rdata, tdr_expect_data));
      end
      tdr_last_read   = tdr_rsp.rdata;
      tdr_last_error  = tdr_rsp.error;
      tdr_outstanding = 1'b0;
      tdr_ran         = 1'b0;
      tdr_gap         = pick(0, 4);
    end
  endtask

  // Random register traffic
  function automatic word_t random_word();
    int unsigned r;
    r = pick(0, 99);
    if (r < 40) return word_t'(pick(0, 15));
    if (r < 55) return word_t'(pick(int'(W_REPAIR0), int'(W_REPAIR0) + 7));
    if (r < 90) return word_t'(pick(16, 47));
    return word_t'(pick(48, 63));
  endfunction

  function automatic data_t random_data(word_t word);
    data_t value;
    value = rand32();
    if (chance(150)) return value;
    if (word >= W_ELEMENT0 && word <= W_ELEMENT0 + 7) begin
      value[14:12] = chance(900) ? 3'(pick(1, 6)) : 3'(pick(0, 7));
      value[15] = chance(50);
      return value;
    end
    case (word)
      W_CTRL: begin
        value[0] = chance(60);
        value[1] = chance(60);
        value[3] = chance(60);
      end
      W_IRQ: value[0] = chance(500);
      W_CONFIG: begin
        value[3:0] = chance(950) ? 4'(pick(1, 15)) : 4'd0;
        value[6:4] = chance(900) ? 3'(pick(0, 4)) : 3'(pick(5, 7));
      end
      W_RETENTION, W_WATCHDOG: if (chance(50)) value[23:0] = '0;
      W_QUIESCE: if (chance(50)) value[15:0] = '0;
      W_USER_COUNT: value[3:0] = chance(900) ? 4'(pick(1, 8)) : 4'(pick(9, 15));
      default: ;
    endcase
    return value;
  endfunction

  function automatic apb_transfer_t random_apb();
    apb_transfer_t t;
    word_t word;
    word     = random_word();
    t.write  = chance(500);
    t.data   = random_data(word);
    t.addr   = {4'd0, word, 2'd0};
    t.strobe = chance(30) ? 4'(pick(0, 14)) : 4'hf;
    if (chance(15)) t.addr[1:0] = 2'(pick(1, 3));
    if (chance(15)) t.addr[11:8] = 4'(pick(1, 15));
    return t;
  endfunction

  function automatic mb_access_req_t random_tdr();
    mb_access_req_t r;
    r.word  = random_word();
    r.write = chance(500);
    r.wdata = random_data(r.word);
    return r;
  endfunction

  // Drive the bus inputs of the next cycle, right after the edge
  task automatic drive_next();
    // Hold the access phase until PREADY
    if (!apb.advance(apb_completed)) begin
      if (apb_random && apb.queue.size() == 0 && chance(500)) apb.queue.push_back(random_apb());
      if (apb.phase == APB_ACCESS) apb.gap = chance(500) ? 0 : pick(1, 3);
      apb.next(reset_left == 0);
    end
    psel    = apb.sel();
    penable = apb.enable();
    if (apb.phase == APB_IDLE) begin
      paddr  = 12'(rand32());
      pwrite = chance(500);
      pwdata = rand32();
      pstrb  = 4'(rand32());
    end else begin
      paddr  = apb.current.addr;
      pwrite = apb.current.write;
      pwdata = apb.current.data;
      pstrb  = apb.current.strobe;
    end
    if (apb.phase != APB_ACCESS) pprot = 3'(rand32());

    tdr_req_valid = 1'b0;
    tdr_req = mb_access_req_t'(39'(rand64()));
    if (tdr_gap > 0) tdr_gap--;
    if (tdr_random && tdr_queue.size() == 0 && chance(200)) begin
      tdr_queue.push_back('{req: random_tdr(), at_access: chance(400)});
    end
    if (tdr_queue.size() > 0 && tdr_queue[0].at_access && apb.phase == APB_IDLE &&
        apb.queue.size() == 0 && !apb_random) begin
      tdr_queue[0].at_access = 1'b0;
    end
    if (rst_n && reset_left == 0 && !tdr_outstanding && tdr_gap == 0 && tdr_queue.size() > 0 &&
        (!tdr_queue[0].at_access || apb.phase == APB_ACCESS)) begin
      tdr_transfer_t t;
      t = tdr_queue.pop_front();
      tdr_req_valid = 1'b1;
      tdr_req = t.req;
      tdr_outstanding = 1'b1;
    end
  endtask

  // Run control: a run starts in the cycle after o_start, or from the pin;
  // status inputs change at random
  task automatic drive_run_control();
    started = 1'b0;
    done    = 1'b0;
    start_event = 1'b0;
    if (!rst_n) begin
      busy = 1'b0;
      done_next_low = 1'b0;
      start_seen = 1'b0;
      return;
    end
    if (!run_manual) begin
      if (done_next_low) begin
        busy = 1'b0;
        done_next_low = 1'b0;
      end
      // The start event is a START pulse or a pin edge, and a run it starts
      // begins in the next cycle, as in sc_mbist_ctl
      if (!busy && start_seen) begin
        busy     = 1'b1;
        started  = 1'b1;
        run_left = (run_random && chance(100)) ? 0 : pick(1, 60);
        runs++;
      end else if (busy) begin
        if (stop && run_left > 1) run_left = 1;
        if (run_left > 0) run_left--;
      end
      if (busy && run_left == 0 && !done_next_low) begin
        done = 1'b1;
        done_next_low = 1'b1;
      end
    end
    start_seen = 1'b0;
    if (!run_manual) begin
      start_event = start || (run_random && chance(2));
      start_seen  = start_event && !busy && (!start || !chance(100));
    end
    if (run_random || run_manual) begin
      if (chance(30)) aborted = chance(300);
      if (chance(30)) verify = chance(300);
      if (chance(30)) mem = mem_index_t'(rand32());
      if (chance(20)) alarm = chance(200);
      if (chance(30)) refused = chance(300);
      if (chance(50)) reports[pick(0, 3)] = mb_mem_report_t'(5'(rand32()));
      if (chance(50)) fail_count[pick(0, 3)] = fail_count_t'(rand32());
      if (chance(50)) verify_fail_count[pick(0, 3)] = fail_count_t'(rand32());
      if (chance(30)) first_valid = chance(500);
      if (chance(30)) first_fail = fail_word_t'($bits(fail_word_t)'({rand64(), rand64()}));
      if (chance(30)) first_verify = chance(500);
      if (chance(30)) repair[pick(0, 3)] = repair_t'(34'(rand64()));
      if (chance(30)) staged_valid = 4'(rand32());
      if (chance(20)) repair_parity = chance(200);
      if (chance(20)) fuse_status = fuse_status_e'(2'(rand32()));
      if (chance(20)) crc_error = chance(300);
      if (chance(30)) record[pick(0, FUSE_WORDS-1)] = fuse_word_t'(rand32());
    end
  endtask

  // Run the bench one cycle at a time
  event cycle_done;
  bit   engine_run = 1'b0;

  initial begin
    wait (engine_run);
    forever begin
      #(SAMPLE_DELAY);
      evaluate_cycle();
      @(posedge clk);
      #1;
      cycle++;
      after_edge();
      ->cycle_done;
    end
  end

  task automatic after_edge();
    // Pulses of this cycle
    if (rst_n) begin
      if (stop !== m_stop_next) fail_test($sformatf("o_stop %b, expected %b", stop, m_stop_next));
      if (clear !== m_clear_next)
        fail_test($sformatf("o_clear %b, expected %b", clear, m_clear_next));
      if (stage_write !== m_stage_next) begin
        fail_test($sformatf("o_stage_write %b, expected %b", stage_write, m_stage_next));
      end
      if (stage_write) stages++;
    end
    m_start_now = m_start_next;
    if (m_stage_next) begin
      m_stage_mem    = m_stage_mem_next;
      m_stage_repair = m_stage_repair_next;
    end
    check_outputs();
    check_tdr_response();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end
    if (!rst_n) begin
      tdr_outstanding = 1'b0;
      tdr_ran = 1'b0;
      m_start_now = 1'b0;
    end
    drive_run_control();
    drive_next();
  endtask

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  task automatic drain();
    int unsigned limit;
    limit = 0;
    while (apb.busy() || tdr_queue.size() > 0 || tdr_outstanding) begin
      step();
      limit++;
      if (limit > 10000) fail_test("traffic did not drain");
    end
    run_cycles(2);
  endtask

  task automatic apb_write(word_t word, data_t data);
    apb.write_word(word, data);
  endtask

  task automatic apb_read(word_t word);
    apb.read_word(word);
  endtask

  task automatic tdr_access(word_t word, bit write, data_t data, bit meet);
    tdr_queue.push_back('{req: '{write: write, word: word, wdata: data}, at_access: meet});
  endtask

  task automatic pulse_reset(int unsigned length);
    rst_n = 1'b0;
    reset_left = length;
    resets++;
  endtask

  // Read one word on each side and return what the bench saw
  task automatic read_apb(word_t word, output data_t value);
    apb_read(word);
    drain();
    value = last_read;
  endtask

  task automatic read_tdr(word_t word, output data_t value);
    tdr_access(word, 1'b0, '0, 1'b0);
    drain();
    value = tdr_last_read;
  endtask

  task automatic expect_value(data_t value, data_t expected, string what);
    if (value !== expected) fail_test($sformatf("%s is %h, expected %h", what, value, expected));
  endtask

  initial begin
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tdr_req_valid = 1'b0;
    tdr_req = '0;
    busy = 1'b0;
    started = 1'b0;
    done = 1'b0;
    aborted = 1'b0;
    verify = 1'b0;
    mem = '0;
    alarm = 1'b0;
    refused = 1'b0;
    reports = '0;
    fail_count = '0;
    verify_fail_count = '0;
    first_valid = 1'b0;
    first_fail = '0;
    first_verify = 1'b0;
    repair = '0;
    staged_valid = '0;
    repair_parity = 1'b0;
    fuse_status = FUSE_BLANK;
    crc_error = 1'b0;
    record = '0;
    apb.clear();
    apb_random = 1'b0;
    tdr_random = 1'b0;
    run_random = 1'b0;
    run_manual = 1'b0;
    start_seen = 1'b0;
    run_left = 0;
    done_next_low = 1'b0;
    tdr_outstanding = 1'b0;
    tdr_held = 1'b0;
    tdr_ran = 1'b0;
    tdr_gap = 0;
    parity_injected = 1'b0;
    last_read = '0;
    cycle = 0;
    reset_left = 0;
    model_reset();

    $display("tb_mbist_regs: reset from random state");
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    reset_left = 3;
    engine_run = 1'b1;
    run_cycles(4);

    directed_tests();

    $display("tb_mbist_regs: %0d cycles of random APB, TDR and run control traffic", RANDOM_CYCLES);
    apb_random = 1'b1;
    tdr_random = 1'b1;
    run_random = 1'b1;
    for (int unsigned n = 0; n < RANDOM_CYCLES; n++) begin
      step();
      if (chance(1) && reset_left == 0) pulse_reset(pick(1, 4));
    end
    apb_random = 1'b0;
    tdr_random = 1'b0;
    run_random = 1'b0;
    while (busy) step();
    drain();

    report_counts();
    $display("TEST PASSED");
    $finish;
  end

  task automatic report_counts();
    int unsigned apb_read_words;
    int unsigned tdr_read_words;
    int unsigned apb_written_words;
    int unsigned tdr_written_words;
    apb_read_words = 0;
    tdr_read_words = 0;
    apb_written_words = 0;
    tdr_written_words = 0;
    for (int w = 0; w < WORDS; w++) begin
      if (words_read_apb[w] > 0) apb_read_words++;
      if (words_read_tdr[w] > 0) tdr_read_words++;
      if (words_written_apb[w] > 0) apb_written_words++;
      if (words_written_tdr[w] > 0) tdr_written_words++;
    end
    $display("tb_mbist_regs: %0d output checks, %0d APB reads, %0d APB writes, %0d refusals",
             checks, apb_reads, apb_writes, apb_refusals);
    $display("tb_mbist_regs: %0d TDR accesses (%0d reads, %0d writes), %0d refused", tdr_accesses,
             tdr_reads, tdr_writes, tdr_refusals);
    $display("tb_mbist_regs: %0d TDR accesses meeting an APB access, %0d of them on the same word",
             tdr_meetings, tdr_same_word);
    $display("tb_mbist_regs: words read %0d over APB and %0d over the TDR, written %0d and %0d",
             apb_read_words, tdr_read_words, apb_written_words, tdr_written_words);
    $display(
        "tb_mbist_regs: %0d refusals while busy, %0d stages, %0d runs, %0d IRQ clears, %0d resets",
        busy_refusals, stages, runs, irq_clears, resets);
    $display("tb_mbist_regs: %0d APB read wait states", apb_read_waits);
    if (apb_read_waits < apb_reads) fail_test("a read ended without its wait state");
    // 43 listed words, 23 of them writable
    if (apb_read_words != 43 || tdr_read_words != 43) fail_test("a listed word was never read");
    if (apb_written_words != 23 || tdr_written_words != 23) begin
      fail_test("a writable word was never written");
    end
    if (apb_reads < 10000 || apb_writes < 5000 || apb_refusals < 2000) begin
      fail_test("too few APB accesses");
    end
    if (tdr_accesses < 10000 || tdr_meetings < 1000 || tdr_same_word < 20 || tdr_refusals < 500) begin
      fail_test("too few TDR accesses");
    end
    if (busy_refusals < 500 || stages < 500 || runs < 500 || irq_clears < 500 || resets < 100) begin
      fail_test("too few refusals while busy, stages, runs, IRQ clears or resets");
    end
  endtask

  // Directed cases, each checked by the model and by explicit values
  task automatic directed_tests();
    data_t value;

    $display("tb_mbist_regs: reset values of every word, over APB and over the TDR");
    for (int w = 0; w < WORDS; w++) apb_read(word_t'(w));
    for (int w = 0; w < WORDS; w++) tdr_access(word_t'(w), 1'b0, '0, 1'b0);
    drain();
    read_apb(W_CONFIG, value);
    expect_value(value, CONFIG_RESET, "CONFIG reset");
    read_tdr(W_RETENTION, value);
    expect_value(value, RETENTION_RESET, "RETENTION reset");
    read_apb(W_WATCHDOG, value);
    expect_value(value, WATCHDOG_RESET, "WATCHDOG reset");
    read_tdr(W_QUIESCE, value);
    expect_value(value, QUIESCE_RESET, "QUIESCE_TIMEOUT reset");
    read_apb(W_USER_COUNT, value);
    expect_value(value, USER_COUNT_RESET, "USER_COUNT reset");
    for (int e = 0; e < 3; e++) begin
      read_tdr(W_ELEMENT0 + word_t'(e), value);
      expect_value(value, MATS_PLUS[e], "USER_ELEMENT reset");
    end
    read_apb(W_VERSION, value);
    expect_value(value, VERSION, "VERSION over APB");
    read_tdr(W_VERSION, value);
    expect_value(value, VERSION, "VERSION over the TDR");

    $display("tb_mbist_regs: every stored word written and read back on both sides");
    for (int side = 0; side < 2; side++) begin
      for (int n = 0; n < 20; n++) begin
        for (int w = 0; w < 16; w++) begin
          if (w == int'(W_STATUS) || w == int'(W_IRQ)) continue;
          value = random_data(word_t'(w));
          value[0] = w == 0 ? 1'b0 : value[0];
          value[3] = w == 0 ? 1'b0 : value[3];
          if (side == 0) apb_write(word_t'(w), value);
          else tdr_access(word_t'(w), 1'b1, value, 1'b0);
        end
        for (int w = 0; w < 8; w++) begin
          if (side == 0) apb_write(W_REPAIR0 + word_t'(w), rand32());
          else tdr_access(W_REPAIR0 + word_t'(w), 1'b1, rand32(), 1'b0);
        end
        for (int w = 0; w < WORDS; w++) begin
          if (side == 0) tdr_access(word_t'(w), 1'b0, '0, 1'b0);
          else apb_read(word_t'(w));
        end
        drain();
      end
    end
    apb_write(W_CONFIG, 32'h0001_3243);
    apb_write(W_ELEMENT0 + 5, 32'h0003_5fff);
    drain();
    read_tdr(W_CONFIG, value);
    expect_value(value, 32'h0001_3243, "CONFIG over the TDR after an APB write");
    read_tdr(W_ELEMENT0 + 5, value);
    expect_value(value, 32'h0003_5fff, "USER_ELEMENT[5] over the TDR after an APB write");
    tdr_access(W_RETENTION, 1'b1, 32'hff12_3456, 1'b0);
    drain();
    read_apb(W_RETENTION, value);
    expect_value(value, 32'h0012_3456, "RETENTION over APB after a TDR write");

    $display("tb_mbist_regs: refusals of unlisted words, read-only words and ranges");
    refusal_rules();

    $display("tb_mbist_regs: refusals while busy; STOP, IRQ and REPAIR accepted");
    busy_rules();

    $display("tb_mbist_regs: APB and TDR on one word in one cycle");
    same_cycle_rules();

    $display("tb_mbist_regs: repair staging, low half then high half");
    staging();

    $display("tb_mbist_regs: DONE, IRQ W1C and CLEAR");
    irq_rules();

    $display("tb_mbist_regs: status inputs read on both sides");
    run_manual = 1'b1;
    for (int n = 0; n < 300; n++) begin
      for (int w = 1; w < WORDS; w++) begin
        if (w == 1 || w >= 16) begin
          apb_read(word_t'(w));
          tdr_access(word_t'(w), 1'b0, '0, chance(500));
        end
      end
      drain();
    end
    run_manual = 1'b0;

    $display("tb_mbist_regs: parity error on every stored register");
    inject_parity();
    inject_stage_copy();

    $display("tb_mbist_regs: reset in mid-traffic");
    apb_random = 1'b1;
    tdr_random = 1'b1;
    for (int n = 0; n < 200; n++) begin
      run_cycles(pick(1, 20));
      pulse_reset(pick(1, 3));
    end
    apb_random = 1'b0;
    tdr_random = 1'b0;
    drain();
    apb_write(W_CONFIG, 32'h0000_0042);
    drain();
    pulse_reset(2);
    run_cycles(4);
    read_tdr(W_CONFIG, value);
    expect_value(value, CONFIG_RESET, "CONFIG after a reset");
  endtask

  task automatic refusal_rules();
    // Unlisted words, read and written, on both sides
    for (int w = 0; w < WORDS; w++) begin
      if (model_listed(word_t'(w))) continue;
      apb_read(word_t'(w));
      apb_write(word_t'(w), rand32());
      tdr_access(word_t'(w), 1'b0, '0, 1'b0);
      tdr_access(word_t'(w), 1'b1, rand32(), 1'b0);
    end
    drain();
    // Every read-only word, written on both sides
    for (int w = 0; w < WORDS; w++) begin
      if (!model_listed(word_t'(w))) continue;
      if (!(w == 1 || (w >= 16 && w <= 23) || w >= 32)) continue;
      apb_write(word_t'(w), rand32());
      tdr_access(word_t'(w), 1'b1, rand32(), 1'b0);
    end
    drain();
    // Out-of-range values on both sides
    for (int side = 0; side < 2; side++) begin
      data_t bad  [$];
      word_t where[$];
      bad.push_back(32'h0001_0010);
      where.push_back(W_CONFIG);  // no memory selected
      bad.push_back(32'h0000_0051);
      where.push_back(W_CONFIG);  // algorithm 5
      bad.push_back(32'h0000_0071);
      where.push_back(W_CONFIG);  // algorithm 7
      bad.push_back(32'hff00_0000);
      where.push_back(W_RETENTION);
      bad.push_back(32'hff00_0000);
      where.push_back(W_WATCHDOG);
      bad.push_back(32'hffff_0000);
      where.push_back(W_QUIESCE);
      bad.push_back(32'h0000_0000);
      where.push_back(W_USER_COUNT);
      bad.push_back(32'h0000_0009);
      where.push_back(W_USER_COUNT);
      bad.push_back(32'h0000_000f);
      where.push_back(W_USER_COUNT);
      for (int e = 0; e < 8; e++) begin
        bad.push_back(32'h0000_0002);
        where.push_back(W_ELEMENT0 + word_t'(e));  // no operation
        bad.push_back(32'h0000_7aaa);
        where.push_back(W_ELEMENT0 + word_t'(e));  // seven operations
        bad.push_back(32'h0000_9002);
        where.push_back(W_ELEMENT0 + word_t'(e));  // reserved bit
      end
      foreach (bad[k]) begin
        if (side == 0) apb_write(where[k], bad[k]);
        else tdr_access(where[k], 1'b1, bad[k], 1'b0);
      end
      drain();
    end
    // Partial strobes refuse an APB write; misaligned and off-page addresses
    // never reach the page
    apb.queue.push_back('{addr: {4'd0, W_CONFIG, 2'd0}, write: 1'b1, data: 32'h1, strobe: 4'h7
                        });
    apb.queue.push_back('{addr: {4'd0, W_CONFIG, 2'd1}, write: 1'b1, data: 32'h1, strobe: 4'hf
                        });
    apb.queue.push_back('{addr: {4'd2, W_CONFIG, 2'd0}, write: 1'b1, data: 32'h1, strobe: 4'hf
                        });
    drain();
    // Boundary values that pass
    apb_write(W_CONFIG, 32'h0000_0048);
    apb_write(W_USER_COUNT, 32'h0000_0008);
    apb_write(W_ELEMENT0 + 7, 32'h0002_6fff);
    tdr_access(W_RETENTION, 1'b1, 32'h0000_0001, 1'b0);
    tdr_access(W_QUIESCE, 1'b1, 32'h0000_0001, 1'b0);
    drain();
  endtask

  task automatic busy_rules();
    data_t value;
    run_manual = 1'b1;
    @(cycle_done);
    busy = 1'b1;
    for (int w = 0; w < 16; w++) begin
      apb_write(word_t'(w), random_data(word_t'(w)));
      tdr_access(word_t'(w), 1'b1, random_data(word_t'(w)), 1'b0);
    end
    apb_write(W_CTRL, 32'h1);
    apb_write(W_CTRL, 32'h8);
    tdr_access(W_CTRL, 1'b1, 32'h9, 1'b0);
    apb_write(W_CTRL, 32'h6);
    tdr_access(W_IRQ, 1'b1, 32'h1, 1'b0);
    apb_write(W_REPAIR0 + 2, 32'h1234_5678);
    apb_write(W_REPAIR0 + 3, 32'h0000_0002);
    drain();
    read_apb(W_CTRL, value);
    expect_value(value, 32'h4, "IRQ_EN written while busy");
    busy = 1'b0;
    apb_write(W_CTRL, 32'h0);
    drain();
    run_manual = 1'b0;
  endtask

  // Same-cycle outcomes: the APB access runs first and the TDR access one
  // cycle later, so the TDR write is the one kept and a TDR read sees the
  // APB write
  task automatic same_cycle_rules();
    data_t value;
    apb_write(W_CONFIG, 32'h0000_0011);
    tdr_access(W_CONFIG, 1'b1, 32'h0000_0022, 1'b1);
    drain();
    read_apb(W_CONFIG, value);
    expect_value(value, 32'h0000_0022, "CONFIG after APB and TDR writes in one cycle");

    apb_write(W_RETENTION, 32'h0000_0777);
    tdr_access(W_RETENTION, 1'b0, '0, 1'b1);
    drain();
    expect_value(tdr_last_read, 32'h0000_0777, "TDR read beside an APB write");

    apb_read(W_QUIESCE);
    tdr_access(W_QUIESCE, 1'b1, 32'h0000_0099, 1'b1);
    drain();
    if (last_read === 32'h0000_0099) fail_test("APB read saw the TDR write of its own cycle");
    read_apb(W_QUIESCE, value);
    expect_value(value, 32'h0000_0099, "QUIESCE_TIMEOUT after the TDR write");

    // START from both sides: the TDR one meets the START pulse and is refused
    apb_write(W_CTRL, 32'h0000_0001);
    tdr_access(W_CTRL, 1'b1, 32'h0000_0001, 1'b1);
    drain();
    if (!tdr_last_error) fail_test("second START beside an APB START not refused");
    while (busy) step();

    // A guarded write right behind an APB START is refused
    apb_write(W_CTRL, 32'h0000_0001);
    tdr_access(W_CONFIG, 1'b1, 32'h0000_0031, 1'b1);
    drain();
    if (!tdr_last_error) fail_test("CONFIG write beside an APB START not refused");
    while (busy) step();

    // Low half from APB and high half from the TDR in one cycle
    apb_write(W_REPAIR0 + 4, 32'hcafe_f00d);
    tdr_access(W_REPAIR0 + 5, 1'b1, 32'h0000_0003, 1'b1);
    drain();
    expect_value(data_t'(m_stage_repair[31:0]), 32'hcafe_f00d, "stage low half");

    // IRQ W1C from both sides
    for (int n = 0; n < 50; n++) begin
      for (int w = 0; w < 16; w++) begin
        apb_write(word_t'(w), random_data(word_t'(w)));
        tdr_access(word_t'(chance(500) ? w : pick(0, 15)), chance(500), random_data(word_t'(w)),
                   1'b1);
        drain();
        while (busy) step();
      end
    end
  endtask

  task automatic staging();
    data_t lo;
    data_t hi;
    for (int n = 0; n < 200; n++) begin
      int m;
      m  = pick(0, 3);
      lo = rand32();
      hi = rand32();
      if (chance(500)) apb_write(W_REPAIR0 + word_t'(2 * m), lo);
      else tdr_access(W_REPAIR0 + word_t'(2 * m), 1'b1, lo, 1'b0);
      drain();
      // A low half of another memory in between leaves this one alone
      if (chance(300)) begin
        int other;
        other = pick(0, 3);
        if (other != m) apb_write(W_REPAIR0 + word_t'(2 * other), rand32());
      end
      if (chance(500)) apb_write(W_REPAIR0 + word_t'(2 * m + 1), hi);
      else tdr_access(W_REPAIR0 + word_t'(2 * m + 1), 1'b1, hi, 1'b0);
      drain();
      if (m_stage_mem !== 2'(m) || m_stage_repair !== {hi[1:0], lo}) begin
        fail_test($sformatf(
                  "stage of memory %0d is %h, expected %h", m, m_stage_repair, {hi[1:0], lo}));
      end
    end
    // A high half alone stages with the low half held before
    apb_write(W_REPAIR0 + 6, 32'h0bad_cafe);
    apb_write(W_REPAIR0 + 7, 32'h0000_0001);
    apb_write(W_REPAIR0 + 7, 32'h0000_0002);
    drain();
    expect_value(data_t'(m_stage_repair[31:0]), 32'h0bad_cafe, "second stage low half");
  endtask

  task automatic irq_rules();
    data_t value;
    run_manual = 1'b1;
    apb_write(W_CTRL, 32'h0000_0004);
    drain();
    // A run end raises DONE, IRQ.DONE and o_irq
    done = 1'b1;
    step();
    done = 1'b0;
    step();
    if (!irq) fail_test("o_irq low after a run end with IRQ_EN");
    read_apb(W_STATUS, value);
    if (!value[1]) fail_test("STATUS.DONE low after a run end");
    // Writing 0 keeps the flag, writing 1 clears it
    apb_write(W_IRQ, 32'hffff_fffe);
    drain();
    if (!irq) fail_test("IRQ cleared by a 0");
    tdr_access(W_IRQ, 1'b1, 32'h1, 1'b0);
    drain();
    if (irq) fail_test("IRQ not cleared by a 1");
    read_apb(W_STATUS, value);
    if (!value[1]) fail_test("DONE cleared by the IRQ write");
    // A run end in the cycle of the W1C keeps the flag
    for (int n = 0; n < 40; n++) begin
      apb_write(W_IRQ, 32'h1);
      while (apb.queue.size() > 0 || apb.phase != APB_ACCESS) step();
      run_cycles(n % 3);
      done = 1'b1;
      step();
      done = 1'b0;
      drain();
    end
    // IRQ_EN off masks o_irq, and CLEAR clears DONE
    apb_write(W_CTRL, 32'h0000_0000);
    drain();
    if (irq) fail_test("o_irq with IRQ_EN off");
    apb_write(W_CTRL, 32'h0000_0008);
    drain();
    read_apb(W_STATUS, value);
    if (value[1]) fail_test("DONE kept after CLEAR");
    read_apb(W_IRQ, value);
    if (!value[0] && m_irq_done) fail_test("IRQ.DONE cleared by CLEAR");
    apb_write(W_IRQ, 32'h1);
    drain();
    run_manual = 1'b0;
  endtask

  // Flip the copy of the stage pulse for one cycle, with and without a stage
  // write, and expect the mismatch for that cycle only. The copy holds the
  // complement, so the flipped copy equals the pulse.
  task automatic inject_stage_copy();
    parity_injected = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (k == 1) apb_write(W_REPAIR0 + 1, 32'h0000_0003);
      wait (stage_write === 1'(k));
      // A copy without a write breaks the unit's own assertion on purpose
      if (k == 0) $assertoff;
      force u_dut.stage_write_copy_r = 1'(k);
      #1;
      if (stage_error !== 1'b1) fail_test($sformatf("no stage error with the copy at %0d", k));
      step();
      release u_dut.stage_write_copy_r;
      step();
      $asserton;
      if (stage_error !== 1'b0) fail_test("stage error held after the copy recovered");
      drain();
    end
    parity_injected = 1'b0;
    $display("tb_mbist_regs: stage pulse copy checked with and without a stage write");
  endtask

  // Flip one bit of each stored register and expect exactly its parity error
  task automatic inject_parity();
    logic [MB_PARITY_BITS-1:0] expected;
    parity_injected = 1'b1;
    for (int p = 0; p < PARITY_BITS; p++) begin
      case (p)
        0: force u_dut.irq_en_r = ~m_irq_en;
        1: force u_dut.config_r.row_fast = ~m_row_fast;
        2: force u_dut.retention_r = m_retention ^ 24'h00_1000;
        3: force u_dut.watchdog_r = m_watchdog ^ 24'h80_0000;
        4: force u_dut.quiesce_r = m_quiesce ^ 16'h0001;
        5: force u_dut.user_count_r = m_user_count ^ 4'h2;
        6: force u_dut.element_r[0] = m_element[0] ^ 18'h2_0000;
        7: force u_dut.element_r[1] = m_element[1] ^ 18'h0_0001;
        8: force u_dut.element_r[2] = m_element[2] ^ 18'h0_0100;
        9: force u_dut.element_r[3] = m_element[3] ^ 18'h0_8000;
        10: force u_dut.element_r[4] = m_element[4] ^ 18'h1_0000;
        11: force u_dut.element_r[5] = m_element[5] ^ 18'h0_0020;
        12: force u_dut.element_r[6] = m_element[6] ^ 18'h0_4000;
        13: force u_dut.element_r[7] = m_element[7] ^ 18'h0_0800;
        14: force u_dut.repair_lo_r[0] = m_repair_lo[0] ^ 32'h8000_0000;
        15: force u_dut.repair_lo_r[1] = m_repair_lo[1] ^ 32'h0000_0001;
        16: force u_dut.repair_lo_r[2] = m_repair_lo[2] ^ 32'h0001_0000;
        default: force u_dut.repair_lo_r[3] = m_repair_lo[3] ^ 32'h0000_0100;
      endcase
      step();
      expected = '0;
      expected[p] = 1'b1;
      if (parity_error !== expected) begin
        fail_test($sformatf("parity bit %0d: error %h, expected %h", p, parity_error, expected));
      end
      case (p)
        0: release u_dut.irq_en_r;
        1: release u_dut.config_r.row_fast;
        2: release u_dut.retention_r;
        3: release u_dut.watchdog_r;
        4: release u_dut.quiesce_r;
        5: release u_dut.user_count_r;
        6: release u_dut.element_r[0];
        7: release u_dut.element_r[1];
        8: release u_dut.element_r[2];
        9: release u_dut.element_r[3];
        10: release u_dut.element_r[4];
        11: release u_dut.element_r[5];
        12: release u_dut.element_r[6];
        13: release u_dut.element_r[7];
        14: release u_dut.repair_lo_r[0];
        15: release u_dut.repair_lo_r[1];
        16: release u_dut.repair_lo_r[2];
        default: release u_dut.repair_lo_r[3];
      endcase
      run_cycles(3);
      if (parity_error !== expected)
        fail_test($sformatf("parity bit %0d cleared without a write", p));
      // Rewrite the register with the model's value
      if (p == 0) apb_write(W_CTRL, {29'd0, m_irq_en, 2'd0});
      else if (p == 1) apb_write(W_CONFIG, model_read(W_CONFIG));
      else if (p == 2) apb_write(W_RETENTION, model_read(W_RETENTION));
      else if (p == 3) apb_write(W_WATCHDOG, model_read(W_WATCHDOG));
      else if (p == 4) apb_write(W_QUIESCE, model_read(W_QUIESCE));
      else if (p == 5) apb_write(W_USER_COUNT, model_read(W_USER_COUNT));
      else if (p < 14) begin
        // An element of the reset table may be zero, which a write refuses
        data_t element;
        element = model_read(W_ELEMENT0 + word_t'(p - 6));
        if (element[14:12] == 0) element = 32'h0000_1002;
        apb_write(W_ELEMENT0 + word_t'(p - 6), element);
      end else begin
        apb_write(W_REPAIR0 + word_t'(2 * (p - 14)), m_repair_lo[p-14]);
      end
      drain();
      if (parity_error !== '0) fail_test($sformatf("parity bit %0d after the rewrite", p));
    end
    parity_injected = 1'b0;
  endtask

endmodule
