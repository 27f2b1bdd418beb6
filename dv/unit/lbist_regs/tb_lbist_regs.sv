// LBIST register file testbench

module tb_lbist_regs;
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import sc_tb_apb_pkg::*;

  localparam logic [63:0] STIMULUS_SEED = 64'h1b15_7e55_0000_0c0b;
  localparam int unsigned RANDOM_CYCLES = 400000;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned SAMPLE_DELAY = 5;
  localparam int unsigned WORDS = 64;
  localparam int unsigned ENTRIES = TABLE_DEPTH;

  // The register file may use the table in the first three cycles of a run.
  // The sequencer model reads it from the eighth cycle on, as a re-run
  // checkpoint comes far later than that.
  localparam int unsigned REGS_TABLE_CYCLES = 3;
  localparam int unsigned SEQ_FIRST_READ = 8;

  typedef logic [31:0] data_t;
  typedef logic [REG_ADDR_WIDTH-1:0] word_t;
  typedef logic [MISR_WIDTH-1:0] entry_t;

  // Word addresses and field values from the register table of the specification
  localparam word_t W_CTRL = 6'h00;
  localparam word_t W_STATUS = 6'h01;
  localparam word_t W_IRQ = 6'h02;
  localparam word_t W_TIMING = 6'h03;
  localparam word_t W_QUIESCE = 6'h04;
  localparam word_t W_WATCHDOG = 6'h05;
  localparam word_t W_TAG = 6'h06;
  localparam word_t W_INDEX = 6'h07;
  localparam word_t W_DATA_LO = 6'h08;
  localparam word_t W_DATA_HI = 6'h09;
  localparam word_t W_CHECKPOINT_LO = 6'h0a;
  localparam word_t W_CHECKPOINT_HI = 6'h0b;
  localparam word_t W_SIGNATURE_LO = 6'h0c;
  localparam word_t W_SIGNATURE_HI = 6'h0d;
  localparam word_t W_PROGRESS = 6'h0e;
  localparam word_t W_VERSION = 6'h0f;
  localparam word_t W_SESSION0 = 6'h10;
  localparam word_t W_LAST = 6'h2f;
  localparam logic [11:0] A_DATA_LO = {4'd0, W_DATA_LO, 2'd0};
  localparam logic [11:0] A_DATA_HI = {4'd0, W_DATA_HI, 2'd0};
  localparam data_t VERSION = 32'h0001_0000;
  localparam logic [3:0] R_NONE = 4'b0000;
  localparam logic [3:0] R_RUNNING = 4'b0011;
  localparam logic [3:0] R_PASS = 4'b0101;
  localparam logic [3:0] R_ABORTED = 4'b0110;
  localparam logic [3:0] R_FAIL = 4'b1001;
  localparam logic [2:0] C_ALARM = 3'd5;
  localparam int unsigned MAX_LENGTH = 1200;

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
  logic                                tap_req_valid;
  reg_req_t                            tap_req;
  logic                                tap_rsp_valid;
  reg_rsp_t                            tap_rsp;
  logic                                start;
  logic                                stop;
  lbist_session_t                      sessions          [NUM_SESSIONS];
  lbist_timing_t                       timing;
  logic           [ TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic           [WATCHDOG_WIDTH-1:0] watchdog;
  logic                                diag_en;
  logic                                table_valid;
  session_index_t                      table_session;
  logic                                busy;
  logic                                started;
  logic                                start_event;
  logic                                done;
  logic                                report_write;
  session_index_t                      report_session;
  lbist_report_t                       report;
  logic                                rerun;
  session_index_t                      session;
  lbist_state_e                        state;
  logic           [ PATTERN_WIDTH-1:0] progress_patterns;
  window_t                             progress_window;
  logic                                alarm;
  entry_t                              misr_signature;
  entry_t                              checkpoint;
  logic                                irq;
  logic                                fail;
  logic                                dut_ram_en;
  logic                                dut_ram_we;
  window_t                             dut_ram_addr;
  entry_t                              dut_ram_wdata;
  entry_t                              ram_rdata;
  logic           [LB_PARITY_BITS-1:0] parity_error;

  // Sequencer side of the RAM, muxed as in the LBIST manager
  logic                                seq_ram_en;
  window_t                             seq_ram_addr;
  logic                                ram_en;
  logic                                ram_we;
  window_t                             ram_addr;
  entry_t                              ram_wdata;

  // The register file sits behind the APB front end, as in sc_top
  logic     [sc_apb_pkg::APB_PAGES-1:0] page_valid;
  logic                                 page_enable;
  sc_apb_pkg::apb_req_t                 page_req;
  sc_apb_pkg::apb_rsp_t                 page_rsp    [sc_apb_pkg::APB_PAGES];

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

  // The other pages refuse every transfer, as an address without a page does
  for (genvar p = 0; p < sc_apb_pkg::APB_PAGES; p++) begin : g_empty_page
    if (p != sc_apb_pkg::APB_PAGE_LBIST) begin : g_empty
      assign page_rsp[p] = '{refused: 1'b1, rdata: '0};
    end
  end

  sc_lbist_regs u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_req_valid        (page_valid[sc_apb_pkg::APB_PAGE_LBIST]),
      .i_req_enable       (page_enable),
      .i_req              (page_req),
      .o_rsp              (page_rsp[sc_apb_pkg::APB_PAGE_LBIST]),
      .i_tap_req_valid    (tap_req_valid),
      .i_tap_req          (tap_req),
      .o_tap_rsp_valid    (tap_rsp_valid),
      .o_tap_rsp          (tap_rsp),
      .o_start            (start),
      .o_stop             (stop),
      .o_sessions         (sessions),
      .o_timing           (timing),
      .o_quiesce_timeout  (quiesce_timeout),
      .o_watchdog         (watchdog),
      .o_diag_en          (diag_en),
      .o_table_valid      (table_valid),
      .o_table_session    (table_session),
      .i_busy             (busy),
      .i_start_event      (start_event),
      .i_started          (started),
      .i_done             (done),
      .i_report_write     (report_write),
      .i_report_session   (report_session),
      .i_report           (report),
      .i_rerun            (rerun),
      .i_session          (session),
      .i_state            (state),
      .i_progress_patterns(progress_patterns),
      .i_progress_window  (progress_window),
      .i_alarm            (alarm),
      .i_misr_signature   (misr_signature),
      .i_checkpoint       (checkpoint),
      .o_irq              (irq),
      .o_fail             (fail),
      .o_ram_en           (dut_ram_en),
      .o_ram_we           (dut_ram_we),
      .o_ram_addr         (dut_ram_addr),
      .o_ram_wdata        (dut_ram_wdata),
      .i_ram_rdata        (ram_rdata),
      .o_parity_error     (parity_error)
  );

  assign ram_en    = dut_ram_en | seq_ram_en;
  assign ram_we    = dut_ram_en & dut_ram_we;
  assign ram_addr  = dut_ram_en ? dut_ram_addr : seq_ram_addr;
  assign ram_wdata = dut_ram_wdata;

  sc_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(MISR_WIDTH)
  ) u_ram (
      .i_clk  (clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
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

  // Reference model of the register map
  typedef struct packed {
    logic [3:0] result;
    logic [2:0] cause;
    logic [1:0] diag;
    logic [7:0] window;
  } model_report_t;

  bit                   m_irq_en;
  bit                   m_diag_en;
  logic          [ 3:0] m_fall;
  logic          [ 3:0] m_rise;
  logic          [ 7:0] m_reset_cycles;
  logic          [15:0] m_quiesce;
  data_t                m_watchdog;
  bit                   m_tag_valid;
  logic          [ 1:0] m_tag_session;
  logic          [ 7:0] m_index;
  data_t                m_staged;
  entry_t               m_seed         [NUM_SESSIONS];
  logic          [15:0] m_patterns     [NUM_SESSIONS];
  logic          [10:0] m_length       [NUM_SESSIONS];
  bit                   m_double       [NUM_SESSIONS];
  bit                   m_enable       [NUM_SESSIONS];
  logic          [15:0] m_mask         [NUM_SESSIONS];
  entry_t               m_expect       [NUM_SESSIONS];
  model_report_t        m_result       [NUM_SESSIONS];
  bit                   m_done;
  bit                   m_irq_done;
  entry_t               m_table        [     ENTRIES];
  bit                   m_table_known  [     ENTRIES];
  bit                   m_start_pulse;
  bit                   m_stop_pulse;

  task automatic model_reset();
    m_irq_en       = 1'b0;
    m_diag_en      = 1'b0;
    m_fall         = 4'd4;
    m_rise         = 4'd4;
    m_reset_cycles = 8'd16;
    m_quiesce      = 16'd1024;
    m_watchdog     = 32'hffff_ffff;
    m_tag_valid    = 1'b0;
    m_tag_session  = '0;
    m_index        = '0;
    m_staged       = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      m_seed[s]     = 64'h1;
      m_patterns[s] = '0;
      m_length[s]   = 11'(MAX_LENGTH);
      m_double[s]   = 1'b0;
      m_enable[s]   = 1'b0;
      m_mask[s]     = '0;
      m_expect[s]   = '0;
      m_result[s]   = '0;
    end
    m_done     = 1'b0;
    m_irq_done = 1'b0;
  endtask

  function automatic bit is_session_word(word_t word);
    return word >= W_SESSION0 && word <= W_LAST;
  endfunction

  function automatic int session_of(word_t word);
    return int'(word - W_SESSION0) / 8;
  endfunction

  function automatic int offset_of(word_t word);
    return int'(word - W_SESSION0) % 8;
  endfunction

  function automatic bit model_any_result(logic [3:0] code);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (m_result[s].result == code) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An access is refused on an unlisted or misaligned address, a write to a
  // read-only word, a partial strobe, a run-guarded write while busy, or a
  // field out of range after the unlisted bits are dropped
  // A CTRL write with START set
  function automatic bit is_start_write(word_t word, bit write, data_t data);
    return write && word == W_CTRL && data[0];
  endfunction

  function automatic bit model_refused(logic [11:0] addr, bit from_apb, bit write, data_t data,
                                       logic [3:0] strobe, bit run);
    word_t word;
    word = from_apb ? addr[7:2] : addr[5:0];
    if (from_apb && (addr[1:0] != 0 || addr[11:8] != 0)) return 1'b1;
    if (word > W_LAST) return 1'b1;
    if (!write) return 1'b0;
    if (word inside {W_STATUS, W_CHECKPOINT_LO, W_CHECKPOINT_HI, W_SIGNATURE_LO, W_SIGNATURE_HI,
                     W_PROGRESS, W_VERSION}) begin
      return 1'b1;
    end
    if (is_session_word(word) && offset_of(word) == 7) return 1'b1;
    if (from_apb && strobe != 4'hf) return 1'b1;
    if (run) begin
      if (word inside {W_TIMING, W_QUIESCE, W_WATCHDOG, W_TAG, W_INDEX, W_DATA_LO, W_DATA_HI}) begin
        return 1'b1;
      end
      if (is_session_word(word)) return 1'b1;
      if (word == W_CTRL && (data[0] || data[4])) return 1'b1;
    end
    if (word == W_TIMING && (data[3:0] == 0 || data[7:4] == 0 || data[15:8] == 0)) return 1'b1;
    if (word == W_QUIESCE && data[15:0] == 0) return 1'b1;
    if (word == W_WATCHDOG && data == 0) return 1'b1;
    if (is_session_word(
            word
        ) && offset_of(
            word
        ) == 3 && (data[10:0] == 0 || data[10:0] > 11'(MAX_LENGTH))) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read value of a word; known is cleared for a table entry never written
  function automatic data_t model_read(word_t word, output bit known);
    data_t value;
    value = '0;
    known = 1'b1;
    if (is_session_word(word)) begin
      int s;
      s = session_of(word);
      case (offset_of(
          word
      ))
        0: value = m_seed[s][31:0];
        1: value = m_seed[s][63:32];
        2: value[15:0] = m_patterns[s];
        3: value = {m_enable[s], 14'd0, m_double[s], 5'd0, m_length[s]};
        4: value[15:0] = m_mask[s];
        5: value = m_expect[s][31:0];
        6: value = m_expect[s][63:32];
        default: begin
          model_report_t r;
          r = m_result[s];
          if (alarm) begin
            r.result = R_FAIL;
            r.cause  = C_ALARM;
          end
          value = {8'd0, r.window, 6'd0, r.diag, 1'b0, r.cause, r.result};
        end
      endcase
      return value;
    end
    case (word)
      W_CTRL: value = {28'd0, m_diag_en, m_irq_en, 2'd0};
      W_STATUS:
      value = {
        19'd0,
        5'(state),
        session,
        rerun,
        alarm,
        model_any_result(R_ABORTED),
        model_any_result(R_FAIL) | alarm,
        m_done,
        busy
      };
      W_IRQ: value = {31'd0, m_irq_done};
      W_TIMING: value = {16'd0, m_reset_cycles, m_rise, m_fall};
      W_QUIESCE: value = {16'd0, m_quiesce};
      W_WATCHDOG: value = m_watchdog;
      W_TAG: value = {23'd0, m_tag_valid, 6'd0, m_tag_session};
      W_INDEX: value = {24'd0, m_index};
      W_DATA_LO: begin
        value = m_table[m_index][31:0];
        known = m_table_known[m_index];
      end
      W_DATA_HI: begin
        value = m_table[m_index][63:32];
        known = m_table_known[m_index];
      end
      W_CHECKPOINT_LO: value = checkpoint[31:0];
      W_CHECKPOINT_HI: value = checkpoint[63:32];
      W_SIGNATURE_LO: value = misr_signature[31:0];
      W_SIGNATURE_HI: value = misr_signature[63:32];
      W_PROGRESS: value = {8'd0, progress_window, progress_patterns};
      W_VERSION: value = VERSION;
      default: value = '0;
    endcase
    return value;
  endfunction

  task automatic model_write(word_t word, data_t data);
    if (is_session_word(word)) begin
      int s;
      s = session_of(word);
      case (offset_of(
          word
      ))
        0: m_seed[s][31:0] = data;
        1: m_seed[s][63:32] = data;
        2: m_patterns[s] = data[15:0];
        3: begin
          m_length[s] = data[10:0];
          m_double[s] = data[16];
          m_enable[s] = data[31];
        end
        4: m_mask[s] = data[15:0];
        5: m_expect[s][31:0] = data;
        6: m_expect[s][63:32] = data;
        default: ;
      endcase
      return;
    end
    case (word)
      W_CTRL: begin
        m_irq_en  = data[2];
        m_diag_en = data[3];
        if (data[0]) m_start_pulse = 1'b1;
        if (data[1]) m_stop_pulse = 1'b1;
        if (data[4]) begin
          for (int s = 0; s < NUM_SESSIONS; s++) m_result[s] = '0;
          m_done = 1'b0;
        end
      end
      W_IRQ:      if (data[0]) m_irq_done = 1'b0;
      W_TIMING: begin
        m_fall         = data[3:0];
        m_rise         = data[7:4];
        m_reset_cycles = data[15:8];
      end
      W_QUIESCE:  m_quiesce = data[15:0];
      W_WATCHDOG: m_watchdog = data;
      W_TAG: begin
        m_tag_session = data[1:0];
        m_tag_valid   = data[8];
      end
      W_INDEX:    m_index = data[7:0];
      W_DATA_LO: begin
        m_staged = data;
      end
      W_DATA_HI: begin
        m_table[m_index]       = {data, m_staged};
        m_table_known[m_index] = 1'b1;
        m_index                = m_index + 1'b1;
      end
      default:    ;
    endcase
  endtask

  // Counters that show what the run exercised
  int unsigned checks = 0;
  int unsigned apb_reads = 0;
  int unsigned apb_writes = 0;
  int unsigned apb_refusals = 0;
  int unsigned tap_accesses = 0;
  int unsigned tap_meetings = 0;
  int unsigned tap_beside_refused = 0;
  int unsigned tap_refusals = 0;
  int unsigned table_reads = 0;
  int unsigned table_reads_unknown = 0;
  int unsigned table_writes = 0;
  int unsigned table_read_after_change = 0;
  int unsigned runs = 0;
  int unsigned reports = 0;
  int unsigned alarm_reads = 0;
  int unsigned resets = 0;
  int unsigned first_cycle_accesses = 0;
  int unsigned run_start_checks = 0;
  int unsigned busy_refusals = 0;
  int unsigned posted_writes = 0;
  int unsigned late_responses = 0;
  int unsigned early_runs = 0;
  int unsigned run_start_table_reads = 0;
  int unsigned run_table_cycles = 0;
  int unsigned run_table_cycles_max = 0;
  int unsigned runs_with_table_work = 0;
  int unsigned seq_reads = 0;
  int unsigned first_cycle_table_reads = 0;
  int unsigned table_reads_next_cycle = 0;
  int unsigned tap_changes_in_setup = 0;
  int unsigned table_reads_seq_reading = 0;
  int unsigned table_read_waits = 0;
  int unsigned tap_waits_through_read = 0;

  task automatic fail_test(string message);
    $display("tb_lbist_regs: FAIL at %0t: %s", $time, message);
    $fatal(1, "%s", message);
  endtask

  // APB requester
  apb_schedule   apb = new();
  bit            apb_completed;
  data_t         apb_table_data;
  bit            apb_table_known;
  bit            apb_verdict;
  bit            apb_verdict_busy;
  bit            apb_random;
  bit            apb_back_to_back;
  word_t         last_change_word;
  int unsigned   last_change_cycle;

  // TAP requester: a request goes in any cycle, or waits for an APB access
  // phase or setup phase to arrive in
  typedef enum int {
    TAP_ANY,
    TAP_AT_ACCESS,
    TAP_AT_SETUP
  } tap_timing_e;

  typedef struct {
    reg_req_t    req;
    tap_timing_e timing;
  } tap_transfer_t;

  tap_transfer_t tap_queue         [$];
  bit            tap_outstanding;
  int unsigned   tap_request_cycle;
  bit            tap_executed;
  bit            tap_held;
  int unsigned   tap_held_cycles;
  reg_req_t      tap_held_req;
  bit            tap_expect_error;
  data_t         tap_expect_data;
  bit            tap_expect_known;
  bit            tap_expect_write;
  int unsigned   tap_gap;
  bit            tap_random;

  // Sequencer model
  bit            seq_random;
  int            seq_start_delay;
  int            seq_run_left;
  bit            seq_done_next;
  bit            seq_start_next;
  int unsigned   alarm_left;
  bit            parity_injected;
  int unsigned   cycle;
  int unsigned   reset_left;
  int unsigned   reset_done_cycle;
  int unsigned   busy_age;
  bit            seq_manual;
  data_t         last_read;

  // Compare the registered outputs with the model after each edge
  task automatic check_outputs();
    if (start !== m_start_pulse)
      fail_test($sformatf("o_start %b, expected %b", start, m_start_pulse));
    if (stop !== m_stop_pulse) fail_test($sformatf("o_stop %b, expected %b", stop, m_stop_pulse));
    if (!rst_n) return;
    if (timing.fall_settle !== m_fall || timing.rise_settle !== m_rise ||
        timing.reset_cycles !== m_reset_cycles) begin
      fail_test($sformatf("o_timing %h", timing));
    end
    if (quiesce_timeout !== m_quiesce) fail_test("o_quiesce_timeout");
    if (!parity_injected && watchdog !== m_watchdog) fail_test("o_watchdog");
    if (diag_en !== m_diag_en) fail_test("o_diag_en");
    if (table_valid !== m_tag_valid || table_session !== m_tag_session)
      fail_test("table tag outputs");
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (sessions[s].seed !== m_seed[s] || sessions[s].expected !== m_expect[s] ||
          sessions[s].patterns_m1 !== m_patterns[s] || sessions[s].chain_len !== m_length[s] ||
          sessions[s].double_pulse !== m_double[s] || sessions[s].enable !== m_enable[s] ||
          (!parity_injected && sessions[s].mask !== m_mask[s])) begin
        fail_test($sformatf("o_sessions[%0d] differs from the model", s));
      end
    end
    if (irq !== (m_irq_done && m_irq_en)) fail_test($sformatf("o_irq %b", irq));
    if (fail !== model_any_result(R_FAIL)) fail_test($sformatf("o_fail %b", fail));
    if (!parity_injected && parity_error !== '0)
      fail_test($sformatf("parity error %h", parity_error));
    checks++;
  endtask

  // Evaluate one cycle in the middle of the cycle: check the APB access
  // phase and the TAP execution against the model, then apply the effects
  // that the next edge makes
  task automatic evaluate_cycle();
    bit apb_access;
    bit page_access;
    bit apb_wait;
    bit start_now;
    bit tap_now;
    reg_req_t tap_exec_req;

    start_now = m_start_pulse;
    m_start_pulse = 1'b0;
    m_stop_pulse = 1'b0;
    apb_access = psel && penable;

    // Expect one wait state in the first access cycle of every read outside
    // reset, and PREADY high in every other cycle
    apb_wait = apb_access && apb.access_cycle == 0 && rst_n && !pwrite;
    if (pready !== !apb_wait) begin
      fail_test($sformatf(
                "PREADY %b, expected %b (PSEL %b PENABLE %b PWRITE %b PADDR %h, access cycle %0d)",
                pready,
                !apb_wait,
                psel,
                penable,
                pwrite,
                paddr,
                apb.access_cycle
                ));
    end
    apb_completed = apb_access && !apb_wait;

    // Table port: the register file only while idle or early in a run, and
    // never together with the sequencer
    if (dut_ram_en && seq_ram_en) fail_test("register file and sequencer meet at the RAM");
    if (seq_ram_en) seq_reads++;
    if (busy && busy_age == 0) run_table_cycles = 0;
    if (busy && dut_ram_en) begin
      if (busy_age >= REGS_TABLE_CYCLES) begin
        fail_test($sformatf("register file drives the RAM in cycle %0d of a run", busy_age));
      end
      run_table_cycles++;
      if (run_table_cycles == 1) runs_with_table_work++;
      if (run_table_cycles > run_table_cycles_max) run_table_cycles_max = run_table_cycles;
    end

    // A setup phase in reset is checked against the reset state
    if (psel && !penable && !rst_n) begin
      apb_verdict = model_refused(paddr, 1'b1, pwrite, pwdata, pstrb, 1'b0);
      apb_verdict_busy = 1'b0;
    end

    if (!rst_n) begin
      if (apb_completed && pslverr !== 1'b1) fail_test("access in reset not refused");
      model_reset();
      tap_held = 1'b0;
      return;
    end

    // The first access cycle runs the access with the verdict of the setup
    // phase, and a read takes the value of this cycle, the table entry that
    // TABLE_INDEX names included
    page_access = apb_access && apb.access_cycle == 0 && paddr[11:8] == 0 && paddr[1:0] == 0;
    if (apb_access && apb.access_cycle == 0 && !pwrite && !apb_verdict) begin
      apb_table_data = model_read(paddr[7:2], apb_table_known);
      if (paddr inside {A_DATA_LO, A_DATA_HI}) begin
        table_read_waits++;
        table_reads++;
        if (!apb_table_known) table_reads_unknown++;
        if (cycle - last_change_cycle <= 2) table_read_after_change++;
        if (cycle - last_change_cycle == 1) table_reads_next_cycle++;
        if (busy && seq_ram_en) table_reads_seq_reading++;
        if (busy && busy_age < REGS_TABLE_CYCLES) run_start_table_reads++;
        if (cycle == reset_done_cycle) first_cycle_table_reads++;
      end
    end
    if (page_access && pwrite && !apb_verdict) begin
      word_t word;
      word = paddr[7:2];
      apb_writes++;
      if (word == W_DATA_HI) table_writes++;
      if (word inside {W_INDEX, W_DATA_HI}) last_change_cycle = cycle;
      model_write(word, pwdata);
    end

    // APB answer, checked in the cycle that ends the access phase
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
      if (apb_verdict) apb_refusals++;
      if (apb_verdict_busy) busy_refusals++;
      if (cycle == reset_done_cycle || cycle == reset_done_cycle + 1) first_cycle_accesses++;
      if (!pwrite && !apb_verdict) begin
        word_t word;
        word = paddr[7:2];
        apb_reads++;
        if (is_session_word(word) && offset_of(word) == 7 && alarm) alarm_reads++;
        if (apb_table_known && prdata !== apb_table_data) begin
          fail_test($sformatf("APB read of word %h gives %h, expected %h", word, prdata,
                              apb_table_data));
        end
        last_read = prdata;
      end
      if ((pwrite || apb_verdict) && prdata !== '0) fail_test("PRDATA not zero");
    end

    // TAP access: a request that meets the first access cycle of a transfer
    // to the LBIST page waits one cycle. Transfers that the front end
    // refuses for their page or alignment never reach the register file.
    tap_now = 1'b0;
    if (tap_held && !page_access) begin
      tap_now      = 1'b1;
      tap_exec_req = tap_held_req;
      tap_held     = 1'b0;
    end else if (tap_held) begin
      tap_held_cycles++;
    end else if (tap_req_valid) begin
      if (apb_access && !page_access) tap_beside_refused++;
      if (page_access) begin
        tap_held        = 1'b1;
        tap_held_cycles = 1;
        tap_held_req    = tap_req;
        tap_meetings++;
        if (apb_wait && paddr inside {A_DATA_LO, A_DATA_HI}) tap_waits_through_read++;
      end else begin
        tap_now         = 1'b1;
        tap_held_cycles = 0;
        tap_exec_req    = tap_req;
      end
    end
    if (tap_now) begin
      bit known;
      tap_accesses++;
      tap_expect_write = tap_exec_req.write;
      tap_expect_error = model_refused(12'(tap_exec_req.addr), 1'b0, tap_exec_req.write,
                                       tap_exec_req.wdata, 4'hf, busy) ||
          (start_now && is_start_write(tap_exec_req.addr, tap_exec_req.write, tap_exec_req.wdata));
      tap_expect_data = model_read(tap_exec_req.addr, known);
      tap_expect_known = known;
      tap_executed = 1'b1;
      if (tap_expect_error) tap_refusals++;
      if (!tap_exec_req.write && tap_exec_req.addr inside {W_DATA_LO, W_DATA_HI}) begin
        table_reads++;
        if (!known) table_reads_unknown++;
        if (cycle - last_change_cycle <= 2) table_read_after_change++;
        if (cycle - last_change_cycle == 1) table_reads_next_cycle++;
        if (busy && seq_ram_en) table_reads_seq_reading++;
        if (busy && busy_age < REGS_TABLE_CYCLES) run_start_table_reads++;
        if (cycle == reset_done_cycle) first_cycle_table_reads++;
      end
      if (tap_exec_req.write && !tap_expect_error) begin
        if (tap_exec_req.addr inside {W_INDEX, W_DATA_HI} && psel && !penable && !pwrite &&
            paddr[7:2] inside {W_DATA_LO, W_DATA_HI}) begin
          tap_changes_in_setup++;
        end
        if (tap_exec_req.addr == W_DATA_HI) table_writes++;
        if (tap_exec_req.addr inside {W_INDEX, W_DATA_HI}) last_change_cycle = cycle;
        model_write(tap_exec_req.addr, tap_exec_req.wdata);
      end
    end

    // Check a setup phase against BUSY of its access phase: a start event of
    // this cycle counts as busy, and a START meets the pulse of a TAP START
    // of this cycle
    if (psel && !penable) begin
      apb_verdict = model_refused(paddr, 1'b1, pwrite, pwdata, pstrb, busy || start_event) ||
          (m_start_pulse && is_start_write(paddr[7:2], pwrite, pwdata) && paddr[11:8] == 0 &&
           paddr[1:0] == 0);
      apb_verdict_busy = apb_verdict && !model_refused(paddr, 1'b1, pwrite, pwdata, pstrb, 1'b0);
    end

    // Sequencer reports: a start clears before a report of the same cycle,
    // and a run end sets the done flags over a clear of the same cycle
    if (started) begin
      for (int s = 0; s < NUM_SESSIONS; s++) m_result[s] = '0;
      m_done = 1'b0;
    end
    if (report_write) begin
      m_result[report_session] = report;
      reports++;
    end
    if (done) begin
      m_done     = 1'b1;
      m_irq_done = 1'b1;
    end

    // Writes accepted before a run are in the RAM once the register file
    // has handed the port over
    if (busy && busy_age == REGS_TABLE_CYCLES) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (m_table_known[e] && u_ram.mem_r[e] !== m_table[e]) begin
          fail_test($sformatf(
                    "entry %0d in run cycle %0d is %h, expected %h",
                    e,
                    busy_age,
                    u_ram.mem_r[e],
                    m_table[e]
                    ));
        end
      end
      run_start_checks++;
    end
  endtask

  // Latest response: one cycle after the access ran, or two for a read that
  // ran at once and found its entry still on the way from the RAM
  function automatic int unsigned tap_age_limit();
    return tap_held_cycles == 0 ? 2 : tap_held_cycles + 1;
  endfunction

  // Check a TAP response after the edge
  task automatic check_tap_response();
    if (!rst_n) return;
    if (tap_rsp_valid) begin
      int unsigned age;
      if (!tap_outstanding) fail_test("TAP response without a request");
      age = cycle - tap_request_cycle;
      if (age < tap_held_cycles + 1 || age > tap_age_limit()) begin
        fail_test($sformatf(
                  "TAP response %0d cycles after the request, held for %0d", age, tap_held_cycles));
      end
      if (!tap_executed) fail_test("TAP response before the access ran");
      if (tap_rsp.error !== tap_expect_error) begin
        fail_test($sformatf("TAP error %b, expected %b", tap_rsp.error, tap_expect_error));
      end
      if (!tap_expect_write && !tap_expect_error && tap_expect_known &&
          tap_rsp.rdata !== tap_expect_data) begin
        fail_test($sformatf("TAP read data %h, expected %h", tap_rsp.rdata, tap_expect_data));
      end
      tap_outstanding = 1'b0;
      tap_executed = 1'b0;
      tap_gap = pick(2, 6);
    end else if (tap_outstanding && cycle - tap_request_cycle >= tap_age_limit()) begin
      fail_test("TAP response missing");
    end
  endtask

  // Random register traffic
  function automatic word_t random_word();
    int unsigned r;
    r = pick(0, 99);
    if (r < 30) return word_t'(pick(int'(W_INDEX), int'(W_DATA_HI)));
    if (r < 50) return word_t'(pick(int'(W_SESSION0), int'(W_LAST)));
    if (r < 92) return word_t'(pick(0, 15));
    return word_t'(pick(48, 63));
  endfunction

  function automatic data_t random_data(word_t word);
    data_t value;
    value = rand32();
    if (chance(100)) return value;
    if (is_session_word(word) && offset_of(word) == 3) begin
      value[10:0] = chance(900) ? 11'(pick(1, MAX_LENGTH)) : 11'(pick(MAX_LENGTH + 1, 2047));
      return value;
    end
    case (word)
      W_CTRL: begin
        value[0] = chance(60);
        value[1] = chance(60);
        value[4] = chance(80);
      end
      W_IRQ: value[0] = chance(500);
      W_TIMING: begin
        value[3:0]  = 4'(pick(1, 15));
        value[7:4]  = 4'(pick(1, 15));
        value[15:8] = 8'(pick(1, 255));
      end
      W_QUIESCE: value[15:0] = 16'(pick(1, 65535));
      W_WATCHDOG: if (value == 0) value = 1;
      default: ;
    endcase
    return value;
  endfunction

  function automatic apb_transfer_t random_apb();
    apb_transfer_t t;
    word_t word;
    word     = random_word();
    t.write  = chance(450);
    t.data   = random_data(word);
    t.addr   = {4'd0, word, 2'd0};
    t.strobe = chance(30) ? 4'(pick(0, 14)) : 4'hf;
    if (chance(20)) t.addr[1:0] = 2'(pick(1, 3));
    if (chance(15)) t.addr[11:8] = 4'(pick(1, 15));
    return t;
  endfunction

  function automatic reg_req_t random_tap();
    reg_req_t r;
    r.target = TARGET_LBIST;
    r.addr   = random_word();
    r.write  = chance(450);
    r.wdata  = random_data(r.addr);
    return r;
  endfunction

  // Drive the inputs of the next cycle, right after the edge
  task automatic drive_next();
    // APB phases, with the access phase held while PREADY is low
    if (!apb.advance(apb_completed)) begin
      if (apb_random && apb.queue.size() == 0 && chance(600)) apb.queue.push_back(random_apb());
      if (apb.phase == APB_ACCESS) begin
        apb.gap = chance(400) ? 0 : pick(1, 3);
        if (apb_back_to_back) apb.gap = 0;
      end
      apb.next(1'b1);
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

    // TAP requests, some timed to meet an APB access phase
    tap_req_valid = 1'b0;
    tap_req = reg_req_t'(40'(rand64()));
    if (tap_gap > 0) tap_gap--;
    if (tap_random && tap_queue.size() == 0 && chance(150)) begin
      tap_queue.push_back('{req: random_tap(), timing: chance(500) ? TAP_AT_ACCESS : TAP_ANY});
    end
    // A request waiting for an APB phase that no queued transfer brings goes alone
    if (tap_queue.size() > 0 && tap_queue[0].timing != TAP_ANY && apb.phase == APB_IDLE &&
        apb.queue.size() == 0 && !apb_random) begin
      tap_queue[0].timing = TAP_ANY;
    end
    if (rst_n && reset_left == 0 && !tap_outstanding && tap_gap == 0 && tap_queue.size() > 0 &&
        (tap_queue[0].timing == TAP_ANY ||
         (tap_queue[0].timing == TAP_AT_ACCESS && apb.phase == APB_ACCESS) ||
         (tap_queue[0].timing == TAP_AT_SETUP && apb.phase == APB_SETUP))) begin
      tap_transfer_t t;
      t = tap_queue.pop_front();
      tap_req_valid = 1'b1;
      tap_req = t.req;
      tap_outstanding = 1'b1;
      tap_request_cycle = cycle;
      tap_executed = 1'b0;
    end
  endtask

  // Sequencer: runs started by o_start or the start pin, reports, live status
  task automatic drive_sequencer();
    started      = 1'b0;
    start_event  = 1'b0;
    done         = 1'b0;
    report_write = 1'b0;
    seq_ram_en   = 1'b0;
    seq_ram_addr = window_t'(rand32());
    if (seq_manual) return;
    if (!rst_n) begin
      busy            = 1'b0;
      seq_start_delay = -1;
      seq_start_next  = 1'b0;
      seq_done_next   = 1'b0;
      return;
    end
    if (seq_done_next) begin
      busy          = 1'b0;
      seq_done_next = 1'b0;
    end
    if (!busy && seq_start_delay < 0 && !seq_start_next &&
        (start || (seq_random && chance(3)))) begin
      seq_start_delay = pick(0, 2);
    end
    // A run starts in the cycle after its start event, as in sc_lbist_seq
    if (seq_start_next) begin
      busy            = 1'b1;
      started         = 1'b1;
      seq_start_next  = 1'b0;
      seq_run_left    = (seq_random && chance(100)) ? 0 : pick(2, 40);
      runs++;
    end else if (!busy && seq_start_delay == 0) begin
      start_event     = 1'b1;
      seq_start_next  = 1'b1;
      seq_start_delay = -1;
    end else if (seq_start_delay > 0) begin
      seq_start_delay--;
    end else if (busy) begin
      if (stop && seq_run_left > 2) seq_run_left = 2;
      if (seq_run_left > 0) seq_run_left--;
    end
    if (busy) begin
      if (seq_random && chance(150)) begin
        report_write = 1'b1;
        report_session = session_index_t'(rand32());
        report.result =
            lbist_result_e'(pick(0, 4) == 0 ? R_NONE : pick(0, 3) == 0 ? R_RUNNING :
                            pick(0, 2) == 0 ? R_PASS : pick(0, 1) == 0 ? R_ABORTED : R_FAIL);
        report.cause = lbist_cause_e'(rand32());
        report.diag = lbist_diag_e'(rand32());
        report.window = window_t'(rand32());
      end
      seq_ram_en = busy_age >= SEQ_FIRST_READ && chance(300);
      if (seq_run_left == 0) begin
        done          = 1'b1;
        seq_done_next = 1'b1;
      end
    end
    if (chance(50)) state = lbist_state_e'(5'(rand32()));
    if (chance(50)) session = session_index_t'(rand32());
    if (chance(50)) rerun = chance(500);
    if (chance(50)) progress_patterns = 16'(rand32());
    if (chance(50)) progress_window = window_t'(rand32());
    if (chance(30)) misr_signature = rand64();
    if (chance(30)) checkpoint = rand64();
    if (alarm_left > 0) begin
      alarm_left--;
      alarm = alarm_left != 0;
    end else if (seq_random && chance(2)) begin
      alarm      = 1'b1;
      alarm_left = pick(5, 200);
    end
  endtask

  // Run the bench one cycle at a time: evaluate in the middle of the cycle,
  // check after the edge, then drive the next cycle
  event cycle_done;
  bit   engine_run = 1'b0;

  initial begin
    wait (engine_run);
    forever begin
      #(SAMPLE_DELAY);
      evaluate_cycle();
      busy_age = busy ? busy_age + 1 : 0;
      @(posedge clk);
      #1;
      cycle++;
      after_edge();
      ->cycle_done;
    end
  end

  // Count the rare table paths: a write that waits for a read, and a TAP
  // read whose entry is still on its way from the RAM
  always @(posedge clk) begin
    if (rst_n && u_dut.u_table.table_op == u_dut.u_table.OP_READ_POST) posted_writes++;
    if (rst_n && u_dut.tap_late) late_responses++;
  end

  task automatic after_edge();
    check_outputs();
    check_tap_response();
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        reset_done_cycle = cycle;
      end
    end
    if (!rst_n) begin
      tap_outstanding = 1'b0;
      tap_executed = 1'b0;
      alarm = 1'b0;
      alarm_left = 0;
    end
    drive_sequencer();
    drive_next();
    // Start the setup phase of a queued access in the last reset cycle
    if (reset_left == 1 && apb.phase == APB_IDLE && apb.queue.size() > 0) begin
      apb.start();
      psel    = 1'b1;
      penable = 1'b0;
      paddr   = apb.current.addr;
      pwrite  = apb.current.write;
      pwdata  = apb.current.data;
      pstrb   = apb.current.strobe;
    end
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
    while (apb.busy() || tap_queue.size() > 0 ||
           tap_outstanding) begin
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

  task automatic tap_access(word_t word, bit write, data_t data, bit meet);
    tap_queue.push_back('{req: '{target: TARGET_LBIST, write: write, addr: word, wdata: data},
                        timing: meet ? TAP_AT_ACCESS : TAP_ANY});
  endtask

  // Send a TAP request in the setup phase of the next APB transfer
  task automatic tap_access_at_setup(word_t word, bit write, data_t data);
    tap_queue.push_back('{req: '{target: TARGET_LBIST, write: write, addr: word, wdata: data},
                        timing: TAP_AT_SETUP});
  endtask

  // Reset for a few cycles from wherever the traffic is
  task automatic pulse_reset(int unsigned length);
    rst_n = 1'b0;
    reset_left = length;
    resets++;
  endtask

  // Read one word over APB and return what the bench saw
  task automatic read_now(word_t word, output data_t value);
    apb_read(word);
    drain();
    value = last_read;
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
    tap_req_valid = 1'b0;
    tap_req = '0;
    busy = 1'b0;
    started = 1'b0;
    done = 1'b0;
    report_write = 1'b0;
    report_session = '0;
    report = '0;
    rerun = 1'b0;
    session = '0;
    state = LB_ST_IDLE;
    progress_patterns = '0;
    progress_window = '0;
    alarm = 1'b0;
    misr_signature = '0;
    checkpoint = '0;
    seq_ram_en = 1'b0;
    seq_ram_addr = '0;
    apb.clear();
    apb_completed = 1'b0;
    apb_random = 1'b0;
    apb_back_to_back = 1'b0;
    tap_random = 1'b0;
    seq_random = 1'b0;
    seq_start_delay = -1;
    seq_run_left = 0;
    seq_done_next = 1'b0;
    seq_start_next = 1'b0;
    tap_outstanding = 1'b0;
    tap_executed = 1'b0;
    tap_held = 1'b0;
    tap_held_cycles = 0;
    tap_gap = 0;
    alarm_left = 0;
    parity_injected = 1'b0;
    seq_manual = 1'b0;
    last_read = '0;
    cycle = 0;
    reset_left = 0;
    busy_age = 0;
    last_change_cycle = 0;
    reset_done_cycle = 0;
    for (int e = 0; e < ENTRIES; e++) m_table_known[e] = 1'b0;
    model_reset();

    $display("tb_lbist_regs: reset from random state");
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    reset_left = 3;
    engine_run = 1'b1;
    run_cycles(4);

    directed_tests();

    $display("tb_lbist_regs: %0d cycles of random APB, TAP and sequencer traffic", RANDOM_CYCLES);
    apb_random = 1'b1;
    tap_random = 1'b1;
    seq_random = 1'b1;
    for (int unsigned n = 0; n < RANDOM_CYCLES; n++) begin
      step();
      if (chance(1) && reset_left == 0) pulse_reset(pick(2, 4));
    end
    apb_random = 1'b0;
    tap_random = 1'b0;
    seq_random = 1'b0;
    while (busy || alarm) step();
    drain();

    $display("tb_lbist_regs: whole table against the model");
    for (int e = 0; e < ENTRIES; e++) begin
      if (m_table_known[e] && u_ram.mem_r[e] !== m_table[e]) begin
        fail_test($sformatf("entry %0d is %h, expected %h", e, u_ram.mem_r[e], m_table[e]));
      end
    end

    report_counts();
    $display("TEST PASSED");
    $finish;
  end

  task automatic report_counts();
    $display("tb_lbist_regs: %0d output checks, %0d APB reads, %0d APB writes, %0d refusals",
             checks, apb_reads, apb_writes, apb_refusals);
    $display("tb_lbist_regs: %0d TAP accesses, %0d meeting an APB access, %0d refused",
             tap_accesses, tap_meetings, tap_refusals);
    $display("tb_lbist_regs: %0d TAP accesses run at once beside a transfer off page 0",
             tap_beside_refused);
    $display(
        "tb_lbist_regs: %0d table reads (%0d of unknown entries, %0d within two cycles of a change), %0d entry writes",
        table_reads, table_reads_unknown, table_read_after_change, table_writes);
    $display(
        "tb_lbist_regs: %0d runs, %0d reports, %0d RESULT reads under the alarm, %0d run starts checked",
        runs, reports, alarm_reads, run_start_checks);
    $display("tb_lbist_regs: %0d resets, %0d accesses in the first cycle after a reset", resets,
             first_cycle_accesses);
    $display("tb_lbist_regs: %0d refusals while busy, %0d posted entry writes, %0d late TAP reads",
             busy_refusals, posted_writes, late_responses);
    $display(
        "tb_lbist_regs: %0d runs right after a table write, %0d with table work (at most %0d cycles), %0d table reads early in a run",
        early_runs, runs_with_table_work, run_table_cycles_max, run_start_table_reads);
    $display(
        "tb_lbist_regs: %0d sequencer table reads, %0d table reads in the first cycle after a reset",
        seq_reads, first_cycle_table_reads);
    $display("tb_lbist_regs: %0d APB TABLE_DATA reads, %0d TAP accesses held behind one",
             table_read_waits, tap_waits_through_read);
    if (apb_reads < 10000 || apb_writes < 5000 || apb_refusals < 2000)
      fail_test("too few APB accesses");
    if (tap_accesses < 3000 || tap_meetings < 500 || tap_refusals < 300 ||
        tap_beside_refused < 50)
      fail_test("too few TAP accesses");
    if (table_reads < 3000 || table_read_after_change < 300 || table_writes < 500) begin
      fail_test("too few table accesses");
    end
    if (runs < 100 || reports < 200 || alarm_reads < 20 || run_start_checks < 100) begin
      fail_test("too few runs");
    end
    if (resets < 50 || first_cycle_accesses < 10) fail_test("too few resets");
    if (busy_refusals < 200 || posted_writes < 1 || late_responses < 1) begin
      fail_test("too few busy refusals, posted writes or late TAP reads");
    end
    if (early_runs < 500 || runs_with_table_work < 100 || run_start_table_reads < 200 ||
        run_table_cycles_max < 2) begin
      fail_test("too few runs with table work left at the start");
    end
    if (seq_reads < 1000 || first_cycle_table_reads < 20) begin
      fail_test("too few sequencer reads or table reads after a reset");
    end
    if (table_read_waits < 3000 || tap_waits_through_read < 300) begin
      fail_test("too few APB TABLE_DATA reads or TAP accesses held behind them");
    end
  endtask

  // Directed cases, each checked by the model and by explicit values
  task automatic directed_tests();
    data_t value;

    $display("tb_lbist_regs: reset values of every word");
    for (int w = 0; w < WORDS; w++) apb_read(word_t'(w));
    drain();
    read_now(W_TIMING, value);
    if (value !== 32'h0000_1044) fail_test($sformatf("TIMING reset %h", value));
    read_now(W_VERSION, value);
    if (value !== VERSION) fail_test("VERSION");
    read_now(W_QUIESCE, value);
    if (value !== 32'd1024) fail_test("QUIESCE_TIMEOUT reset");
    read_now(W_SESSION0 + 3, value);
    if (value !== 32'd1200) fail_test("MODE reset");
    read_now(W_SESSION0, value);
    if (value !== 32'd1) fail_test("SEED_LO reset");

    $display("tb_lbist_regs: writes and read-back of every stored word");
    apb_write(W_CTRL, 32'h0000_000c);
    apb_write(W_TIMING, 32'h0000_2a37);
    apb_write(W_QUIESCE, 32'h0000_0005);
    apb_write(W_WATCHDOG, 32'h0001_0000);
    apb_write(W_TAG, 32'h0000_0102);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      for (int k = 0; k < 7; k++) begin
        word_t word;
        word = W_SESSION0 + word_t'(8 * s + k);
        apb_write(word, k == 3 ? 32'h8001_0000 | 32'(100 + s) : rand32());
      end
    end
    for (int w = 0; w < WORDS; w++) apb_read(word_t'(w));
    drain();
    if (timing.fall_settle != 4'h7 || timing.rise_settle != 4'h3 || timing.reset_cycles != 8'h2a)
      fail_test("TIMING fields");
    if (!sessions[2].enable || !sessions[2].double_pulse || sessions[2].chain_len != 11'd102)
      fail_test("MODE fields");

    $display("tb_lbist_regs: range checks, read-only words, strobes and addresses");
    apb_write(W_TIMING, 32'h0000_2a30);
    apb_write(W_TIMING, 32'h0000_2a07);
    apb_write(W_TIMING, 32'h0000_0077);
    apb_write(W_TIMING, 32'hffff_0077);
    apb_write(W_QUIESCE, 32'hffff_0000);
    apb_write(W_WATCHDOG, 32'h0);
    apb_write(W_SESSION0 + 3, 32'h0000_04b1);
    apb_write(W_SESSION0 + 3, 32'hffff_f800);
    apb_write(W_SESSION0 + 3, 32'h0000_fcb0);
    apb_write(W_STATUS, 32'h1);
    apb_write(W_VERSION, 32'h1);
    apb_write(W_SESSION0 + 7, 32'h5);
    apb_write(W_CHECKPOINT_HI, 32'h1);
    apb.queue.push_back('{addr: {4'd0, W_WATCHDOG, 2'd0}, write: 1'b1, data: 32'h7, strobe: 4'h7
                        });
    apb.queue.push_back('{addr: {4'd0, W_WATCHDOG, 2'd1}, write: 1'b1, data: 32'h7, strobe: 4'hf
                        });
    apb.queue.push_back('{addr: {4'd1, W_WATCHDOG, 2'd0}, write: 1'b1, data: 32'h7, strobe: 4'hf
                        });
    apb.queue.push_back('{addr: {4'd0, 6'h30, 2'd0}, write: 1'b0, data: 32'h0, strobe: 4'hf});
    apb.queue.push_back('{addr: {4'd0, 6'h3f, 2'd0}, write: 1'b1, data: 32'h0, strobe: 4'hf});
    tap_access(6'h31, 1'b0, '0, 1'b0);
    tap_access(W_VERSION, 1'b1, 32'h0, 1'b0);
    tap_access(W_TIMING, 1'b1, 32'h0000_0111, 1'b0);
    drain();
    read_now(W_TIMING, value);
    if (value !== 32'h0000_0111) fail_test("TIMING after the TAP write");
    read_now(W_WATCHDOG, value);
    if (value !== 32'h0001_0000) fail_test("WATCHDOG changed by a refused write");

    $display("tb_lbist_regs: APB and TAP meeting in one cycle");
    apb_write(W_WATCHDOG, 32'h0000_aaaa);
    tap_access(W_WATCHDOG, 1'b1, 32'h0000_5555, 1'b1);
    drain();
    if (watchdog !== 32'h0000_5555) fail_test("TAP write after the APB write did not win");
    apb_write(W_QUIESCE, 32'h0000_1234);
    tap_access(W_QUIESCE, 1'b0, '0, 1'b1);
    apb_read(W_QUIESCE);
    drain();
    if (tap_meetings < 2) fail_test("no meeting");

    $display("tb_lbist_regs: checkpoint table, every entry and index wrap");
    apb_write(W_INDEX, 32'h0);
    for (int e = 0; e < ENTRIES; e++) begin
      apb_write(W_DATA_LO, rand32());
      apb_write(W_DATA_HI, rand32());
    end
    apb_read(W_INDEX);
    for (int e = 0; e < 40; e++) begin
      apb_write(W_INDEX, 32'(pick(0, 255)));
      apb_read(W_DATA_LO);
      apb_read(W_DATA_HI);
    end
    drain();

    $display("tb_lbist_regs: table accesses from both ports in neighbouring cycles");
    for (int n = 0; n < 200; n++) begin
      word_t word;
      word = word_t'(pick(int'(W_INDEX), int'(W_DATA_HI)));
      if (chance(500)) apb_write(word, word == W_INDEX ? 32'(pick(0, 255)) : rand32());
      else apb_read(word);
      if (chance(300)) begin
        word = word_t'(pick(int'(W_INDEX), int'(W_DATA_HI)));
        tap_access(word, chance(500), rand32(), chance(700));
      end
      if (chance(200)) drain();
    end
    drain();

    $display("tb_lbist_regs: table reads in the cycle after index and entry changes");
    table_reads_after_changes();

    $display("tb_lbist_regs: refusals while busy, STOP and IRQ_EN accepted");
    seq_manual = 1'b1;
    busy = 1'b1;
    run_cycles(1);
    apb_write(W_TIMING, 32'h0000_0122);
    apb_write(W_SESSION0 + 9, 32'h1234);
    apb_write(W_INDEX, 32'h5);
    apb_write(W_DATA_HI, 32'h5);
    apb_write(W_CTRL, 32'h0000_0011);
    apb_write(W_CTRL, 32'h0000_0001);
    apb_write(W_CTRL, 32'h0000_0006);
    apb_read(W_DATA_LO);
    apb_read(W_STATUS);
    tap_access(W_TAG, 1'b1, 32'h101, 1'b0);
    drain();
    read_now(W_CTRL, value);
    if (value !== 32'h0000_0004) fail_test($sformatf("CTRL after writes while busy %h", value));
    busy = 1'b0;
    run_cycles(2);
    seq_manual = 1'b0;

    $display("tb_lbist_regs: START, reports, DONE, IRQ and CLEAR");
    seq_random = 1'b0;
    apb_write(W_CTRL, 32'h0000_0005);
    drain();
    while (!busy) step();
    report_session = 2'd1;
    report = '{result: RES_FAIL, cause: CAUSE_MISMATCH, diag: DIAG_FOUND, window: 8'd3};
    report_write = 1'b1;
    step();
    report_write = 1'b0;
    while (busy) step();
    if (!irq || !fail) fail_test("run end did not raise o_irq and o_fail");
    read_now(W_SESSION0 + 8 + 7, value);
    if (value !== 32'h0003_0119) fail_test($sformatf("RESULT %h", value));
    read_now(W_STATUS, value);
    if (value[2:0] !== 3'b110) fail_test($sformatf("STATUS %h", value));
    alarm = 1'b1;
    read_now(W_SESSION0 + 7, value);
    if (value[6:0] !== {C_ALARM, R_FAIL}) fail_test("RESULT under the alarm");
    read_now(W_STATUS, value);
    if (!value[2] || !value[4]) fail_test("STATUS under the alarm");
    alarm = 1'b0;
    apb_write(W_IRQ, 32'h1);
    apb_write(W_CTRL, 32'h0000_0014);
    drain();
    if (irq || fail) fail_test("IRQ write or CLEAR did not clear");

    $display("tb_lbist_regs: run end, IRQ clear, CLEAR, start and report in one cycle");
    same_cycle_rules();

    $display("tb_lbist_regs: runs that start right after table writes from both ports");
    table_writes_then_run();

    $display("tb_lbist_regs: staged low word and table reads right after a reset");
    table_after_reset();

    $display("tb_lbist_regs: parity error injection");
    inject_parity();

    $display("tb_lbist_regs: reset in mid-traffic, access in the first cycle after it");
    for (int n = 0; n < 6; n++) begin
      apb_write(W_WATCHDOG, rand32() | 1);
      apb_read(W_DATA_LO);
      apb_read(W_TIMING);
      run_cycles(pick(1, 3));
      pulse_reset(pick(2, 3));
      drain();
    end
  endtask

  // Wait until the next cycle is the access phase of the queued APB transfer
  task automatic wait_access_phase();
    int unsigned limit;
    limit = 0;
    while (apb.phase != APB_ACCESS) begin
      step();
      limit++;
      if (limit > 100) fail_test("APB transfer did not reach its access phase");
    end
  endtask

  task automatic expect_word(word_t word, data_t expected, string what);
    data_t value;
    read_now(word, value);
    if (value !== expected) fail_test($sformatf("%s: %h, expected %h", what, value, expected));
  endtask

  // Check BUSY, DONE, FAIL, ABORTED and ALARM of STATUS
  task automatic expect_status(logic [4:0] expected, string what);
    data_t value;
    read_now(W_STATUS, value);
    if (value[4:0] !== expected) begin
      fail_test($sformatf("%s: STATUS %h, expected flags %b", what, value, expected));
    end
  endtask

  // Meet the sequencer pulses with register writes in exact cycles
  task automatic same_cycle_rules();
    seq_manual = 1'b1;

    // Run end against an IRQ write-1-to-clear
    done = 1'b1;
    step();
    apb_write(W_IRQ, 32'h1);
    wait_access_phase();
    done = 1'b1;
    step();
    drain();
    expect_word(W_IRQ, 32'h1, "IRQ after a clear in the cycle of a run end");
    apb_write(W_IRQ, 32'h1);
    drain();
    expect_word(W_IRQ, 32'h0, "IRQ after a clear alone");

    // Run end against CLEAR: the results clear, the done flags set
    report_write   = 1'b1;
    report_session = 2'd1;
    report         = '{result: RES_FAIL, cause: CAUSE_MISMATCH, diag: DIAG_NONE, window: '0};
    step();
    apb_write(W_CTRL, 32'h0000_0010);
    wait_access_phase();
    done = 1'b1;
    step();
    drain();
    expect_word(W_SESSION0 + 8 + 7, 32'h0, "RESULT after CLEAR in the cycle of a run end");
    expect_status(5'b00010, "CLEAR in the cycle of a run end");
    expect_word(W_IRQ, 32'h1, "IRQ after CLEAR in the cycle of a run end");

    // Run end against a start
    report_write   = 1'b1;
    report_session = 2'd3;
    report         = '{result: RES_ABORTED, cause: CAUSE_STOP, diag: DIAG_NONE, window: '0};
    step();
    started = 1'b1;
    done    = 1'b1;
    step();
    drain();
    expect_word(W_SESSION0 + 24 + 7, 32'h0, "RESULT after a start in the cycle of a run end");
    expect_status(5'b00010, "start in the cycle of a run end");

    // CLEAR and a start act before a report of the same cycle
    apb_write(W_CTRL, 32'h0000_0010);
    wait_access_phase();
    report_write   = 1'b1;
    report_session = 2'd2;
    report         = '{result: RES_PASS, cause: CAUSE_NONE, diag: DIAG_NONE, window: '0};
    step();
    drain();
    expect_word(W_SESSION0 + 16 + 7, 32'h0000_0005, "RESULT of a report in the cycle of CLEAR");
    expect_status(5'b00000, "CLEAR");
    started        = 1'b1;
    report_write   = 1'b1;
    report_session = 2'd0;
    report         = '{result: RES_RUNNING, cause: CAUSE_NONE, diag: DIAG_NONE, window: '0};
    step();
    drain();
    expect_word(W_SESSION0 + 7, 32'h0000_0003, "RESULT of a report in the cycle of a start");
    expect_word(W_SESSION0 + 16 + 7, 32'h0, "RESULT of another session after a start");

    // The alarm forces RESULT and CAUSE only
    report_write   = 1'b1;
    report_session = 2'd3;
    report         = '{result: RES_FAIL, cause: CAUSE_MISMATCH, diag: DIAG_FOUND, window: 8'h2a};
    step();
    alarm = 1'b1;
    expect_word(W_SESSION0 + 24 + 7, 32'h002a_0159, "RESULT under the alarm");
    alarm = 1'b0;
    expect_word(W_SESSION0 + 24 + 7, 32'h002a_0119, "RESULT after the alarm");

    apb_write(W_CTRL, 32'h0000_0010);
    apb_write(W_IRQ, 32'h1);
    drain();
    seq_manual = 1'b0;
  endtask

  // Start runs in the cycle after a table write, with TABLE_DATA reads from
  // both ports in the first cycles of the run
  task automatic table_writes_then_run();
    int unsigned run_left;
    bit          start_next;
    seq_manual = 1'b1;
    run_left   = 0;
    start_next = 1'b0;
    for (int unsigned n = 0; n < 20000; n++) begin
      if (apb.queue.size() == 0) begin
        if (chance(200)) apb_write(W_INDEX, 32'(pick(0, 255)));
        if (chance(700)) apb_write(W_DATA_LO, rand32());
        apb_write(W_DATA_HI, rand32());
        if (chance(600)) apb_read(chance(500) ? W_DATA_LO : W_DATA_HI);
      end
      if (tap_queue.size() == 0 && !tap_outstanding) begin
        tap_access(chance(500) ? W_DATA_HI : W_DATA_LO, chance(500), rand32(), chance(700));
      end
      // A run starts in the cycle after its start event, here often in the
      // cycle right after a table change
      if (busy) begin
        run_left--;
        if (run_left == 0) busy = 1'b0;
      end else if (start_next) begin
        busy       = 1'b1;
        started    = 1'b1;
        start_next = 1'b0;
        run_left   = pick(2, 12);
        if (last_change_cycle + 1 == cycle) early_runs++;
        runs++;
      end else if ((apb.phase == APB_ACCESS && apb.access_cycle == 0 && apb.current.write &&
                    apb.current.addr[7:2] inside {W_INDEX, W_DATA_HI} && chance(500)) ||
                   chance(50)) begin
        start_event = 1'b1;
        start_next  = 1'b1;
      end
      step();
    end
    busy = 1'b0;
    drain();
    seq_manual = 1'b0;
  endtask

  // Read TABLE_DATA from both ports as early as each port can after a change
  // of TABLE_INDEX or of an entry, with a TAP change held behind the first
  // access cycle of an APB read, and in runs while the sequencer reads the
  // table
  task automatic table_reads_after_changes();
    int unsigned next_cycle_start;
    int unsigned setup_start;
    int unsigned seq_reading_start;
    int unsigned held_start;

    next_cycle_start  = table_reads_next_cycle;
    setup_start       = tap_changes_in_setup;
    seq_reading_start = table_reads_seq_reading;
    held_start        = tap_waits_through_read;
    apb_back_to_back  = 1'b1;

    for (int n = 0; n < 720; n++) begin
      word_t word;
      word_t change;
      data_t value;
      word = chance(500) ? W_DATA_LO : W_DATA_HI;
      change = chance(500) ? W_INDEX : W_DATA_HI;
      value = change == W_INDEX ? 32'(pick(0, 255)) : rand32();
      tap_gap = 0;
      unique case (n % 6)
        // APB change, then APB reads in the next access phases
        0: begin
          if (change == W_DATA_HI && chance(500)) apb_write(W_DATA_LO, rand32());
          apb_write(change, value);
          apb_read(word);
          apb_read(word == W_DATA_LO ? W_DATA_HI : W_DATA_LO);
        end
        // TAP read held behind the APB access phase of a change
        1: begin
          apb_write(change, value);
          tap_access(word, 1'b0, '0, 1'b1);
        end
        // TAP read in the setup phase right after an APB change
        2: begin
          apb_write(change, value);
          apb_read(chance(500) ? word : W_VERSION);
          wait_access_phase();
          tap_access_at_setup(word, 1'b0, '0);
        end
        // TAP change in the setup phase of an APB read
        3: begin
          if (change == W_DATA_HI && chance(500)) tap_access(W_DATA_LO, 1'b1, rand32(), 1'b0);
          drain();
          tap_gap = 0;
          tap_access_at_setup(change, 1'b1, value);
          apb_read(word);
          apb_read(word == W_DATA_LO ? W_DATA_HI : W_DATA_LO);
        end
        // TAP change in the first access cycle of an APB read, run in its
        // second and seen by the next read
        4: begin
          if (change == W_DATA_HI && chance(500)) tap_access(W_DATA_LO, 1'b1, rand32(), 1'b0);
          drain();
          tap_gap = 0;
          apb_read(word);
          tap_access(change, 1'b1, value, 1'b1);
          apb_read(word == W_DATA_LO ? W_DATA_HI : W_DATA_LO);
        end
        // Change, start a run, and read while the sequencer uses the table
        default: begin
          apb_write(change, value);
          apb_write(W_CTRL, 32'h0000_0001);
          apb_read(word);
          for (int wait_cycles = 0; !busy; wait_cycles++) begin
            if (wait_cycles > 100) fail_test("run did not start");
            step();
          end
          while (busy) begin
            if (apb.queue.size() == 0) apb_read(chance(500) ? W_DATA_LO : W_DATA_HI);
            if (tap_queue.size() == 0 && !tap_outstanding) begin
              tap_access(chance(500) ? W_DATA_LO : W_DATA_HI, 1'b0, '0, chance(500));
            end
            step();
          end
        end
      endcase
      drain();
    end
    apb_back_to_back = 1'b0;

    $display(
        "tb_lbist_regs: %0d table reads in the cycle after a change, %0d TAP changes in the setup phase of a table read, %0d table reads while the sequencer reads",
        table_reads_next_cycle - next_cycle_start, tap_changes_in_setup - setup_start,
        table_reads_seq_reading - seq_reading_start);
    $display("tb_lbist_regs: %0d TAP accesses held behind the first access cycle of a read",
             tap_waits_through_read - held_start);
    if (table_reads_next_cycle - next_cycle_start < 200 || tap_changes_in_setup - setup_start < 80 ||
        table_reads_seq_reading - seq_reading_start < 50) begin
      fail_test("too few table reads right after changes or during sequencer reads");
    end
    if (tap_waits_through_read - held_start < 100) begin
      fail_test("too few TAP accesses held behind a read");
    end
  endtask

  // Reset with table work in flight, then read TABLE_DATA in the first cycle
  // after the reset, from APB, from the TAP or from both
  task automatic table_after_reset();
    data_t value;

    pulse_reset(3);
    run_cycles(5);
    apb_write(W_INDEX, 32'h40);
    apb_write(W_DATA_HI, 32'h1234_5678);
    apb_write(W_INDEX, 32'h40);
    drain();
    expect_word(W_DATA_LO, 32'h0, "low word of an entry written with no staged word");
    expect_word(W_DATA_HI, 32'h1234_5678, "high word of an entry written with no staged word");

    for (int n = 0; n < 60; n++) begin
      if (chance(300)) apb_write(W_INDEX, 32'(pick(0, 255)));
      apb_write(W_DATA_LO, rand32());
      apb_write(W_DATA_HI, rand32());
      if (chance(500)) tap_access(W_DATA_HI, 1'b1, rand32(), 1'b1);
      while (apb.busy()) step();
      pulse_reset(pick(2, 3));
      while (reset_left > 2) step();
      tap_gap = 0;
      if (n % 3 != 1) apb_read(chance(500) ? W_DATA_LO : W_DATA_HI);
      if (n % 3 != 0) tap_access(chance(500) ? W_DATA_LO : W_DATA_HI, 1'b0, '0, 1'b0);
      drain();
    end
    read_now(W_INDEX, value);
    if (value !== 32'h0) fail_test($sformatf("TABLE_INDEX after a reset %h", value));
  endtask

  // Corrupt one stored bit at a time and watch its parity error
  task automatic inject_parity();
    logic [LB_PARITY_BITS-1:0] expected;
    logic flipped;

    parity_injected = 1'b1;
    flipped = ~u_dut.u_config.timing_parity_r;
    force u_dut.u_config.timing_parity_r = flipped;
    step();
    expected = '0;
    expected[1] = 1'b1;
    if (parity_error !== expected) fail_test($sformatf("TIMING parity %h", parity_error));
    release u_dut.u_config.timing_parity_r;
    step();
    if (parity_error !== expected) fail_test("TIMING parity cleared without a write");
    apb_write(W_TIMING, 32'h0000_1044);
    drain();
    if (parity_error !== '0) fail_test("TIMING parity after the rewrite");

    force u_dut.u_config.watchdog_r = m_watchdog ^ 32'h0000_0100;
    step();
    expected = '0;
    expected[3] = 1'b1;
    if (parity_error !== expected) fail_test($sformatf("WATCHDOG parity %h", parity_error));
    release u_dut.u_config.watchdog_r;
    apb_write(W_WATCHDOG, 32'h0000_0400);
    drain();
    if (parity_error !== '0) fail_test("WATCHDOG parity after the rewrite");

    force u_dut.u_config.mask_r[2] = m_mask[2] ^ 16'h0010;
    step();
    expected = '0;
    expected[LB_PARITY_GLOBAL+2*LB_DESCRIPTOR_STORED+4] = 1'b1;
    if (parity_error !== expected) fail_test($sformatf("MASK parity %h", parity_error));
    release u_dut.u_config.mask_r[2];
    apb_write(W_SESSION0 + 16 + 4, 32'h0000_00f0);
    drain();
    if (parity_error !== '0) fail_test("MASK parity after the rewrite");

    flipped = ~u_dut.u_config.descriptor_parity_r[3][0];
    force u_dut.u_config.descriptor_parity_r[3][0] = flipped;
    step();
    expected = '0;
    expected[LB_PARITY_GLOBAL+3*LB_DESCRIPTOR_STORED] = 1'b1;
    if (parity_error !== expected) fail_test($sformatf("SEED_LO parity %h", parity_error));
    release u_dut.u_config.descriptor_parity_r[3][0];
    apb_write(W_SESSION0 + 24, 32'h0000_0003);
    drain();
    if (parity_error !== '0) fail_test("SEED_LO parity after the rewrite");
    parity_injected = 1'b0;
  endtask

endmodule
