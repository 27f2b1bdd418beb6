// Planted flips of the March sequencer flops

// Invert one bit of a sequencer flop by a write from the testbench, which the
// flop keeps until its next update, as a single-event upset would. GROUP is
// the parity group that must report it.
`define SEQ_TARGET(INDEX, PATH, GROUP) \
      INDEX: begin \
        name  = `"PATH`"; \
        width = $bits(tb_mbist_seq.dut.PATH); \
        group = '0; \
        group.GROUP = 1'b1; \
        if (apply) begin \
          old_value = 256'(tb_mbist_seq.dut.PATH); \
          new_value = old_value ^ (256'h1 << bit_index); \
          tb_mbist_seq.dut.PATH = \
              type(tb_mbist_seq.dut.PATH)'(new_value[$bits(tb_mbist_seq.dut.PATH)-1:0]); \
        end \
      end

module tb_mbist_seq_flip;
  import sc_mbist_seq_pkg::*;

  localparam int TARGETS = 39;

  logic [255:0] old_value;
  logic [255:0] new_value;

  // Name, width and parity group of a target, and its flip when apply is set
  task automatic target(input int index, input bit apply, input int bit_index, output string name,
                        output int width, output seq_parity_t group);
    name  = "";
    width = 0;
    group = '0;
    case (index)
      `SEQ_TARGET(0, req_r.enable, request)
      `SEQ_TARGET(1, req_r.write, request)
      `SEQ_TARGET(2, req_r.addr, request)
      `SEQ_TARGET(3, req_r.data, request)
      `SEQ_TARGET(4, op_r, step)
      `SEQ_TARGET(5, element_r, step)
      `SEQ_TARGET(6, pause_left_r, step)
      `SEQ_TARGET(7, mem_first_r, step)
      `SEQ_TARGET(8, mem_start_r, step)
      `SEQ_TARGET(9, mem_end_r, step)
      `SEQ_TARGET(10, last_r, step)
      `SEQ_TARGET(11, expect_valid_r, step)
      `SEQ_TARGET(12, elem_r, element)
      `SEQ_TARGET(13, next_elem_r, element)
      `SEQ_TARGET(14, next_element_r, element)
      `SEQ_TARGET(15, has_next_r, element)
      `SEQ_TARGET(16, down_r, element)
      `SEQ_TARGET(17, row_r, address)
      `SEQ_TARGET(18, col_r, address)
      `SEQ_TARGET(19, row_last_r, address)
      `SEQ_TARGET(20, col_last_r, address)
      `SEQ_TARGET(21, state_r, run)
      `SEQ_TARGET(22, mem_r, run)
      `SEQ_TARGET(23, remaining_r, run)
      `SEQ_TARGET(24, select_r, run)
      `SEQ_TARGET(25, mem_out_r, run)
      `SEQ_TARGET(26, busy_r, run)
      `SEQ_TARGET(27, done_r, run)
      `SEQ_TARGET(28, expect_mem_r, expected)
      `SEQ_TARGET(29, expect_row_r, expected)
      `SEQ_TARGET(30, expect_col_r, expected)
      `SEQ_TARGET(31, expect_element_r, expected)
      `SEQ_TARGET(32, expect_op_r, expected)
      `SEQ_TARGET(33, parity_r.request, request)
      `SEQ_TARGET(34, parity_r.step, step)
      `SEQ_TARGET(35, parity_r.element, element)
      `SEQ_TARGET(36, parity_r.address, address)
      `SEQ_TARGET(37, parity_r.run, run)
      `SEQ_TARGET(38, parity_r.expected, expected)
      default: $fatal(1, "TEST FAILED: no flip target %0d", index);
    endcase
  endtask

endmodule
