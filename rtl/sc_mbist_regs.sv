// Memory BIST register file

module sc_mbist_regs
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 register page
    input  logic     i_req_valid,
    input  logic     i_req_enable,
    input  apb_req_t i_req,
    output apb_rsp_t o_rsp,

    // Register-access TDR
    input  logic           i_tdr_req_valid,
    input  mb_access_req_t i_tdr_req,
    output logic           o_tdr_rsp_valid,
    output mb_access_rsp_t o_tdr_rsp,

    // To the run control
    output logic          o_start,
    output logic          o_stop,
    output logic          o_clear,
    output mb_config_t    o_config,
    output algorithm_t    o_user,
    output mb_retention_t o_retention,
    output mb_watchdog_t  o_watchdog,
    output mb_quiesce_t   o_quiesce_timeout,
    output logic          o_irq_en,

    // Repair word staging, to the fuse unit
    output logic       o_stage_write,
    output mem_index_t o_stage_mem,
    output repair_t    o_stage_repair,

    // From the run control
    input logic                          i_busy,
    input logic                          i_start_event,
    input logic                          i_started,
    input logic                          i_done,
    input logic                          i_aborted,
    input logic                          i_verify,
    input mem_index_t                    i_mem,
    input logic                          i_alarm,
    input logic                          i_refused,
    input mb_mem_report_t [NUM_MEMS-1:0] i_reports,
    input fail_count_t    [NUM_MEMS-1:0] i_fail_count,
    input fail_count_t    [NUM_MEMS-1:0] i_verify_fail_count,
    input logic                          i_first_fail_valid,
    input fail_word_t                    i_first_fail,
    input logic                          i_first_fail_verify,

    // From the fuse unit
    input repair_t      [  NUM_MEMS-1:0] i_repair,
    input logic         [  NUM_MEMS-1:0] i_staged_valid,
    input logic                          i_repair_parity_error,
    input fuse_status_e                  i_fuse_status,
    input logic                          i_fuse_crc_error,
    input fuse_word_t   [FUSE_WORDS-1:0] i_fuse_record,

    // Interrupt
    output logic o_irq,

    // Fault detection
    output logic         [MB_PARITY_BITS-1:0] o_parity_error,
    output logic                              o_stage_error,
    output mb_regs_fdm_t                      o_fdm_state
);

  localparam int unsigned REG_WORDS = 2 ** MB_WORD_WIDTH;
  localparam int unsigned ELEMENT_WORD_WIDTH = $clog2(MAX_ELEMENTS);
  localparam int unsigned MEM_WORD_WIDTH = $clog2(NUM_MEMS);
  localparam int unsigned RECORD_WORD_WIDTH = $clog2(MB_FUSE_RECORD_WORDS);
  localparam int unsigned RESULT_WIDTH = $bits(mem_result_e);
  localparam int unsigned FUSE_STATUS_WIDTH = $bits(fuse_status_e);
  localparam int unsigned HALF_MASK = MEM_DATA_WIDTH / 2;
  localparam logic [APB_STRB_WIDTH-1:0] FULL_STROBE = '1;

  // Register decode

  localparam mb_word_t ELEMENT_LAST = MB_USER_ELEMENT + mb_word_t'(MAX_ELEMENTS - 1);
  localparam mb_word_t RESULT_LAST = MB_RESULT + mb_word_t'(NUM_MEMS - 1);
  localparam mb_word_t FAIL_COUNT_LAST = MB_FAIL_COUNT + mb_word_t'(NUM_MEMS - 1);
  localparam mb_word_t REPAIR_LAST = MB_REPAIR + mb_word_t'(2 * NUM_MEMS - 1);
  localparam mb_word_t RECORD_LAST = MB_FUSE_RECORD + mb_word_t'(MB_FUSE_RECORD_WORDS - 1);

  function automatic logic in_block(mb_word_t word, mb_word_t first, mb_word_t last);
    return word >= first && word <= last;
  endfunction

  function automatic logic is_element(mb_word_t word);
    return in_block(word, MB_USER_ELEMENT, ELEMENT_LAST);
  endfunction

  function automatic logic is_repair(mb_word_t word);
    return in_block(word, MB_REPAIR, REPAIR_LAST);
  endfunction

  function automatic logic is_listed(mb_word_t word);
    return word <= MB_FIRST_FAIL_MASK_HI || word == MB_FUSE_STATUS ||
        in_block(word, MB_FUSE_RECORD, RECORD_LAST) || word == MB_VERSION;
  endfunction

  function automatic logic is_read_only(mb_word_t word);
    return word == MB_STATUS || in_block(word, MB_RESULT, FAIL_COUNT_LAST) || word >= MB_FIRST_FAIL;
  endfunction

  // Registers that hold still while a run is in progress
  function automatic logic is_run_guarded(mb_word_t word, mb_data_t wdata);
    logic guarded;
    guarded = word inside {MB_CONFIG, MB_RETENTION, MB_WATCHDOG, MB_QUIESCE_TIMEOUT, MB_USER_COUNT} ||
        is_element(word);
    if (word == MB_CTRL) begin
      guarded = wdata[MB_CTRL_START] | wdata[MB_CTRL_CLEAR];
    end
    return guarded;
  endfunction

  // Only the low bits carry checked fields
  function automatic logic is_out_of_range(mb_word_t word, mb_retention_t wdata);
    logic [     OP_COUNT_WIDTH-1:0] ops;
    logic [ELEMENT_COUNT_WIDTH-1:0] count;
    logic                           out;
    ops   = wdata[MB_ELEMENT_COUNT+:OP_COUNT_WIDTH];
    count = wdata[ELEMENT_COUNT_WIDTH-1:0];
    unique case (word)
      MB_CONFIG: begin
        out = wdata[MB_CONFIG_SELECT+:MB_SELECT_WIDTH] == '0 ||
            wdata[MB_CONFIG_ALGORITHM+:MB_ALGORITHM_WIDTH] > MB_ALGORITHM_WIDTH'(ALG_USER);
      end
      MB_RETENTION: out = wdata[MB_RETENTION_WIDTH-1:0] == '0;
      MB_WATCHDOG: out = wdata[MB_WATCHDOG_WIDTH-1:0] == '0;
      MB_QUIESCE_TIMEOUT: out = wdata[MB_QUIESCE_WIDTH-1:0] == '0;
      MB_USER_COUNT: out = count == '0 || count > ELEMENT_COUNT_WIDTH'(MAX_ELEMENTS);
      default: out = 1'b0;
    endcase
    if (is_element(word)) begin
      out = ops == '0 || ops > OP_COUNT_WIDTH'(MAX_OPS) || wdata[MB_ELEMENT_RESERVED];
    end
    return out;
  endfunction

  function automatic logic is_refused(mb_word_t word, logic write, mb_data_t wdata, logic busy);
    return ~is_listed(word) |
        (write & (is_read_only(word) | is_out_of_range(word, wdata[MB_RETENTION_WIDTH-1:0]) |
                  (busy & is_run_guarded(word, wdata))));
  endfunction

  // Parity of the reset values
  function automatic logic [MB_PARITY_BITS-1:0] parity_reset();
    logic [MB_PARITY_BITS-1:0] parity;
    parity = '0;
    parity[MB_PARITY_CONFIG] = ^MB_CONFIG_RESET;
    parity[MB_PARITY_RETENTION] = ^MB_RETENTION_RESET;
    parity[MB_PARITY_WATCHDOG] = ^MB_WATCHDOG_RESET;
    parity[MB_PARITY_QUIESCE] = ^MB_QUIESCE_RESET;
    parity[MB_PARITY_USER_COUNT] = ^MB_USER_RESET.count;
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      parity[MB_PARITY_ELEMENT+e] = ^MB_USER_RESET.elements[e];
    end
    return parity;
  endfunction

  // Stored registers and their parity
  logic                                     irq_en_r;
  mb_config_t                               config_r;
  mb_retention_t                            retention_r;
  mb_watchdog_t                             watchdog_r;
  mb_quiesce_t                              quiesce_r;
  logic           [ELEMENT_COUNT_WIDTH-1:0] user_count_r;
  march_element_t [       MAX_ELEMENTS-1:0] element_r;
  mb_data_t       [           NUM_MEMS-1:0] repair_lo_r;
  logic           [     MB_PARITY_BITS-1:0] parity_r;
  logic                                     irq_en_nxt;
  mb_config_t                               config_nxt;
  mb_retention_t                            retention_nxt;
  mb_watchdog_t                             watchdog_nxt;
  mb_quiesce_t                              quiesce_nxt;
  logic           [ELEMENT_COUNT_WIDTH-1:0] user_count_nxt;
  march_element_t [       MAX_ELEMENTS-1:0] element_nxt;
  mb_data_t       [           NUM_MEMS-1:0] repair_lo_nxt;
  logic           [     MB_PARITY_BITS-1:0] parity_nxt;
  logic           [     MB_PARITY_BITS-1:0] parity_write;
  logic           [     MB_PARITY_BITS-1:0] parity_value;
  logic           [     MB_PARITY_BITS-1:0] parity_check;

  // Pulses, flags and the interrupt
  logic                                     start_r;
  logic                                     start_nxt;
  logic                                     stop_r;
  logic                                     stop_nxt;
  logic                                     clear_r;
  logic                                     clear_nxt;
  logic                                     stage_write_r;
  logic                                     stage_write_nxt;
  logic                                     stage_write_copy_r;
  mem_index_t                               stage_mem_r;
  mem_index_t                               stage_mem_nxt;
  repair_t                                  stage_repair_r;
  repair_t                                  stage_repair_nxt;
  logic                                     done_r;
  logic                                     done_nxt;
  logic                                     irq_done_r;
  logic                                     irq_done_nxt;
  logic                                     irq_r;
  logic                                     run_guard;

  // APB request of this cycle
  logic                                     apb_slot;
  mb_word_t                                 apb_word;
  logic                                     apb_refused;
  logic                                     setup_refused;
  mb_data_t                                 apb_read_data;

  // TDR requests and responses
  logic                                     tdr_pending_r;
  mb_access_req_t                           tdr_req_r;
  logic                                     tdr_rsp_valid_r;
  mb_access_rsp_t                           tdr_rsp_r;
  logic                                     tdr_active;
  mb_access_req_t                           tdr_req;
  logic                                     tdr_exec;
  logic                                     tdr_refuse;

  // Access executed in this cycle
  logic                                     access_valid;
  logic                                     access_enable;
  logic                                     access_write;
  mb_word_t                                 access_word;
  mb_data_t                                 access_wdata;
  logic                                     access_refused;
  logic                                     access_commit;
  logic                                     write_commit;
  logic                                     ctrl_commit;
  logic                                     irq_commit;
  mem_index_t                               access_mem;
  logic                                     repair_hi;

  // Read data of every word
  mb_data_t                                 word_data          [REG_WORDS];

  // Decode the APB request registered in its setup phase
  assign apb_slot = i_rst_n & i_req_valid;
  assign apb_word = mb_word_t'(i_req.access.word);

  // A START on its way to the run control counts as busy, so that nothing
  // guarded changes between the pulse and the rise of i_busy
  assign run_guard = i_busy | start_r;

  // Pick the access of this cycle. The APB request goes first and a TDR
  // request of the same cycle waits one cycle. PENABLE only qualifies the
  // APB access, so the selection and the decode never wait for it.
  assign tdr_active = tdr_pending_r | i_tdr_req_valid;
  assign tdr_req = tdr_pending_r ? tdr_req_r : i_tdr_req;
  assign tdr_exec = i_rst_n & tdr_active & ~apb_slot;

  // Check both requests against the register rules. An APB transfer is
  // checked in its setup phase against the run guard of its access phase,
  // which a start event or a TDR START of this cycle raises.
  assign setup_refused = is_refused(
      mb_word_t'(i_req.setup.word),
      i_req.setup.write,
      i_req.setup.wdata,
      run_guard | i_start_event | start_nxt
  ) | (i_req.setup.write & (i_req.setup.strobe != FULL_STROBE));
  assign apb_refused = i_req.refused;
  assign tdr_refuse = is_refused(tdr_req.word, tdr_req.write, tdr_req.wdata, run_guard);

  assign access_valid = apb_slot | tdr_exec;
  assign access_enable = ~apb_slot | i_req_enable;
  assign access_write = apb_slot ? i_req.access.write : tdr_req.write;
  assign access_word = apb_slot ? apb_word : tdr_req.word;
  assign access_wdata = apb_slot ? i_req.access.wdata : tdr_req.wdata;
  assign access_refused = apb_slot ? apb_refused : tdr_refuse;
  assign access_commit = access_valid & access_write & ~access_refused;
  assign write_commit = access_commit & access_enable;
  assign ctrl_commit = write_commit & (access_word == MB_CTRL);
  assign irq_commit = write_commit & (access_word == MB_IRQ);
  assign access_mem = mem_index_t'(access_word[MEM_WORD_WIDTH:1]);
  assign repair_hi = access_word[0];

  // Write the stored registers, each with its parity bit
  always_comb begin
    irq_en_nxt     = irq_en_r;
    config_nxt     = config_r;
    retention_nxt  = retention_r;
    watchdog_nxt   = watchdog_r;
    quiesce_nxt    = quiesce_r;
    user_count_nxt = user_count_r;
    element_nxt    = element_r;
    repair_lo_nxt  = repair_lo_r;
    parity_write   = '0;

    if (write_commit) begin
      unique case (access_word)
        MB_CTRL: begin
          irq_en_nxt = access_wdata[MB_CTRL_IRQ_EN];
          parity_write[MB_PARITY_IRQ_EN] = 1'b1;
        end
        MB_CONFIG: begin
          config_nxt = '{
              mem_select: access_wdata[MB_CONFIG_SELECT+:MB_SELECT_WIDTH],
              algorithm: algorithm_e'(access_wdata[MB_CONFIG_ALGORITHM+:MB_ALGORITHM_WIDTH]),
              background: background_e'(access_wdata[MB_CONFIG_BACKGROUND+:MB_BACKGROUND_WIDTH]),
              row_fast: access_wdata[MB_CONFIG_ROW_FAST],
              addr_down: access_wdata[MB_CONFIG_ADDR_DOWN],
              repair_en: access_wdata[MB_CONFIG_REPAIR_EN]
          };
          parity_write[MB_PARITY_CONFIG] = 1'b1;
        end
        MB_RETENTION: begin
          retention_nxt = access_wdata[MB_RETENTION_WIDTH-1:0];
          parity_write[MB_PARITY_RETENTION] = 1'b1;
        end
        MB_WATCHDOG: begin
          watchdog_nxt = access_wdata[MB_WATCHDOG_WIDTH-1:0];
          parity_write[MB_PARITY_WATCHDOG] = 1'b1;
        end
        MB_QUIESCE_TIMEOUT: begin
          quiesce_nxt = access_wdata[MB_QUIESCE_WIDTH-1:0];
          parity_write[MB_PARITY_QUIESCE] = 1'b1;
        end
        MB_USER_COUNT: begin
          user_count_nxt = access_wdata[ELEMENT_COUNT_WIDTH-1:0];
          parity_write[MB_PARITY_USER_COUNT] = 1'b1;
        end
        default: ;
      endcase

      if (is_element(access_word)) begin
        element_nxt[access_word[ELEMENT_WORD_WIDTH-1:0]] = access_wdata[ELEMENT_WIDTH-1:0];
        parity_write[MB_PARITY_ELEMENT+32'(access_word[ELEMENT_WORD_WIDTH-1:0])] = 1'b1;
      end

      if (is_repair(access_word) && !repair_hi) begin
        repair_lo_nxt[access_mem] = access_wdata;
        parity_write[MB_PARITY_REPAIR_LO+32'(access_mem)] = 1'b1;
      end
    end
  end

  // Work out the parity of every stored register from its value
  always_comb begin
    parity_value[MB_PARITY_IRQ_EN] = irq_en_nxt;
    parity_value[MB_PARITY_CONFIG] = ^config_nxt;
    parity_value[MB_PARITY_RETENTION] = ^retention_nxt;
    parity_value[MB_PARITY_WATCHDOG] = ^watchdog_nxt;
    parity_value[MB_PARITY_QUIESCE] = ^quiesce_nxt;
    parity_value[MB_PARITY_USER_COUNT] = ^user_count_nxt;
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      parity_value[MB_PARITY_ELEMENT+e] = ^element_nxt[e];
    end
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      parity_value[MB_PARITY_REPAIR_LO+m] = ^repair_lo_nxt[m];
    end
  end

  // Take a parity bit only with its own write, so that a flip of a stored
  // bit between writes stays visible
  assign parity_nxt = (parity_value & parity_write) | (parity_r & ~parity_write);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r     <= 1'b0;
      config_r     <= MB_CONFIG_RESET;
      retention_r  <= MB_RETENTION_RESET;
      watchdog_r   <= MB_WATCHDOG_RESET;
      quiesce_r    <= MB_QUIESCE_RESET;
      user_count_r <= MB_USER_RESET.count;
      element_r    <= MB_USER_RESET.elements;
      repair_lo_r  <= '0;
      parity_r     <= parity_reset();
    end else begin
      irq_en_r     <= irq_en_nxt;
      config_r     <= config_nxt;
      retention_r  <= retention_nxt;
      watchdog_r   <= watchdog_nxt;
      quiesce_r    <= quiesce_nxt;
      user_count_r <= user_count_nxt;
      element_r    <= element_nxt;
      repair_lo_r  <= repair_lo_nxt;
      parity_r     <= parity_nxt;
    end
  end

  // Check the stored registers against their parity bits
  always_comb begin
    parity_check[MB_PARITY_IRQ_EN] = irq_en_r;
    parity_check[MB_PARITY_CONFIG] = ^config_r;
    parity_check[MB_PARITY_RETENTION] = ^retention_r;
    parity_check[MB_PARITY_WATCHDOG] = ^watchdog_r;
    parity_check[MB_PARITY_QUIESCE] = ^quiesce_r;
    parity_check[MB_PARITY_USER_COUNT] = ^user_count_r;
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      parity_check[MB_PARITY_ELEMENT+e] = ^element_r[e];
    end
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      parity_check[MB_PARITY_REPAIR_LO+m] = ^repair_lo_r[m];
    end
  end

  assign o_parity_error = parity_check ^ parity_r;

  // Send the pulses and stage a repair word on a REPAIR_HI write
  assign start_nxt = ctrl_commit & access_wdata[MB_CTRL_START];
  assign stop_nxt = ctrl_commit & access_wdata[MB_CTRL_STOP];
  assign clear_nxt = ctrl_commit & access_wdata[MB_CTRL_CLEAR];
  assign stage_write_nxt = write_commit & is_repair(access_word) & repair_hi;
  assign stage_mem_nxt = stage_write_nxt ? access_mem : stage_mem_r;
  assign stage_repair_nxt = stage_write_nxt ?
      {access_wdata[MB_REPAIR_HI_WIDTH-1:0], repair_lo_r[access_mem]} : stage_repair_r;

  // Keep DONE and the interrupt flag; a run end wins over CLEAR and over the
  // W1C of the same cycle
  assign done_nxt = i_done | (done_r & ~clear_nxt & ~i_started);
  assign irq_done_nxt = i_done | (irq_done_r & ~(irq_commit & access_wdata[MB_IRQ_DONE]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r            <= 1'b0;
      stop_r             <= 1'b0;
      clear_r            <= 1'b0;
      stage_write_r      <= 1'b0;
      stage_write_copy_r <= 1'b1;
      stage_mem_r        <= '0;
      stage_repair_r     <= '0;
      done_r             <= 1'b0;
      irq_done_r         <= 1'b0;
      irq_r              <= 1'b0;
    end else begin
      start_r            <= start_nxt;
      stop_r             <= stop_nxt;
      clear_r            <= clear_nxt;
      stage_write_r      <= stage_write_nxt;
      stage_write_copy_r <= ~stage_write_nxt;
      stage_mem_r        <= stage_mem_nxt;
      stage_repair_r     <= stage_repair_nxt;
      done_r             <= done_nxt;
      irq_done_r         <= irq_done_nxt;
      irq_r              <= irq_done_nxt & irq_en_nxt;
    end
  end

  // Read data of every word, one copy per word number, so that the APB read
  // selects it by the one-hot word of its setup phase
  function automatic mb_data_t read_value(mb_word_t word);
    mb_data_t    data;
    mem_index_t  mem;
    logic        any_fail;
    int unsigned record_word;

    data = '0;
    mem = mem_index_t'(word[MEM_WORD_WIDTH:1]);

    any_fail = 1'b0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      any_fail |= i_reports[m].result inside {MEM_FAIL, MEM_ABORTED_FAILS};
    end

    if (is_element(word)) begin
      data[ELEMENT_WIDTH-1:0] = element_r[word[ELEMENT_WORD_WIDTH-1:0]];
    end else if (in_block(word, MB_RESULT, RESULT_LAST)) begin
      data[MB_RESULT_RESULT+:RESULT_WIDTH] = i_reports[word[MEM_WORD_WIDTH-1:0]].result;
      data[MB_RESULT_REPAIRED]             = i_reports[word[MEM_WORD_WIDTH-1:0]].repaired;
      data[MB_RESULT_OVERFLOW]             = i_reports[word[MEM_WORD_WIDTH-1:0]].overflow;
    end else if (in_block(word, MB_FAIL_COUNT, FAIL_COUNT_LAST)) begin
      data[FAIL_COUNT_WIDTH-1:0] = i_fail_count[word[MEM_WORD_WIDTH-1:0]];
      data[MB_FAIL_COUNT_VERIFY+:FAIL_COUNT_WIDTH] = i_verify_fail_count[word[MEM_WORD_WIDTH-1:0]];
    end else if (is_repair(word)) begin
      if (word[0]) begin
        data[MB_REPAIR_HI_WIDTH-1:0] = i_repair[mem][REPAIR_WIDTH-1:MB_DATA_WIDTH];
        data[MB_REPAIR_HI_PENDING]   = i_staged_valid[mem];
      end else begin
        data = i_repair[mem][MB_DATA_WIDTH-1:0];
      end
    end else if (in_block(word, MB_FUSE_RECORD, RECORD_LAST)) begin
      for (int unsigned half = 0; half < 2; half++) begin
        record_word = 2 * 32'(word[RECORD_WORD_WIDTH-1:0]) + half;
        if (record_word < FUSE_WORDS) begin
          data[half*FUSE_WORD_WIDTH+:FUSE_WORD_WIDTH] = i_fuse_record[record_word];
        end
      end
    end else begin
      unique case (word)
        MB_CTRL:               data[MB_CTRL_IRQ_EN] = irq_en_r;
        MB_STATUS: begin
          data[MB_STATUS_BUSY]                    = i_busy;
          data[MB_STATUS_DONE]                    = done_r;
          data[MB_STATUS_FAIL]                    = any_fail;
          data[MB_STATUS_ABORTED]                 = i_aborted;
          data[MB_STATUS_ALARM]                   = i_alarm;
          data[MB_STATUS_VERIFY]                  = i_verify;
          data[MB_STATUS_MEM+:MEM_INDEX_WIDTH]    = i_mem;
          data[MB_STATUS_FUSE+:FUSE_STATUS_WIDTH] = i_fuse_status;
          data[MB_STATUS_REFUSED]                 = i_refused;
          data[MB_STATUS_PARITY]                  = i_repair_parity_error;
        end
        MB_IRQ:                data[MB_IRQ_DONE] = irq_done_r;
        MB_CONFIG: begin
          data[MB_CONFIG_SELECT+:MB_SELECT_WIDTH]         = config_r.mem_select;
          data[MB_CONFIG_ALGORITHM+:MB_ALGORITHM_WIDTH]   = config_r.algorithm;
          data[MB_CONFIG_BACKGROUND+:MB_BACKGROUND_WIDTH] = config_r.background;
          data[MB_CONFIG_ROW_FAST]                        = config_r.row_fast;
          data[MB_CONFIG_ADDR_DOWN]                       = config_r.addr_down;
          data[MB_CONFIG_REPAIR_EN]                       = config_r.repair_en;
        end
        MB_RETENTION:          data[MB_RETENTION_WIDTH-1:0] = retention_r;
        MB_WATCHDOG:           data[MB_WATCHDOG_WIDTH-1:0] = watchdog_r;
        MB_QUIESCE_TIMEOUT:    data[MB_QUIESCE_WIDTH-1:0] = quiesce_r;
        MB_USER_COUNT:         data[ELEMENT_COUNT_WIDTH-1:0] = user_count_r;
        MB_FIRST_FAIL: begin
          data[MB_FIRST_VALID]                        = i_first_fail_valid;
          data[MB_FIRST_MEM+:MEM_INDEX_WIDTH]         = i_first_fail.mem;
          data[MB_FIRST_ROW+:ROW_WIDTH]               = i_first_fail.row;
          data[MB_FIRST_COL+:COL_WIDTH]               = i_first_fail.col;
          data[MB_FIRST_ELEMENT+:ELEMENT_INDEX_WIDTH] = i_first_fail.element;
          data[MB_FIRST_OP+:OP_INDEX_WIDTH]           = i_first_fail.op;
          data[MB_FIRST_VERIFY]                       = i_first_fail_verify;
        end
        MB_FIRST_FAIL_MASK_LO: data = i_first_fail.mask[HALF_MASK-1:0];
        MB_FIRST_FAIL_MASK_HI: data = i_first_fail.mask[MEM_DATA_WIDTH-1:HALF_MASK];
        MB_FUSE_STATUS: begin
          data[MB_FUSE_STATUS_STATUS+:FUSE_STATUS_WIDTH] = i_fuse_status;
          data[MB_FUSE_STATUS_CRC]                       = i_fuse_crc_error;
        end
        MB_VERSION:            data = MB_VERSION_VALUE;
        default:               ;
      endcase
    end
    return data;
  endfunction

  always_comb begin
    for (int unsigned w = 0; w < REG_WORDS; w++) begin
      word_data[w] = read_value(mb_word_t'(w));
    end
  end

  // Select the APB read data by the one-hot word. Each bit is one OR
  // reduction, which synthesis builds as a balanced tree; an OR accumulated
  // over the words maps to a chain as long as the word count.
  logic [MB_DATA_WIDTH-1:0][REG_WORDS-1:0] apb_read_column;

  always_comb begin
    for (int unsigned b = 0; b < MB_DATA_WIDTH; b++) begin
      apb_read_column[b] = '0;
      for (int unsigned w = 0; w < REG_WORDS; w++) begin
        apb_read_column[b][w] = word_data[w][b] & i_req.access.word_select[w];
      end
      apb_read_data[b] = |apb_read_column[b];
    end
  end

  // Give the verdict on every setup phase, and answer an APB read in its
  // first access cycle
  assign o_rsp = '{
          refused: setup_refused,
          rdata: (apb_slot & ~i_req.access.write) ? apb_read_data : '0
      };

  // Hold a TDR request that meets an APB access, and answer every TDR
  // access in the cycle after it ran
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tdr_pending_r   <= 1'b0;
      tdr_req_r       <= '0;
      tdr_rsp_valid_r <= 1'b0;
      tdr_rsp_r       <= '0;
    end else begin
      tdr_rsp_valid_r <= tdr_exec;
      if (i_tdr_req_valid && !tdr_exec) begin
        tdr_pending_r <= 1'b1;
        tdr_req_r     <= i_tdr_req;
      end else if (tdr_exec) begin
        tdr_pending_r <= 1'b0;
      end
      if (tdr_exec) begin
        tdr_rsp_r <= '{
            error: tdr_refuse,
            rdata: (tdr_req.write || tdr_refuse) ? '0 : word_data[tdr_req.word]
        };
      end
    end
  end

  assign o_tdr_rsp_valid = tdr_rsp_valid_r;
  assign o_tdr_rsp = tdr_rsp_r;

  // Outputs to the run control and the fuse unit
  assign o_start = start_r;
  assign o_stop = stop_r;
  assign o_clear = clear_r;
  assign o_config = config_r;
  assign o_retention = retention_r;
  assign o_watchdog = watchdog_r;
  assign o_quiesce_timeout = quiesce_r;
  assign o_irq_en = irq_en_r;
  assign o_stage_write = stage_write_r;

  // Compare the stage pulse with its copy. A lone flip of the pulse would
  // stage a stale word that the next run applies with a correct parity. The
  // copy holds the complement, so synthesis does not merge the two flops.
  assign o_stage_error = stage_write_r == stage_write_copy_r;
  assign o_stage_mem = stage_mem_r;
  assign o_stage_repair = stage_repair_r;
  assign o_irq = irq_r;

  always_comb begin
    o_user              = '0;
    o_user.count        = user_count_r;
    o_user.checkerboard = 1'b0;
    o_user.elements     = element_r;
  end

  // Expose the control flops
  assign o_fdm_state = '{
          start: start_r,
          stop: stop_r,
          clear: clear_r,
          stage_write: stage_write_r,
          done: done_r,
          irq_done: irq_done_r,
          irq: irq_r,
          tdr_pending: tdr_pending_r,
          tdr_rsp_valid: tdr_rsp_valid_r
      };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Stored state that a refused access must leave alone
  logic [$bits(config_r)+$bits(retention_r)+$bits(watchdog_r)+$bits(quiesce_r)-1:0] stored_run;
  logic [$bits(user_count_r)+$bits(element_r)+$bits(repair_lo_r)+1-1:0] stored_user;

  assign stored_run  = {config_r, retention_r, watchdog_r, quiesce_r};
  assign stored_user = {user_count_r, element_r, repair_lo_r, irq_en_r};

  // A refused access changes no register and sends no pulse
  a_refused_no_effect :
  assert property (disable iff (!i_rst_n) access_valid && access_refused |=> $stable(
      stored_run
  ) && $stable(
      {stored_user, parity_r}
  ) && !start_r && !stop_r && !clear_r && !stage_write_r);

  // The run guard of an access phase was foreseen in its setup phase
  a_guard_foreseen :
  assert property (disable iff (!i_rst_n) apb_slot && run_guard |-> $past(
      run_guard | i_start_event | start_nxt
  ));

  // Check that a refused TDR access reports its flag
  a_tdr_refused_flag :
  assert property (disable iff (!i_rst_n) tdr_exec |=> o_tdr_rsp.error == $past(tdr_refuse));

  // An APB request without PENABLE writes nothing
  a_request_qualified :
  assert property (disable iff (!i_rst_n) apb_slot && !i_req_enable |-> !write_commit);

  // A TDR access never runs in the cycle of an APB access
  a_tdr_apart :
  assert property (tdr_exec |-> !apb_slot);

  // Guarded pulses last one cycle; every pulse comes from one accepted write
  a_start_pulse :
  assert property (disable iff (!i_rst_n) start_r |=> !start_r);

  a_clear_pulse :
  assert property (disable iff (!i_rst_n) clear_r |=> !clear_r);

  a_pulse_written :
  assert property (disable iff (!i_rst_n) start_r || stop_r || clear_r || stage_write_r |-> $past(
      write_commit
  ));

  a_stage_copy_written :
  assert property (disable iff (!i_rst_n) !stage_write_copy_r |-> $past(write_commit));

  // Nothing guarded changes while a run is in progress
  a_run_stable :
  assert property (disable iff (!i_rst_n) run_guard |=> $stable(
      stored_run
  ) && $stable(
      {user_count_r, element_r}
  ));

  // A parity bit changes only with its register's write, and a write leaves
  // its register checked clean
  for (genvar p = 0; p < MB_PARITY_BITS; p++) begin : g_parity_check
    a_parity_with_write :
    assert property (disable iff (!i_rst_n) !parity_write[p] |=> $stable(parity_r[p]));

    a_parity_written_clean :
    assert property (disable iff (!i_rst_n) parity_write[p] |=> !o_parity_error[p]);
  end

  // Check the TDR handshake: one request at a time, answered exactly once
  // one cycle after it ran, at most two cycles after it came. The next
  // request may come with the response.
  logic tdr_outstanding_r;
  logic [1:0] tdr_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tdr_outstanding_r <= 1'b0;
      tdr_age_r         <= '0;
    end else begin
      if (o_tdr_rsp_valid) begin
        tdr_outstanding_r <= 1'b0;
      end
      if (i_tdr_req_valid) begin
        tdr_outstanding_r <= 1'b1;
        tdr_age_r         <= '0;
      end else if (tdr_outstanding_r) begin
        tdr_age_r <= tdr_age_r + 1'b1;
      end
    end
  end

  a_tdr_one_request :
  assert property (disable iff (!i_rst_n) i_tdr_req_valid |->
      (!tdr_outstanding_r || o_tdr_rsp_valid) && !tdr_pending_r);

  a_tdr_response_requested :
  assert property (disable iff (!i_rst_n) o_tdr_rsp_valid |-> tdr_outstanding_r);

  a_tdr_response_in_time :
  assert property (disable iff (!i_rst_n) tdr_outstanding_r && tdr_age_r == 2'd1 |->
      o_tdr_rsp_valid);

  // The APB answer is silent without a request, and a read gives the data of
  // its word number
  a_apb_silent :
  assert property (!apb_slot |-> o_rsp.rdata == '0);

  a_apb_read_word :
  assert property (disable iff (!i_rst_n) apb_slot && !i_req.access.write |->
      o_rsp.rdata == word_data[apb_word]);
`endif

endmodule
