// Codeword dictionary with parity

module sc_cwdec_dict
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write port
    input logic                       i_write,
    input logic [DICT_INDEX_BITS-1:0] i_write_entry,
    input logic [   LIT_LEN_BITS-1:0] i_write_len,
    input logic [      DICT_WORD-1:0] i_write_data,

    // Read port
    input  logic [DICT_INDEX_BITS-1:0] i_read_entry,
    output logic [   LIT_LEN_BITS-1:0] o_read_len,
    output logic [      DICT_WORD-1:0] o_read_data,

    output logic [DICT_ENTRIES-1:0] o_parity_error
);

  typedef logic [LIT_LEN_BITS-1:0] entry_len_t;
  typedef logic [DICT_WORD-1:0] entry_data_t;

  // Packed arrays keep the entries as plain flops rather than a memory
  entry_len_t  [DICT_ENTRIES-1:0] len_r;
  entry_data_t [DICT_ENTRIES-1:0] data_r;
  logic        [DICT_ENTRIES-1:0] parity_r;
  logic        [DICT_ENTRIES-1:0] parity_error_r;
  logic        [DICT_ENTRIES-1:0] parity_error_nxt;
  logic                           write_parity;

  // Even parity over length and data
  function automatic logic entry_parity(entry_len_t len, entry_data_t data);
    return ^{len, data};
  endfunction

  // Reset contents: 32 bits of zeros for even entries, of ones for odd entries
  function automatic entry_data_t reset_data(int unsigned entry);
    return (entry % 2 == 1) ? '1 : '0;
  endfunction

  assign write_parity = entry_parity(i_write_len, i_write_data);

  // Store the entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned entry = 0; entry < DICT_ENTRIES; entry++) begin
        len_r[entry]    <= entry_len_t'(DICT_WORD - 1);
        data_r[entry]   <= reset_data(entry);
        parity_r[entry] <= entry_parity(entry_len_t'(DICT_WORD - 1), reset_data(entry));
      end
    end else if (i_write) begin
      for (int unsigned entry = 0; entry < DICT_ENTRIES; entry++) begin
        if (i_write_entry == DICT_INDEX_BITS'(entry)) begin
          len_r[entry]    <= i_write_len;
          data_r[entry]   <= i_write_data;
          parity_r[entry] <= write_parity;
        end
      end
    end
  end

  // Read one entry. The select compares against every entry so that the
  // codes above the last entry read 0 without an undefined branch.
  always_comb begin
    o_read_len  = '0;
    o_read_data = '0;
    for (int unsigned entry = 0; entry < DICT_ENTRIES; entry++) begin
      if (i_read_entry == DICT_INDEX_BITS'(entry)) begin
        o_read_len  = len_r[entry];
        o_read_data = data_r[entry];
      end
    end
  end

  // Check every entry continuously
  always_comb begin
    for (int unsigned entry = 0; entry < DICT_ENTRIES; entry++) begin
      parity_error_nxt[entry] = entry_parity(len_r[entry], data_r[entry]) ^ parity_r[entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_error_r <= '0;
    end else begin
      parity_error_r <= parity_error_nxt;
    end
  end

  assign o_parity_error = parity_error_r;

`ifndef SYNTHESIS
  // Writes address a real entry
  a_write_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> i_write_entry < DICT_INDEX_BITS'(DICT_ENTRIES))
  else $error("dictionary write to entry %0d", i_write_entry);

  // A written entry reads back with good parity
  a_write_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |=> !parity_error_nxt[$past(
      i_write_entry
  )])
  else $error("dictionary entry written with bad parity");

`endif

endmodule
