// Fault-injection campaign common parts

package tb_flip_pkg;

  // Seed of a named stream, FNV-1a over the name and the index
  function automatic longint unsigned stream_seed(string name, longint unsigned index);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    foreach (name[i]) hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
    for (int b = 0; b < 8; b++)
    hash = (hash ^ ((index >> (8 * b)) & 64'hff)) * 64'h0000_0100_0000_01b3;
    if (hash == 0) hash = 64'h1;
    return hash;
  endfunction

  // Xorshift64* stream
  class random_stream;
    longint unsigned state;

    function new(string name, longint unsigned index);
      state = stream_seed(name, index);
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int below(int bound);
      return int'((next() >> 16) % longint'(bound));
    endfunction

    function int between(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit coin();
      return next() >> 63;
    endfunction
  endclass

  // Run arguments: the seed, the flips of this process and the output file
  class campaign_args;
    string seed_name;
    int    flips;
    int    first;
    int    per_group;
    int    replay;
    string out_path;
    bit    verbose;

    function new(string default_seed, int default_flips);
      if (!$value$plusargs("seed=%s", seed_name)) seed_name = default_seed;
      if (!$value$plusargs("flips=%d", flips)) flips = default_flips;
      if (!$value$plusargs("first=%d", first)) first = 0;
      if (!$value$plusargs("per_group=%d", per_group)) per_group = 10;
      if (!$value$plusargs("replay=%d", replay)) replay = -1;
      if (!$value$plusargs("out=%s", out_path)) out_path = "campaign.tsv";
      verbose = $test$plusargs("verbose") || replay >= 0;
      if (replay >= 0) begin
        first = replay;
        flips = 1;
      end
    endfunction

    function int first_group();
      return first / per_group;
    endfunction

    function int last_group();
      return (first + flips - 1) / per_group;
    endfunction

    // Whether this process runs the flip
    function bit owns(int flip);
      return flip >= first && flip < first + flips;
    endfunction

    function string describe(int targets);
      return $sformatf(
          "campaign: seed %s, flips %0d to %0d, %0d flips per configuration, %0d targets",
          seed_name,
          first,
          first + flips - 1,
          per_group,
          targets
      );
    endfunction
  endclass

  // One drawn flip: the target, its bit and the cycle of the run
  class flip_draw;
    int    flip;
    int    index;
    string part;
    string name;
    int    width;
    int    bit_index;
    int    offset;

    function string describe(int cycles, string outcome, string changes);
      return $sformatf(
          "flip %0d: %s bit %0d at cycle %0d of %0d: %s%s",
          flip,
          name,
          bit_index,
          offset,
          cycles,
          outcome,
          changes == "" ? "" : {" (", changes, ")"}
      );
    endfunction
  endclass

  // Outcome counts of a process, every name listed at the start
  class outcome_tally;
    int counts[string];

    function new(string names[$]);
      foreach (names[i]) counts[names[i]] = 0;
    endfunction

    function void add(string name);
      if (!counts.exists(name)) $fatal(1, "campaign: no count for %s", name);
      counts[name]++;
    endfunction
  endclass

  // Result file: the seed line and the column names, the campaign's own columns last
  function automatic int open_results(campaign_args args, int targets, string columns[$]);
    int out;
    string names;
    out = $fopen(args.out_path, "w");
    if (out == 0) $fatal(1, "campaign: cannot write %s", args.out_path);
    names = "flip\tgroup\tgolden\tpartition\tregister\tbit\tcycle\tcycles\toutcome\tchanges";
    foreach (columns[i]) names = {names, "\t", columns[i]};
    $fdisplay(out, "# seed %s per_group %0d targets %0d", args.seed_name, args.per_group, targets);
    $fdisplay(out, "# %s", names);
    return out;
  endfunction

  // One result line, an empty field written as a dash
  function automatic void write_result(int out, flip_draw drawn, int group, string golden,
                                       int cycles, string outcome, string changes,
                                       string columns[$]);
    string line;
    line = $sformatf(
        "%0d\t%0d\t%s\t%s\t%s\t%0d\t%0d\t%0d\t%s\t%s",
        drawn.flip,
        group,
        golden,
        drawn.part,
        drawn.name,
        drawn.bit_index,
        drawn.offset,
        cycles,
        outcome,
        changes == "" ? "-" : changes
    );
    foreach (columns[i]) line = {line, "\t", columns[i] == "" ? "-" : columns[i]};
    $fdisplay(out, "%s", line);
  endfunction

  // Inputs of sc_top at time zero, every reset high so that it can fall at 1 ns
  function automatic void idle_pins(virtual sc_top_if pins);
    pins.rst_n       = 1'b1;
    pins.trst_n      = 1'b1;
    pins.tck         = 1'b0;
    pins.tms         = 1'b1;
    pins.tdi         = 1'b0;
    pins.psel        = 1'b0;
    pins.penable     = 1'b0;
    pins.pwrite      = 1'b0;
    pins.paddr       = '0;
    pins.pwdata      = '0;
    pins.pstrb       = '0;
    pins.pprot       = '0;
    pins.wake_req    = 1'b0;
    pins.lbist_start = 1'b0;
  endfunction

  // Core reset and TRST low, TRST high again after 20 ns
  task automatic drop_resets(virtual sc_top_if pins);
    pins.rst_n  = 1'b0;
    pins.trst_n = 1'b0;
    #20ns;
    pins.trst_n = 1'b1;
  endtask

endpackage
