// LBIST register file model

package sc_tb_lbist_regs_pkg;
  import sc_model_pkg::*;

  // Word addresses
  localparam int WORD_CTRL = 'h00;
  localparam int WORD_STATUS = 'h01;
  localparam int WORD_IRQ = 'h02;
  localparam int WORD_TIMING = 'h03;
  localparam int WORD_QUIESCE_TIMEOUT = 'h04;
  localparam int WORD_WATCHDOG = 'h05;
  localparam int WORD_TABLE_TAG = 'h06;
  localparam int WORD_TABLE_INDEX = 'h07;
  localparam int WORD_TABLE_DATA_LO = 'h08;
  localparam int WORD_TABLE_DATA_HI = 'h09;
  localparam int WORD_CHECKPOINT_LO = 'h0a;
  localparam int WORD_CHECKPOINT_HI = 'h0b;
  localparam int WORD_SIGNATURE_LO = 'h0c;
  localparam int WORD_SIGNATURE_HI = 'h0d;
  localparam int WORD_PROGRESS = 'h0e;
  localparam int WORD_VERSION = 'h0f;
  localparam int WORD_SESSION_BASE = 'h10;
  localparam int SESSION_STRIDE = 8;
  localparam int SESSIONS = 4;
  localparam int WORD_LAST = WORD_SESSION_BASE + SESSIONS * SESSION_STRIDE - 1;
  localparam int WORDS = 64;

  // Session descriptor words, RESULT last
  localparam int SEED_LO = 0;
  localparam int SEED_HI = 1;
  localparam int PATTERNS = 2;
  localparam int MODE = 3;
  localparam int MASK = 4;
  localparam int EXPECT_LO = 5;
  localparam int EXPECT_HI = 6;
  localparam int RESULT = 7;
  localparam int DESCRIPTOR_WORDS = 7;

  // Listed bits of the writable registers
  localparam logic [31:0] CTRL_BITS = 32'h0000_001f;
  localparam logic [31:0] CTRL_STORED = 32'h0000_000c;
  localparam logic [31:0] CTRL_START = 32'h0000_0001;
  localparam logic [31:0] CTRL_STOP = 32'h0000_0002;
  localparam logic [31:0] TIMING_BITS = 32'h0000_ffff;
  localparam logic [31:0] QUIESCE_TIMEOUT_BITS = 32'h0000_ffff;
  localparam logic [31:0] TABLE_TAG_BITS = 32'h0000_0103;
  localparam logic [31:0] TABLE_INDEX_BITS = 32'h0000_00ff;
  localparam logic [31:0] PATTERNS_BITS = 32'h0000_ffff;
  localparam logic [31:0] MODE_BITS = 32'h8001_07ff;
  localparam logic [31:0] MASK_BITS = 32'h0000_ffff;
  localparam int MODE_LENGTH_MAX = 1200;

  // Reset values
  localparam logic [31:0] TIMING_RESET = 32'h0000_1044;
  localparam logic [31:0] QUIESCE_TIMEOUT_RESET = 32'd1024;
  localparam logic [31:0] WATCHDOG_RESET = 32'hffff_ffff;
  localparam logic [31:0] SEED_LO_RESET = 32'h0000_0001;
  localparam logic [31:0] MODE_RESET = 32'd1200;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int TABLE_ENTRIES = 256;

  // Register file as software sees it while no run is started: BUSY stays
  // clear, and STATUS, IRQ, CHECKPOINT, PROGRESS and every RESULT keep their
  // reset value of 0. SIGNATURE is the MISR shared with the tester's patterns.
  class lbist_regs_model;
    logic [31:0] ctrl;
    logic [31:0] timing;
    logic [31:0] quiesce_timeout;
    logic [31:0] watchdog;
    logic [31:0] table_tag;
    logic [31:0] table_index;
    logic [31:0] staged_low;
    logic [31:0] descriptor[SESSIONS][DESCRIPTOR_WORDS];
    logic [63:0] table_entry[TABLE_ENTRIES];
    bit table_written[TABLE_ENTRIES];
    int unsigned high_edges;
    bit misr_follows_model;
    int unsigned accesses;
    int unsigned refusals;
    bit watching;

    function new();
      foreach (table_written[i]) table_written[i] = 1'b0;
      high_edges = 0;
      misr_follows_model = 1'b0;
      accesses = 0;
      refusals = 0;
      watching = 1'b0;
      reset();
    endfunction

    // Reset values of every stored field; the table entries have none
    function void reset();
      ctrl = '0;
      timing = TIMING_RESET;
      quiesce_timeout = QUIESCE_TIMEOUT_RESET;
      watchdog = WATCHDOG_RESET;
      table_tag = '0;
      table_index = '0;
      staged_low = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        for (int w = 0; w < DESCRIPTOR_WORDS; w++) descriptor[s][w] = '0;
        descriptor[s][SEED_LO] = SEED_LO_RESET;
        descriptor[s][MODE] = MODE_RESET;
      end
    endfunction

    // Follow the reset synchronizer of the core: every edge with i_rst_n low
    // resets the registers, and the core leaves reset at the second edge
    // after the first one with i_rst_n sampled high.
    task watch_reset(virtual sc_top_if vif);
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          reset();
          high_edges = 0;
          misr_follows_model = 1'b0;
        end else if (high_edges < 2) begin
          high_edges++;
        end
      end
    endtask

    // Start the reset watcher once
    task start(virtual sc_top_if vif);
      if (watching) return;
      watching = 1'b1;
      fork
        watch_reset(vif);
      join_none
    endtask

    // The tester's model has been reset with the core, so its MISR is the design's again
    function void sync_misr();
      misr_follows_model = 1'b1;
    endfunction

    // Access phase in this cycle meets the core in reset
    function bit core_in_reset(logic rst_n);
      return rst_n !== 1'b1 || high_edges < 2;
    endfunction

    function bit mapped(int word);
      return word >= 0 && word <= WORD_LAST;
    endfunction

    function bit read_only(int word);
      if (word == WORD_STATUS) return 1'b1;
      if (word >= WORD_CHECKPOINT_LO && word <= WORD_VERSION) return 1'b1;
      return word >= WORD_SESSION_BASE && (word - WORD_SESSION_BASE) % SESSION_STRIDE == RESULT;
    endfunction

    // Listed bits of a writable word
    function logic [31:0] listed_bits(int word);
      int session_word;
      case (word)
        WORD_CTRL: return CTRL_BITS;
        WORD_IRQ: return 32'h1;
        WORD_TIMING: return TIMING_BITS;
        WORD_QUIESCE_TIMEOUT: return QUIESCE_TIMEOUT_BITS;
        WORD_WATCHDOG: return '1;
        WORD_TABLE_TAG: return TABLE_TAG_BITS;
        WORD_TABLE_INDEX: return TABLE_INDEX_BITS;
        WORD_TABLE_DATA_LO, WORD_TABLE_DATA_HI: return '1;
        default: ;
      endcase
      if (word < WORD_SESSION_BASE) return '0;
      session_word = (word - WORD_SESSION_BASE) % SESSION_STRIDE;
      case (session_word)
        PATTERNS: return PATTERNS_BITS;
        MODE: return MODE_BITS;
        MASK: return MASK_BITS;
        default: return '1;
      endcase
    endfunction

    // Range check on the listed bits of a write
    function bit in_range(int word, logic [31:0] value);
      case (word)
        WORD_TIMING: return value[3:0] != 0 && value[7:4] != 0 && value[15:8] != 0;
        WORD_QUIESCE_TIMEOUT: return value[15:0] != 0;
        WORD_WATCHDOG: return value != 0;
        default: ;
      endcase
      if (word >= WORD_SESSION_BASE && (word - WORD_SESSION_BASE) % SESSION_STRIDE == MODE)
        return value[10:0] != 0 && int'(value[10:0]) <= MODE_LENGTH_MAX;
      return 1'b1;
    endfunction

    // Read value of a mapped word, with a flag for values the model knows
    function void read_word(input int word, output logic [31:0] value, output bit known);
      int session;
      logic [63:0] misr;
      known = 1'b1;
      misr  = misr_follows_model ? 64'(sc_model_signature()) : 64'h0;
      case (word)
        WORD_CTRL: value = ctrl;
        WORD_TIMING: value = timing;
        WORD_QUIESCE_TIMEOUT: value = quiesce_timeout;
        WORD_WATCHDOG: value = watchdog;
        WORD_TABLE_TAG: value = table_tag;
        WORD_TABLE_INDEX: value = table_index;
        WORD_TABLE_DATA_LO: begin
          value = table_entry[table_index][31:0];
          known = table_written[table_index];
        end
        WORD_TABLE_DATA_HI: begin
          value = table_entry[table_index][63:32];
          known = table_written[table_index];
        end
        WORD_SIGNATURE_LO: value = misr[31:0];
        WORD_SIGNATURE_HI: value = misr[63:32];
        WORD_VERSION: value = VERSION_VALUE;
        default: value = '0;
      endcase
      if (word >= WORD_SESSION_BASE && word <= WORD_LAST) begin
        session = (word - WORD_SESSION_BASE) / SESSION_STRIDE;
        if ((word - WORD_SESSION_BASE) % SESSION_STRIDE == RESULT) value = '0;
        else value = descriptor[session][(word-WORD_SESSION_BASE)%SESSION_STRIDE];
      end
    endfunction

    // Store an accepted write
    function void write_word(int word, logic [31:0] value);
      int session;
      case (word)
        WORD_CTRL: ctrl = value & CTRL_STORED;
        WORD_TIMING: timing = value;
        WORD_QUIESCE_TIMEOUT: quiesce_timeout = value;
        WORD_WATCHDOG: watchdog = value;
        WORD_TABLE_TAG: table_tag = value;
        WORD_TABLE_INDEX: table_index = value;
        WORD_TABLE_DATA_LO: staged_low = value;
        WORD_TABLE_DATA_HI: begin
          table_entry[table_index] = {value, staged_low};
          table_written[table_index] = 1'b1;
          table_index = (table_index + 1) & TABLE_INDEX_BITS;
        end
        default: ;
      endcase
      if (word >= WORD_SESSION_BASE && word <= WORD_LAST) begin
        session = (word - WORD_SESSION_BASE) / SESSION_STRIDE;
        descriptor[session][(word-WORD_SESSION_BASE)%SESSION_STRIDE] = value;
      end
    endfunction

    // Access to a mapped word by either requester: refusal and read value
    function void word_access(input bit write, input int word, input logic [31:0] wdata,
                              output bit refused, output logic [31:0] rdata, output bit known);
      logic [31:0] value;
      rdata = '0;
      known = 1'b0;
      if (!mapped(word)) begin
        refused = 1'b1;
      end else if (!write) begin
        refused = 1'b0;
        read_word(word, rdata, known);
      end else if (read_only(word)) begin
        refused = 1'b1;
      end else begin
        // Starting or stopping a run is outside this model
        if (word == WORD_CTRL && (wdata & (CTRL_START | CTRL_STOP)) != 0)
          $fatal(1, "register model: CTRL write %h would start or stop a run", wdata);
        value   = wdata & listed_bits(word);
        refused = !in_range(word, value);
        if (!refused) write_word(word, value);
      end
      accesses++;
      if (refused) refusals++;
    endfunction

    // Wait states of an APB4 transfer, known in its first access cycle: one
    // for every read with the core out of reset, whatever its page, none for
    // a write
    function int unsigned apb_waits(input bit write, input logic [11:0] address, input logic rst_n);
      logic [11:0] unused_address;
      unused_address = address;
      return (write || core_in_reset(rst_n)) ? 0 : 1;
    endfunction

    // APB4 access phase that ends in this cycle
    function void apb_access(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                             input logic [3:0] strobe, input logic rst_n, output bit refused,
                             output logic [31:0] rdata, output bit known);
      bit address_refused;
      address_refused = address[1:0] != 2'b00 || address[11:8] != 4'h0;
      rdata = '0;
      known = 1'b0;
      if (core_in_reset(rst_n) || address_refused || (write && strobe != 4'hf)) begin
        refused = 1'b1;
        accesses++;
        refusals++;
      end else begin
        word_access(write, int'(address[7:2]), wdata, refused, rdata, known);
      end
    endfunction

  endclass

endpackage
