// Memory BIST fault-injection campaign classes

package tb_mbist_campaign_pkg;
  import sc_mbist_pkg::*;
  import sc_mbist_model_pkg::*;
  import tb_flip_pkg::*;

  localparam int ALL_MEMS = (1 << NUM_MEMS) - 1;

  // Memories a run may select, smallest first
  localparam int SMALL_MEM = 3;
  localparam int SECOND_MEM = 2;

  // One defect of a memory, in the fault kinds of the model
  class defect;
    int mem;
    int kind;
    int row;
    int col;
    int bit_index;
    int value;

    function string describe();
      string place;
      place = row < 0 ? "every row" : $sformatf("row %0d", row);
      place = {place, col < 0 ? ", every column" : $sformatf(", column %0d", col)};
      return $sformatf(
          "%s-%0d in memory %0d at %s, bit %0d",
          kind == FAULT_STUCK_AT ? "stuck-at" : "transition",
          value,
          mem,
          place,
          bit_index
      );
    endfunction
  endclass

  // What a run shows at its end
  class observation;
    bit            hang;
    int            cycles;
    logic   [31:0] status;
    logic   [31:0] result        [NUM_MEMS];
    logic   [31:0] fail_count    [NUM_MEMS];
    logic   [63:0] repair_reg    [NUM_MEMS];
    logic   [63:0] repair_pin    [NUM_MEMS];
    logic          fault;
    logic          irq;
    bit            apb_error;
    longint        ops;
    longint        stray_selects;

    function new();
      hang          = 1'b0;
      cycles        = 0;
      status        = '0;
      fault         = 1'b0;
      irq           = 1'b0;
      apb_error     = 1'b0;
      ops           = 0;
      stray_selects = 0;
      foreach (result[m]) begin
        result[m]     = '0;
        fail_count[m] = '0;
        repair_reg[m] = '0;
        repair_pin[m] = '0;
      end
    endfunction

    function bit alarm();
      return status[4];
    endfunction
  endclass

  // Names of the result codes
  function automatic string result_name(logic [2:0] code);
    case (code)
      3'd0: return "NOT_RUN";
      3'd1: return "PASS";
      3'd2: return "REPAIRED";
      3'd3: return "FAIL";
      3'd4: return "ABORTED";
      3'd5: return "ABORTED_FAILS";
      default: return $sformatf("%0d", code);
    endcase
  endfunction

  // Reference memories of the model, one per memory
  int reference[NUM_MEMS];

  function automatic void create_reference();
    foreach (reference[m]) begin
      reference[m] = sc_mbist_mem_create(m);
      if (reference[m] < 0) $fatal(1, "campaign: no reference model for memory %0d", m);
    end
  endfunction

  // Element word of the register layout
  function automatic int element_word(bit down, int count, int ops);
    return (int'(down) << 16) | (count << 12) | ops;
  endfunction

  // One configuration: memories, algorithm, timing, defects, initial repair
  // and the model's prediction
  class run_config;
    int         group;
    bit         repairable;
    int         mem_select;
    int         algorithm;
    int         user_count;
    int         user_elements   [MBIST_MAX_ELEMENTS];
    int         background;
    bit         row_fast;
    bit         addr_down;
    bit         repair_en;
    int         retention;
    int         watchdog;
    int         quiesce_timeout;
    int         ack_delay;
    int         fuse_wait;
    bit         by_pin;
    bit         fuse_programmed;
    longint     fuse_repair     [          NUM_MEMS];
    bit         staged          [          NUM_MEMS];
    longint     staged_repair   [          NUM_MEMS];
    defect      defects         [                 $];
    observation predicted;
    longint     predicted_ops;
    int         longest_run;
    int         fuse_words      [        FUSE_WORDS];

    function new(string seed_name, int group);
      random_stream random;
      longint all_ops;
      random = new({seed_name, "/group"}, longint'(group));
      this.group = group;
      repairable = group % 2 == 1;

      // Memory 3 alone, or with memory 2 under the shortest algorithm
      mem_select = 1 << SMALL_MEM;
      if (random.below(6) == 0) mem_select |= 1 << SECOND_MEM;
      draw_algorithm(random);
      background      = random.below(4);
      row_fast        = random.coin();
      addr_down       = random.coin();
      repair_en       = repairable || random.coin();

      // Timing and handshakes
      retention       = random.between(8, 40);
      watchdog        = random.between(16, 64);
      quiesce_timeout = 400;
      ack_delay       = random.between(2, 12);
      fuse_wait       = random.between(1, 8);
      by_pin          = random.below(4) == 0;

      // Repair in use at the start: none, from the fuse box or staged by registers
      foreach (fuse_repair[m]) begin
        fuse_repair[m]   = 0;
        staged[m]        = 1'b0;
        staged_repair[m] = 0;
      end
      fuse_programmed = random.coin();
      if (fuse_programmed) begin
        foreach (fuse_repair[m]) if (random.coin()) fuse_repair[m] = random_repair(random, m);
      end
      if (random.below(3) == 0) begin
        int m;
        m = random.coin() ? SMALL_MEM : random.below(NUM_MEMS);
        staged[m] = 1'b1;
        staged_repair[m] = random_repair(random, m);
      end
      sc_mbist_fuse_build(fuse_repair, fuse_words);
      if (!fuse_programmed) foreach (fuse_words[k]) fuse_words[k] = 0;

      if (repairable) find_defects(random);
      else predict();

      // A flip may select every memory, so a run ends within two runs of all
      // four memories with their pauses and stalls
      all_ops =
          sc_mbist_stream_ops(ALL_MEMS, algorithm, background, int'(row_fast), int'(addr_down));
      longest_run = 2 * int'(all_ops) + (4 * MBIST_MAX_ELEMENTS) * (retention + watchdog) +
          quiesce_timeout;
      if (!golden_good()) $fatal(1, "campaign: group %0d predicts no pass\n%s", group, describe());
    endfunction

    // Algorithm with a length that suits memory 3, the shortest one with memory 2
    function void draw_algorithm(random_stream random);
      int pick;
      foreach (user_elements[e]) user_elements[e] = 0;
      user_count = 0;
      if (mem_select != (1 << SMALL_MEM)) begin
        algorithm = ALG_MATS_PLUS;
        return;
      end
      pick = random.below(5);
      case (pick)
        0: algorithm = ALG_MATS_PLUS;
        1: algorithm = ALG_MARCH_C;
        2: algorithm = ALG_MARCH_SS;
        3: algorithm = ALG_CHECKERBOARD;
        default: begin
          algorithm = ALG_USER;
          draw_user(random);
        end
      endcase
    endfunction

    // A user algorithm: a write element, then elements that begin with a
    // read and carry random reads and writes. The second one inverts the
    // value, so every stuck cell fails some read.
    function void draw_user(random_stream random);
      user_count = random.between(3, 5);
      user_elements[0] = element_word(random.coin(), 1, 2'b10 | 2'(random.coin()));
      for (int e = 1; e < user_count; e++) begin
        int count;
        int ops;
        count = random.between(e == 1 ? 2 : 1, 4);
        ops   = 0;
        for (int k = 1; k < count; k++)
        if (random.below(3) == 0) ops |= (2 | int'(random.coin())) << (2 * k);
        user_elements[e] = element_word(random.coin(), count, ops);
      end
      sanitize_user();
    endfunction

    // Rewrite the drawn operations so every read expects the last written
    // value, and make the second operation of the second element write the
    // inverse
    function void sanitize_user();
      int value;
      value = user_elements[0] & 1;
      for (int e = 1; e < user_count; e++) begin
        int count;
        int ops;
        count = (user_elements[e] >> 12) & 7;
        ops   = user_elements[e] & 12'hfff;
        if (e == 1) ops = (ops & ~12'hc) | ((2 | (value ^ 1)) << 2);
        for (int k = 0; k < count; k++) begin
          int op;
          op = (ops >> (2 * k)) & 3;
          if ((op & 2) != 0) value = op & 1;
          else ops = (ops & ~(3 << (2 * k))) | (value << (2 * k));
        end
        user_elements[e] = (user_elements[e] & ~12'hfff) | ops;
      end
    endfunction

    // Any repair word of up to one spare row and one spare IO
    function longint random_repair(random_stream random, int m);
      int row_valid;
      int io_valid;
      row_valid = random.coin();
      io_valid  = !row_valid || random.coin();
      return sc_mbist_repair_make(
          row_valid,
          random.below(
              sc_mbist_rows(m)
          ),
          0,
          0,
          io_valid,
          random.below(
              sc_mbist_width(m)
          ),
          0,
          0
      );
    endfunction

    // Repair in use when run 1 starts
    function longint initial_repair(int m);
      return staged[m] ? staged_repair[m] : fuse_repair[m];
    endfunction

    // One to three defects that the model repairs, in the selected memories
    function void find_defects(random_stream random);
      int count;
      for (int attempt = 0; attempt < 200; attempt++) begin
        defects.delete();
        count = random.between(1, 3);
        for (int i = 0; i < count; i++) begin
          defect d;
          int m;
          d = new();
          m = (mem_select == (1 << SMALL_MEM) || random.coin()) ? SMALL_MEM : SECOND_MEM;
          d.mem = m;
          d.kind = random.below(4) == 0 ? FAULT_TRANSITION : FAULT_STUCK_AT;
          d.row = random.below(sc_mbist_rows(m) + SPARE_ROWS);
          d.col = random.below(1 << sc_mbist_col_bits(m));
          d.bit_index = random.below(sc_mbist_width(m));
          d.value = random.coin();
          // Stuck-at defects may take a whole row or a whole IO
          if (d.kind == FAULT_STUCK_AT) begin
            case (random.below(
                6
            ))
              0: d.col = -1;
              1: begin
                d.row = -1;
                d.col = -1;
              end
              default: ;
            endcase
          end
          defects.push_back(d);
        end
        predict();
        if (golden_repaired()) return;
      end
      $fatal(1, "campaign: no repairable defects found for group %0d\n%s", group, describe());
    endfunction

    // Load the defects into a set of memory models, contents and repair cleared
    function void load(int handles[NUM_MEMS]);
      foreach (handles[m]) sc_mbist_mem_reset(handles[m]);
      foreach (defects[i]) begin
        defect d;
        d = defects[i];
        if (sc_mbist_mem_inject_fault(
                handles[d.mem], d.kind, d.row, d.col, d.bit_index, d.value, 0, 0, 0, 0, 0
            ) < 0)
          $fatal(1, "campaign: the model refused %s", d.describe());
      end
    endfunction

    function void set_user();
      sc_mbist_user_set(user_count, user_elements);
    endfunction

    // Golden observation from the model's run control: run 1, the repair
    // decision of each memory and the verify run
    function void predict();
      longint repair[NUM_MEMS];
      bit any_fail;
      mem_result_e result;
      int verify_select;

      predicted = new();
      set_user();
      load(reference);
      foreach (repair[m]) repair[m] = initial_repair(m);
      if (sc_mbist_session(
              reference,
              mem_select,
              algorithm,
              background,
              int'(row_fast),
              int'(addr_down),
              longint'(retention),
              int'(repair_en),
              repair,
              -1
          ) < 0)
        $fatal(1, "campaign: the model refused the run of group %0d", group);
      verify_select = sc_mbist_session_verify_select();
      predicted_ops = sc_mbist_session_ops(0) + sc_mbist_session_ops(1);

      any_fail = 1'b0;
      foreach (repair[m]) begin
        result = mem_result_e'(sc_mbist_session_result(m));
        any_fail |= result == MEM_FAIL;
        predicted.result[m] = {
          27'h0, 1'(sc_mbist_session_overflow(m)), 1'(verify_select[m]), 3'(result)
        };
        predicted.fail_count[m] = {
          16'(sc_mbist_session_verify_count(m)), 16'(sc_mbist_session_fail_count(m))
        };
        predicted.repair_reg[m] = 64'(sc_mbist_session_repair(m));
        predicted.repair_pin[m] = 64'(sc_mbist_session_repair(m));
      end
      predicted.status = 32'h2 | (any_fail ? 32'h4 : 32'h0) | (32'(fuse_status()) << 8);
      predicted.fault  = any_fail;
      predicted.irq    = 1'b1;
      predicted.ops    = predicted_ops;
    endfunction

    // Fuse status after the load
    function int fuse_status();
      return fuse_programmed ? int'(FUSE_LOADED) : int'(FUSE_BLANK);
    endfunction

    function bit golden_good();
      foreach (predicted.result[m])
      if (mem_select[m] && !(predicted.result[m][2:0] inside {MEM_PASS, MEM_REPAIRED})) return 1'b0;
      return 1'b1;
    endfunction

    function bit golden_repaired();
      bit any;
      any = 1'b0;
      if (!golden_good()) return 1'b0;
      foreach (predicted.result[m]) any |= predicted.result[m][2:0] == MEM_REPAIRED;
      return any;
    endfunction

    // Golden verdict in words
    function string golden_name();
      return golden_repaired() ? "REPAIRED" : "PASS";
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "group %0d: select %b, algorithm %0d, background %0d, row-fast %0b, down %0b, repair %0b, retention %0d, watchdog %0d, ack %0d, fuse wait %0d, %s start",
          group,
          4'(mem_select),
          algorithm,
          background,
          row_fast,
          addr_down,
          repair_en,
          retention,
          watchdog,
          ack_delay,
          fuse_wait,
          by_pin ? "pin" : "register"
      );
      if (algorithm == ALG_USER) begin
        text = {text, "\n  user"};
        for (int e = 0; e < user_count; e++) text = {text, $sformatf(" %05h", user_elements[e])};
      end
      foreach (fuse_repair[m]) begin
        if (fuse_repair[m] != 0)
          text = {text, $sformatf("\n  fuse repair %0d %09h", m, fuse_repair[m])};
        if (staged[m]) text = {text, $sformatf("\n  staged repair %0d %09h", m, staged_repair[m])};
      end
      foreach (defects[i]) text = {text, "\n  ", defects[i].describe()};
      foreach (predicted.result[m])
      text = {
        text,
        $sformatf(
            "\n  memory %0d: %s, fails %08h, repair %09h",
            m,
            result_name(
                predicted.result[m][2:0]
            ),
            predicted.fail_count[m],
            predicted.repair_pin[m]
        )
      };
      return text;
    endfunction
  endclass

endpackage
