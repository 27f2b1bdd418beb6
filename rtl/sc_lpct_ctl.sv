// Control frame staging and commit

// STAGE_DEPTH holds four DICT_WRITE codewords and one of each other effect. A
// frame that stages more is a control error.
module sc_lpct_ctl
  import sc_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Receiver
    input  logic i_start,
    input  logic i_drop,
    input  logic i_commit,
    output logic o_stage_error,
    output logic o_pending,

    // Decoded control codewords
    input logic           i_ctl_valid,
    input ctl_op_e        i_ctl_op,
    input logic    [31:0] i_ctl_data,
    input logic    [ 3:0] i_ctl_entry,
    input logic    [ 4:0] i_ctl_len,

    // Ordering against the patterns
    input logic i_seq_idle,

    // Effects in payload order
    output logic                   o_mask_write,
    output mask_t                  o_mask_value,
    output logic                   o_misr_clear_signature,
    output logic                   o_misr_compare,
    output logic  [MISR_WIDTH-1:0] o_misr_expected,
    output logic                   o_dict_write,
    output logic  [           3:0] o_dict_entry,
    output logic  [           4:0] o_dict_len,
    output logic  [          31:0] o_dict_data,
    output logic                   o_committed,

    // Fault detection partition
    output sc_fdm_pkg::fdm_ctl_t o_fdm_state
);

  localparam int unsigned PTR_WIDTH = $clog2(STAGE_DEPTH);
  localparam int unsigned DICT_WRITES_MAX = 4;

  typedef struct packed {
    ctl_op_e     op;
    logic [31:0] data;
    logic [3:0]  entry;
    logic [4:0]  len;
  } effect_t;

  effect_t                  stage_r        [STAGE_DEPTH];
  logic    [   PTR_WIDTH:0] stage_count_r;
  logic    [   PTR_WIDTH:0] commit_ptr_r;
  logic    [           2:0] dict_count_r;
  logic                     open_r;
  logic                     error_r;
  logic                     pending_r;
  logic                     legal_op;
  logic                     stage_push;
  logic                     stage_fail;
  logic                     executing;
  logic                     finishing;
  effect_t                  head;
  logic                     mask_write_r;
  mask_t                    mask_value_r;
  logic                     misr_clear_r;
  logic                     misr_compare_r;
  logic    [MISR_WIDTH-1:0] expected_r;
  logic                     dict_write_r;
  logic    [           3:0] dict_entry_r;
  logic    [           4:0] dict_len_r;
  logic    [          31:0] dict_data_r;
  logic                     committed_r;

  // Check each codeword against what a CONTROL frame may carry
  always_comb begin
    unique case (i_ctl_op)
      CTL_MASK, CTL_EXPECT_LO, CTL_EXPECT_HI, CTL_MISR_RESET: legal_op = 1'b1;
      CTL_DICT_WRITE: begin
        legal_op = (dict_count_r != 3'(DICT_WRITES_MAX)) && (i_ctl_entry < 4'(DICT_ENTRIES));
      end
      default: legal_op = 1'b0;
    endcase
  end

  assign stage_push = open_r & ~error_r & i_ctl_valid & legal_op &
                      (stage_count_r != (PTR_WIDTH + 1)'(STAGE_DEPTH));
  assign stage_fail = open_r & ~error_r & i_ctl_valid & ~stage_push;

  // Execute one staged effect per cycle once the patterns before are done
  assign executing = pending_r & i_seq_idle;
  assign finishing = executing & (commit_ptr_r == stage_count_r);
  assign head = stage_r[commit_ptr_r[PTR_WIDTH-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_count_r <= '0;
      dict_count_r  <= '0;
      open_r        <= 1'b0;
      error_r       <= 1'b0;
    end else if (i_start) begin
      stage_count_r <= '0;
      dict_count_r  <= '0;
      open_r        <= 1'b1;
      error_r       <= 1'b0;
    end else if (i_drop || i_commit) begin
      open_r  <= 1'b0;
      error_r <= 1'b0;
    end else begin
      if (stage_push) begin
        stage_count_r <= stage_count_r + 1'b1;
        if (i_ctl_op == CTL_DICT_WRITE) dict_count_r <= dict_count_r + 1'b1;
      end
      if (stage_fail) error_r <= 1'b1;
    end
  end

  // Walk the staged effects of a matched frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r <= '0;
      pending_r    <= 1'b0;
    end else if (i_commit) begin
      commit_ptr_r <= '0;
      pending_r    <= 1'b1;
    end else if (finishing) begin
      pending_r <= 1'b0;
    end else if (executing) begin
      commit_ptr_r <= commit_ptr_r + 1'b1;
    end
  end

  // Staged effects, data only
  always_ff @(posedge i_clk) begin
    if (stage_push) begin
      stage_r[stage_count_r[PTR_WIDTH-1:0]] <= '{
          op: i_ctl_op,
          data: i_ctl_data,
          entry: i_ctl_entry,
          len: i_ctl_len
      };
    end
  end

  // Registered effect outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_write_r   <= 1'b0;
      mask_value_r   <= '0;
      misr_clear_r   <= 1'b0;
      misr_compare_r <= 1'b0;
      expected_r     <= '0;
      dict_write_r   <= 1'b0;
      dict_entry_r   <= '0;
      dict_len_r     <= '0;
      dict_data_r    <= '0;
      committed_r    <= 1'b0;
    end else begin
      mask_write_r   <= 1'b0;
      misr_clear_r   <= 1'b0;
      misr_compare_r <= 1'b0;
      dict_write_r   <= 1'b0;
      committed_r    <= finishing;
      if (executing && !finishing) begin
        unique case (head.op)
          CTL_MASK: begin
            mask_write_r <= 1'b1;
            mask_value_r <= head.data[NUM_GROUPS-1:0];
          end
          CTL_EXPECT_LO: expected_r[31:0] <= head.data;
          CTL_EXPECT_HI: begin
            expected_r[63:32] <= head.data;
            misr_compare_r    <= 1'b1;
          end
          CTL_MISR_RESET: misr_clear_r <= 1'b1;
          CTL_DICT_WRITE: begin
            dict_write_r <= 1'b1;
            dict_entry_r <= head.entry;
            dict_len_r   <= head.len;
            dict_data_r  <= head.data;
          end
          default: ;
        endcase
      end
    end
  end

  assign o_stage_error = error_r;
  assign o_pending = pending_r;
  assign o_mask_write = mask_write_r;
  assign o_mask_value = mask_value_r;
  assign o_misr_clear_signature = misr_clear_r;
  assign o_misr_compare = misr_compare_r;
  assign o_misr_expected = expected_r;
  assign o_dict_write = dict_write_r;
  assign o_dict_entry = dict_entry_r;
  assign o_dict_len = dict_len_r;
  assign o_dict_data = dict_data_r;
  assign o_committed = committed_r;

  // Expose the control flops
  assign o_fdm_state = '{
          open: open_r,
          error: error_r,
          pending: pending_r,
          dict_count: dict_count_r,
          mask_write: mask_write_r,
          misr_clear: misr_clear_r,
          misr_compare: misr_compare_r,
          dict_write: dict_write_r,
          committed: committed_r
      };

  // Parameter check
  if ((1 << PTR_WIDTH) != STAGE_DEPTH) begin : g_bad_depth
    $error("staging depth must be a power of two");
  end

`ifndef SYNTHESIS
  // Assertions
  a_no_stage_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !pending_r);

  a_commit_without_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> open_r && !error_r && !pending_r);

  a_dict_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dict_count_r <= 3'(DICT_WRITES_MAX));

  a_effect_only_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mask_write_r || misr_clear_r || misr_compare_r || dict_write_r) |-> $past(
      executing
  ));

  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_count_r <= (PTR_WIDTH + 1)'(STAGE_DEPTH));

  a_commit_waits_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) executing |-> i_seq_idle);
`endif

endmodule
