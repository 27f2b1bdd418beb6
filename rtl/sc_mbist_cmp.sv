// Memory BIST read compare and fail log

module sc_mbist_cmp
  import sc_mbist_pkg::*;
#(
    parameter int unsigned LATENCY = READ_LATENCY
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input logic                      i_expect_valid,
    input expect_t                   i_expect,
    input logic                      i_end_valid,
    input mem_index_t                i_end_mem,
    input mem_data_t  [NUM_MEMS-1:0] i_rdata,

    output logic                       o_fail_valid,
    output fail_word_t                 o_fail,
    output logic                       o_end_valid,
    output mem_index_t                 o_end_mem,
    output fail_count_t [NUM_MEMS-1:0] o_fail_count,
    output logic                       o_first_fail_valid,
    output fail_word_t                 o_first_fail,
    output logic                       o_idle
);

  localparam fail_count_t COUNT_MAX = '1;

  // Data bits of each memory
  function automatic mem_data_t width_mask(mem_index_t mem);
    mem_data_t mask;
    mask = '0;
    for (int unsigned b = 0; b < MEM_DATA_WIDTH; b++) begin
      mask[b] = b < 32'(GEOMETRY[mem].width);
    end
    return mask;
  endfunction

  logic        [ LATENCY-1:0] valid_r;
  logic        [ LATENCY-1:0] valid_nxt;
  expect_t     [ LATENCY-1:0] expect_r;
  expect_t     [ LATENCY-1:0] expect_nxt;
  logic        [ LATENCY-1:0] end_r;
  logic        [ LATENCY-1:0] end_nxt;
  mem_index_t  [ LATENCY-1:0] end_mem_r;
  mem_index_t  [ LATENCY-1:0] end_mem_nxt;
  logic                       end_out_r;
  mem_index_t                 end_out_mem_r;
  mem_index_t                 end_out_mem_nxt;
  logic                       fail_valid_r;
  logic                       fail_valid_nxt;
  fail_word_t                 fail_r;
  fail_word_t                 fail_nxt;
  fail_count_t [NUM_MEMS-1:0] count_r;
  fail_count_t [NUM_MEMS-1:0] count_nxt;
  logic                       first_valid_r;
  logic                       first_valid_nxt;
  fail_word_t                 first_r;
  fail_word_t                 first_nxt;

  mem_data_t   [NUM_MEMS-1:0] width_masks;
  expect_t                    compare_expect;
  mem_data_t                  compare_data;
  mem_data_t                  compare_mask;
  logic                       compare_fail;
  fail_word_t                 compare_word;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_width
    assign width_masks[m] = width_mask(mem_index_t'(m));
  end

  // Delay the expected word and the memory-end marker to the read data
  always_comb begin
    valid_nxt[0]   = i_expect_valid;
    expect_nxt[0]  = i_expect;
    end_nxt[0]     = i_end_valid;
    end_mem_nxt[0] = i_end_mem;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      valid_nxt[stage]   = valid_r[stage-1];
      expect_nxt[stage]  = expect_r[stage-1];
      end_nxt[stage]     = end_r[stage-1];
      end_mem_nxt[stage] = end_mem_r[stage-1];
    end
  end

  // Compare the read data of the addressed memory
  assign compare_expect = expect_r[LATENCY-1];
  assign compare_data = i_rdata[compare_expect.mem];
  assign compare_mask = (compare_data ^ compare_expect.data) & width_masks[compare_expect.mem];
  assign compare_fail = valid_r[LATENCY-1] && (compare_mask != '0);
  assign compare_word = '{
          mem: compare_expect.mem,
          row: compare_expect.row,
          col: compare_expect.col,
          mask: compare_mask,
          element: compare_expect.element,
          op: compare_expect.op
      };

  // Register the fail word, and the marker beside it
  assign fail_valid_nxt = compare_fail;
  assign fail_nxt = compare_fail ? compare_word : fail_r;
  assign end_out_mem_nxt = end_r[LATENCY-1] ? end_mem_r[LATENCY-1] : end_out_mem_r;

  // Count failing reads and keep the first since the clear. A clear in the
  // cycle of a compare wins, so that word belongs to the run before it.
  always_comb begin
    count_nxt = count_r;
    first_valid_nxt = first_valid_r;
    first_nxt = first_r;
    if (i_clear) begin
      count_nxt = '0;
      first_valid_nxt = 1'b0;
      first_nxt = '0;
    end else if (compare_fail) begin
      if (count_r[compare_expect.mem] != COUNT_MAX) begin
        count_nxt[compare_expect.mem] = count_r[compare_expect.mem] + 1'b1;
      end
      if (!first_valid_r) begin
        first_valid_nxt = 1'b1;
        first_nxt = compare_word;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      end_r         <= '0;
      end_out_r     <= 1'b0;
      end_out_mem_r <= '0;
      fail_valid_r  <= 1'b0;
      fail_r        <= '0;
      count_r       <= '0;
      first_valid_r <= 1'b0;
      first_r       <= '0;
    end else begin
      valid_r       <= valid_nxt;
      end_r         <= end_nxt;
      end_out_r     <= end_r[LATENCY-1];
      end_out_mem_r <= end_out_mem_nxt;
      fail_valid_r  <= fail_valid_nxt;
      fail_r        <= fail_nxt;
      count_r       <= count_nxt;
      first_valid_r <= first_valid_nxt;
      first_r       <= first_nxt;
    end
  end

  // Expected words and marker memories are data, qualified by their valid bits
  always_ff @(posedge i_clk) begin
    expect_r  <= expect_nxt;
    end_mem_r <= end_mem_nxt;
  end

  assign o_fail_valid = fail_valid_r;
  assign o_fail = fail_r;
  assign o_fail_count = count_r;
  assign o_first_fail_valid = first_valid_r;
  assign o_first_fail = first_r;
  assign o_end_valid = end_out_r;
  assign o_end_mem = end_out_mem_r;
  // A marker at the output is taken in this cycle, so it does not hold off idle
  assign o_idle = (valid_r == '0) && !fail_valid_r && (end_r == '0);

`ifndef SYNTHESIS
  initial begin
    if (LATENCY < 1) $fatal(1, "LATENCY must be at least 1");
  end

  // A fail word has a failing bit, and none above the memory width
  a_fail_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_valid_r |-> fail_r.mask != '0 && (fail_r.mask & ~width_masks[fail_r.mem]) == '0)
  else $error("fail word without a failing bit or with bits above the width");

  // Every fail word comes from an expected read
  a_fail_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compare_fail |-> $past(
      i_expect_valid, LATENCY
  ))
  else $error("compare without an expected read");

  // A marker leaves with the fail word of its own memory
  a_end_with_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_out_r && fail_valid_r |-> fail_r.mem == end_out_mem_r)
  else $error("memory-end marker beside a fail word of another memory");

  // The first fail holds until the clear
  a_first_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_valid_r && !i_clear |=> first_valid_r && $stable(
      first_r
  ))
  else $error("first fail record changed without a clear");

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_count_check
    // Counts step by one and saturate
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> (count_r[m] == $past(
        count_r[m]
    )) || (count_r[m] == $past(
        count_r[m]
    ) + 1'b1 && $past(
        count_r[m]
    ) != COUNT_MAX))
    else $error("fail count %0d stepped by more than one or wrapped", m);
  end
`endif

endmodule
