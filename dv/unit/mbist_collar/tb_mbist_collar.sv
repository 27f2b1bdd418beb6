// Memory BIST collar unit test

// One collar with its memory, driven at random and checked cycle by cycle
// against an expectation written from the port definition
module tb_mbist_collar_bench
  import sc_mbist_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = MEM_ADDR_WIDTH,
    parameter int unsigned DATA_WIDTH = MEM_DATA_WIDTH,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED = 1
) (
    output logic o_done
);

  localparam int unsigned WORDS = 1 << ADDR_WIDTH;
  localparam int unsigned HOT_WORDS = 16;

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [DATA_WIDTH-1:0] data_t;

  // Expected memory port of one cycle
  typedef struct {
    logic  en;
    logic  we;
    addr_t addr;
    data_t wdata;
    logic  test_read;
  } access_t;

  logic      clk;
  logic      rst_n;
  logic      func_en;
  logic      func_we;
  addr_t     func_addr;
  data_t     func_wdata;
  data_t     func_rdata;
  logic      test_select;
  mem_req_t  test_req;
  mem_data_t test_rdata;
  repair_t   repair;
  logic      mem_en;
  logic      mem_we;
  addr_t     mem_addr;
  data_t     mem_wdata;
  data_t     mem_rdata;
  repair_t   mem_repair;

  sc_mbist_collar #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_func_en    (func_en),
      .i_func_we    (func_we),
      .i_func_addr  (func_addr),
      .i_func_wdata (func_wdata),
      .o_func_rdata (func_rdata),
      .i_test_select(test_select),
      .i_test_req   (test_req),
      .o_test_rdata (test_rdata),
      .i_repair     (repair),
      .o_mem_en     (mem_en),
      .o_mem_we     (mem_we),
      .o_mem_addr   (mem_addr),
      .o_mem_wdata  (mem_wdata),
      .i_mem_rdata  (mem_rdata),
      .o_mem_repair (mem_repair)
  );

  // Synchronous memory: read data in the cycle after the read, held otherwise
  data_t memory[WORDS];

  always_ff @(posedge clk) begin
    if (mem_en && mem_we) begin
      memory[mem_addr] <= mem_wdata;
    end else if (mem_en) begin
      mem_rdata <= memory[mem_addr];
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Expectation state
  data_t       shadow           [WORDS];
  logic        select_q;
  mem_req_t    req_q;
  logic        rst_n_q;
  mem_data_t   rdata_expected   [    3];
  int unsigned errors;
  int unsigned test_reads;
  int unsigned test_writes;
  int unsigned func_accesses;
  int unsigned nonzero_reads;
  int unsigned idle_zero_checks;
  int unsigned latency_checks;
  bit          started;
  mem_data_t   observed;

  function automatic addr_t pick_addr();
    if ($urandom_range(3) == 0) return addr_t'($urandom());
    return addr_t'($urandom_range(HOT_WORDS - 1));
  endfunction

  function automatic mem_data_t random_data();
    return {$urandom(), $urandom()};
  endfunction

  // Work out what the memory port must carry in this cycle
  function automatic access_t expected_access();
    access_t a;
    if (rst_n_q && select_q) begin
      a.en        = req_q.enable;
      a.we        = req_q.enable & req_q.write;
      a.addr      = addr_t'(req_q.addr);
      a.wdata     = data_t'(req_q.wdata);
      a.test_read = req_q.enable & ~req_q.write;
    end else begin
      a.en        = func_en;
      a.we        = func_we;
      a.addr      = func_addr;
      a.wdata     = func_wdata;
      a.test_read = 1'b0;
    end
    return a;
  endfunction

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("collar %0dx%0d, %s", WORDS, DATA_WIDTH, what);
    end
  endtask

  // Drive one cycle, check it, then advance the expectation
  task automatic step(input logic reset_n, input logic select, input mem_req_t req,
                      input logic f_en, input logic f_we, input addr_t f_addr,
                      input data_t f_wdata);
    access_t   a;
    mem_data_t read_value;
    rst_n       = reset_n;
    test_select = select;
    test_req    = req;
    func_en     = f_en;
    func_we     = f_we;
    func_addr   = f_addr;
    func_wdata  = f_wdata;
    repair      = repair_t'({$urandom(), $urandom()});
    #1;
    observed = test_rdata;

    a = expected_access();
    if (started) begin
      check(mem_en === a.en, $sformatf("memory enable %b, expected %b", mem_en, a.en));
      check(mem_we === a.we, $sformatf("memory write %b, expected %b", mem_we, a.we));
      if (a.en) begin
        check(mem_addr === a.addr, $sformatf("memory address %h, expected %h", mem_addr, a.addr));
        if (a.we) begin
          check(mem_wdata === a.wdata, $sformatf("write data %h, expected %h", mem_wdata, a.wdata));
        end
      end
      if (!(rst_n_q && select_q)) begin
        check(mem_we === func_we && mem_addr === func_addr && mem_wdata === func_wdata, $sformatf(
              "functional port not passed while the select is low: %b %b %h %h %b %h %h rst %b sel_r %b",
              mem_we,
              func_we,
              mem_addr,
              func_addr,
              mem_en,
              mem_wdata,
              func_wdata,
              rst_n,
              u_dut.select_r
              ));
      end
      check(func_rdata === mem_rdata, "functional read data differs from the memory");
      check(mem_repair === repair, "repair word not passed to the memory");
      check(test_rdata === rdata_expected[2], $sformatf(
            "test read data %h, expected %h", test_rdata, rdata_expected[2]));
      if (rdata_expected[2] != '0) nonzero_reads++;
      else idle_zero_checks++;
    end

    // Advance the expected memory and read pipeline
    read_value = '0;
    if (a.en && a.we) begin
      shadow[a.addr] = a.wdata;
    end else if (a.en && a.test_read) begin
      read_value = mem_data_t'(shadow[a.addr]);
    end
    if (a.test_read) test_reads++;
    if (rst_n_q && select_q && a.we) test_writes++;
    if (!(rst_n_q && select_q) && a.en) func_accesses++;
    rdata_expected[2] = reset_n ? rdata_expected[1] : '0;
    rdata_expected[1] = reset_n ? read_value : '0;
    select_q = select;
    req_q = req;
    rst_n_q = reset_n;
    @(posedge clk);
    #1;
  endtask

  function automatic mem_req_t random_req();
    mem_req_t r;
    r.enable = $urandom_range(3) != 0;
    r.write  = $urandom_range(1);
    r.addr   = mem_addr_t'(pick_addr());
    r.wdata  = random_data();
    return r;
  endfunction

  // Directed latency check: a read at i_test_req in cycle k is at
  // o_test_rdata in cycle k + COLLAR_LATENCY and nowhere else
  task automatic latency_probe();
    mem_req_t r;
    mem_data_t seen[8];
    addr_t where;
    data_t value;
    where = pick_addr();
    value = data_t'(random_data()) | data_t'(1);
    r = '{enable: 1'b1, write: 1'b1, addr: mem_addr_t'(where), wdata: mem_data_t'(value)};
    repeat (COLLAR_LATENCY) step(1'b1, 1'b1, '0, 1'b0, 1'b0, '0, '0);
    step(1'b1, 1'b1, r, 1'b0, 1'b0, '0, '0);
    r.write = 1'b0;
    step(1'b1, 1'b1, r, 1'b0, 1'b0, '0, '0);
    for (int k = 1; k < 8; k++) begin
      step(1'b1, 1'b1, '0, 1'b0, 1'b0, '0, '0);
      seen[k] = observed;
    end
    for (int k = 1; k < 8; k++) begin
      check(seen[k] === ((k == COLLAR_LATENCY) ? mem_data_t'(value) : '0), $sformatf(
            "latency probe: cycle %0d after the read gave %h", k, seen[k]));
    end
    latency_checks++;
  endtask

  initial begin
    logic select;
    int unsigned run;
    int unsigned seed;
    rst_n = 1'b0;
    seed  = SEED;
    void'($urandom(seed));
    o_done = 1'b0;
    errors = 0;
    test_reads = 0;
    test_writes = 0;
    func_accesses = 0;
    nonzero_reads = 0;
    idle_zero_checks = 0;
    latency_checks = 0;
    started = 1'b0;
    select_q = 1'b0;
    req_q = '0;
    rst_n_q = 1'b0;
    rdata_expected = '{default: '0};

    // Start both memories from the same contents
    for (int unsigned i = 0; i < WORDS; i++) begin
      memory[i] = data_t'(random_data());
      shadow[i] = memory[i];
    end

    @(posedge clk);
    #1;
    repeat (3) step(1'b0, $urandom_range(1), random_req(), 1'b0, 1'b0, '0, '0);
    started = 1'b1;
    $display("collar %0dx%0d: reset released", WORDS, DATA_WIDTH);

    // Random traffic with runs of test select, functional traffic beside it,
    // and core resets in the middle
    select = 1'b0;
    run = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic reset_n;
      if (run == 0) begin
        select = ~select;
        run = $urandom_range(1, 40);
      end
      run--;
      reset_n = $urandom_range(499) != 0;
      step(reset_n, select, random_req(), $urandom_range(1), $urandom_range(1), pick_addr(),
           data_t'(random_data()));
      if (cycle % 200 == 100) latency_probe();
      if (cycle % 5000 == 0) begin
        $display("collar %0dx%0d: cycle %0d, %0d test reads, %0d errors", WORDS, DATA_WIDTH, cycle,
                 test_reads, errors);
      end
    end

    // Select dropped in the cycle after a read still returns its data
    step(1'b1, 1'b1, '{enable: 1'b1, write: 1'b0, addr: '0, wdata: '0}, 1'b0, 1'b0, '0, '0);
    repeat (4) step(1'b1, 1'b0, random_req(), 1'b1, 1'b0, pick_addr(), '0);

    $display(
        "collar %0dx%0d: %0d test reads (%0d nonzero), %0d test writes, %0d functional, %0d idle zero checks, %0d latency probes, %0d errors",
        WORDS, DATA_WIDTH, test_reads, nonzero_reads, test_writes, func_accesses, idle_zero_checks,
        latency_checks, errors);
    if (test_reads < 1000 || nonzero_reads < 1000 || test_writes < 1000 || func_accesses < 1000 ||
        idle_zero_checks < 1000 || latency_checks < 50) begin
      $error("collar %0dx%0d: too little traffic to judge", WORDS, DATA_WIDTH);
      errors++;
    end
    o_done = errors == 0;
    if (errors != 0) $fatal(1, "collar %0dx%0d failed", WORDS, DATA_WIDTH);
  end

endmodule

module tb_mbist_collar;

  logic wide_done;
  logic narrow_done;

  // Full request width and the 2,048 x 24 geometry
  tb_mbist_collar_bench #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(64),
      .SEED      (11)
  ) u_wide (
      .o_done(wide_done)
  );

  tb_mbist_collar_bench #(
      .ADDR_WIDTH(11),
      .DATA_WIDTH(24),
      .SEED      (23)
  ) u_narrow (
      .o_done(narrow_done)
  );

  initial begin
    wait (wide_done && narrow_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
