// Codeword decoder unit testbench

module tb_cwdec;
  import sc_pkg::*;

  localparam int unsigned SEED_CWDEC_STREAMS = 32'd4049;
  localparam int unsigned RANDOM_FRAMES = 1500;
  localparam int unsigned NO_STALL_CODEWORDS = 3000;
  localparam int unsigned RESULT_TIMEOUT = 5000;
  localparam int unsigned SEG_BITS = 64;

  typedef enum int {
    EV_SEG,
    EV_CTL,
    EV_DONE,
    EV_ERROR
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int          len;
    logic [63:0] data;
    ctl_op_e     op;
    logic [3:0]  entry;
    logic [4:0]  dict_len;
  } event_t;

  typedef enum int {
    FRAME_NORMAL,
    FRAME_TRAILING_BAD,
    FRAME_ILLEGAL,
    FRAME_TRUNCATED,
    FRAME_FLUSH_CODEWORD,
    FRAME_FLUSH_RUN,
    FRAME_RESET,
    FRAME_KINDS
  } frame_kind_e;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          flush;
  logic                          dict_direct;
  load_bits_t                    load_bits;
  logic                          seg_last;
  logic                          nib_valid;
  nibble_t                       nib_data;
  logic                          nib_last;
  logic                          nib_ready;
  logic                          seg_valid;
  logic       [             6:0] seg_len;
  logic       [   SEG_WIDTH-1:0] seg_data;
  logic                          seg_ready;
  logic                          ctl_valid;
  ctl_op_e                       ctl_op;
  logic       [            31:0] ctl_data;
  logic       [             3:0] ctl_entry;
  logic       [             4:0] ctl_len;
  logic                          done;
  logic                          error;
  logic                          dict_write;
  logic       [             3:0] dict_entry;
  logic       [             4:0] dict_len;
  logic       [            31:0] dict_data;
  logic       [DICT_ENTRIES-1:0] parity_error;

  always #5 clk = ~clk;

  sc_cwdec u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (flush),
      .i_dict_direct      (dict_direct),
      .i_load_bits        (load_bits),
      .i_nib_valid        (nib_valid),
      .i_nib_data         (nib_data),
      .i_nib_last         (nib_last),
      .o_nib_ready        (nib_ready),
      .o_seg_valid        (seg_valid),
      .o_seg_len          (seg_len),
      .o_seg_data         (seg_data),
      .o_seg_last         (seg_last),
      .i_seg_ready        (seg_ready),
      .o_ctl_valid        (ctl_valid),
      .o_ctl_op           (ctl_op),
      .o_ctl_data         (ctl_data),
      .o_ctl_entry        (ctl_entry),
      .o_ctl_len          (ctl_len),
      .o_done             (done),
      .o_error            (error),
      .i_dict_write       (dict_write),
      .i_dict_entry       (dict_entry),
      .i_dict_len         (dict_len),
      .i_dict_data        (dict_data),
      .o_dict_parity_error(parity_error)
  );

  // ---------------------------------------------------------------------
  // Reference decoder: a bit-serial interpreter of the codeword table

  logic        [ 4:0] ref_len              [DICT_ENTRIES];
  logic        [31:0] ref_data             [DICT_ENTRIES];
  bit                 ref_bits             [           $];
  bit                 ref_active;
  bit                 ref_direct;
  int                 ref_run_left;
  bit                 ref_run_value;
  event_t             staged_writes        [           $];

  int unsigned        errors = 0;
  int unsigned        segments_checked = 0;
  int unsigned        bits_checked = 0;
  int unsigned        controls_checked = 0;
  int unsigned        dones = 0;
  int unsigned        error_results = 0;
  int unsigned        frame_count          [ FRAME_KINDS];
  int unsigned        bypass_reads = 0;
  int unsigned        long_runs = 0;

  task automatic fail(string what);
    $display("ERROR at %0t: %s", $time, what);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  task automatic ref_dict_reset();
    for (int entry = 0; entry < DICT_ENTRIES; entry++) begin
      ref_len[entry]  = 5'd31;
      ref_data[entry] = (entry % 2 == 1) ? 32'hffff_ffff : 32'h0;
    end
  endtask

  function automatic int unsigned take(int width);
    int unsigned value = 0;
    for (int k = 0; k < width; k++) value = (value << 1) | int'(ref_bits.pop_front());
    return value;
  endfunction

  function automatic logic [63:0] low_ones(int len);
    return (len >= 64) ? '1 : ((64'd1 << len) - 1);
  endfunction

  function automatic event_t error_event();
    event_t ev;
    ev.kind     = EV_ERROR;
    ev.len      = 0;
    ev.data     = '0;
    ev.op       = CTL_MASK;
    ev.entry    = '0;
    ev.dict_len = '0;
    return ev;
  endfunction

  // Next output event of the frame in stream order
  function automatic event_t ref_next();
    event_t      ev;
    int unsigned prefix;
    int unsigned opcode;
    int          n;
    int          first;
    bit          value;
    ev = error_event();

    if (ref_run_left > 0) begin
      first   = (ref_run_left > SEG_BITS) ? SEG_BITS : ref_run_left;
      ev.kind = EV_SEG;
      ev.len  = first;
      ev.data = ref_run_value ? low_ones(first) : '0;
      ref_run_left -= first;
      return ev;
    end

    forever begin
      // Fewer than four bits end the frame and must be zero
      if (ref_bits.size() < 4) begin
        ev.kind = EV_DONE;
        foreach (ref_bits[k]) if (ref_bits[k]) ev.kind = EV_ERROR;
        ref_bits.delete();
        return ev;
      end

      prefix = take(4);
      if (prefix[3] == 1'b0 || prefix[3:2] == 2'b11) begin
        n = (prefix[3] == 1'b0) ? int'(prefix[2:0]) : 8 + int'(prefix[1:0]);
        ev.kind = EV_SEG;
        ev.len = int'(ref_len[n]) + 1;
        ev.data = 64'(ref_data[n]);
        return ev;
      end

      case (prefix)
        4'b1000: begin
          if (ref_bits.size() < 5) return ev;
          n = int'(take(5)) + 1;
          if (ref_bits.size() < n) return ev;
          ev.kind = EV_SEG;
          ev.len  = n;
          for (int k = 0; k < n; k++) ev.data[k] = ref_bits.pop_front();
          return ev;
        end

        4'b1001: begin
          if (ref_bits.size() < 12) return ev;
          n = int'(take(11)) + 1;
          value = ref_bits.pop_front();
          first = (n > SEG_BITS) ? SEG_BITS : n;
          ref_run_left = n - first;
          ref_run_value = value;
          ev.kind = EV_SEG;
          ev.len = first;
          ev.data = value ? low_ones(first) : '0;
          return ev;
        end

        4'b1010: begin
          if (ref_bits.size() < 4) return ev;
          opcode  = take(4);
          ev.kind = EV_CTL;
          case (opcode)
            4'h1: begin
              if (ref_bits.size() < 16) return error_event();
              ev.op   = CTL_MASK;
              ev.data = 64'(take(16));
            end
            4'h2, 4'h3: begin
              if (ref_bits.size() < 32) return error_event();
              ev.op   = (opcode == 2) ? CTL_EXPECT_LO : CTL_EXPECT_HI;
              ev.data = 64'(take(32));
            end
            4'h4:    ev.op = CTL_MISR_RESET;
            4'h5: begin
              if (ref_bits.size() < 9) return error_event();
              ev.op       = CTL_DICT_WRITE;
              ev.entry    = 4'(take(4));
              ev.dict_len = 5'(take(5));
              n           = int'(ev.dict_len) + 1;
              if (ref_bits.size() < n) return error_event();
              for (int k = 0; k < n; k++) ev.data[k] = ref_bits.pop_front();
              if (ev.entry >= DICT_ENTRIES) return error_event();
              if (ref_direct) begin
                ref_len[ev.entry]  = ev.dict_len;
                ref_data[ev.entry] = ev.data[31:0];
              end
            end
            4'h6: begin
              if (ref_bits.size() < 16) return error_event();
              ev.op   = CTL_CRC;
              ev.data = 64'(take(16));
            end
            default: return error_event();
          endcase
          return ev;
        end

        default: begin
          // PAD: no output
        end
      endcase
    end
  endfunction

  task automatic ref_start(bit direct, ref bit bits[$]);
    ref_bits      = bits;
    ref_active    = 1'b1;
    ref_direct    = direct;
    ref_run_left  = 0;
    ref_run_value = 1'b0;
    staged_writes.delete();
  endtask

  task automatic ref_abandon();
    ref_bits.delete();
    ref_active   = 1'b0;
    ref_run_left = 0;
  endtask

  // ---------------------------------------------------------------------
  // Monitor: every decoder event is compared with the reference

  bit frame_result_seen;
  bit frame_result_error;
  int run_segments_seen;

  task automatic check_event(event_t got);
    event_t want;
    logic [63:0] mask;
    if (!ref_active) begin
      fail($sformatf("event %s outside a frame", got.kind.name()));
      return;
    end
    want = ref_next();
    if (got.kind != want.kind) begin
      fail($sformatf("event %s, expected %s", got.kind.name(), want.kind.name()));
      return;
    end
    case (got.kind)
      EV_SEG: begin
        mask = low_ones(want.len);
        if (got.len != want.len || (got.data & mask) != (want.data & mask))
          fail($sformatf(
               "segment len %0d data %h, expected len %0d data %h",
               got.len,
               got.data & mask,
               want.len,
               want.data & mask
               ));
        segments_checked++;
        bits_checked += want.len;
        if (ref_run_left > 0) run_segments_seen++;
      end
      EV_CTL: begin
        if (got.op != want.op)
          fail($sformatf("control %s, expected %s", got.op.name(), want.op.name()));
        case (want.op)
          CTL_MASK, CTL_CRC: mask = 64'hffff;
          CTL_EXPECT_LO, CTL_EXPECT_HI: mask = 64'hffff_ffff;
          CTL_DICT_WRITE: mask = low_ones(int'(want.dict_len) + 1);
          default: mask = '0;
        endcase
        if ((got.data & mask) != (want.data & mask))
          fail($sformatf(
               "control %s data %h, expected %h", want.op.name(), got.data & mask, want.data & mask
               ));
        if (want.op == CTL_DICT_WRITE) begin
          if (got.entry != want.entry || got.dict_len != want.dict_len)
            fail($sformatf(
                 "DICT_WRITE entry %0d len %0d, expected entry %0d len %0d",
                 got.entry,
                 got.dict_len,
                 want.entry,
                 want.dict_len
                 ));
          if (!ref_direct) staged_writes.push_back(want);
        end
        controls_checked++;
      end
      EV_DONE, EV_ERROR: begin
        frame_result_seen  = 1'b1;
        frame_result_error = (got.kind == EV_ERROR);
        ref_active         = 1'b0;
        if (got.kind == EV_DONE) dones++;
        else error_results++;
      end
      default: ;
    endcase
  endtask

  bit      rst_n_q = 1'b0;
  bit      parity_injected = 1'b0;

  // Loads: collect the output bits, load ends and control codewords
  bit      load_test = 1'b0;
  bit      load_out               [$];
  int      load_ends              [$];
  ctl_op_e load_ops               [$];
  int      load_op_at             [$];
  int      load_run_busy_ops = 0;
  bit      load_done;
  bit      load_error;

  always @(negedge clk) begin
    if (rst_n && load_test) begin
      if (seg_valid && seg_ready) begin
        for (int k = 0; k < int'(seg_len); k++) load_out.push_back(seg_data[k]);
        if (seg_last) load_ends.push_back(load_out.size());
      end
      if (ctl_valid) begin
        load_ops.push_back(ctl_op);
        load_op_at.push_back(load_out.size());
        if (u_dut.run_busy) load_run_busy_ops++;
      end
      if (done) load_done = 1'b1;
      if (error) load_error = 1'b1;
    end
  end

  always @(negedge clk) begin
    event_t ev;
    if (rst_n && !load_test) begin
      ev = error_event();
      if (seg_valid && seg_ready) begin
        ev.kind = EV_SEG;
        ev.len  = int'(seg_len);
        ev.data = seg_data;
        check_event(ev);
      end
      if (ctl_valid) begin
        ev.kind     = EV_CTL;
        ev.op       = ctl_op;
        ev.data     = 64'(ctl_data);
        ev.entry    = ctl_entry;
        ev.dict_len = ctl_len;
        check_event(ev);
      end
      if (done) begin
        ev.kind = EV_DONE;
        check_event(ev);
      end
      if (error) begin
        ev.kind = EV_ERROR;
        check_event(ev);
      end
      if (parity_error != '0 && !parity_injected)
        fail($sformatf("dictionary parity error %b", parity_error));
      if (flush) ref_abandon();
    end else if (!rst_n_q) begin
      if (nib_ready) fail("nibble ready while in reset");
      if (seg_valid || ctl_valid || done || error) fail("output event while in reset");
    end
    rst_n_q = rst_n;
  end

  // ---------------------------------------------------------------------
  // Stream generation

  localparam int unsigned LAST_ENTRY = DICT_ENTRIES - 1;

  function automatic int random_entry();
    return $urandom_range(0, LAST_ENTRY);
  endfunction

  // Entry numbers 12 to 15 do not exist
  function automatic int random_bad_entry();
    int offset = $urandom_range(0, 3);
    return int'(DICT_ENTRIES) + offset;
  endfunction

  task automatic push_bits(ref bit bits[$], input int unsigned value, input int width);
    for (int k = width - 1; k >= 0; k--) bits.push_back(value[k]);
  endtask

  task automatic push_random(ref bit bits[$], input int width);
    for (int k = 0; k < width; k++) bits.push_back(1'($urandom_range(0, 1)));
  endtask

  task automatic gen_dict(ref bit bits[$], input int entry);
    if (entry < 8) push_bits(bits, entry, 4);
    else push_bits(bits, 4'b1100 | (entry - 8), 4);
  endtask

  task automatic gen_run(ref bit bits[$], input int n);
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, n - 1, 11);
    push_random(bits, 1);
  endtask

  function automatic int pick_run_length();
    int pick = $urandom_range(0, 9);
    case (pick)
      0: return $urandom_range(1, 8);
      1: return 63 + $urandom_range(0, 2);
      2: return 127 + $urandom_range(0, 2);
      3: return 2048;
      4: return $urandom_range(129, 2048);
      default: return $urandom_range(1, 200);
    endcase
  endfunction

  task automatic gen_dict_write(ref bit bits[$], input int entry, input int n);
    push_bits(bits, 4'b1010, 4);
    push_bits(bits, 4'h5, 4);
    push_bits(bits, entry, 4);
    push_bits(bits, n - 1, 5);
    push_random(bits, n);
  endtask

  task automatic gen_control(ref bit bits[$]);
    int opcode = $urandom_range(1, 6);
    push_bits(bits, 4'b1010, 4);
    push_bits(bits, opcode, 4);
    case (opcode)
      1, 6: push_random(bits, 16);
      2, 3: push_random(bits, 32);
      5: begin
        push_bits(bits, random_entry(), 4);
        begin
          int n = $urandom_range(1, 32);
          push_bits(bits, n - 1, 5);
          push_random(bits, n);
        end
      end
      default: ;
    endcase
  endtask

  task automatic gen_illegal(ref bit bits[$]);
    push_bits(bits, 4'b1010, 4);
    if ($urandom_range(0, 1) == 0) begin
      int opcode = $urandom_range(0, 9);
      push_bits(bits, (opcode == 0) ? 0 : opcode + 6, 4);
      push_random(bits, $urandom_range(0, 40));
    end else begin
      push_bits(bits, 4'h5, 4);
      push_bits(bits, random_bad_entry(), 4);
      begin
        int n = $urandom_range(1, 32);
        push_bits(bits, n - 1, 5);
        push_random(bits, n);
      end
    end
  endtask

  // One random codeword; the write and read pair exercises the bypass
  task automatic gen_codeword(ref bit bits[$], input bit allow_long_runs);
    int pick = $urandom_range(0, 99);
    int entry;
    int n;
    if (pick < 25) begin
      gen_dict(bits, random_entry());
    end else if (pick < 40) begin
      n = $urandom_range(1, 32);
      push_bits(bits, 4'b1000, 4);
      push_bits(bits, n - 1, 5);
      push_random(bits, n);
    end else if (pick < 55) begin
      n = pick_run_length();
      if (!allow_long_runs && n > 64) n = $urandom_range(1, 64);
      if (n > 64) long_runs++;
      gen_run(bits, n);
    end else if (pick < 78) begin
      gen_control(bits);
    end else if (pick < 88) begin
      push_bits(bits, 4'b1011, 4);
    end else begin
      entry = random_entry();
      gen_dict_write(bits, entry, $urandom_range(1, 32));
      gen_dict(bits, entry);
      bypass_reads++;
    end
  endtask

  // Pad to whole nibbles with zero trailing bits
  task automatic pad_zero(ref bit bits[$]);
    while (bits.size() % 4 != 0) bits.push_back(1'b0);
  endtask

  // ---------------------------------------------------------------------
  // Drivers

  real seg_ready_chance = 1.0;

  always @(posedge clk) begin
    #1;
    seg_ready <= ($urandom_range(0, 999) < int'(seg_ready_chance * 1000.0));
  end

  task automatic idle_cycles(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Send nibbles; max_gap 0 sends back to back, a negative gap paces one nibble per two cycles
  task automatic send_nibbles(ref bit bits[$], input int first, input int count, input int max_gap,
                              output int stalls);
    int total;
    total  = bits.size() / 4;
    stalls = 0;
    for (int index = first; index < first + count; index++) begin
      if (max_gap > 0) begin
        nib_valid = 1'b0;
        idle_cycles($urandom_range(0, 2) == 0 ? $urandom_range(0, max_gap) : 0);
      end
      nib_valid = 1'b1;
      nib_data  = {bits[4*index], bits[4*index+1], bits[4*index+2], bits[4*index+3]};
      nib_last  = (index == total - 1);
      while (!nib_ready) begin
        stalls++;
        @(posedge clk);
        #1;
      end
      @(posedge clk);
      #1;
      nib_valid = 1'b0;
      nib_last  = 1'b0;
      if (max_gap < 0) idle_cycles(1);
    end
  endtask

  // One frame cut into loads, checked against the expected bits, load ends and controls
  task automatic load_case(input string name, input int bits_per_load, ref bit bits[$],
                           input bit expect_error, ref bit want_out[$], input int want_ops,
                           input int want_beside_run);
    int stalls;
    int cycles;
    $display("load mode: %s", name);
    while (bits.size() % 4 != 0) bits.push_back(1'b0);
    load_test = 1'b1;
    load_out.delete();
    load_ends.delete();
    load_ops.delete();
    load_op_at.delete();
    load_run_busy_ops = 0;
    load_done = 1'b0;
    load_error = 1'b0;
    load_bits = load_bits_t'(bits_per_load);
    pulse_flush();
    send_nibbles(bits, 0, bits.size() / 4, 0, stalls);
    nib_valid = 1'b0;
    nib_last = 1'b0;
    cycles = 0;
    while (!load_done && !load_error) begin
      @(posedge clk);
      #1;
      if (++cycles > RESULT_TIMEOUT) $fatal(1, "TEST FAILED: %s: no done or error", name);
    end
    idle_cycles(4);
    if (load_error != expect_error)
      fail($sformatf("%s: error %0b, expected %0b", name, load_error, expect_error));
    if (!expect_error) begin
      if (load_out != want_out) fail($sformatf("%s: output bits differ", name));
      if (load_ends.size() != want_out.size() / bits_per_load)
        fail($sformatf("%s: %0d load ends for %0d bits", name, load_ends.size(), want_out.size()));
      foreach (load_ends[k])
      if (load_ends[k] != (k + 1) * bits_per_load)
        fail($sformatf("%s: load end at bit %0d", name, load_ends[k]));
      if (load_ops.size() != want_ops)
        fail($sformatf("%s: %0d control codewords, expected %0d", name, load_ops.size(), want_ops));
      if (load_run_busy_ops < want_beside_run)
        fail($sformatf(
             "%s: %0d controls beside a held run, expected %0d",
             name,
             load_run_busy_ops,
             want_beside_run
             ));
    end
    load_test = 1'b0;
    load_bits = '0;
    pulse_flush();
    ref_dict_reset_from_dut();
  endtask

  // The load tests write the dictionary, so the reference takes its contents back
  task automatic ref_dict_reset_from_dut();
    for (int entry = 0; entry < DICT_ENTRIES; entry++) begin
      ref_len[entry]  = u_dut.u_dict.len_r[entry];
      ref_data[entry] = u_dut.u_dict.data_r[entry];
    end
  endtask

  task automatic gen_crc(ref bit bits[$]);
    push_bits(bits, 4'b1010, 4);
    push_bits(bits, 4'h6, 4);
    push_random(bits, 16);
  endtask

  task automatic run_load_tests();
    bit bits  [$];
    bit want  [$];
    bit value;

    // A run across two load ends, each followed by its CRC codeword
    bits.delete();
    want.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 599, 11);
    bits.push_back(1'b1);
    repeat (600) want.push_back(1'b1);
    gen_crc(bits);
    gen_crc(bits);
    push_bits(bits, 4'b1000, 4);
    push_bits(bits, 31, 5);
    for (int k = 0; k < 32; k++) begin
      value = $urandom_range(0, 1);
      bits.push_back(value);
      want.push_back(value);
    end
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 135, 11);
    bits.push_back(1'b0);
    repeat (136) want.push_back(1'b0);
    gen_crc(bits);
    push_bits(bits, 4'b1011, 4);
    load_case("run across two load ends", 256, bits, 1'b0, want, 3, 2);

    // DICT_WRITE and MASK beside a held run, the written entry read right after
    bits.delete();
    want.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 2047, 11);
    bits.push_back(1'b0);
    repeat (2048) want.push_back(1'b0);
    push_bits(bits, 4'b1010, 4);
    push_bits(bits, 4'h5, 4);
    push_bits(bits, 3, 4);
    push_bits(bits, 7, 5);
    for (int k = 0; k < 8; k++) bits.push_back(k % 3 == 0);
    push_bits(bits, 4'b1010, 4);
    push_bits(bits, 4'h1, 4);
    push_random(bits, 16);
    push_bits(bits, 3, 4);
    for (int k = 0; k < 8; k++) want.push_back(k % 3 == 0);
    push_bits(bits, 4'b1000, 4);
    push_bits(bits, 31, 5);
    for (int k = 0; k < 32; k++) begin
      value = $urandom_range(0, 1);
      bits.push_back(value);
      want.push_back(value);
    end
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 4096 - 2048 - 40 - 1, 11);
    bits.push_back(1'b1);
    repeat (4096 - 2048 - 40) want.push_back(1'b1);
    gen_crc(bits);
    load_case("controls beside a held run", 4096, bits, 1'b0, want, 3, 2);

    // Errors
    bits.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 255, 11);
    bits.push_back(1'b0);
    push_bits(bits, 4'b0001, 4);
    load_case("data codeword instead of the CRC", 256, bits, 1'b1, want, 0, 0);

    bits.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 255, 11);
    bits.push_back(1'b0);
    push_bits(bits, 4'b1011, 4);
    gen_crc(bits);
    load_case("PAD before the CRC", 256, bits, 1'b1, want, 0, 0);

    bits.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 99, 11);
    bits.push_back(1'b0);
    gen_crc(bits);
    load_case("CRC before the load end", 256, bits, 1'b1, want, 0, 0);

    bits.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 99, 11);
    bits.push_back(1'b0);
    load_case("payload ends in mid-load", 256, bits, 1'b1, want, 0, 0);

    bits.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 239, 11);
    bits.push_back(1'b0);
    push_bits(bits, 4'b1000, 4);
    push_bits(bits, 31, 5);
    push_random(bits, 32);
    load_case("literal overflows the load", 256, bits, 1'b1, want, 0, 0);

    bits.delete();
    push_bits(bits, 4'b1010, 4);
    push_bits(bits, 4'h2, 4);
    push_random(bits, 32);
    load_case("EXPECT_LO in a frame of loads", 256, bits, 1'b1, want, 0, 0);

    bits.delete();
    push_bits(bits, 4'b1001, 4);
    push_bits(bits, 255, 11);
    bits.push_back(1'b0);
    load_case("CRC missing at the end", 256, bits, 1'b1, want, 0, 0);
  endtask

  task automatic wait_result();
    int cycles = 0;
    while (!frame_result_seen) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > RESULT_TIMEOUT) $fatal(1, "TEST FAILED: no done or error for the frame");
    end
  endtask

  task automatic pulse_flush();
    flush = 1'b1;
    @(posedge clk);
    #1;
    flush = 1'b0;
  endtask

  // Commit staged dictionary writes through the port, as at a CONTROL commit
  task automatic commit_staged();
    foreach (staged_writes[k]) begin
      dict_write = 1'b1;
      dict_entry = staged_writes[k].entry;
      dict_len = staged_writes[k].dict_len;
      dict_data = staged_writes[k].data[31:0];
      ref_len[dict_entry] = dict_len;
      ref_data[dict_entry] = dict_data;
      @(posedge clk);
      #1;
    end
    dict_write = 1'b0;
    staged_writes.delete();
  endtask

  // Build and run one frame of the given kind
  task automatic run_frame(frame_kind_e kind);
    bit bits[$];
    int count;
    int stalls;
    int cut;
    int max_gap;
    bit direct;

    direct = 1'($urandom_range(0, 1));
    max_gap = $urandom_range(0, 3);
    seg_ready_chance = ($urandom_range(0, 2) == 0) ? 1.0 : 0.2 + 0.1 * $urandom_range(0, 7);
    frame_count[kind]++;
    count = $urandom_range(1, 30);

    case (kind)
      FRAME_TRAILING_BAD: begin
        repeat (count) gen_codeword(bits, 1'b1);
        if (bits.size() % 4 == 0) begin
          push_bits(bits, 4'b1000, 4);
          push_bits(bits, 0, 5);
          push_random(bits, 1);
        end
        bits.push_back(1'b1);
        while (bits.size() % 4 != 0) push_random(bits, 1);
      end
      FRAME_ILLEGAL: begin
        repeat (count) gen_codeword(bits, 1'b1);
        gen_illegal(bits);
        repeat ($urandom_range(0, 5)) gen_codeword(bits, 1'b1);
        pad_zero(bits);
      end
      FRAME_TRUNCATED: begin
        bit tail[$];
        repeat (count) gen_codeword(bits, 1'b1);
        case ($urandom_range(
            0, 3
        ))
          0: begin
            push_bits(tail, 4'b1000, 4);
            push_bits(tail, 31, 5);
            push_random(tail, 32);
          end
          1: gen_dict_write(tail, random_entry(), 32);
          2: gen_run(tail, pick_run_length());
          default: begin
            push_bits(tail, 4'b1010, 4);
            push_bits(tail, 4'h2, 4);
            push_random(tail, 32);
          end
        endcase
        cut = $urandom_range(1, tail.size() - 1);
        for (int k = 0; k < cut; k++) bits.push_back(tail[k]);
        pad_zero(bits);
      end
      FRAME_FLUSH_RUN: begin
        repeat ($urandom_range(0, 3)) gen_codeword(bits, 1'b1);
        gen_run(bits, $urandom_range(300, 2048));
        repeat (count) gen_codeword(bits, 1'b1);
        pad_zero(bits);
      end
      default: begin
        repeat (count) gen_codeword(bits, 1'b1);
        pad_zero(bits);
      end
    endcase

    dict_direct = direct;
    ref_start(direct, bits);
    frame_result_seen  = 1'b0;
    frame_result_error = 1'b0;
    run_segments_seen  = 0;

    case (kind)
      FRAME_FLUSH_CODEWORD: begin
        // Stop part way through a codeword and flush
        cut = $urandom_range(1, bits.size() / 4);
        send_nibbles(bits, 0, cut, max_gap, stalls);
        idle_cycles($urandom_range(0, 4));
        pulse_flush();
        if (frame_result_seen && cut != bits.size() / 4) fail("frame ended before its last nibble");
        ref_abandon();
        staged_writes.delete();
      end

      FRAME_FLUSH_RUN: begin
        // Flush while the run is being emitted under backpressure
        seg_ready_chance = 0.5;
        send_nibbles(bits, 0, bits.size() / 4, max_gap, stalls);
        begin
          int cycles = 0;
          while (run_segments_seen < 2 && !frame_result_seen && cycles < RESULT_TIMEOUT) begin
            @(posedge clk);
            #1;
            cycles++;
          end
        end
        pulse_flush();
        ref_abandon();
        staged_writes.delete();
      end

      FRAME_RESET: begin
        // Reset in mid-frame; the next frame starts in the first cycle after it
        cut = $urandom_range(1, bits.size() / 4);
        send_nibbles(bits, 0, cut, max_gap, stalls);
        rst_n = 1'b0;
        idle_cycles($urandom_range(1, 3));
        ref_abandon();
        ref_dict_reset();
        staged_writes.delete();
        rst_n = 1'b1;
      end

      default: begin
        send_nibbles(bits, 0, bits.size() / 4, max_gap, stalls);
        wait_result();
        if (kind == FRAME_NORMAL && frame_result_error) fail("good frame ended in an error");
        if (frame_result_error) begin
          staged_writes.delete();
          idle_cycles($urandom_range(0, 3));
          pulse_flush();
        end else begin
          commit_staged();
        end
      end
    endcase
  endtask

  // Random writes through the staged port between frames
  task automatic random_port_write();
    dict_write = 1'b1;
    dict_entry = 4'(random_entry());
    dict_len = 5'($urandom_range(0, 31));
    dict_data = $urandom() & 32'(low_ones(int'(dict_len) + 1));
    ref_len[dict_entry] = dict_len;
    ref_data[dict_entry] = dict_data;
    @(posedge clk);
    #1;
    dict_write = 1'b0;
  endtask

  // Continuous stream at one nibble per two cycles; runs leave time through PADs
  task automatic run_no_stall();
    bit bits[$];
    int stalls;
    int n;
    int pads;
    for (int k = 0; k < NO_STALL_CODEWORDS; k++) begin
      if ($urandom_range(0, 9) == 0) begin
        n = pick_run_length();
        gen_run(bits, n);
        pads = ((2 * ((n + SEG_BITS - 1) / SEG_BITS)) + 3) / 4 + 1;
        repeat (pads) push_bits(bits, 4'b1011, 4);
      end else begin
        gen_codeword(bits, 1'b0);
      end
    end
    pad_zero(bits);
    seg_ready_chance = 1.0;
    dict_direct = 1'b1;
    ref_start(1'b1, bits);
    frame_result_seen = 1'b0;
    send_nibbles(bits, 0, bits.size() / 4, -1, stalls);
    wait_result();
    if (frame_result_error) fail("no-stall frame ended in an error");
    $display("no-stall stream: %0d nibbles, %0d stalled cycles", bits.size() / 4, stalls);
    if (stalls != 0) fail($sformatf("decoder stalled a continuous stream for %0d cycles", stalls));
  endtask

  initial begin
    bit          bits   [$];
    int          stalls;
    int          pick;
    frame_kind_e kind;
    frame_kind_e name;
    $display("tb_cwdec: seed %0d, %0d random frames", SEED_CWDEC_STREAMS, RANDOM_FRAMES);
    void'($urandom(SEED_CWDEC_STREAMS));
    rst_n       = 1'b0;
    flush       = 1'b0;
    dict_direct = 1'b1;
    load_bits   = '0;
    nib_valid   = 1'b0;
    nib_data    = '0;
    nib_last    = 1'b0;
    dict_write  = 1'b0;
    dict_entry  = '0;
    dict_len    = '0;
    dict_data   = '0;
    ref_active  = 1'b0;
    ref_dict_reset();
    idle_cycles(4);
    rst_n = 1'b1;

    // Reset contents of every entry, read in the first cycle after reset
    for (int entry = 0; entry < DICT_ENTRIES; entry++) gen_dict(bits, entry);
    ref_start(1'b1, bits);
    frame_result_seen = 1'b0;
    send_nibbles(bits, 0, bits.size() / 4, 0, stalls);
    wait_result();
    if (frame_result_error) fail("reset dictionary frame ended in an error");
    $display("reset dictionary checked");

    run_no_stall();

    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      pick = $urandom_range(0, 99);
      if (pick < 50) kind = FRAME_NORMAL;
      else if (pick < 58) kind = FRAME_TRAILING_BAD;
      else if (pick < 66) kind = FRAME_ILLEGAL;
      else if (pick < 76) kind = FRAME_TRUNCATED;
      else if (pick < 85) kind = FRAME_FLUSH_CODEWORD;
      else if (pick < 95) kind = FRAME_FLUSH_RUN;
      else kind = FRAME_RESET;
      run_frame(kind);
      if ($urandom_range(0, 9) == 0) random_port_write();
      if (kind != FRAME_RESET) idle_cycles($urandom_range(0, 3));
      if ((frame + 1) % 250 == 0)
        $display(
            "frame %0d: %0d segments (%0d bits), %0d controls, %0d done, %0d errors",
            frame + 1,
            segments_checked,
            bits_checked,
            controls_checked,
            dones,
            error_results
        );
    end

    run_no_stall();
    run_load_tests();

    // Flip one stored bit of each entry in turn; only that entry may flag it
    parity_injected = 1'b1;
    for (int entry = 0; entry < DICT_ENTRIES; entry++) begin
      u_dut.u_dict.data_r[entry] = u_dut.u_dict.data_r[entry] ^ (32'd1 << $urandom_range(0, 31));
      idle_cycles(2);
      if (parity_error != (DICT_ENTRIES'(1) << entry))
        fail($sformatf("parity flags %b after a flip in entry %0d", parity_error, entry));
      rst_n = 1'b0;
      idle_cycles(2);
      rst_n = 1'b1;
      idle_cycles(1);
      if (parity_error != '0) fail("parity flags left after a reset");
    end
    parity_injected = 1'b0;
    ref_dict_reset();
    $display("parity check: a flipped bit is flagged in each of the %0d entries", DICT_ENTRIES);

    $display(
        "segments %0d, bits %0d, controls %0d, done %0d, error %0d, bypass reads %0d, long runs %0d",
        segments_checked, bits_checked, controls_checked, dones, error_results, bypass_reads,
        long_runs);
    for (int index = 0; index < FRAME_KINDS; index++) begin
      name = frame_kind_e'(index);
      $display("frames %-22s %0d", name.name(), frame_count[index]);
      if (frame_count[index] == 0) fail($sformatf("no frame of kind %s", name.name()));
    end
    if (error_results == 0 || dones == 0 || bypass_reads == 0 || long_runs == 0)
      fail("a result kind was never exercised");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
