// Memory BIST March sequencer

module sc_mbist_seq
  import sc_mbist_pkg::*;
  import sc_mbist_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control and configuration
    input  logic                       i_start,
    input  logic        [NUM_MEMS-1:0] i_mem_select,
    input  algorithm_e                 i_algorithm,
    input  algorithm_t                 i_user,
    input  background_e                i_background,
    input  logic                       i_row_fast,
    input  logic                       i_addr_down,
    input  retention_t                 i_retention,
    input  logic                       i_abort,
    output logic                       o_busy,
    output logic                       o_done,
    output logic                       o_mem_start,
    output logic                       o_mem_end,
    output mem_index_t                 o_mem,

    // Test request to the collars
    output mem_req_t                o_req,
    output logic     [NUM_MEMS-1:0] o_select,

    // Expected read data to the comparator
    output logic    o_expect_valid,
    output expect_t o_expect,

    // Fault detection partitions and the flop checks
    output fdm_mbist_seq_t o_fdm_state,
    output logic           o_check_error
);

  typedef logic [NUM_MEMS-1:0] mem_mask_t;
  typedef logic [MAX_ELEMENTS-1:0] element_mask_t;
  typedef row_t [NUM_MEMS-1:0] row_table_t;
  typedef col_t [NUM_MEMS-1:0] col_table_t;
  typedef logic [NUM_MEMS-1:0][1:0] col_bits_table_t;
  typedef mem_data_t [NUM_MEMS-1:0] data_table_t;

  // Per-memory constants, which keep geometry shifts out of the step logic
  function automatic row_table_t row_last_table();
    row_table_t t;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      t[m] = ROW_WIDTH'((32'(GEOMETRY[m].words) >> GEOMETRY[m].col_bits) - 32'd1);
    end
    return t;
  endfunction

  function automatic col_table_t col_last_table();
    col_table_t t;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      t[m] = COL_WIDTH'((32'd1 << GEOMETRY[m].col_bits) - 32'd1);
    end
    return t;
  endfunction

  function automatic col_bits_table_t col_bits_table();
    col_bits_table_t t;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      t[m] = GEOMETRY[m].col_bits;
    end
    return t;
  endfunction

  function automatic data_table_t data_mask_table();
    data_table_t t;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned b = 0; b < MEM_DATA_WIDTH; b++) begin
        t[m][b] = b < GEOMETRY[m].width;
      end
    end
    return t;
  endfunction

  localparam row_table_t ROW_LAST = row_last_table();
  localparam col_table_t COL_LAST = col_last_table();
  localparam col_bits_table_t COL_BITS = col_bits_table();
  localparam data_table_t DATA_MASK = data_mask_table();

  localparam op_index_t OP_INDEX_LAST = op_index_t'(MAX_OPS - 1);

  // Lowest memory of a select mask
  function automatic mem_index_t lowest_mem(mem_mask_t mask);
    mem_index_t m;
    m = '0;
    for (int k = NUM_MEMS - 1; k >= 0; k--) begin
      if (mask[k]) m = mem_index_t'(k);
    end
    return m;
  endfunction

  // Lowest element of a mask
  function automatic element_index_t lowest_element(element_mask_t mask);
    element_index_t e;
    e = '0;
    for (int k = MAX_ELEMENTS - 1; k >= 0; k--) begin
      if (mask[k]) e = element_index_t'(k);
    end
    return e;
  endfunction

  // Elements above an index
  function automatic element_mask_t above(element_index_t e);
    return element_mask_t'({element_mask_t'('1), 1'b0} << e);
  endfunction

  // Word address of a row and column. The column never exceeds the
  // memory's last column, so its upper bits are 0.
  function automatic mem_addr_t word_addr(row_t row, col_t col, logic [1:0] col_bits);
    return mem_addr_t'({row, {COL_WIDTH{1'b0}}} >> (2'(COL_WIDTH) - col_bits)) | mem_addr_t'(col);
  endfunction

  // Control state
  seq_state_e     state_r;
  seq_state_e     state_nxt;
  mem_index_t     mem_r;
  mem_index_t     mem_nxt;
  mem_mask_t      remaining_r;
  mem_mask_t      remaining_nxt;
  logic           mem_first_r;
  logic           mem_first_nxt;
  element_index_t element_r;
  element_index_t element_nxt;
  op_index_t      op_r;
  op_index_t      op_nxt;
  retention_t     pause_left_r;
  retention_t     pause_left_nxt;

  // Current and next element, position in the address sequence
  march_element_t elem_r;
  march_element_t elem_nxt;
  march_element_t next_elem_r;
  march_element_t next_elem_nxt;
  element_index_t next_element_r;
  element_index_t next_element_nxt;
  logic           has_next_r;
  logic           has_next_nxt;
  logic           down_r;
  logic           down_nxt;
  row_t           row_r;
  row_t           row_nxt;
  col_t           col_r;
  col_t           col_nxt;
  row_t           row_last_r;
  row_t           row_last_nxt;
  col_t           col_last_r;
  col_t           col_last_nxt;

  // Registered outputs
  seq_req_t       req_r;
  seq_req_t       req_nxt;
  mem_mask_t      select_r;
  mem_mask_t      select_nxt;
  mem_index_t     mem_out_r;
  logic           mem_start_r;
  logic           mem_start_nxt;
  logic           mem_end_r;
  logic           mem_end_nxt;
  logic           last_r;
  logic           last_nxt;
  logic           busy_r;
  logic           busy_nxt;
  logic           done_r;
  logic           done_nxt;
  logic           expect_valid_r;
  logic           expect_valid_nxt;
  mem_index_t     expect_mem_r;
  row_t           expect_row_r;
  col_t           expect_col_r;
  element_index_t expect_element_r;
  op_index_t      expect_op_r;

  // Decoded configuration and step conditions
  algorithm_t     algorithm;
  background_e    background;
  element_mask_t  element_valid;
  element_index_t first_element;
  element_mask_t  second_mask;
  element_index_t second_element;
  element_mask_t  following_mask;
  element_index_t following_element;
  logic           run_empty;
  logic           nothing_to_run;
  march_element_t first_elem;
  march_op_t      op;
  logic           start;
  logic           issue;
  logic           op_last;
  logic           addr_last;
  logic           element_last;
  logic           more_mems;
  mem_index_t     next_mem;
  logic           next_down;
  logic           first_down;
  logic           pause_last;
  logic           retention_on;
  logic           background_bit;
  row_t           row_step;
  col_t           col_step;

  // Select the algorithm, the user one without a checkerboard flag
  always_comb begin
    if (i_algorithm == ALG_USER) begin
      algorithm = i_user;
      algorithm.checkerboard = 1'b0;
    end else begin
      algorithm = builtin(i_algorithm);
    end
  end
  assign background = algorithm.checkerboard ? BG_CHECKERBOARD : i_background;

  // Find the elements that have operations. Counts of 0 skip an element,
  // counts beyond the table run as the largest legal count.
  always_comb begin
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      element_valid[e] = (ELEMENT_COUNT_WIDTH'(e) < algorithm.count) &
          (algorithm.elements[e].count != '0);
    end
  end

  assign run_empty = element_valid == '0;
  assign nothing_to_run = (i_mem_select == '0) | run_empty;
  assign first_element = lowest_element(element_valid);
  assign first_elem = algorithm.elements[first_element];
  assign second_mask = element_valid & above(first_element);
  assign second_element = lowest_element(second_mask);
  assign following_mask = element_valid & above(next_element_r);
  assign following_element = lowest_element(following_mask);

  // Decode the current step
  assign start = (state_r == SEQ_IDLE) & ~busy_r & i_start & ~i_abort;
  assign issue = (state_r == SEQ_RUN) & ~i_abort;
  assign op = elem_r.ops[op_r];
  assign op_last = (op_r == OP_INDEX_LAST) | ((OP_COUNT_WIDTH'(op_r) + 1'b1) >= elem_r.count);
  assign addr_last = down_r ? ((row_r == '0) & (col_r == '0)) :
      ((row_r == row_last_r) & (col_r == col_last_r));
  assign element_last = ~has_next_r;
  assign more_mems = |remaining_r;
  assign next_mem = lowest_mem(remaining_r);
  assign next_down = next_elem_r.down ^ i_addr_down;
  assign first_down = first_elem.down ^ i_addr_down;
  assign pause_last = pause_left_r[RETENTION_WIDTH-1:1] == '0;

  // A retention length of 0 runs the pause elements without a pause
  assign retention_on = i_retention != '0;

  // Step the address in the element's direction
  always_comb begin
    row_step = row_r;
    col_step = col_r;
    unique case ({
      down_r, i_row_fast
    })
      2'b00: begin
        if (col_r == col_last_r) begin
          col_step = '0;
          row_step = row_r + 1'b1;
        end else begin
          col_step = col_r + 1'b1;
        end
      end
      2'b01: begin
        if (row_r == row_last_r) begin
          row_step = '0;
          col_step = col_r + 1'b1;
        end else begin
          row_step = row_r + 1'b1;
        end
      end
      2'b10: begin
        if (col_r == '0) begin
          col_step = col_last_r;
          row_step = row_r - 1'b1;
        end else begin
          col_step = col_r - 1'b1;
        end
      end
      default: begin
        if (row_r == '0) begin
          row_step = row_last_r;
          col_step = col_r - 1'b1;
        end else begin
          row_step = row_r - 1'b1;
        end
      end
    endcase
  end

  // Advance to the next operation, address, element or memory
  always_comb begin
    state_nxt        = state_r;
    mem_nxt          = mem_r;
    remaining_nxt    = remaining_r;
    mem_first_nxt    = mem_first_r;
    element_nxt      = element_r;
    op_nxt           = op_r;
    pause_left_nxt   = pause_left_r;
    elem_nxt         = elem_r;
    next_elem_nxt    = next_elem_r;
    next_element_nxt = next_element_r;
    has_next_nxt     = has_next_r;
    down_nxt         = down_r;
    row_nxt          = row_r;
    col_nxt          = col_r;
    row_last_nxt     = row_last_r;
    col_last_nxt     = col_last_r;

    if (start && !nothing_to_run) begin
      // Enter the first memory
      mem_nxt          = lowest_mem(i_mem_select);
      remaining_nxt    = i_mem_select & (i_mem_select - 1'b1);
      mem_first_nxt    = 1'b1;
      element_nxt      = first_element;
      op_nxt           = '0;
      elem_nxt         = first_elem;
      next_elem_nxt    = algorithm.elements[second_element];
      next_element_nxt = second_element;
      has_next_nxt     = second_mask != '0;
      down_nxt         = first_down;
      row_last_nxt     = ROW_LAST[mem_nxt];
      col_last_nxt     = COL_LAST[mem_nxt];
      row_nxt          = first_down ? row_last_nxt : '0;
      col_nxt          = first_down ? col_last_nxt : '0;
      pause_left_nxt   = i_retention;
      state_nxt        = (first_elem.pause && retention_on) ? SEQ_PAUSE : SEQ_RUN;
    end else if (state_r != SEQ_IDLE && i_abort) begin
      state_nxt = SEQ_IDLE;
    end else if (state_r == SEQ_PAUSE) begin
      // Count down the retention pause
      pause_left_nxt = pause_left_r - 1'b1;
      if (pause_last) state_nxt = SEQ_RUN;
    end else if (issue) begin
      mem_first_nxt = 1'b0;
      if (!op_last) begin
        op_nxt = op_r + 1'b1;
      end else if (!addr_last) begin
        op_nxt  = '0;
        row_nxt = row_step;
        col_nxt = col_step;
      end else if (!element_last) begin
        // Enter the next element of this memory
        op_nxt           = '0;
        element_nxt      = next_element_r;
        elem_nxt         = next_elem_r;
        next_elem_nxt    = algorithm.elements[following_element];
        next_element_nxt = following_element;
        has_next_nxt     = following_mask != '0;
        down_nxt         = next_down;
        row_nxt          = next_down ? row_last_r : '0;
        col_nxt          = next_down ? col_last_r : '0;
        pause_left_nxt   = i_retention;
        state_nxt        = (next_elem_r.pause && retention_on) ? SEQ_PAUSE : SEQ_RUN;
      end else if (more_mems) begin
        // Enter the next selected memory
        mem_nxt          = next_mem;
        remaining_nxt    = remaining_r & (remaining_r - 1'b1);
        mem_first_nxt    = 1'b1;
        element_nxt      = first_element;
        op_nxt           = '0;
        elem_nxt         = first_elem;
        next_elem_nxt    = algorithm.elements[second_element];
        next_element_nxt = second_element;
        has_next_nxt     = second_mask != '0;
        down_nxt         = first_down;
        row_last_nxt     = ROW_LAST[next_mem];
        col_last_nxt     = COL_LAST[next_mem];
        row_nxt          = first_down ? row_last_nxt : '0;
        col_nxt          = first_down ? col_last_nxt : '0;
        pause_left_nxt   = i_retention;
        state_nxt        = (first_elem.pause && retention_on) ? SEQ_PAUSE : SEQ_RUN;
      end else begin
        state_nxt = SEQ_IDLE;
      end
    end else if (state_r != SEQ_IDLE) begin
      // Return an illegal state code to idle, so that a flipped state flop
      // cannot hold the busy flag
      state_nxt = SEQ_IDLE;
    end
  end

  // Form the request and the expected read of the current step
  always_comb begin
    unique case (background)
      BG_SOLID: background_bit = 1'b0;
      BG_CHECKERBOARD: background_bit = row_r[0] ^ col_r[0];
      BG_ROW_STRIPE: background_bit = row_r[0];
      default: background_bit = col_r[0];
    endcase
  end

  assign req_nxt = '{
          enable: issue,
          write: issue & op.write,
          addr: word_addr(row_r, col_r, COL_BITS[mem_r]),
          data: background_bit ^ op.value
      };
  assign expect_valid_nxt = issue & ~op.write;

  // Hold the select from the first operation of a memory to its last,
  // through its pauses, and drop it at an abort
  assign select_nxt = (issue | ((state_r == SEQ_PAUSE) & ~i_abort & ~mem_first_r)) ?
      mem_mask_t'(1'b1) << mem_r : '0;

  // Mark the memory and run boundaries
  assign mem_start_nxt = issue & mem_first_r;
  assign mem_end_nxt = issue & op_last & addr_last & element_last;
  assign last_nxt = mem_end_nxt & ~more_mems;
  assign busy_nxt = (state_nxt != SEQ_IDLE) | last_nxt;
  assign done_nxt = last_r | ((state_r != SEQ_IDLE) & i_abort) | (start & nothing_to_run);

  // Register the control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= SEQ_IDLE;
      mem_r          <= '0;
      remaining_r    <= '0;
      mem_first_r    <= 1'b0;
      element_r      <= '0;
      op_r           <= '0;
      pause_left_r   <= '0;
      elem_r         <= '0;
      next_elem_r    <= '0;
      next_element_r <= '0;
      has_next_r     <= 1'b0;
      down_r         <= 1'b0;
      row_r          <= '0;
      col_r          <= '0;
      row_last_r     <= '0;
      col_last_r     <= '0;
    end else begin
      state_r        <= state_nxt;
      mem_r          <= mem_nxt;
      remaining_r    <= remaining_nxt;
      mem_first_r    <= mem_first_nxt;
      element_r      <= element_nxt;
      op_r           <= op_nxt;
      pause_left_r   <= pause_left_nxt;
      elem_r         <= elem_nxt;
      next_elem_r    <= next_elem_nxt;
      next_element_r <= next_element_nxt;
      has_next_r     <= has_next_nxt;
      down_r         <= down_nxt;
      row_r          <= row_nxt;
      col_r          <= col_nxt;
      row_last_r     <= row_last_nxt;
      col_last_r     <= col_last_nxt;
    end
  end

  // Hold the memory while idle and the expected read between reads
  mem_index_t     mem_out_nxt;
  mem_index_t     expect_mem_nxt;
  row_t           expect_row_nxt;
  col_t           expect_col_nxt;
  element_index_t expect_element_nxt;
  op_index_t      expect_op_nxt;

  assign mem_out_nxt = (state_r != SEQ_IDLE) ? mem_r : mem_out_r;
  assign expect_mem_nxt = expect_valid_nxt ? mem_r : expect_mem_r;
  assign expect_row_nxt = expect_valid_nxt ? row_r : expect_row_r;
  assign expect_col_nxt = expect_valid_nxt ? col_r : expect_col_r;
  assign expect_element_nxt = expect_valid_nxt ? element_r : expect_element_r;
  assign expect_op_nxt = expect_valid_nxt ? op_r : expect_op_r;

  // Register the request, the select and the expected read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r            <= '0;
      select_r         <= '0;
      mem_out_r        <= '0;
      mem_start_r      <= 1'b0;
      mem_end_r        <= 1'b0;
      last_r           <= 1'b0;
      busy_r           <= 1'b0;
      done_r           <= 1'b0;
      expect_valid_r   <= 1'b0;
      expect_mem_r     <= '0;
      expect_row_r     <= '0;
      expect_col_r     <= '0;
      expect_element_r <= '0;
      expect_op_r      <= '0;
    end else begin
      req_r            <= req_nxt;
      select_r         <= select_nxt;
      mem_out_r        <= mem_out_nxt;
      mem_start_r      <= mem_start_nxt;
      mem_end_r        <= mem_end_nxt;
      last_r           <= last_nxt;
      busy_r           <= busy_nxt;
      done_r           <= done_nxt;
      expect_valid_r   <= expect_valid_nxt;
      expect_mem_r     <= expect_mem_nxt;
      expect_row_r     <= expect_row_nxt;
      expect_col_r     <= expect_col_nxt;
      expect_element_r <= expect_element_nxt;
      expect_op_r      <= expect_op_nxt;
    end
  end

  // Widen the write data to the width of the memory
  mem_data_t req_data;

  assign req_data = {MEM_DATA_WIDTH{req_r.data}} & DATA_MASK[mem_out_r];

  // Drive the outputs
  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_mem_start = mem_start_r;
  assign o_mem_end = mem_end_r;
  assign o_mem = mem_out_r;
  assign o_req = '{enable: req_r.enable, write: req_r.write, addr: req_r.addr, wdata: req_data};
  assign o_select = select_r;
  assign o_expect_valid = expect_valid_r;
  assign o_expect = '{
          mem: expect_mem_r,
          row: expect_row_r,
          col: expect_col_r,
          data: req_data,
          element: expect_element_r,
          op: expect_op_r
      };

  // Expose the control flops
  assign o_fdm_state.run = '{
          state: state_r,
          mem_first: mem_first_r,
          mem: mem_r,
          remaining: remaining_r,
          select: select_r,
          busy: busy_r,
          done: done_r
      };
  assign o_fdm_state.step = '{
          element: element_r,
          op: op_r,
          req_enable: req_r.enable,
          req_write: req_r.write,
          expect_valid: expect_valid_r,
          mem_start: mem_start_r,
          mem_end: mem_end_r,
          last: last_r
      };

  // Flop checks
  seq_parity_t parity_nxt;
  seq_parity_t parity_r;
  seq_parity_t parity_now;
  seq_check_t  check;
  logic        running;
  logic        check_error_nxt;
  logic        check_error_r;

  // Take the parity of each group from its next values
  assign parity_nxt.request = ^req_nxt;
  assign parity_nxt.step = ^{op_nxt, element_nxt, pause_left_nxt, mem_first_nxt, mem_start_nxt,
                             mem_end_nxt, last_nxt, expect_valid_nxt};
  assign parity_nxt.element = ^{elem_nxt, next_elem_nxt, next_element_nxt, has_next_nxt, down_nxt};
  assign parity_nxt.address = ^{row_nxt, col_nxt, row_last_nxt, col_last_nxt};
  assign parity_nxt.run = ^{state_nxt, mem_nxt, remaining_nxt, select_nxt, mem_out_nxt, busy_nxt,
                            done_nxt};
  assign parity_nxt.expected = ^{expect_mem_nxt, expect_row_nxt, expect_col_nxt, expect_element_nxt,
                                 expect_op_nxt};

  // Take the same parities from the stored values
  assign parity_now.request = ^req_r;
  assign parity_now.step = ^{op_r, element_r, pause_left_r, mem_first_r, mem_start_r, mem_end_r,
                             last_r, expect_valid_r};
  assign parity_now.element = ^{elem_r, next_elem_r, next_element_r, has_next_r, down_r};
  assign parity_now.address = ^{row_r, col_r, row_last_r, col_last_r};
  assign parity_now.run = ^{state_r, mem_r, remaining_r, select_r, mem_out_r, busy_r, done_r};
  assign parity_now.expected = ^{expect_mem_r, expect_row_r, expect_col_r, expect_element_r,
                                 expect_op_r};

  assign running = state_r != SEQ_IDLE;

  // Compare the parity groups
  assign check.parity = parity_r ^ parity_now;

  // Check the operation index against its element. The index stays 0
  // after a reset, while the element is still empty.
  assign check.op_range = (op_r > OP_INDEX_LAST) |
      ((op_r != '0) & (OP_COUNT_WIDTH'(op_r) >= elem_r.count));

  // Check the position against the last row and column, and these against
  // the geometry of the memory
  assign check.position = (row_r > row_last_r) | (col_r > col_last_r);
  assign check.geometry = running &
      ((row_last_r != ROW_LAST[mem_r]) | (col_last_r != COL_LAST[mem_r]));

  // Check the request address against its memory
  assign check.request_range = req_r.enable & ({1'b0, req_r.addr} >= GEOMETRY[mem_out_r].words);

  // Check the select, and that the memories still to run lie above the
  // current one
  assign check.select = ((select_r != '0) & (select_r != (mem_mask_t'(1'b1) << mem_out_r))) |
      (req_r.enable & (select_r == '0)) |
      ((remaining_r & ~mem_mask_t'({mem_mask_t'('1), 1'b0} << mem_r)) != '0);

  // Check the pulses that go with a request
  assign check.flags = (~req_r.enable & (req_r.write | mem_start_r | mem_end_r)) |
      (last_r & ~mem_end_r) | (expect_valid_r != (req_r.enable & ~req_r.write));

  // Check the current and the next element
  assign check.elements = (running & (elem_r.count == '0)) |
      (has_next_r & ((next_elem_r.count == '0) | (next_element_r <= element_r)));

  assign check_error_nxt = check != '0;

  // Register the parity and the check error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r      <= '0;
      check_error_r <= 1'b0;
    end else begin
      parity_r      <= parity_nxt;
      check_error_r <= check_error_nxt;
    end
  end

  assign o_check_error = check_error_r;

  // Assertions
`ifndef SYNTHESIS
  bit checked_r;
  bit aborted_r;

  always_ff @(posedge i_clk) begin
    checked_r <= i_rst_n;
    if (!i_rst_n || start) begin
      aborted_r <= 1'b0;
    end else if (i_abort && state_r != SEQ_IDLE) begin
      aborted_r <= 1'b1;
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!checked_r || !i_rst_n);

  // Check the operation rate
  a_op_per_cycle :
  assert property (state_r == SEQ_RUN && !i_abort |=> o_req.enable)
  else $error("no operation in a running cycle");

  a_op_only_running :
  assert property (o_req.enable |-> $past(state_r == SEQ_RUN))
  else $error("operation outside a running cycle");

  // Check the select
  a_select_onehot :
  assert property ($onehot0(o_select))
  else $error("more than one memory selected");

  a_select_with_op :
  assert property (o_req.enable |-> o_select == (mem_mask_t'(1'b1) << o_mem))
  else $error("operation without the select of its memory");

  a_select_stable :
  assert property (o_select != '0 && !o_mem_end |=> o_select == $past(o_select) || $past(i_abort))
  else $error("select changed within a memory");

  // Check that nothing is requested while idle or after an abort
  a_idle_quiet :
  assert property (!o_busy |-> !o_req.enable && o_select == '0)
  else $error("request while idle");

  a_abort_quiet :
  assert property (aborted_r |-> !o_req.enable && o_select == '0)
  else $error("request after an abort");

  // Check the expected reads
  a_expect_read :
  assert property (o_expect_valid |-> o_req.enable && !o_req.write)
  else $error("expected data without a read");

  a_read_expect :
  assert property (o_req.enable && !o_req.write |-> o_expect_valid && o_expect.mem == o_mem)
  else $error("read without expected data");

  // Check the address and data against the memory
  a_addr_range :
  assert property (o_req.enable |-> {1'b0, o_req.addr} < GEOMETRY[o_mem].words)
  else $error("address beyond the memory");

  a_data_width :
  assert property (o_req.enable |-> (o_req.wdata & ~DATA_MASK[o_mem]) == '0)
  else $error("data beyond the memory width");

  a_state_return :
  assert property (!(state_r inside {SEQ_IDLE, SEQ_RUN, SEQ_PAUSE}) |=> state_r == SEQ_IDLE)
  else $error("illegal sequencer state not returned to idle");

  a_position_range :
  assert property (state_r != SEQ_IDLE |-> row_r <= row_last_r && col_r <= col_last_r)
  else $error("position beyond the memory");

  // Check that the range and consistency checks stay quiet. The parity
  // groups have no assertion here, since a testbench may hold a flop to
  // stall the sequencer.
  a_check_op_range :
  assert property (!check.op_range)
  else $error("operation index %0d beyond element count %0d", op_r, elem_r.count);

  a_check_position :
  assert property (!check.position)
  else $error("row %0d column %0d beyond the last row and column", row_r, col_r);

  a_check_geometry :
  assert property (!check.geometry)
  else $error("last row and column differ from the geometry of memory %0d", mem_r);

  a_check_request_range :
  assert property (!check.request_range)
  else $error("request address beyond memory %0d", mem_out_r);

  a_check_select :
  assert property (!check.select)
  else $error("select %b, remaining %b, memory %0d", select_r, remaining_r, mem_r);

  a_check_flags :
  assert property (!check.flags)
  else $error("request flags inconsistent");

  a_check_elements :
  assert property (!check.elements)
  else $error("current or next element inconsistent");
`endif

endmodule
