// XOR space compactor, 128 chains to 8 outputs

module sc_cmp
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_valid,
    input slice_t i_data,
    input logic   i_has_response,
    input logic   i_last,

    // Diagnostic routing
    input logic [2:0] i_diag_sel0,
    input logic [2:0] i_diag_sel1,

    output logic                 o_valid,
    output logic [CMP_WIDTH-1:0] o_data,
    output logic                 o_has_response,
    output logic                 o_last,
    output logic [          1:0] o_diag
);

  import sc_tables_pkg::*;

  typedef logic [CMP_WIDTH-1:0] column_t;

  // Chains that feed one compactor output
  function automatic slice_t output_chains(input logic [$clog2(CMP_WIDTH)-1:0] k);
    slice_t chains;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      chains[c] = CMP_COLUMN[c][k];
    end
    return chains;
  endfunction

  column_t compact;
  logic    valid_r;
  column_t data_r;
  logic    has_response_r;
  logic    last_r;
  logic [1:0] diag_r;

  // Compact one unload shift
  for (genvar k = 0; k < CMP_WIDTH; k++) begin : g_output
    localparam slice_t CHAINS = output_chains(k[$clog2(CMP_WIDTH)-1:0]);
    assign compact[k] = ^(i_data & CHAINS);
  end

  // Register the outputs and the diagnostic selection together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= 1'b0;
      data_r         <= '0;
      has_response_r <= 1'b0;
      last_r         <= 1'b0;
      diag_r         <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        data_r         <= compact;
        has_response_r <= i_has_response;
        last_r         <= i_last;
        diag_r         <= {compact[i_diag_sel1], compact[i_diag_sel0]};
      end
    end
  end

  assign o_valid        = valid_r;
  assign o_data         = data_r;
  assign o_has_response = has_response_r;
  assign o_last         = last_r;
  assign o_diag         = diag_r;

  // Check the column table
  function automatic bit columns_valid();
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      if ($countones(CMP_COLUMN[c]) % 2 != 1) begin
        return 1'b0;
      end
      for (int unsigned d = 0; d < c; d++) begin
        if (CMP_COLUMN[c] == CMP_COLUMN[d]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!columns_valid()) begin : g_bad_columns
    $error("compactor columns are not distinct and of odd weight");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Sum of the columns of the set chains
  function automatic column_t column_sum(input slice_t data);
    column_t sum;
    sum = '0;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      if (data[c]) begin
        sum ^= CMP_COLUMN[c];
      end
    end
    return sum;
  endfunction

  // Check the register stage
  a_valid_follows :
  assert property (##1 o_valid == $past(i_valid));

  a_hold :
  assert property (!i_valid |=> $stable(o_data) && $stable(o_diag));

  // Compare the outputs with the column sum
  a_columns :
  assert property (i_valid |=> o_data == $past(column_sum(i_data)));

  a_diag_route :
  assert property (i_valid |=> o_diag == {o_data[$past(i_diag_sel1)], o_data[$past(i_diag_sel0)]});
`endif

endmodule
