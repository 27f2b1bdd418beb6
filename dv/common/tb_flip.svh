// Flip mechanics of the fault-injection campaigns

// Included at the top of a flip module, which defines FLIP_BITS, NUM_TARGETS,
// the macro FLIP_DUT naming its sc_top instance, and the task target that
// lists the registers with the row macros below.

// Invert one bit of a stored register by a write from the testbench, which the
// register keeps until its next update. A force and release in the same step
// does the same in Verilator, but every forced register then costs a
// multiplexer in each evaluation and the campaign runs three times slower.
`define TB_FLIP(REG, BIT) \
        old_value = FLIP_BITS'(REG); \
        new_value = old_value ^ (FLIP_BITS'(1) << (BIT)); \
        REG = type(REG)'(new_value[$bits(REG)-1:0]); \
        read_value = FLIP_BITS'(REG);

// A whole register as one target
`define TB_FLIP_REG(INDEX, PART, NAME, REG) \
      INDEX: begin \
        part  = PART; \
        name  = NAME; \
        width = $bits(REG); \
        if (apply) begin \
          `TB_FLIP(REG, bit_index) \
        end \
      end

// WIDTH bits of a register from bit LOW as one target
`define TB_FLIP_FIELD(INDEX, PART, NAME, REG, LOW, WIDTH) \
      INDEX: begin \
        part  = PART; \
        name  = NAME; \
        width = WIDTH; \
        if (apply) begin \
          `TB_FLIP(REG, (LOW) + bit_index) \
        end \
      end

  logic [FLIP_BITS-1:0] old_value;
  logic [FLIP_BITS-1:0] new_value;
  logic [FLIP_BITS-1:0] read_value;

  // Flip one bit and check that the register took it
  task automatic flip(input int index, input int bit_index);
    string part;
    string name;
    int width;
    target(index, 1'b1, bit_index, part, name, width);
    if (read_value !== new_value)
      $fatal(1, "flip: %s bit %0d reads %h after the flip, expected %h (was %h)", name, bit_index,
             read_value, new_value, old_value);
  endtask

  // Flip with the assertions off and the alarm check told of it
  task automatic inject(input int index, input int bit_index);
    $assertoff;
    `FLIP_DUT.u_fault_check.fault_injected = 1'b1;
    flip(index, bit_index);
  endtask

  function automatic int count();
    return NUM_TARGETS;
  endfunction

  // Index of the target with this name
  task automatic find(input string name, output int index);
    string part;
    string target_name;
    int width;
    for (int i = 0; i < NUM_TARGETS; i++) begin
      target(i, 1'b0, 0, part, target_name, width);
      if (target_name == name) begin
        index = i;
        return;
      end
    end
    $fatal(1, "campaign: no target %s", name);
  endtask

  // Target, bit and cycle of a flip from the flip's own stream of the seed
  task automatic draw(input string seed_name, input int flip_index, input int cycles,
                      output tb_flip_pkg::flip_draw drawn);
    tb_flip_pkg::random_stream random;
    random = new({seed_name, "/flip"}, longint'(flip_index));
    drawn = new();
    drawn.flip = flip_index;
    drawn.index = random.below(NUM_TARGETS);
    target(drawn.index, 1'b0, 0, drawn.part, drawn.name, drawn.width);
    drawn.bit_index = random.below(drawn.width);
    drawn.offset = random.below(cycles);
  endtask
