// Fault-injection campaign classes

package tb_campaign_pkg;
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import sc_model_pkg::*;
  import sc_lbist_model_pkg::*;
  import tb_flip_pkg::*;

  localparam int unsigned CELLS = 16;

  typedef logic [CELLS-1:0] cells_t;

  // Pin-level CUT: 128 chains, capture through the model's capture function
  class campaign_cut;
    int           len    [NUM_CHAINS];
    cells_t       value  [NUM_CHAINS];
    random_stream random;

    function new(int lengths[NUM_CHAINS]);
      len    = lengths;
      random = new("cut", 0);
      scramble();
    endfunction

    // Restart the stream of unknown values, so a run and its golden run see the same ones
    function void restart(string name, longint unsigned index);
      random = new({name, "/cut"}, index);
      scramble();
    endfunction

    function void scramble();
      foreach (value[c]) value[c] = cells_t'(random.next());
    endfunction

    function slice_t scan_out();
      slice_t so;
      foreach (len[c]) so[c] = value[c][len[c]-1];
      return so;
    endfunction

    function void shift(slice_t si);
      foreach (value[c]) value[c] = {value[c][CELLS-2:0], si[c]};
    endfunction

    // One capture, unknown cells take a value from the stream
    function void capture();
      cells_t next_value[NUM_CHAINS];
      int right_chain;
      int other_chain;
      int right;
      int other;
      int result;
      foreach (len[c]) begin
        right_chain   = (c + CUT_RIGHT_OFFSET) % NUM_CHAINS;
        other_chain   = (c + CUT_OTHER_OFFSET) % NUM_CHAINS;
        next_value[c] = '0;
        for (int k = 0; k < len[c]; k++) begin
          right = (k + 1 < len[right_chain]) ? int'(value[right_chain][k+1]) : 0;
          other = (k < len[other_chain]) ? int'(value[other_chain][k]) : 0;
          result = sc_model_cut_capture(c, k, int'(value[c][k]), right, other);
          next_value[c][k] = (result == CUT_UNKNOWN) ? random.coin() : result[0];
        end
      end
      value = next_value;
    endfunction
  endclass

  // CUT pulses and reset cycles seen at the pins
  class pin_trace;
    int shift_pulses;
    int capture_pulses;
    int reset_cycles;
    int unacked_scan_cycles;

    function void clear();
      shift_pulses        = 0;
      capture_pulses      = 0;
      reset_cycles        = 0;
      unacked_scan_cycles = 0;
    endfunction

    function new();
      clear();
    endfunction
  endclass

  // One enabled session of a configuration
  class session_config;
    int     slot;
    longint seed;
    int     patterns;
    int     chain_len;
    bit     double_pulse;
    int     mask;
    longint expected;
    longint signature;
    bit     fails;
    bit     rerun;

    function logic [31:0] mode_word();
      return 32'(chain_len) | (double_pulse ? 32'h1 << 16 : 32'h0) | 32'h8000_0000;
    endfunction

    function string describe();
      return $sformatf(
          "session %0d N = %0d L = %0d %s mask %h seed %h",
          slot,
          patterns,
          chain_len,
          double_pulse ? "double" : "single",
          mask,
          seed
      );
    endfunction
  endclass

  // What a run shows at the end
  class observation;
    bit              hang;
    int              cycles;
    logic     [31:0] result    [NUM_SESSIONS];
    logic     [31:0] status;
    logic     [63:0] signature;
    logic            fault;
    logic     [ 2:0] pins;
    bit              apb_error;
    bit              apb_waits;
    pin_trace        trace;

    function new();
      hang      = 1'b0;
      cycles    = 0;
      status    = '0;
      signature = '0;
      fault     = 1'b0;
      pins      = '0;
      apb_error = 1'b0;
      apb_waits = 1'b0;
      foreach (result[s]) result[s] = '0;
      trace = new();
    endfunction

    function bit alarm();
      return status[4];
    endfunction
  endclass

  // X cells of the CUT, in groups that every session masks
  localparam int X_GROUPS = (1 << 3) | (1 << 12);

  function automatic void place_x_cells();
    sc_model_cut_set_x(3 * GROUP_SIZE + 2, 3);
    sc_model_cut_set_x(3 * GROUP_SIZE + 6, 0);
    sc_model_cut_set_x(12 * GROUP_SIZE + 1, 4);
    sc_model_cut_set_x(12 * GROUP_SIZE + 7, 1);
  endfunction

  // One configuration: sessions, timing, the CUT defect and the model's prediction
  class run_config;
    int            group;
    bit            defective;
    int            defect_chain;
    int            defect_cell;
    int            defect_value;
    session_config sessions        [         $];
    int            fall_settle;
    int            rise_settle;
    int            reset_cycles;
    int            quiesce_timeout;
    longint        watchdog;
    int            ack_delay;
    bit            diag_en;
    int            tag_session;
    int            lengths         [NUM_CHAINS];
    observation    predicted;

    function new(string seed_name, int group, int lengths[NUM_CHAINS]);
      random_stream random;
      int count;
      int slots[$];
      int longest;
      random = new({seed_name, "/group"}, longint'(group));
      this.group = group;
      this.lengths = lengths;
      defective = group % 2 == 1;
      longest = 0;
      foreach (lengths[c]) if (lengths[c] > longest) longest = lengths[c];

      // Sessions in one or two random slots
      count = random.between(1, 2);
      while (slots.size() < count) begin
        int slot;
        slot = random.below(NUM_SESSIONS);
        if (!(slot inside {slots})) slots.push_back(slot);
      end
      slots.sort();
      foreach (slots[i]) begin
        session_config s;
        s              = new();
        s.slot         = slots[i];
        s.seed         = longint'(random.next());
        s.patterns     = count == 1 ? random.between(16, 32) : random.between(8, 16);
        s.chain_len    = random.between(longest, longest + 4);
        s.double_pulse = random.coin();
        s.mask         = X_GROUPS;
        if (random.coin()) s.mask |= 1 << random.below(NUM_GROUPS);
        if (s.seed == 0) s.seed = 64'h1;
        sessions.push_back(s);
      end

      // Timing, handshake and diagnosis
      fall_settle     = random.between(2, 6);
      rise_settle     = random.between(2, 6);
      reset_cycles    = random.between(8, 24);
      quiesce_timeout = 64;
      ack_delay       = random.between(2, 12);
      diag_en         = random.coin();
      tag_session     = sessions[random.below(sessions.size())].slot;
      watchdog        = 0;
      foreach (sessions[i]) begin
        longint bound;
        bound = longint'(sessions[i].patterns + 1) *
            longint'(2 * sessions[i].chain_len + fall_settle + rise_settle + 8) + 2 * quiesce_timeout;
        if (2 * bound > watchdog) watchdog = 2 * bound;
      end

      apply_good();
      foreach (sessions[i]) sessions[i].expected = model_signature(sessions[i]);
      if (defective) find_defect(random);
      predict();
    endfunction

    function longint model_signature(session_config s);
      if (sc_lbist_model_run(s.seed, s.patterns, s.chain_len, s.mask, int'(s.double_pulse), 0) != 1)
        $fatal(1, "campaign: the model refused %s", s.describe());
      if (sc_lbist_model_x_leak() != 0)
        $fatal(1, "campaign: %s lets unknown bits into the model MISR", s.describe());
      return sc_lbist_model_signature();
    endfunction

    // Model CUT without the defect
    function void apply_good();
      sc_model_cut_clear();
      place_x_cells();
      sc_lbist_model_reset();
    endfunction

    // Model CUT of this configuration
    function void apply();
      apply_good();
      if (defective) sc_model_cut_set_defect(defect_chain, defect_cell, defect_value);
    endfunction

    // A stuck-at cell in an unmasked group that the model says some session detects
    function void find_defect(random_stream random);
      for (int attempt = 0; attempt < 64; attempt++) begin
        session_config s;
        s = sessions[random.below(sessions.size())];
        defect_chain = random.below(NUM_CHAINS);
        if (((s.mask >> (defect_chain / GROUP_SIZE)) & 1) != 0) continue;
        defect_cell  = random.below(lengths[defect_chain]);
        defect_value = random.coin();
        apply();
        foreach (sessions[i]) if (model_signature(sessions[i]) != sessions[i].expected) return;
      end
      $fatal(1, "campaign: no detected defect found for group %0d", group);
    endfunction

    // Golden observation from the model and the rules of the specification
    function void predict();
      bit any_fail;
      predicted = new();
      any_fail  = 1'b0;
      apply();
      foreach (sessions[i]) begin
        session_config s;
        logic [31:0] word;
        s = sessions[i];
        s.signature = model_signature(s);
        s.fails = s.signature != s.expected;
        s.rerun = s.fails && diag_en && tag_session == s.slot;
        if (!s.fails) word = {28'h0, RES_PASS};
        else if (s.rerun) word = {8'h0, 8'h0, 6'h0, DIAG_FOUND, 1'b0, CAUSE_MISMATCH, RES_FAIL};
        else word = {8'h0, 8'h0, 6'h0, DIAG_NONE, 1'b0, CAUSE_MISMATCH, RES_FAIL};
        predicted.result[s.slot] = word;
        predicted.trace.shift_pulses += (s.patterns + 1) * s.chain_len * (s.rerun ? 2 : 1);
        predicted.trace.capture_pulses += s.patterns * (s.double_pulse ? 2 : 1) * (s.rerun ? 2 : 1);
        any_fail |= s.fails;
      end
      predicted.trace.reset_cycles = reset_cycles;
      predicted.status = 32'h2 | (any_fail ? 32'h4 : 32'h0) | (32'(sessions[$].slot) << 6);
      predicted.signature = sessions[$].signature;
      predicted.fault = any_fail;
      predicted.pins = 3'b001;
    endfunction

    function bit golden_fails();
      foreach (sessions[i]) if (sessions[i].fails) return 1'b1;
      return 1'b0;
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "group %0d: F %0d R %0d reset %0d watchdog %0d ack %0d diag %0b tag %0d",
          group,
          fall_settle,
          rise_settle,
          reset_cycles,
          watchdog,
          ack_delay,
          diag_en,
          tag_session
      );
      if (defective)
        text = {
          text,
          $sformatf(", stuck-at-%0d at chain %0d cell %0d", defect_value, defect_chain, defect_cell)
        };
      foreach (sessions[i])
      text = {
        text, $sformatf("\n  %s, %s", sessions[i].describe(), sessions[i].fails ? "FAIL" : "PASS")
      };
      return text;
    endfunction
  endclass

  // Testbench state shared with the pin-level modules
  campaign_cut cut;
  pin_trace trace;

  // Result codes by name
  function automatic string result_name(logic [3:0] code);
    case (code)
      4'b0000: return "NONE";
      4'b0011: return "RUNNING";
      4'b0101: return "PASS";
      4'b0110: return "ABORTED";
      4'b1001: return "FAIL";
      default: return $sformatf("%b", code);
    endcase
  endfunction

endpackage
