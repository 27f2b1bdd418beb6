// Fuse box on the memory BIST fuse port

module tb_mbist_fuse_box
  import sc_mbist_pkg::*;
#(
    // Word read at an address past the record
    parameter fuse_word_t BEYOND_RECORD = '0
) (
    input logic i_clk,
    input logic i_por_n,

    // Record and the cycles before each answer, set by the testbench
    input int i_words[FUSE_WORDS],
    input int i_wait,

    // Read port
    input  logic       i_req,
    input  fuse_addr_t i_addr,
    output logic       o_valid = 1'b0,
    output fuse_word_t o_rdata = '0
);

  int count = 0;

  // Answer each request after the wait, one word per request
  always_ff @(posedge i_clk) begin
    o_valid <= 1'b0;
    if (!i_por_n) begin
      count <= 0;
    end else if (i_req && !o_valid) begin
      if (count >= i_wait) begin
        o_valid <= 1'b1;
        o_rdata <= int'(i_addr) < FUSE_WORDS ? fuse_word_t'(i_words[i_addr]) : BEYOND_RECORD;
        count   <= 0;
      end else begin
        count <= count + 1;
      end
    end
  end

  // One cycle per answer
  a_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_por_n) o_valid |=> !o_valid)
  else $fatal(1, "tb_mbist_fuse_box: answer held for two cycles");

endmodule
