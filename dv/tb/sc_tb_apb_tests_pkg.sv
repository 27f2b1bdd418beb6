// Top-level APB4 timing tests

package sc_tb_apb_tests_pkg;
  import sc_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_lbist_regs_pkg::*;
  import sc_tb_mbist_tests_pkg::*;

  class apb_test extends mbist_test;
    localparam int unsigned READ_WAITS = 1;
    localparam int unsigned WRITE_WAITS = 0;
    localparam logic [11:0] UNMAPPED_BASE = 12'h200;

    // Memory BIST words with their stored widths
    localparam int MB_CONFIG_WORD = 'h03;
    localparam int MB_RETENTION_WORD = 'h04;
    localparam int MB_WATCHDOG_WORD = 'h05;
    localparam int MB_QUIESCE_WORD = 'h06;
    localparam int MB_USER_COUNT_WORD = 'h07;
    localparam int MB_VERSION_WORD = 'h3f;

    // VERSION of the memory BIST page, as the register header gives it
    localparam logic [31:0] MB_VERSION_VALUE = 32'h0001_0000;

    // Transfers seen at the pins: wait states, outcome and the idle cycles
    // between the end of the last transfer and the setup phase of this one
    typedef struct {
      int unsigned waits;
      bit          write;
      logic [11:0] addr;
      logic        error;
      logic [31:0] rdata;
      int unsigned gap;
    } pin_transfer_t;

    pin_transfer_t seen[$];
    bit monitoring;
    int unsigned checked_transfers;
    int unsigned back_to_back;

    function new(virtual sc_top_if vif, virtual sc_tb_mem_if mif, tap_bfm tap, bit long_chains,
                 int lengths[NUM_CHAINS]);
      super.new(vif, mif, tap, long_chains, lengths);
      monitoring = 1'b0;
      checked_transfers = 0;
      back_to_back = 0;
    endfunction

    virtual task run_more(input string name);
      case (name)
        "apb_waits": test_apb_waits();
        default: begin
          super.run_more(name);
          return;
        end
      endcase
      finish_test();
    endtask

    // ------------------------------------------------------------------
    // Pin monitor
    // ------------------------------------------------------------------

    // Count the access cycles with PREADY low of every transfer in the middle
    // of each cycle, where the requester drives nothing
    task monitor_pins();
      int unsigned waits;
      int unsigned cycle;
      int unsigned end_cycle;
      int unsigned gap;
      bit in_access;
      waits = 0;
      cycle = 0;
      end_cycle = 0;
      gap = 0;
      in_access = 1'b0;
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (vif.psel === 1'b1 && vif.penable !== 1'b1) begin
          if (in_access) $fatal(1, "%s: setup phase inside an access phase", test_name);
          gap = cycle - end_cycle - 1;
        end else if (vif.psel === 1'b1 && vif.penable === 1'b1) begin
          in_access = 1'b1;
          if (vif.pready === 1'b1) begin
            if (monitoring)
              seen.push_back('{waits: waits, write: vif.pwrite, addr: vif.paddr, error: vif.pslverr,
                               rdata: vif.prdata, gap: gap});
            waits = 0;
            end_cycle = cycle;
            in_access = 1'b0;
          end else if (vif.pready === 1'b0) begin
            waits++;
          end else begin
            $fatal(1, "%s: PREADY %b in an access phase", test_name, vif.pready);
          end
        end
      end
    endtask

    // Check the last transfer at the pins
    task check_pins(input bit write, input logic [11:0] addr, input int unsigned waits,
                    input bit error, input bit data_known, input logic [31:0] rdata,
                    input bit gapless, input string what);
      pin_transfer_t t;
      if (seen.size() != 1) begin
        check(1'b0, $sformatf("%s: %0d transfers at the pins, expected one", what, seen.size()));
        seen.delete();
        return;
      end
      t = seen.pop_front();
      check(t.write == write && t.addr == addr, $sformatf(
            "%s: transfer %s %h at the pins", what, t.write ? "write" : "read", t.addr));
      check(t.waits == waits, $sformatf(
            "%s: %0d wait states at the pins, expected %0d", what, t.waits, waits));
      check(t.error === error, $sformatf("%s: PSLVERR %b, expected %b", what, t.error, error));
      if (write || error)
        check(t.rdata === '0, $sformatf("%s: PRDATA %h, expected zero", what, t.rdata));
      else if (data_known)
        check(t.rdata === rdata, $sformatf("%s: PRDATA %h, expected %h", what, t.rdata, rdata));
      if (gapless) begin
        check(t.gap == 0, $sformatf("%s: %0d idle cycles before the setup phase", what, t.gap));
        back_to_back++;
      end
      checked_transfers++;
    endtask

    // ------------------------------------------------------------------
    // Transfers
    // ------------------------------------------------------------------

    // LBIST page: the register model gives the refusal, the read value and,
    // with the core out of reset, one wait state for a read and none for a write
    task lbist_transfer(input bit write, input int word, input logic [31:0] wdata,
                        input bit gapless, input string what);
      logic [11:0] addr;
      logic [31:0] expected;
      bit refused;
      bit known;
      int unsigned waits;
      addr = 12'(word << 2);
      vif.apb_start(write, addr, wdata, 4'hf, 3'b000);
      vif.apb_wait_ready(waits);
      regs.apb_access(write, addr, wdata, 4'hf, vif.rst_n, refused, expected, known);
      vif.apb_end();
      check_pins(write, addr, write ? WRITE_WAITS : READ_WAITS, refused, known, expected, gapless,
                 what);
      check(!refused, $sformatf("%s refused", what));
    endtask

    // Memory BIST page or an address without a register file, with the
    // outcome that the test expects. A transfer in reset ends in its first
    // access cycle.
    task plain_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        input bit refused, input logic [31:0] expected, input bit gapless,
                        input string what, input bit in_reset = 1'b0);
      int unsigned waits;
      vif.apb_start(write, addr, wdata, 4'hf, 3'b000);
      vif.apb_wait_ready(waits);
      vif.apb_end();
      check_pins(write, addr, (write || in_reset) ? WRITE_WAITS : READ_WAITS, refused, 1'b1,
                 expected, gapless, what);
    endtask

    function logic [11:0] mb_addr(input int word);
      return MB_PAGE_BASE | 12'(word << 2);
    endfunction

    // Release i_rst_n and return in the last cycle of the core reset, after
    // edge 0 of the interface specification, so that a setup phase driven
    // now has its access phase in the first cycle after the reset
    task release_core_reset();
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      #1ns;
      check(regs.core_in_reset(vif.rst_n) && regs.high_edges == 1,
            "setup phase not in the last cycle of the core reset");
    endtask

    // ------------------------------------------------------------------
    // Test
    // ------------------------------------------------------------------

    task test_apb_waits();
      logic [31:0] entry_lo[2];
      logic [31:0] entry_hi[2];
      logic [31:0] value;
      int unsigned waits;
      bit refused;
      bit known;
      logic [31:0] expected;

      fork
        monitor_pins();
      join_none
      vif.apb_align();
      monitoring = 1'b1;

      // LBIST page, back to back: configuration and descriptor words, then
      // two table entries through TABLE_INDEX and TABLE_DATA
      $display("%s: page 0, writes and reads back to back", test_name);
      lbist_transfer(1'b1, WORD_TIMING, 32'h0000_0a53, 1'b0, "TIMING write");
      lbist_transfer(1'b1, WORD_WATCHDOG, 32'h0012_3456, 1'b1, "WATCHDOG write");
      lbist_transfer(1'b1, WORD_QUIESCE_TIMEOUT, 32'h0000_0321, 1'b1, "QUIESCE_TIMEOUT write");
      lbist_transfer(1'b1, WORD_SESSION_BASE, 32'hdead_beef, 1'b1, "SEED_LO write");
      lbist_transfer(1'b1, WORD_SESSION_BASE + 1, 32'h0bad_cafe, 1'b1, "SEED_HI write");
      lbist_transfer(1'b0, WORD_TIMING, '0, 1'b1, "TIMING read");
      lbist_transfer(1'b0, WORD_WATCHDOG, '0, 1'b1, "WATCHDOG read");
      lbist_transfer(1'b0, WORD_QUIESCE_TIMEOUT, '0, 1'b1, "QUIESCE_TIMEOUT read");
      lbist_transfer(1'b0, WORD_SESSION_BASE, '0, 1'b1, "SEED_LO read");
      lbist_transfer(1'b0, WORD_SESSION_BASE + 1, '0, 1'b1, "SEED_HI read");
      entry_lo = '{32'h1357_9bdf, 32'h0246_8ace};
      entry_hi = '{32'hfdb9_7531, 32'heca8_6420};
      lbist_transfer(1'b1, WORD_TABLE_INDEX, 32'd77, 1'b1, "TABLE_INDEX write");
      for (int e = 0; e < 2; e++) begin
        lbist_transfer(1'b1, WORD_TABLE_DATA_LO, entry_lo[e], 1'b1, "TABLE_DATA_LO write");
        lbist_transfer(1'b1, WORD_TABLE_DATA_HI, entry_hi[e], 1'b1, "TABLE_DATA_HI write");
      end
      lbist_transfer(1'b1, WORD_TABLE_INDEX, 32'd77, 1'b1, "TABLE_INDEX write");
      for (int e = 0; e < 2; e++) begin
        lbist_transfer(1'b0, WORD_TABLE_DATA_HI, '0, 1'b1, "TABLE_DATA_HI read");
        lbist_transfer(1'b0, WORD_TABLE_DATA_LO, '0, 1'b1, "TABLE_DATA_LO read");
        lbist_transfer(1'b1, WORD_TABLE_INDEX, 32'd78, 1'b1, "TABLE_INDEX write");
      end
      lbist_transfer(1'b0, WORD_TABLE_INDEX, '0, 1'b1, "TABLE_INDEX read");
      lbist_transfer(1'b1, WORD_TABLE_INDEX, 32'd0, 1'b1, "TABLE_INDEX write");
      lbist_transfer(1'b1, WORD_TABLE_DATA_LO, 32'h7777_0000, 1'b1, "TABLE_DATA_LO write");
      lbist_transfer(1'b1, WORD_TABLE_DATA_HI, 32'h0000_7777, 1'b1, "TABLE_DATA_HI write");

      // Compare the entries with what the test wrote, beside the model
      lbist_transfer(1'b1, WORD_TABLE_INDEX, 32'd77, 1'b0, "TABLE_INDEX write");
      for (int e = 0; e < 2; e++) begin
        lb_read(WORD_TABLE_DATA_LO, value);
        seen.delete();
        check(value == entry_lo[e], $sformatf("entry %0d low word %h, written %h", 77 + e, value,
                                              entry_lo[e]));
        lb_read(WORD_TABLE_DATA_HI, value);
        seen.delete();
        check(value == entry_hi[e], $sformatf("entry %0d high word %h, written %h", 77 + e, value,
                                              entry_hi[e]));
        lbist_transfer(1'b1, WORD_TABLE_INDEX, 32'd78, 1'b0, "TABLE_INDEX write");
      end

      // Memory BIST page, back to back, and the unmapped pages between them
      $display("%s: page 1 and unmapped pages, back to back", test_name);
      vif.apb_align();
      plain_transfer(1'b1, mb_addr(MB_RETENTION_WORD), 32'h0012_3456, 1'b0, '0, 1'b0,
                     "memory BIST RETENTION write");
      plain_transfer(1'b1, mb_addr(MB_WATCHDOG_WORD), 32'h00ab_cdef, 1'b0, '0, 1'b1,
                     "memory BIST WATCHDOG write");
      plain_transfer(1'b1, mb_addr(MB_QUIESCE_WORD), 32'h0000_7531, 1'b0, '0, 1'b1,
                     "memory BIST QUIESCE_TIMEOUT write");
      plain_transfer(1'b1, mb_addr(MB_USER_COUNT_WORD), 32'h0000_0003, 1'b0, '0, 1'b1,
                     "memory BIST USER_COUNT write");
      plain_transfer(1'b0, UNMAPPED_BASE, '0, 1'b1, '0, 1'b1, "page 2 read");
      plain_transfer(1'b0, mb_addr(MB_RETENTION_WORD), '0, 1'b0, 32'h0012_3456, 1'b1,
                     "memory BIST RETENTION read");
      plain_transfer(1'b1, UNMAPPED_BASE | 12'h0fc, 32'hffff_ffff, 1'b1, '0, 1'b1,
                     "page 2 write");
      plain_transfer(1'b0, mb_addr(MB_WATCHDOG_WORD), '0, 1'b0, 32'h00ab_cdef, 1'b1,
                     "memory BIST WATCHDOG read");
      plain_transfer(1'b0, 12'hf40, '0, 1'b1, '0, 1'b1, "page 15 read");
      plain_transfer(1'b0, mb_addr(MB_QUIESCE_WORD), '0, 1'b0, 32'h0000_7531, 1'b1,
                     "memory BIST QUIESCE_TIMEOUT read");
      plain_transfer(1'b1, 12'h7a0, 32'h1234_5678, 1'b1, '0, 1'b1, "page 7 write");
      plain_transfer(1'b0, mb_addr(MB_USER_COUNT_WORD), '0, 1'b0, 32'h0000_0003, 1'b1,
                     "memory BIST USER_COUNT read");
      plain_transfer(1'b0, 12'h106, '0, 1'b1, '0, 1'b1, "misaligned read on page 1");

      // Pages in turn, back to back
      $display("%s: pages in turn, back to back", test_name);
      for (int round = 0; round < 4; round++) begin
        lbist_transfer(1'b1, WORD_WATCHDOG, 32'h0000_1000 + 32'(round), 1'b1, "WATCHDOG write");
        plain_transfer(1'b0, mb_addr(MB_RETENTION_WORD), '0, 1'b0, 32'h0012_3456, 1'b1,
                       "memory BIST RETENTION read");
        plain_transfer(1'b0, UNMAPPED_BASE | 12'(round << 2), '0, 1'b1, '0, 1'b1, "page 2 read");
        lbist_transfer(1'b0, WORD_WATCHDOG, '0, 1'b1, "WATCHDOG read");
        plain_transfer(1'b1, mb_addr(MB_WATCHDOG_WORD), 32'h0000_2000 + 32'(round), 1'b0, '0,
                       1'b1, "memory BIST WATCHDOG write");
        lbist_transfer(1'b0, WORD_TABLE_DATA_LO, '0, 1'b1, "TABLE_DATA_LO read");
        plain_transfer(1'b0, mb_addr(MB_WATCHDOG_WORD), '0, 1'b0, 32'h0000_2000 + 32'(round),
                       1'b1, "memory BIST WATCHDOG read");
        plain_transfer(1'b1, UNMAPPED_BASE | 12'h010, 32'h0, 1'b1, '0, 1'b1, "page 2 write");
      end

      // Core reset between the setup phase and the access phase of a write:
      // refused at once, and the register keeps the value that reset gives it
      $display("%s: core reset between setup and access of a write", test_name);
      vif.apb_align();
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = 1'b1;
      vif.paddr = 12'(WORD_WATCHDOG << 2);
      vif.pwdata = 32'h0055_aa55;
      vif.pstrb = 4'hf;
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      vif.penable = 1'b1;
      @(negedge vif.clk);
      vif.apb_wait_ready(waits);
      regs.apb_access(1'b1, vif.paddr, vif.pwdata, vif.pstrb, vif.rst_n, refused, expected, known);
      vif.apb_end();
      check(refused, "model accepts a write in reset");
      check_pins(1'b1, 12'(WORD_WATCHDOG << 2), 0, 1'b1, 1'b0, '0, 1'b0, "write in reset");

      // The same for a read of page 1, started in the next cycle
      plain_transfer(1'b0, mb_addr(MB_RETENTION_WORD), '0, 1'b1, '0, 1'b1,
                     "memory BIST read in reset", 1'b1);

      // Access phase in the first cycle after the reset: a write of page 0,
      // then a read of it, both ordinary transfers
      $display("%s: write in the first cycle after a core reset", test_name);
      repeat (3) @(posedge vif.clk);
      release_core_reset();
      vif.apb_start(1'b1, 12'(WORD_WATCHDOG << 2), 32'h0066_7788, 4'hf, 3'b000);
      check(first_cycle_after_reset(), "access phase not in the first cycle after the reset");
      vif.apb_wait_ready(waits);
      regs.apb_access(1'b1, vif.paddr, vif.pwdata, vif.pstrb, vif.rst_n, refused, expected, known);
      vif.apb_end();
      check(!refused, "model refuses the write in the first cycle after the reset");
      check_pins(1'b1, 12'(WORD_WATCHDOG << 2), WRITE_WAITS, 1'b0, 1'b0, '0, 1'b0,
                 "write in the first cycle after a reset");
      lbist_transfer(1'b0, WORD_WATCHDOG, '0, 1'b1, "WATCHDOG read after the reset");
      plain_transfer(1'b1, mb_addr(MB_RETENTION_WORD), 32'h0000_0abc, 1'b0, '0, 1'b1,
                     "memory BIST RETENTION write after a core reset");
      plain_transfer(1'b0, mb_addr(MB_RETENTION_WORD), '0, 1'b0, 32'h0000_0abc, 1'b1,
                     "memory BIST RETENTION read after a core reset");

      // A read of page 1 in the first cycle after a reset, and a read of the
      // table entry that a write in the first cycle after the next reset sets
      $display("%s: reads in the first cycle after a core reset", test_name);
      core_reset_begin();
      release_core_reset();
      vif.apb_start(1'b0, mb_addr(MB_VERSION_WORD), '0, 4'h0, 3'b000);
      check(first_cycle_after_reset(), "access phase not in the first cycle after the reset");
      vif.apb_wait_ready(waits);
      vif.apb_end();
      check_pins(1'b0, mb_addr(MB_VERSION_WORD), READ_WAITS, 1'b0, 1'b1, MB_VERSION_VALUE, 1'b0,
                 "memory BIST VERSION read in the first cycle after a reset");
      core_reset_begin();
      release_core_reset();
      vif.apb_start(1'b0, 12'(WORD_TABLE_DATA_HI << 2), '0, 4'h0, 3'b000);
      check(first_cycle_after_reset(), "access phase not in the first cycle after the reset");
      vif.apb_wait_ready(waits);
      regs.apb_access(1'b0, vif.paddr, '0, 4'h0, vif.rst_n, refused, expected, known);
      value = vif.prdata;
      vif.apb_end();
      check(!refused && known && expected == 32'h0000_7777,
            "model does not give the entry 0 that the test wrote");
      check(value == 32'h0000_7777, $sformatf("entry 0 high word %h, written 00007777", value));
      check_pins(1'b0, 12'(WORD_TABLE_DATA_HI << 2), READ_WAITS, 1'b0, known, expected, 1'b0,
                 "TABLE_DATA_HI read in the first cycle after a reset");

      monitoring = 1'b0;
      $display("%s: %0d transfers checked at the pins, %0d of them back to back", test_name,
               checked_transfers, back_to_back);
      check(checked_transfers >= 80 && back_to_back >= 70, "too few transfers checked");
    endtask

    // Hold the core reset from the next edge
    task core_reset_begin();
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      repeat (3) @(posedge vif.clk);
    endtask

    // The access phase runs with the core out of reset; with the setup
    // phase in the last reset cycle it is the first cycle after the reset
    function bit first_cycle_after_reset();
      return vif.rst_n === 1'b1 && regs.high_edges == 2 && !regs.core_in_reset(vif.rst_n);
    endfunction

  endclass

endpackage
