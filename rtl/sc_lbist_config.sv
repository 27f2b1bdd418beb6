// LBIST configuration registers

module sc_lbist_config
  import sc_pkg::*;
  import sc_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register write of this cycle
    input logic                      i_write,
    input logic [REG_ADDR_WIDTH-1:0] i_word,
    input logic [ LB_DATA_WIDTH-1:0] i_wdata,

    // Stored fields
    output logic                                o_irq_en,
    output logic                                o_irq_en_next,
    output logic                                o_diag_en,
    output lbist_timing_t                       o_timing,
    output logic           [ TIMEOUT_WIDTH-1:0] o_quiesce_timeout,
    output logic           [WATCHDOG_WIDTH-1:0] o_watchdog,
    output logic                                o_table_valid,
    output session_index_t                      o_table_session,
    output lbist_session_t                      o_sessions       [NUM_SESSIONS],

    // Fault detection
    output logic [LB_PARITY_BITS-1:0] o_parity_error
);

  localparam int unsigned OFFSET_WIDTH = $clog2(SESSION_STRIDE);
  localparam int unsigned DESCRIPTOR_WORDS = NUM_SESSIONS * SESSION_STRIDE;
  localparam int unsigned HALF_WIDTH = MISR_WIDTH / 2;
  localparam int unsigned MASK_WIDTH = $bits(mask_t);
  localparam int unsigned PARITY_CTRL = 0;
  localparam int unsigned PARITY_TIMING = 1;
  localparam int unsigned PARITY_QUIESCE = 2;
  localparam int unsigned PARITY_WATCHDOG = 3;
  localparam int unsigned PARITY_TAG = 4;

  typedef logic [REG_ADDR_WIDTH-1:0] word_t;
  typedef logic [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [LB_DESCRIPTOR_STORED-1:0] descriptor_parity_t;

  localparam word_t LAST_WORD = LB_SESSION_BASE + word_t'(DESCRIPTOR_WORDS - 1);
  localparam lbist_timing_t TIMING_RESET = '{
      fall_settle: LB_SETTLE_RESET,
      rise_settle: LB_SETTLE_RESET,
      reset_cycles: RESET_CYCLES_RESET
  };

  // Parity of the descriptor reset values: the seed words and MODE carry ones
  function automatic descriptor_parity_t descriptor_parity_reset();
    descriptor_parity_t parity;
    parity             = '0;
    parity[LB_SEED_LO] = ^SEED_RESET[MISR_WIDTH/2-1:0];
    parity[LB_SEED_HI] = ^SEED_RESET[SEED_WIDTH-1:MISR_WIDTH/2];
    parity[LB_MODE]    = ^CHAIN_LEN_RESET;
    return parity;
  endfunction

  localparam descriptor_parity_t DESCRIPTOR_PARITY_RESET = descriptor_parity_reset();

  // Decode the session and word of a descriptor
  logic           descriptor;
  session_index_t session;
  offset_t        offset;

  assign descriptor = i_word >= LB_SESSION_BASE && i_word <= LAST_WORD;
  assign session = session_index_t'((i_word - LB_SESSION_BASE) >> OFFSET_WIDTH);
  assign offset = offset_t'(i_word - LB_SESSION_BASE);

  // Control and configuration
  logic                                    irq_en_r;
  logic                                    diag_en_r;
  logic                                    ctrl_parity_r;
  lbist_timing_t                           timing_r;
  logic                                    timing_parity_r;
  logic               [ TIMEOUT_WIDTH-1:0] quiesce_timeout_r;
  logic                                    quiesce_parity_r;
  logic               [WATCHDOG_WIDTH-1:0] watchdog_r;
  logic                                    watchdog_parity_r;
  logic                                    tag_valid_r;
  session_index_t                          tag_session_r;
  logic                                    tag_parity_r;
  logic                                    irq_en_nxt;
  logic                                    diag_en_nxt;
  logic                                    ctrl_parity_nxt;
  lbist_timing_t                           timing_nxt;
  logic                                    timing_parity_nxt;
  logic               [ TIMEOUT_WIDTH-1:0] quiesce_timeout_nxt;
  logic                                    quiesce_parity_nxt;
  logic               [WATCHDOG_WIDTH-1:0] watchdog_nxt;
  logic                                    watchdog_parity_nxt;
  logic                                    tag_valid_nxt;
  session_index_t                          tag_session_nxt;
  logic                                    tag_parity_nxt;

  // Session descriptors
  logic               [    SEED_WIDTH-1:0] seed_r               [NUM_SESSIONS];
  logic               [ PATTERN_WIDTH-1:0] patterns_r           [NUM_SESSIONS];
  len_t                                    length_r             [NUM_SESSIONS];
  logic                                    double_r             [NUM_SESSIONS];
  logic                                    enable_r             [NUM_SESSIONS];
  mask_t                                   mask_r               [NUM_SESSIONS];
  logic               [    MISR_WIDTH-1:0] expect_r             [NUM_SESSIONS];
  descriptor_parity_t                      descriptor_parity_r  [NUM_SESSIONS];
  logic               [    SEED_WIDTH-1:0] seed_nxt             [NUM_SESSIONS];
  logic               [ PATTERN_WIDTH-1:0] patterns_nxt         [NUM_SESSIONS];
  len_t                                    length_nxt           [NUM_SESSIONS];
  logic                                    double_nxt           [NUM_SESSIONS];
  logic                                    enable_nxt           [NUM_SESSIONS];
  mask_t                                   mask_nxt             [NUM_SESSIONS];
  logic               [    MISR_WIDTH-1:0] expect_nxt           [NUM_SESSIONS];
  descriptor_parity_t                      descriptor_parity_nxt[NUM_SESSIONS];

  // Write the control and configuration registers
  always_comb begin
    irq_en_nxt          = irq_en_r;
    diag_en_nxt         = diag_en_r;
    ctrl_parity_nxt     = ctrl_parity_r;
    timing_nxt          = timing_r;
    timing_parity_nxt   = timing_parity_r;
    quiesce_timeout_nxt = quiesce_timeout_r;
    quiesce_parity_nxt  = quiesce_parity_r;
    watchdog_nxt        = watchdog_r;
    watchdog_parity_nxt = watchdog_parity_r;
    tag_valid_nxt       = tag_valid_r;
    tag_session_nxt     = tag_session_r;
    tag_parity_nxt      = tag_parity_r;
    if (i_write) begin
      unique case (i_word)
        LB_CTRL: begin
          irq_en_nxt      = i_wdata[LB_CTRL_IRQ_EN];
          diag_en_nxt     = i_wdata[LB_CTRL_DIAG_EN];
          ctrl_parity_nxt = i_wdata[LB_CTRL_IRQ_EN] ^ i_wdata[LB_CTRL_DIAG_EN];
        end
        LB_TIMING: begin
          timing_nxt = '{
              fall_settle: i_wdata[LB_TIMING_FALL+:LB_SETTLE_WIDTH],
              rise_settle: i_wdata[LB_TIMING_RISE+:LB_SETTLE_WIDTH],
              reset_cycles: i_wdata[LB_TIMING_RESET_CYCLES+:RESET_CYCLES_WIDTH]
          };
          timing_parity_nxt = ^timing_nxt;
        end
        LB_QUIESCE_TIMEOUT: begin
          quiesce_timeout_nxt = i_wdata[TIMEOUT_WIDTH-1:0];
          quiesce_parity_nxt  = ^i_wdata[TIMEOUT_WIDTH-1:0];
        end
        LB_WATCHDOG: begin
          watchdog_nxt        = i_wdata[WATCHDOG_WIDTH-1:0];
          watchdog_parity_nxt = ^i_wdata[WATCHDOG_WIDTH-1:0];
        end
        LB_TABLE_TAG: begin
          tag_valid_nxt   = i_wdata[LB_TAG_VALID];
          tag_session_nxt = i_wdata[LB_TAG_SESSION+:SESSION_INDEX_WIDTH];
          tag_parity_nxt  = ^{tag_valid_nxt, tag_session_nxt};
        end
        default: ;
      endcase
    end
  end

  // Write the session descriptors
  always_comb begin
    seed_nxt              = seed_r;
    patterns_nxt          = patterns_r;
    length_nxt            = length_r;
    double_nxt            = double_r;
    enable_nxt            = enable_r;
    mask_nxt              = mask_r;
    expect_nxt            = expect_r;
    descriptor_parity_nxt = descriptor_parity_r;
    if (i_write && descriptor) begin
      unique case (offset)
        LB_SEED_LO: seed_nxt[session][HALF_WIDTH-1:0] = i_wdata;
        LB_SEED_HI: seed_nxt[session][SEED_WIDTH-1:HALF_WIDTH] = i_wdata;
        LB_PATTERNS: patterns_nxt[session] = i_wdata[PATTERN_WIDTH-1:0];
        LB_MODE: begin
          length_nxt[session] = i_wdata[LB_MODE_LEN+:LEN_WIDTH];
          double_nxt[session] = i_wdata[LB_MODE_DOUBLE];
          enable_nxt[session] = i_wdata[LB_MODE_ENABLE];
        end
        LB_MASK: mask_nxt[session] = i_wdata[MASK_WIDTH-1:0];
        LB_EXPECT_LO: expect_nxt[session][HALF_WIDTH-1:0] = i_wdata;
        LB_EXPECT_HI: expect_nxt[session][MISR_WIDTH-1:HALF_WIDTH] = i_wdata;
        default: ;
      endcase
      unique case (offset)
        LB_PATTERNS: begin
          descriptor_parity_nxt[session][offset] = ^i_wdata[PATTERN_WIDTH-1:0];
        end
        LB_MODE: begin
          descriptor_parity_nxt[session][offset] = ^{
            i_wdata[LB_MODE_ENABLE],
            i_wdata[LB_MODE_DOUBLE],
            i_wdata[LB_MODE_LEN+:LEN_WIDTH]
          };
        end
        LB_MASK: begin
          descriptor_parity_nxt[session][offset] = ^i_wdata[MASK_WIDTH-1:0];
        end
        LB_RESULT: ;
        default:   descriptor_parity_nxt[session][offset] = ^i_wdata;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r          <= 1'b0;
      diag_en_r         <= 1'b0;
      ctrl_parity_r     <= 1'b0;
      timing_r          <= TIMING_RESET;
      timing_parity_r   <= ^TIMING_RESET;
      quiesce_timeout_r <= QUIESCE_TIMEOUT_RESET;
      quiesce_parity_r  <= ^QUIESCE_TIMEOUT_RESET;
      watchdog_r        <= WATCHDOG_RESET;
      watchdog_parity_r <= ^WATCHDOG_RESET;
      tag_valid_r       <= 1'b0;
      tag_session_r     <= '0;
      tag_parity_r      <= 1'b0;
      for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
        seed_r[s]              <= SEED_RESET;
        patterns_r[s]          <= '0;
        length_r[s]            <= CHAIN_LEN_RESET;
        double_r[s]            <= 1'b0;
        enable_r[s]            <= 1'b0;
        mask_r[s]              <= '0;
        expect_r[s]            <= '0;
        descriptor_parity_r[s] <= DESCRIPTOR_PARITY_RESET;
      end
    end else begin
      irq_en_r            <= irq_en_nxt;
      diag_en_r           <= diag_en_nxt;
      ctrl_parity_r       <= ctrl_parity_nxt;
      timing_r            <= timing_nxt;
      timing_parity_r     <= timing_parity_nxt;
      quiesce_timeout_r   <= quiesce_timeout_nxt;
      quiesce_parity_r    <= quiesce_parity_nxt;
      watchdog_r          <= watchdog_nxt;
      watchdog_parity_r   <= watchdog_parity_nxt;
      tag_valid_r         <= tag_valid_nxt;
      tag_session_r       <= tag_session_nxt;
      tag_parity_r        <= tag_parity_nxt;
      seed_r              <= seed_nxt;
      patterns_r          <= patterns_nxt;
      length_r            <= length_nxt;
      double_r            <= double_nxt;
      enable_r            <= enable_nxt;
      mask_r              <= mask_nxt;
      expect_r            <= expect_nxt;
      descriptor_parity_r <= descriptor_parity_nxt;
    end
  end

  assign o_irq_en = irq_en_r;
  assign o_irq_en_next = irq_en_nxt;
  assign o_diag_en = diag_en_r;
  assign o_timing = timing_r;
  assign o_quiesce_timeout = quiesce_timeout_r;
  assign o_watchdog = watchdog_r;
  assign o_table_valid = tag_valid_r;
  assign o_table_session = tag_session_r;

  // Hand the descriptors to the sequencer
  always_comb begin
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      o_sessions[s] = '{
          enable: enable_r[s],
          double_pulse: double_r[s],
          chain_len: length_r[s],
          patterns_m1: patterns_r[s],
          mask: mask_r[s],
          seed: seed_r[s],
          expected: expect_r[s]
      };
    end
  end

  // Check the parity of every stored register
  assign o_parity_error[PARITY_CTRL] = ^{irq_en_r, diag_en_r, ctrl_parity_r};
  assign o_parity_error[PARITY_TIMING] = ^{timing_r, timing_parity_r};
  assign o_parity_error[PARITY_QUIESCE] = ^{quiesce_timeout_r, quiesce_parity_r};
  assign o_parity_error[PARITY_WATCHDOG] = ^{watchdog_r, watchdog_parity_r};
  assign o_parity_error[PARITY_TAG] = ^{tag_valid_r, tag_session_r, tag_parity_r};

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_descriptor_parity
    localparam int unsigned BASE = LB_PARITY_GLOBAL + s * LB_DESCRIPTOR_STORED;
    assign o_parity_error[BASE+32'(LB_SEED_LO)] = ^{
      seed_r[s][HALF_WIDTH-1:0], descriptor_parity_r[s][LB_SEED_LO]
    };
    assign o_parity_error[BASE+32'(LB_SEED_HI)] = ^{
      seed_r[s][SEED_WIDTH-1:HALF_WIDTH], descriptor_parity_r[s][LB_SEED_HI]
    };
    assign o_parity_error[BASE+32'(LB_PATTERNS)] = ^{patterns_r[s], descriptor_parity_r[s][LB_PATTERNS]};
    assign o_parity_error[BASE+32'(LB_MODE)] = ^{
      enable_r[s], double_r[s], length_r[s], descriptor_parity_r[s][LB_MODE]
    };
    assign o_parity_error[BASE+32'(LB_MASK)] = ^{mask_r[s], descriptor_parity_r[s][LB_MASK]};
    assign o_parity_error[BASE+32'(LB_EXPECT_LO)] = ^{
      expect_r[s][HALF_WIDTH-1:0], descriptor_parity_r[s][LB_EXPECT_LO]
    };
    assign o_parity_error[BASE+32'(LB_EXPECT_HI)] = ^{
      expect_r[s][MISR_WIDTH-1:HALF_WIDTH], descriptor_parity_r[s][LB_EXPECT_HI]
    };
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Nothing changes without a write
  a_held_without_write :
  assert property (!i_write |-> {irq_en_nxt, diag_en_nxt, timing_nxt, quiesce_timeout_nxt,
      watchdog_nxt, tag_valid_nxt, tag_session_nxt} == {irq_en_r, diag_en_r, timing_r,
      quiesce_timeout_r, watchdog_r, tag_valid_r, tag_session_r});
`endif

endmodule
