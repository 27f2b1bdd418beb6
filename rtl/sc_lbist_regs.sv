// LBIST register file

module sc_lbist_regs
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import sc_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 register page
    input  logic     i_req_valid,
    input  logic     i_req_enable,
    input  apb_req_t i_req,
    output apb_rsp_t o_rsp,

    // TAP access
    input  logic     i_tap_req_valid,
    input  reg_req_t i_tap_req,
    output logic     o_tap_rsp_valid,
    output reg_rsp_t o_tap_rsp,

    // To the sequencer
    output logic                                o_start,
    output logic                                o_stop,
    output lbist_session_t                      o_sessions       [NUM_SESSIONS],
    output lbist_timing_t                       o_timing,
    output logic           [ TIMEOUT_WIDTH-1:0] o_quiesce_timeout,
    output logic           [WATCHDOG_WIDTH-1:0] o_watchdog,
    output logic                                o_diag_en,
    output logic                                o_table_valid,
    output session_index_t                      o_table_session,

    // From the sequencer
    input logic                               i_busy,
    input logic                               i_start_event,
    input logic                               i_started,
    input logic                               i_done,
    input logic                               i_report_write,
    input session_index_t                     i_report_session,
    input lbist_report_t                      i_report,
    input logic                               i_rerun,
    input session_index_t                     i_session,
    input lbist_state_e                       i_state,
    input logic           [PATTERN_WIDTH-1:0] i_progress_patterns,
    input window_t                            i_progress_window,

    // Alarm, MISR and fault line
    input  logic                  i_alarm,
    input  logic [MISR_WIDTH-1:0] i_misr_signature,
    input  logic [MISR_WIDTH-1:0] i_checkpoint,
    output logic                  o_irq,
    output logic                  o_fail,

    // Checkpoint table RAM
    output logic                     o_ram_en,
    output logic                     o_ram_we,
    output window_t                  o_ram_addr,
    output logic    [MISR_WIDTH-1:0] o_ram_wdata,
    input  logic    [MISR_WIDTH-1:0] i_ram_rdata,

    // Fault detection
    output logic                     [LB_PARITY_BITS-1:0] o_parity_error,
    output sc_fdm_pkg::fdm_lb_regs_t                      o_fdm_state
);

  localparam int unsigned OFFSET_WIDTH = $clog2(SESSION_STRIDE);
  localparam int unsigned DESCRIPTOR_WORDS = NUM_SESSIONS * SESSION_STRIDE;
  localparam int unsigned RESULT_WIDTH = $bits(lbist_result_e);
  localparam int unsigned CAUSE_WIDTH = $bits(lbist_cause_e);
  localparam int unsigned DIAG_WIDTH = $bits(lbist_diag_e);
  localparam int unsigned STATE_WIDTH = $bits(lbist_state_e);
  localparam int unsigned HALF_WIDTH = MISR_WIDTH / 2;
  localparam int unsigned MASK_WIDTH = $bits(mask_t);

  typedef logic [REG_ADDR_WIDTH-1:0] word_t;
  typedef logic [LB_DATA_WIDTH-1:0] data_t;
  typedef logic [MISR_WIDTH-1:0] entry_t;
  typedef logic [OFFSET_WIDTH-1:0] offset_t;

  localparam word_t LAST_WORD = LB_SESSION_BASE + word_t'(DESCRIPTOR_WORDS - 1);
  localparam logic [APB_STRB_WIDTH-1:0] FULL_STROBE = '1;

  // Register decode

  function automatic logic is_descriptor(word_t word);
    return word >= LB_SESSION_BASE && word <= LAST_WORD;
  endfunction

  function automatic session_index_t word_session(word_t word);
    return session_index_t'((word - LB_SESSION_BASE) >> OFFSET_WIDTH);
  endfunction

  function automatic offset_t word_offset(word_t word);
    return offset_t'(word - LB_SESSION_BASE);
  endfunction

  function automatic logic is_listed(word_t word);
    return word <= LAST_WORD;
  endfunction

  function automatic logic is_read_only(word_t word);
    if (is_descriptor(word)) begin
      return word_offset(word) == LB_RESULT;
    end
    return word inside {LB_STATUS, LB_CHECKPOINT_LO, LB_CHECKPOINT_HI, LB_SIGNATURE_LO,
                        LB_SIGNATURE_HI, LB_PROGRESS, LB_VERSION};
  endfunction

  // Registers that hold still while a run is in progress
  function automatic logic is_run_guarded(word_t word, data_t wdata);
    if (is_descriptor(word)) begin
      return 1'b1;
    end
    if (word == LB_CTRL) begin
      return wdata[LB_CTRL_START] | wdata[LB_CTRL_CLEAR];
    end
    return word inside {LB_TIMING, LB_QUIESCE_TIMEOUT, LB_WATCHDOG, LB_TABLE_TAG, LB_TABLE_INDEX,
                        LB_TABLE_DATA_LO, LB_TABLE_DATA_HI};
  endfunction

  function automatic logic is_out_of_range(word_t word, data_t wdata);
    len_t length;
    length = wdata[LB_MODE_LEN+:LEN_WIDTH];
    if (is_descriptor(word)) begin
      return word_offset(word) == LB_MODE && (length == '0 || length > len_t'(MAX_CHAIN_LEN));
    end
    unique case (word)
      LB_TIMING:
      return wdata[LB_TIMING_FALL+:LB_SETTLE_WIDTH] == '0 ||
          wdata[LB_TIMING_RISE+:LB_SETTLE_WIDTH] == '0 ||
          wdata[LB_TIMING_RESET_CYCLES+:RESET_CYCLES_WIDTH] == '0;
      LB_QUIESCE_TIMEOUT: return wdata[TIMEOUT_WIDTH-1:0] == '0;
      LB_WATCHDOG: return wdata[WATCHDOG_WIDTH-1:0] == '0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_table_data(word_t word);
    return word == LB_TABLE_DATA_LO || word == LB_TABLE_DATA_HI;
  endfunction

  function automatic logic is_start(word_t word, logic write, data_t wdata);
    return write && word == LB_CTRL && wdata[LB_CTRL_START];
  endfunction

  // Refuse an unlisted word and a write that breaks a register rule
  function automatic logic is_refused(word_t word, logic write, data_t wdata, logic busy);
    return !is_listed(word) || (write && (is_read_only(word) || is_out_of_range(word, wdata) ||
                                          (busy && is_run_guarded(word, wdata))));
  endfunction

  function automatic data_t entry_half(entry_t entry, word_t word);
    return word == LB_TABLE_DATA_HI ? entry[MISR_WIDTH-1:HALF_WIDTH] : entry[HALF_WIDTH-1:0];
  endfunction

  // Results, run status and pulses
  localparam int unsigned STEP_CASES = 2;
  localparam int unsigned STEP_IDLE = 0;
  localparam int unsigned STEP_WRITE = 1;

  typedef struct packed {
    lbist_report_t [NUM_SESSIONS-1:0] result;
    logic                             done;
    logic                             fail;
  } report_state_t;

  report_state_t                       report_step     [  STEP_CASES];
  report_state_t                       report_chosen;
  lbist_report_t                       result_r        [NUM_SESSIONS];
  lbist_report_t                       result_nxt      [NUM_SESSIONS];
  logic                                done_r;
  logic                                done_nxt;
  logic                                irq_done_r;
  logic                                irq_done_nxt;
  logic                                irq_r;
  logic                                fail_r;
  logic                                fail_nxt;
  logic                                start_r;
  logic                                start_nxt;
  logic                                stop_r;
  logic                                stop_nxt;
  logic                                stored_fail;
  logic                                stored_aborted;

  // Configuration registers
  logic                                irq_en;
  logic                                irq_en_next;
  logic                                diag_en;
  lbist_timing_t                       timing;
  logic           [ TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic           [WATCHDOG_WIDTH-1:0] watchdog;
  logic                                table_valid;
  session_index_t                      table_session;
  lbist_session_t                      sessions        [NUM_SESSIONS];

  // APB request of this cycle
  logic                                apb_slot;
  word_t                               apb_word;
  logic                                apb_refused;
  logic                                apb_read;
  logic                                setup_refused;

  // TAP requests and responses
  logic                                tap_pending_r;
  reg_req_t                            tap_req_r;
  logic                                tap_rsp_valid_r;
  reg_rsp_t                            tap_rsp_r;
  logic                                tap_late_r;
  logic                                tap_late_high_r;
  logic                                tap_active;
  reg_req_t                            tap_req;
  logic                                tap_exec;
  logic                                tap_refuse;
  logic                                tap_held;
  logic                                tap_late;
  data_t                               tap_read_data;

  // Access executed in this cycle
  logic                                access_valid;
  logic                                access_write;
  word_t                               access_word;
  data_t                               access_wdata;
  logic                                access_refused;
  logic                                access_commit;
  logic                                access_enable;
  logic                                write_commit;
  logic                                ctrl_commit;
  logic                                clear_commit;
  logic                                irq_commit;

  // Read side: the data of every word, selected by the one-hot APB word or
  // by the TAP address, so that the APB read data never passes the TAP
  // request selection
  localparam int unsigned REG_WORDS = 2 ** REG_ADDR_WIDTH;
  data_t                                          word_data          [REG_WORDS];
  data_t                                          apb_read_data;
  logic        [LB_DATA_WIDTH-1:0][REG_WORDS-1:0] apb_read_column;

  // Checkpoint table
  window_t                                        table_index;
  logic                                           current_ready;
  entry_t                                         current_value;
  logic                                           table_hi_commit;
  logic                                           table_index_commit;
  logic                                           table_lo_commit;
  logic                                           table_read_soon;

  reg_target_e                                    unused_target;

  assign unused_target = tap_req.target;

  // Check the transfer of the setup phase against BUSY of the access phase.
  // A start event of this cycle counts as busy, because the session starts
  // at the edge that begins the access phase. A START is refused beside a
  // TAP START of this cycle.
  assign setup_refused = is_refused(
      word_t'(i_req.setup.word), i_req.setup.write, i_req.setup.wdata, i_busy | i_start_event
  ) | (i_req.setup.write & (i_req.setup.strobe != FULL_STROBE)) | (start_nxt & is_start(
      word_t'(i_req.setup.word), i_req.setup.write, i_req.setup.wdata
  ));

  // Decode the APB request registered in its setup phase, with its verdict
  assign apb_slot = i_rst_n & i_req_valid;
  assign apb_word = word_t'(i_req.access.word);
  assign apb_refused = i_req.refused;
  assign apb_read = apb_slot & ~i_req.access.write;

  // Pick the access of this cycle. The APB request goes first, and a TAP
  // request of its cycle waits one cycle. PENABLE only qualifies the APB
  // access, so the selection and the decode never wait for it.
  assign tap_active = tap_pending_r | i_tap_req_valid;
  assign tap_req = tap_pending_r ? tap_req_r : i_tap_req;
  assign tap_exec = i_rst_n & tap_active & ~apb_slot;
  assign tap_held = i_rst_n & tap_active & ~tap_exec;

  // Refuse a START while the pulse of the last one is on its way, so that a
  // run gets exactly one pulse
  assign tap_refuse = is_refused(
      tap_req.addr, tap_req.write, tap_req.wdata, i_busy
  ) | (start_r & is_start(
      tap_req.addr, tap_req.write, tap_req.wdata
  ));

  assign access_valid = apb_slot | tap_exec;
  assign access_enable = ~apb_slot | i_req_enable;
  assign access_write = apb_slot ? i_req.access.write : tap_req.write;
  assign access_word = apb_slot ? apb_word : tap_req.addr;
  assign access_wdata = apb_slot ? i_req.access.wdata : tap_req.wdata;
  assign access_refused = apb_slot ? apb_refused : tap_refuse;
  assign access_commit = access_valid & access_write & ~access_refused;
  assign ctrl_commit = access_commit & (access_word == LB_CTRL);
  assign clear_commit = ctrl_commit & access_wdata[LB_CTRL_CLEAR];
  assign irq_commit = access_commit & (access_word == LB_IRQ);
  assign write_commit = access_commit & access_enable;
  assign start_nxt = ctrl_commit & access_enable & access_wdata[LB_CTRL_START];
  assign stop_nxt = ctrl_commit & access_enable & access_wdata[LB_CTRL_STOP];

  // Keep the configuration and the session descriptors
  sc_lbist_config u_config (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (write_commit),
      .i_word           (access_word),
      .i_wdata          (access_wdata),
      .o_irq_en         (irq_en),
      .o_irq_en_next    (irq_en_next),
      .o_diag_en        (diag_en),
      .o_timing         (timing),
      .o_quiesce_timeout(quiesce_timeout),
      .o_watchdog       (watchdog),
      .o_table_valid    (table_valid),
      .o_table_session  (table_session),
      .o_sessions       (sessions),
      .o_parity_error   (o_parity_error)
  );

  // Take the reports of the sequencer; a start and CLEAR act before a report
  // of the same cycle, and a run end wins over a clear of the flags. The
  // results are worked out both with and without a CLEAR of this cycle and
  // access_enable chooses, so the late PENABLE passes one multiplexer.
  for (genvar k = 0; k < STEP_CASES; k++) begin : g_report
    logic          clear;
    report_state_t state;

    assign clear = (k == STEP_WRITE) & clear_commit;
    assign report_step[k] = state;

    always_comb begin
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        state.result[s] = result_r[s];
      end
      state.done = done_r;
      if (i_started || clear) begin
        state.result = '{default: REPORT_RESET};
        state.done   = 1'b0;
      end
      // A report code outside the code set is stored as FAIL, so the stored
      // results keep their distance-2 codes whatever the sequencer sends
      if (i_report_write) begin
        state.result[i_report_session] = i_report;
        if (!(i_report.result inside {RES_NONE, RES_RUNNING, RES_PASS, RES_ABORTED, RES_FAIL})) begin
          state.result[i_report_session].result = RES_FAIL;
        end
      end
      if (i_done) begin
        state.done = 1'b1;
      end
      state.fail = 1'b0;
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        state.fail |= state.result[s].result == RES_FAIL;
      end
    end
  end

  assign report_chosen = access_enable ? report_step[STEP_WRITE] : report_step[STEP_IDLE];
  assign done_nxt = report_chosen.done;
  assign fail_nxt = report_chosen.fail;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_result_next
    assign result_nxt[s] = report_chosen.result[s];
  end

  assign irq_done_nxt = i_done | (irq_done_r & ~(irq_commit & access_enable &
      access_wdata[LB_IRQ_DONE]));

  always_comb begin
    stored_fail    = 1'b0;
    stored_aborted = 1'b0;
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      stored_fail |= result_r[s].result == RES_FAIL;
      stored_aborted |= result_r[s].result == RES_ABORTED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r    <= 1'b0;
      stop_r     <= 1'b0;
      done_r     <= 1'b0;
      irq_done_r <= 1'b0;
      irq_r      <= 1'b0;
      fail_r     <= 1'b0;
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        result_r[s] <= REPORT_RESET;
      end
    end else begin
      start_r    <= start_nxt;
      stop_r     <= stop_nxt;
      done_r     <= done_nxt;
      irq_done_r <= irq_done_nxt;
      irq_r      <= irq_done_nxt & irq_en_next;
      fail_r     <= fail_nxt;
      result_r   <= result_nxt;
    end
  end

  // Checkpoint table. A TABLE_DATA read can follow a TAP access in the next
  // cycle, because the TAP access can fall in the setup phase of that read,
  // or a TAP read can wait behind the APB access of this cycle.
  assign table_hi_commit = access_commit & (access_word == LB_TABLE_DATA_HI);
  assign table_index_commit = access_commit & (access_word == LB_TABLE_INDEX);
  assign table_lo_commit = access_commit & (access_word == LB_TABLE_DATA_LO);
  assign table_read_soon = tap_exec | (tap_held & ~tap_req.write & is_table_data(tap_req.addr));

  sc_lbist_table u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_index_write  (table_index_commit),
      .i_low_write    (table_lo_commit),
      .i_high_write   (table_hi_commit),
      .i_wdata        (access_wdata),
      .i_enable       (access_enable),
      .i_read_soon    (table_read_soon),
      .i_busy         (i_busy),
      .o_index        (table_index),
      .o_current_ready(current_ready),
      .o_current      (current_value),
      .o_ram_en       (o_ram_en),
      .o_ram_we       (o_ram_we),
      .o_ram_addr     (o_ram_addr),
      .o_ram_wdata    (o_ram_wdata),
      .i_ram_rdata    (i_ram_rdata),
      .o_fdm_state    (o_fdm_state.prefetch)
  );

  // Read data of every word but TABLE_DATA, one copy per word number, so
  // that the APB read selects it by the one-hot word of its setup phase and
  // passes no address decoder
  function automatic data_t read_value(word_t word);
    session_index_t session;
    offset_t        offset;
    lbist_report_t  report;
    data_t          data;

    session = word_session(word);
    offset  = word_offset(word);

    // The alarm makes every RESULT read FAIL with cause ALARM
    report  = result_r[session];
    if (i_alarm) begin
      report.result = RES_FAIL;
      report.cause  = CAUSE_ALARM;
    end

    data = '0;
    if (is_descriptor(word)) begin
      unique case (offset)
        LB_SEED_LO:   data = sessions[session].seed[HALF_WIDTH-1:0];
        LB_SEED_HI:   data = sessions[session].seed[SEED_WIDTH-1:HALF_WIDTH];
        LB_PATTERNS:  data[PATTERN_WIDTH-1:0] = sessions[session].patterns_m1;
        LB_MODE: begin
          data[LB_MODE_LEN+:LEN_WIDTH] = sessions[session].chain_len;
          data[LB_MODE_DOUBLE]         = sessions[session].double_pulse;
          data[LB_MODE_ENABLE]         = sessions[session].enable;
        end
        LB_MASK:      data[MASK_WIDTH-1:0] = sessions[session].mask;
        LB_EXPECT_LO: data = sessions[session].expected[HALF_WIDTH-1:0];
        LB_EXPECT_HI: data = sessions[session].expected[MISR_WIDTH-1:HALF_WIDTH];
        LB_RESULT: begin
          data[LB_RESULT_RESULT+:RESULT_WIDTH]     = report.result;
          data[LB_RESULT_CAUSE+:CAUSE_WIDTH]       = report.cause;
          data[LB_RESULT_DIAG+:DIAG_WIDTH]         = report.diag;
          data[LB_RESULT_WINDOW+:TABLE_ADDR_WIDTH] = report.window;
        end
      endcase
    end else begin
      unique case (word)
        LB_CTRL: begin
          data[LB_CTRL_IRQ_EN]  = irq_en;
          data[LB_CTRL_DIAG_EN] = diag_en;
        end
        LB_STATUS: begin
          data[LB_STATUS_BUSY]                         = i_busy;
          data[LB_STATUS_DONE]                         = done_r;
          data[LB_STATUS_FAIL]                         = stored_fail | i_alarm;
          data[LB_STATUS_ABORTED]                      = stored_aborted;
          data[LB_STATUS_ALARM]                        = i_alarm;
          data[LB_STATUS_RERUN]                        = i_rerun;
          data[LB_STATUS_SESSION+:SESSION_INDEX_WIDTH] = i_session;
          data[LB_STATUS_STATE+:STATE_WIDTH]           = i_state;
        end
        LB_IRQ:             data[LB_IRQ_DONE] = irq_done_r;
        LB_TIMING: begin
          data[LB_TIMING_FALL+:LB_SETTLE_WIDTH]            = timing.fall_settle;
          data[LB_TIMING_RISE+:LB_SETTLE_WIDTH]            = timing.rise_settle;
          data[LB_TIMING_RESET_CYCLES+:RESET_CYCLES_WIDTH] = timing.reset_cycles;
        end
        LB_QUIESCE_TIMEOUT: data[TIMEOUT_WIDTH-1:0] = quiesce_timeout;
        LB_WATCHDOG:        data[WATCHDOG_WIDTH-1:0] = watchdog;
        LB_TABLE_TAG: begin
          data[LB_TAG_SESSION+:SESSION_INDEX_WIDTH] = table_session;
          data[LB_TAG_VALID]                        = table_valid;
        end
        LB_TABLE_INDEX:     data[TABLE_ADDR_WIDTH-1:0] = table_index;
        LB_CHECKPOINT_LO:   data = i_checkpoint[HALF_WIDTH-1:0];
        LB_CHECKPOINT_HI:   data = i_checkpoint[MISR_WIDTH-1:HALF_WIDTH];
        LB_SIGNATURE_LO:    data = i_misr_signature[HALF_WIDTH-1:0];
        LB_SIGNATURE_HI:    data = i_misr_signature[MISR_WIDTH-1:HALF_WIDTH];
        LB_PROGRESS: begin
          data[LB_PROGRESS_PATTERNS+:PATTERN_WIDTH]  = i_progress_patterns;
          data[LB_PROGRESS_WINDOW+:TABLE_ADDR_WIDTH] = i_progress_window;
        end
        LB_VERSION:         data = LB_VERSION_VALUE;
        default:            ;
      endcase
    end
    return data;
  endfunction

  always_comb begin
    for (int unsigned w = 0; w < REG_WORDS; w++) begin
      word_data[w] = read_value(word_t'(w));
    end
  end

  // Select the APB read data by the one-hot word. Each bit is one OR
  // reduction, which synthesis builds as a balanced tree; an OR accumulated
  // over the words maps to a chain as long as the word count. The table
  // entry joins as two more words.
  always_comb begin
    for (int unsigned b = 0; b < LB_DATA_WIDTH; b++) begin
      apb_read_column[b] = '0;
      for (int unsigned w = 0; w < REG_WORDS; w++) begin
        apb_read_column[b][w] = word_data[w][b] & i_req.access.word_select[w];
      end
      apb_read_data[b] = |apb_read_column[b] |
          (current_value[b] & i_req.access.word_select[LB_TABLE_DATA_LO]) |
          (current_value[HALF_WIDTH+b] & i_req.access.word_select[LB_TABLE_DATA_HI]);
    end
  end

  // Let the TAP read the table entry directly
  always_comb begin
    tap_read_data = word_data[tap_req.addr];
    if (is_table_data(tap_req.addr)) begin
      tap_read_data = entry_half(current_value, tap_req.addr);
    end
  end

  // Answer the APB read in its first access cycle, and give the verdict on
  // every setup phase. The front end registers both.
  assign o_rsp = '{refused: setup_refused, rdata: apb_read ? apb_read_data : '0};

  // Answer the TAP access in the next cycle, or one cycle later when the
  // entry it reads is still coming from the RAM
  assign tap_late = tap_exec & ~tap_req.write & is_table_data(tap_req.addr) & ~current_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_pending_r   <= 1'b0;
      tap_req_r       <= '0;
      tap_rsp_valid_r <= 1'b0;
      tap_rsp_r       <= '0;
      tap_late_r      <= 1'b0;
      tap_late_high_r <= 1'b0;
    end else begin
      tap_rsp_valid_r <= 1'b0;
      tap_late_r      <= 1'b0;
      if (i_tap_req_valid && !tap_exec) begin
        tap_pending_r <= 1'b1;
        tap_req_r     <= i_tap_req;
      end else if (tap_exec) begin
        tap_pending_r <= 1'b0;
      end
      if (tap_late) begin
        tap_late_r      <= 1'b1;
        tap_late_high_r <= tap_req.addr == LB_TABLE_DATA_HI;
      end else if (tap_exec) begin
        tap_rsp_valid_r <= 1'b1;
        tap_rsp_r       <= '{error: tap_refuse, rdata: (tap_req.write ? '0 : tap_read_data)};
      end
      if (tap_late_r) begin
        tap_rsp_valid_r <= 1'b1;
        tap_rsp_r <= '{
            error: 1'b0,
            rdata:
            (
            tap_late_high_r ? current_value[MISR_WIDTH-1:HALF_WIDTH] : current_value[HALF_WIDTH-1:0]
            )
        };
      end
    end
  end

  assign o_tap_rsp_valid = tap_rsp_valid_r;
  assign o_tap_rsp = tap_rsp_r;

  // Outputs to the sequencer
  assign o_start = start_r;
  assign o_stop = stop_r;
  assign o_timing = timing;
  assign o_quiesce_timeout = quiesce_timeout;
  assign o_watchdog = watchdog;
  assign o_diag_en = diag_en;
  assign o_table_valid = table_valid;
  assign o_table_session = table_session;
  assign o_sessions = sessions;
  assign o_irq = irq_r;
  assign o_fail = fail_r;


  // Expose the control flops
  assign o_fdm_state.control = '{
          start: start_r,
          stop: stop_r,
          done: done_r,
          irq_done: irq_done_r,
          irq: irq_r,
          fail: fail_r
      };
  assign o_fdm_state.tap = '{
          tap_pending: tap_pending_r,
          tap_rsp_valid: tap_rsp_valid_r,
          tap_late: tap_late_r,
          tap_late_high: tap_late_high_r
      };
  for (genvar s = 0; s < sc_fdm_pkg::RESULT_PAIR; s++) begin : g_result_state
    assign o_fdm_state.results_lo.result[s] = result_r[s].result;
    assign o_fdm_state.results_hi.result[s] = result_r[sc_fdm_pkg::RESULT_PAIR+s].result;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // BUSY in an access phase was foreseen in its setup phase
  a_busy_foreseen :
  assert property (disable iff (!i_rst_n) apb_slot && i_busy |-> $past(i_busy | i_start_event));

  // A TABLE_DATA read finds the entry that TABLE_INDEX names ready
  a_table_read_ready :
  assert property (disable iff (!i_rst_n) apb_read && is_table_data(apb_word) |-> current_ready);

  // A TAP access never runs in the cycle of an APB access
  a_tap_apart :
  assert property (tap_exec |-> !apb_slot);

  // An APB request without PENABLE writes nothing
  a_request_qualified :
  assert property (disable iff (!i_rst_n) apb_slot && !i_req_enable |-> !write_commit &&
      !start_nxt && !stop_nxt && report_chosen == report_step[STEP_IDLE]);

  // Check the TAP handshake: one request at a time, answered exactly once
  // within two cycles
  logic tap_outstanding_r;
  logic [1:0] tap_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_outstanding_r <= 1'b0;
      tap_age_r         <= '0;
    end else begin
      if (i_tap_req_valid) begin
        tap_outstanding_r <= 1'b1;
        tap_age_r         <= '0;
      end else if (tap_outstanding_r) begin
        tap_age_r <= tap_age_r + 1'b1;
      end
      if (o_tap_rsp_valid) begin
        tap_outstanding_r <= 1'b0;
      end
    end
  end

  a_tap_one_request :
  assert property (disable iff (!i_rst_n) i_tap_req_valid |-> !tap_outstanding_r && !tap_pending_r);

  a_tap_response_requested :
  assert property (disable iff (!i_rst_n) o_tap_rsp_valid |-> tap_outstanding_r);

  a_tap_response_in_time :
  assert property (disable iff (!i_rst_n) tap_outstanding_r && tap_age_r == 2'd1 |->
      o_tap_rsp_valid);

  // A refused access changes no register, starts and stops nothing and
  // writes no entry
  a_refused_no_effect :
  assert property (disable iff (!i_rst_n) access_valid && access_refused |=> $stable(
      {irq_en, diag_en, timing, quiesce_timeout, watchdog}
  ) && $stable(
      {table_valid, table_session, table_index}
  ) && !start_r && !stop_r);

  logic [NUM_SESSIONS-1:0][$bits(lbist_session_t)-1:0] descriptors;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      descriptors[s] = o_sessions[s];
    end
  end

  a_refused_descriptor :
  assert property (disable iff (!i_rst_n) access_valid && access_refused |=> $stable(descriptors));

  a_refused_no_write :
  assert property (disable iff (!i_rst_n) access_valid && access_refused |->
      !table_hi_commit && !table_lo_commit && !table_index_commit);

  // The alarm never lets a RESULT or STATUS read show a pass
  for (genvar w = 0; w < REG_WORDS; w++) begin : g_read_check
    if (is_descriptor(word_t'(w)) && word_offset(word_t'(w)) == LB_RESULT) begin : g_result
      a_alarm_result :
      assert property (disable iff (!i_rst_n) i_alarm |->
          word_data[w][LB_RESULT_RESULT+:RESULT_WIDTH] == RES_FAIL);
    end
    if (word_t'(w) == LB_STATUS) begin : g_status
      a_alarm_status :
      assert property (disable iff (!i_rst_n) i_alarm |->
          word_data[w][LB_STATUS_FAIL] && word_data[w][LB_STATUS_ALARM]);
    end
  end

  // The one-hot APB word reads the same data as the word number
  a_apb_read_word :
  assert property (disable iff (!i_rst_n) apb_read && !is_table_data(
      apb_word
  ) |-> o_rsp.rdata == word_data[apb_word]);

  a_apb_read_entry :
  assert property (disable iff (!i_rst_n) apb_read && is_table_data(
      apb_word
  ) |-> o_rsp.rdata == entry_half(
      current_value, apb_word
  ));

  // The answer is silent without an APB read
  a_apb_silent :
  assert property (!apb_read |-> o_rsp.rdata == '0);

  // Pulses last one cycle
  a_start_pulse :
  assert property (disable iff (!i_rst_n) start_r |=> !start_r);
`endif

endmodule
