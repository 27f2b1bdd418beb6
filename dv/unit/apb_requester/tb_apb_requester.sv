// APB4 requester of sc_top_if

`timescale 1ns / 1ps

module tb_apb_requester;
  localparam realtime CLK_HALF = 6.25ns;
  localparam int unsigned TRANSFERS = 400;
  localparam int unsigned STIMULUS_SEED = 32'h0a9b_4e57;

  logic clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  // Completer: wait states and refusal from the address, 64 words with strobes
  logic [31:0] memory[64];
  int unsigned held;
  int unsigned completed;
  int unsigned errors;

  function automatic int unsigned waits_of(logic [11:0] address);
    return int'(address[3:2]);
  endfunction

  function automatic bit refused_of(logic [11:0] address);
    return address[11];
  endfunction

  // PREADY is high outside the access phase too, as in sc_apb_fe, so a requester
  // that looked at it before the access phase would end a transfer early
  assign tb_if.pready  = !(tb_if.psel && tb_if.penable) || held == waits_of(tb_if.paddr);
  assign tb_if.pslverr = tb_if.psel && tb_if.penable && tb_if.pready && refused_of(tb_if.paddr);
  assign tb_if.prdata  = tb_if.psel && tb_if.penable && tb_if.pready && !refused_of(tb_if.paddr) ?
      memory[tb_if.paddr[7:2]] : '0;

  task automatic error(string message);
    errors++;
    $display("ERROR: %0t: %s", $time, message);
  endtask

  // Step the completer and check the phases at each rising edge
  logic        setup_seen;
  logic [11:0] held_addr;
  logic        held_write;
  logic [31:0] held_wdata;
  logic [ 3:0] held_strb;

  always @(posedge clk) begin
    if (setup_seen && !(tb_if.psel && tb_if.penable)) error("setup phase not followed by access");
    if (tb_if.psel && (setup_seen || tb_if.penable) &&
        {tb_if.paddr, tb_if.pwrite, tb_if.pwdata, tb_if.pstrb} !==
        {held_addr, held_write, held_wdata, held_strb})
      error("request changed between setup and the end of the access phase");
    setup_seen = tb_if.psel && !tb_if.penable;
    if (tb_if.penable && !tb_if.psel) error("PENABLE without PSEL");
    if (tb_if.psel && !tb_if.pwrite && tb_if.pstrb !== 4'h0) error("PSTRB not 0 in a read");
    if (tb_if.psel && tb_if.penable) begin
      if (tb_if.pready) begin
        if (tb_if.pwrite && !tb_if.pslverr)
          for (int b = 0; b < 4; b++)
          if (tb_if.pstrb[b]) memory[tb_if.paddr[7:2]][8*b+:8] <= tb_if.pwdata[8*b+:8];
        completed++;
        held = 0;
      end else begin
        held++;
      end
    end
    held_addr  = tb_if.paddr;
    held_write = tb_if.pwrite;
    held_wdata = tb_if.pwdata;
    held_strb  = tb_if.pstrb;
  end

  // Check the idle bus after a transfer
  task automatic check_idle();
    if ({tb_if.psel, tb_if.penable, tb_if.pwrite, tb_if.paddr, tb_if.pwdata, tb_if.pstrb,
         tb_if.pprot} !== '0)
      error("APB inputs not idle after a transfer");
  endtask

  initial begin
    logic        [31:0] expected    [64];
    logic        [31:0] rdata;
    logic               refused;
    int unsigned        waits;
    int unsigned        total_waits;
    int unsigned        refusals;
    held       = 0;
    completed  = 0;
    errors     = 0;
    setup_seen = 1'b0;
    foreach (memory[w]) memory[w] = 32'(w) * 32'h0101_0101;
    foreach (expected[w]) expected[w] = 32'(w) * 32'h0101_0101;
    tb_if.apb_idle();
    tb_if.apb_name = "tb_apb_requester";
    total_waits = 0;
    refusals = 0;
    void'($urandom(STIMULUS_SEED));

    // Random transfers, back to back or 1 ns after an edge
    $display("tb_apb_requester: %0d random transfers", TRANSFERS);
    tb_if.apb_align();
    for (int i = 0; i < TRANSFERS; i++) begin
      logic        [63:0] draw;
      logic        [11:0] addr;
      logic        [31:0] wdata;
      logic        [ 3:0] strb;
      bit                 write;
      int unsigned        word;
      draw  = {$urandom, $urandom};
      word  = int'(draw[5:0]);
      addr  = {draw[8] && draw[9], 3'b000, 6'(word), 2'b00};
      write = draw[10];
      strb  = draw[13:11] == 0 ? draw[17:14] : 4'hf;
      wdata = draw[63:32];
      if (draw[20]) tb_if.apb_align();
      tb_if.apb_transfer(write, addr, wdata, strb, rdata, refused, waits);
      check_idle();
      if (waits != waits_of(addr))
        error($sformatf("%0d wait states at %h, expected %0d", waits, addr, waits_of(addr)));
      if (refused !== refused_of(addr)) error($sformatf("PSLVERR %b at %h", refused, addr));
      if (!write && !refused_of(addr) && rdata !== expected[word])
        error($sformatf("read %h at %h, expected %h", rdata, addr, expected[word]));
      if (write && !refused_of(addr))
        for (int b = 0; b < 4; b++) if (strb[b]) expected[word][8*b+:8] = wdata[8*b+:8];
      total_waits += waits;
      if (refused_of(addr)) refusals++;
    end

    // Phases one by one: PENABLE from the first access cycle, PREADY in the last
    $display("tb_apb_requester: phases of one read with three wait states");
    tb_if.apb_align();
    tb_if.apb_start(1'b0, 12'h00c, '0, 4'h0, 3'b101);
    if (tb_if.penable !== 1'b1 || tb_if.pprot !== 3'b101 || clk !== 1'b0)
      error("apb_start did not return in the first access cycle");
    tb_if.apb_wait_ready(waits);
    if (waits != 3 || tb_if.pready !== 1'b1 || tb_if.prdata !== expected[3])
      error($sformatf("apb_wait_ready returned after %0d wait states", waits));
    tb_if.apb_end();
    check_idle();
    total_waits += 3;

    // Word write and checked read
    $display("tb_apb_requester: write and checked read");
    tb_if.apb_write(12'h0f0, 32'hc0de_5a5a);
    tb_if.apb_read_expect(12'h0f0, 32'hffff_0000, 32'hc0de_0000, "word 60");
    tb_if.apb_read_expect(12'h0f0, 32'hffff_ffff, 32'hc0de_5a5a, "word 60");
    total_waits += 3 * waits_of(12'h0f0);

    repeat (2) @(posedge clk);
    $display("tb_apb_requester: %0d transfers completed, %0d counted, %0d wait states, %0d refused",
             completed, tb_if.apb_transfers, tb_if.apb_wait_states, refusals);
    if (completed != TRANSFERS + 4 || tb_if.apb_transfers != completed)
      error("transfer count differs from the completer's");
    if (tb_if.apb_wait_states != total_waits) error("wait-state count differs");
    if (refusals == 0 || refusals == TRANSFERS) error("no mix of refused and accepted transfers");
    if (errors != 0) $fatal(1, "tb_apb_requester: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
