// TAP bus-functional model

class tb_jtag_bfm;

  virtual tb_jtag_if vif;
  int expect_word;
  int state_visits[16];
  bit trst_in_high_phase;

  // Network tests count pin mismatches and fail at their end
  bit count_mismatches;
  int mismatch_count;

  // Set while a forced update cell makes the network differ from the model
  bit ijtag_pins_off;

  function new(virtual tb_jtag_if vif);
    this.vif = vif;
  endfunction

  // Bring up the pins, then assert TRST with a real falling edge
  task init(input logic [31:0] idcode);
    vif.tck = 1'b0;
    vif.tms = 1'b1;
    vif.tdi = 1'b0;
    vif.trst_n = 1'b1;
    #1;
    vif.trst_n = 1'b0;
    vif.trst_time = $realtime;
    vif.edge_check_on = 1'b0;
    vif.cycle_count = 0;
    sc_tap_model_init(int'(idcode));
    expect_word = sc_tap_model_expect();
  endtask

  // Release TRST and start checking TDO edges
  task release_trst();
    #(TCK_PERIOD / 4);
    vif.trst_time = $realtime;
    vif.trst_n = 1'b1;
    #(TCK_PERIOD / 4);
    vif.edge_check_on = 1'b1;
  endtask

  // Pulse TRST while TCK is low
  task trst_pulse(input realtime width);
    vif.trst_time = $realtime;
    vif.trst_n = 1'b0;
    sc_tap_model_trst();
    expect_word = sc_tap_model_expect();
    #(width);
    vif.trst_time = $realtime;
    vif.trst_n = 1'b1;
    #(TCK_PERIOD / 4);
  endtask

  // Report a pin that differs from the model
  function void pin_mismatch(input string name, input logic seen, input bit expected);
    if (!count_mismatches)
      $fatal(
          1,
          "cycle %0d in %s (ir %02h): %s is %b, model %b",
          vif.cycle_count,
          state_name(
              sc_tap_model_state()
          ),
          sc_tap_model_ir(),
          name,
          seen,
          expected
      );
    if (mismatch_count < 20)
      $display(
          "  MISMATCH cycle %0d in %s (ir %02h): %s is %b, model %b",
          vif.cycle_count,
          state_name(
              sc_tap_model_state()
          ),
          sc_tap_model_ir(),
          name,
          seen,
          expected
      );
    mismatch_count++;
  endfunction

  // Compare one pin with the model
  function void check_pin(input string name, input logic seen, input int mask);
    bit expected;
    expected = (expect_word & mask) != 0;
    if (seen !== expected) pin_mismatch(name, seen, expected);
  endfunction

  // Compare the pins with the model just before the rising edge
  function void check_pins();
    check_pin("o_tdo_en", vif.tdo_en, EXP_TDO_EN);
    if ((expect_word & EXP_TDO_EN) != 0 && (expect_word & EXP_TDO_KNOWN) != 0)
      check_pin("o_tdo", vif.tdo, EXP_TDO);
    check_pin("o_bsr_capture", vif.bsr_capture, EXP_BSR_CAPTURE);
    check_pin("o_bsr_shift", vif.bsr_shift, EXP_BSR_SHIFT);
    check_pin("o_bsr_update", vif.bsr_update, EXP_BSR_UPDATE);
    check_pin("o_bsr_extest", vif.bsr_extest, EXP_BSR_EXTEST);
    if (!ijtag_pins_off) check_ijtag_pins();
  endfunction

  // Network port pins: selects, shared enables, reset, and scan data into selected ports
  function void check_ijtag_pins();
    int word;
    int scan_in;
    word = sc_tap_model_ijtag_expect();
    scan_in = sc_tap_model_ijtag_si(int'(vif.tdi));
    for (int k = 0; k < sc_ijtag_pkg::IJTAG_PORT_COUNT; k++) begin
      if (vif.ijtag_sel[k] !== word[k])
        pin_mismatch($sformatf("o_ijtag_sel[%0d]", k), vif.ijtag_sel[k], word[k]);
      if (word[k] && vif.ijtag_si[k] !== scan_in[k])
        pin_mismatch($sformatf("o_ijtag_si[%0d]", k), vif.ijtag_si[k], scan_in[k]);
    end
    if (vif.ijtag_capture !== ((word & EXP_IJTAG_CAPTURE) != 0))
      pin_mismatch("o_ijtag_capture", vif.ijtag_capture, (word & EXP_IJTAG_CAPTURE) != 0);
    if (vif.ijtag_shift !== ((word & EXP_IJTAG_SHIFT) != 0))
      pin_mismatch("o_ijtag_shift", vif.ijtag_shift, (word & EXP_IJTAG_SHIFT) != 0);
    if (vif.ijtag_update !== ((word & EXP_IJTAG_UPDATE) != 0))
      pin_mismatch("o_ijtag_update", vif.ijtag_update, (word & EXP_IJTAG_UPDATE) != 0);
    if (vif.trst_n === 1'b1 && vif.ijtag_reset !== ((word & EXP_IJTAG_RESET) != 0))
      pin_mismatch("o_ijtag_reset", vif.ijtag_reset, (word & EXP_IJTAG_RESET) != 0);
  endfunction

  // Run one TCK period that starts and ends with TCK low
  task cycle(input bit tms_value, input bit tdi_value, output bit tdo_value);
    #(TCK_PERIOD / 8);
    vif.tms = tms_value;
    vif.tdi = tdi_value;
    #(TCK_PERIOD / 4);

    // Sample TDO and check every pin against the model
    tdo_value = vif.tdo;
    check_pins();
    #(TCK_PERIOD / 8);

    // Rising edge, with TRST in the high phase when asked for
    vif.tck = 1'b1;
    sc_tap_model_rise(int'(tms_value), int'(tdi_value));
    state_visits[sc_tap_model_state()]++;
    if (trst_in_high_phase) begin
      #(TCK_PERIOD / 8);
      vif.trst_time = $realtime;
      vif.trst_n = 1'b0;
      sc_tap_model_trst();
      #(TCK_PERIOD / 4);
      vif.trst_time = $realtime;
      vif.trst_n = 1'b1;
      #(TCK_PERIOD / 8);
      trst_in_high_phase = 1'b0;
    end else begin
      #(TCK_PERIOD / 2);
    end

    // Falling edge
    vif.fall_time = $realtime;
    vif.tck = 1'b0;
    sc_tap_model_fall(int'(vif.bsr_tdo));
    expect_word = sc_tap_model_expect();
    vif.cycle_count++;
  endtask

  task clock(input bit tms_value);
    bit unused;
    cycle(tms_value, 1'b0, unused);
  endtask

  // Five TCK with TMS high
  task tms_reset();
    repeat (5) clock(1'b1);
  endtask

  // Stay in Run-Test/Idle
  task idle(input int cycles);
    repeat (cycles) clock(1'b0);
  endtask

  // Find the shortest TMS path to a state
  function void path_to(input int target, output bit path[$]);
    int distance[16];
    int previous[16];
    bit via_tms [16];
    int frontier[ $];
    int start;
    int node;
    int next;
    start = sc_tap_model_state();
    foreach (distance[i]) distance[i] = -1;
    distance[start] = 0;
    frontier.push_back(start);
    while (frontier.size() > 0) begin
      node = frontier.pop_front();
      for (int value = 0; value < 2; value++) begin
        next = sc_tap_model_next_state(node, value);
        if (distance[next] < 0) begin
          distance[next] = distance[node] + 1;
          previous[next] = node;
          via_tms[next]  = bit'(value);
          frontier.push_back(next);
        end
      end
    end
    path.delete();
    node = target;
    while (node != start) begin
      path.push_front(via_tms[node]);
      node = previous[node];
    end
  endfunction

  // Walk to a state by the shortest path
  task goto_state(input int target);
    bit path[$];
    path_to(target, path);
    foreach (path[i]) clock(path[i]);
    if (sc_tap_model_state() != target) $fatal(1, "model did not reach %s", state_name(target));
  endtask

  // Shift bits in Shift-xR, leaving on the last bit unless told to stay
  task shift_bits(input int length, input dr_t data_in, output dr_t data_out,
                  input bit leave = 1'b1);
    bit out_bit;
    data_out = '0;
    for (int i = 0; i < length; i++) begin
      cycle(leave && i == length - 1, data_in[i], out_bit);
      data_out[i] = out_bit;
    end
  endtask

  // Load an instruction, ending in Run-Test/Idle
  task scan_ir(input logic [IR_WIDTH-1:0] instruction, output logic [IR_WIDTH-1:0] captured);
    dr_t data_out;
    goto_state(TAP_SHIFT_IR);
    shift_bits(IR_WIDTH, dr_t'(instruction), data_out);
    captured = data_out[IR_WIDTH-1:0];
    clock(1'b1);
    clock(1'b0);
    if (captured !== IR_CAPTURE) $fatal(1, "IR capture %02h, expected %02h", captured, IR_CAPTURE);
  endtask

  // Load an instruction unless it is already current
  task select_ir(input logic [IR_WIDTH-1:0] instruction);
    logic [IR_WIDTH-1:0] captured;
    if (sc_tap_model_ir() != int'(instruction)) scan_ir(instruction, captured);
  endtask

  // Scan a data register, ending in Run-Test/Idle
  task scan_dr(input int length, input dr_t data_in, output dr_t data_out);
    goto_state(TAP_SHIFT_DR);
    shift_bits(length, data_in, data_out);
    clock(1'b1);
    clock(1'b0);
  endtask

  // Scan a data register with a pause half way
  task scan_dr_paused(input int length, input dr_t data_in, output dr_t data_out);
    int  first;
    dr_t part;
    first = length / 2;
    goto_state(TAP_SHIFT_DR);
    shift_bits(first, data_in, part);
    data_out = part;
    clock(1'b0);
    clock(1'b0);
    clock(1'b1);
    clock(1'b0);
    shift_bits(length - first, data_in >> first, part);
    data_out = data_out | (part << first);
    clock(1'b1);
    clock(1'b0);
  endtask

  // Predict the next capture of a private register
  function void expect_capture(input dr_t value, input dr_t care);
    sc_tap_model_set_capture(value[STATUS_DR_WIDTH-1:0], care[STATUS_DR_WIDTH-1:0]);
  endfunction

endclass
