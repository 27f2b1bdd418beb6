// Fuse record loader and repair word hold

module sc_mbist_fuse
  import sc_mbist_pkg::*;
  import sc_mbist_fuse_pkg::*;
(
    input logic i_clk,
    input logic i_por_n,
    input logic i_rst_n,

    // Fuse box read port
    output logic       o_fuse_req,
    output fuse_addr_t o_fuse_addr,
    input  logic       i_fuse_valid,
    input  fuse_word_t i_fuse_rdata,

    // Load result
    output fuse_status_e o_status,
    output logic         o_crc_error,

    // Staged register writes
    input  logic                      i_stage_write,
    input  mem_index_t                i_stage_mem,
    input  repair_t                   i_stage_repair,
    output logic       [NUM_MEMS-1:0] o_staged_valid,
    output repair_t                   o_staged      [NUM_MEMS],
    output logic                      o_staged_error,

    // Writes while MBIST holds the path
    input logic                   i_hold_path,
    input logic                   i_apply_staged,
    input logic                   i_soft_write,
    input logic    [NUM_MEMS-1:0] i_soft_select,
    input repair_t                i_soft_repair [NUM_MEMS],

    // Repair words and record
    output repair_t    o_repair      [  NUM_MEMS],
    output logic       o_parity_error,
    output fuse_word_t o_record      [FUSE_WORDS],

    output fdm_fuse_t o_fdm_state
);

  import sc_pkg::CRC_INIT;

  localparam int unsigned DATA_WIDTH = FUSE_DATA_WORDS * FUSE_WORD_WIDTH;
  localparam int unsigned PAD_WIDTH = DATA_WIDTH - NUM_MEMS * REPAIR_WIDTH;
  localparam int unsigned RECORD_CRC_WIDTH = (FUSE_WORDS - 1) * FUSE_WORD_WIDTH;
  localparam fuse_addr_t MARKER_ADDR = fuse_addr_t'(FUSE_MARKER_WORD);
  localparam fuse_addr_t CRC_ADDR = fuse_addr_t'(FUSE_CRC_WORD);

  typedef logic [FUSE_WORD_WIDTH-1:0] crc_t;
  typedef repair_t [NUM_MEMS-1:0] repair_set_t;

  fetch_state_e                  fetch_state_r;
  fetch_state_e                  fetch_state_nxt;
  logic                          request_r;
  logic                          request_nxt;
  fuse_addr_t                    addr_r;
  fuse_addr_t                    addr_nxt;
  logic                          word_valid_r;
  logic                          word_valid_nxt;
  fuse_addr_t                    word_addr_r;
  fuse_word_t                    word_r;
  crc_t                          crc_r;
  crc_t                          crc_nxt;
  crc_t                          crc_word;
  logic         [DATA_WIDTH-1:0] data_r;
  fuse_status_e                  status_r;
  fuse_status_e                  status_nxt;

  repair_set_t                   repair_r;
  repair_set_t                   repair_nxt;
  logic         [  NUM_MEMS-1:0] repair_write;
  logic         [  NUM_MEMS-1:0] parity_r;
  logic         [  NUM_MEMS-1:0] parity_nxt;
  logic         [  NUM_MEMS-1:0] parity_mismatch;
  logic                          parity_error_r;
  repair_set_t                   staged_r;
  repair_set_t                   staged_nxt;
  logic         [  NUM_MEMS-1:0] staged_valid_r;
  logic         [  NUM_MEMS-1:0] staged_valid_nxt;
  logic         [  NUM_MEMS-1:0] staged_write;
  logic         [  NUM_MEMS-1:0] staged_parity_r;
  logic         [  NUM_MEMS-1:0] staged_parity_nxt;
  logic         [  NUM_MEMS-1:0] staged_mismatch;

  logic                          marker_word;
  logic                          crc_word_valid;
  logic                          crc_match;
  logic                          load;
  logic                          ready;
  logic                          apply;
  logic                          soft_write;
  logic         [DATA_WIDTH-1:0] record_data;
  crc_t                          record_crc_r;
  crc_t                          record_crc_nxt;

  // Request the record word by word. request_r holds the complement, so that
  // synthesis does not merge it with bit 0 of the state, which is equal.
  always_comb begin
    fetch_state_nxt = fetch_state_r;
    request_nxt     = ~request_r;
    addr_nxt        = addr_r;
    unique case (fetch_state_r)
      FETCH_START: begin
        fetch_state_nxt = FETCH_WORD;
        request_nxt     = 1'b1;
      end

      // Only a programmed marker is followed by the rest of the record
      FETCH_WORD: begin
        if (i_fuse_valid) begin
          if (addr_r == CRC_ADDR ||
              (addr_r == MARKER_ADDR && i_fuse_rdata != FUSE_MARKER_PROGRAMMED)) begin
            fetch_state_nxt = FETCH_DONE;
            request_nxt     = 1'b0;
          end else begin
            addr_nxt = addr_r + 1'b1;
          end
        end
      end

      FETCH_DONE: ;

      default: begin
        fetch_state_nxt = FETCH_DONE;
        request_nxt     = 1'b0;
      end
    endcase
  end

  assign word_valid_nxt = ~request_r & i_fuse_valid;

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      fetch_state_r <= FETCH_START;
      request_r     <= 1'b1;
      addr_r        <= '0;
      word_valid_r  <= 1'b0;
      word_addr_r   <= '0;
    end else begin
      fetch_state_r <= fetch_state_nxt;
      request_r     <= ~request_nxt;
      addr_r        <= addr_nxt;
      word_valid_r  <= word_valid_nxt;
      if (word_valid_nxt) begin
        word_addr_r <= addr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_valid_nxt) begin
      word_r <= i_fuse_rdata;
    end
  end

  assign o_fuse_req  = ~request_r;
  assign o_fuse_addr = addr_r;

  // Check the registered word. The CRC takes one word per cycle, so each CRC
  // bit is an XOR of at most 32 flops.
  sc_crc16 #(
      .DATA_WIDTH(FUSE_WORD_WIDTH)
  ) u_read_crc (
      .i_crc (crc_r),
      .i_data(word_r),
      .o_crc (crc_word)
  );

  assign marker_word = word_valid_r & (word_addr_r == MARKER_ADDR);
  assign crc_word_valid = word_valid_r & (word_addr_r == CRC_ADDR);
  assign crc_match = crc_r == word_r;
  assign load = crc_word_valid & crc_match;
  assign crc_nxt = (word_valid_r && word_addr_r != CRC_ADDR) ? crc_word : crc_r;

  always_comb begin
    status_nxt = status_r;
    if (marker_word && word_r == FUSE_MARKER_BLANK) begin
      status_nxt = FUSE_BLANK;
    end else if (marker_word && word_r != FUSE_MARKER_PROGRAMMED) begin
      status_nxt = FUSE_CRC_ERROR;
    end else if (crc_word_valid) begin
      status_nxt = crc_match ? FUSE_LOADED : FUSE_CRC_ERROR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      crc_r    <= CRC_INIT;
      status_r <= FUSE_READING;
    end else begin
      crc_r    <= crc_nxt;
      status_r <= status_nxt;
    end
  end

  // Shift the data words in, word 1 ends at the bottom
  always_ff @(posedge i_clk) begin
    if (word_valid_r && word_addr_r != MARKER_ADDR && word_addr_r != CRC_ADDR) begin
      data_r <= {word_r, data_r[DATA_WIDTH-1:FUSE_WORD_WIDTH]};
    end
  end

  assign o_status    = status_r;
  assign o_crc_error = status_r == FUSE_CRC_ERROR;

  // Accept writes to the repair words only after the load, so the load
  // never overwrites a repair that MBIST has applied
  assign ready = status_r != FUSE_READING;
  assign apply = i_apply_staged & i_hold_path & ready;
  assign soft_write  = i_soft_write & i_hold_path & ready;

  // Stage register writes
  always_comb begin
    staged_nxt       = staged_r;
    staged_valid_nxt = staged_valid_r;
    staged_write     = '0;
    if (apply) begin
      staged_valid_nxt = '0;
      staged_write     = '1;
    end
    if (i_stage_write) begin
      staged_nxt[i_stage_mem]       = i_stage_repair;
      staged_valid_nxt[i_stage_mem] = 1'b1;
      staged_write[i_stage_mem]     = 1'b1;
    end
  end

  // Keep one parity bit over each staged word and its pending flag, taken
  // only when they are written
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      staged_parity_nxt[m] = staged_write[m] ? ^{staged_nxt[m], staged_valid_nxt[m]} :
          staged_parity_r[m];
      staged_mismatch[m] = staged_parity_r[m] ^ (^{staged_r[m], staged_valid_r[m]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_por_n || !i_rst_n) begin
      staged_r        <= '0;
      staged_valid_r  <= '0;
      staged_parity_r <= '0;
    end else begin
      staged_r        <= staged_nxt;
      staged_valid_r  <= staged_valid_nxt;
      staged_parity_r <= staged_parity_nxt;
    end
  end

  assign o_staged_error = |staged_mismatch;

  // Select the new repair words. Parity is taken from the written value
  // only, so a flipped flop keeps disagreeing with its parity bit. The soft
  // repair writes only the memories of the verify run, because an analyzer
  // of another memory holds an untested copy of its repair word.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      repair_write[m] = load | (soft_write & i_soft_select[m]) | (apply & staged_valid_r[m]);
      if (load) begin
        repair_nxt[m] = data_r[m*REPAIR_WIDTH+:REPAIR_WIDTH];
      end else if (soft_write && i_soft_select[m]) begin
        repair_nxt[m] = i_soft_repair[m];
      end else if (apply && staged_valid_r[m]) begin
        repair_nxt[m] = staged_r[m];
      end else begin
        repair_nxt[m] = repair_r[m];
      end
      parity_nxt[m]      = repair_write[m] ? ^repair_nxt[m] : parity_r[m];
      parity_mismatch[m] = parity_r[m] ^ (^repair_r[m]);
    end
  end

  // Hold the repair words through a core reset
  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      repair_r       <= '0;
      parity_r       <= '0;
      parity_error_r <= 1'b0;
    end else begin
      repair_r       <= repair_nxt;
      parity_r       <= parity_nxt;
      parity_error_r <= |parity_mismatch;
    end
  end

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_out
    assign o_repair[m] = repair_r[m];
    assign o_staged[m] = staged_r[m];
  end

  assign o_staged_valid = staged_valid_r;
  assign o_parity_error = parity_error_r;

  // Build the record of the current repair words. The CRC is taken from the
  // repair flops into a flop of its own, so it follows a change one cycle
  // later and the 160-bit XOR tree ends at a register.
  assign record_data = {PAD_WIDTH'(0), repair_r};

  sc_crc16 #(
      .DATA_WIDTH(RECORD_CRC_WIDTH)
  ) u_record_crc (
      .i_crc (CRC_INIT),
      .i_data({record_data, FUSE_MARKER_PROGRAMMED}),
      .o_crc (record_crc_nxt)
  );

  always_ff @(posedge i_clk) begin
    record_crc_r <= record_crc_nxt;
  end

  always_comb begin
    o_record[FUSE_MARKER_WORD] = FUSE_MARKER_PROGRAMMED;
    for (int unsigned k = 1; k < FUSE_CRC_WORD; k++) begin
      o_record[k] = record_data[(k-1)*FUSE_WORD_WIDTH+:FUSE_WORD_WIDTH];
    end
    o_record[FUSE_CRC_WORD] = record_crc_r;
  end

  // Expose the control flops
  assign o_fdm_state.read = '{
          state: fetch_state_r,
          request: ~request_r,
          addr: addr_r,
          word_valid: word_valid_r,
          word_addr: word_addr_r,
          status: status_r
      };
  assign o_fdm_state.hold = '{
          staged_valid: staged_valid_r,
          parity: parity_r,
          parity_error: parity_error_r
      };

`ifndef SYNTHESIS
  // Enable the assertions once the power-on reset has been seen, because
  // before it the flops hold their random initial state
  bit por_seen;

  initial por_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_por_n) begin
      por_seen <= 1'b1;
    end
  end

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen)
      o_fuse_req && !i_fuse_valid |=> o_fuse_req && $stable(
      o_fuse_addr
  ))
  else $error("fuse request dropped or moved before its valid");

  a_request_state :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen)
      ~request_r == (fetch_state_r == FETCH_WORD))
  else $error("fuse request out of step with the read sequence");

  a_repair_changes :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen)
      repair_nxt != repair_r |-> load || i_hold_path)
  else $error("repair word changed outside the load and without the path held");

  a_load_once :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen) load |-> status_r == FUSE_READING)
  else $error("fuse load after the read ended");

  a_no_repair_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen)
      status_r == FUSE_READING |-> repair_r == '0)
  else $error("repair word set while the fuse record is read");

  a_parity_written :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen) |$past(
      repair_write
  ) |-> (parity_mismatch & $past(
      repair_write
  )) == '0)
  else $error("parity bit written out of step with its repair word");

  a_parity_flagged :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen) |parity_mismatch |=> o_parity_error)
  else $error("repair parity mismatch not flagged");

  a_staged_parity_written :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !i_rst_n || !por_seen) |$past(
      staged_write
  ) |-> (staged_mismatch & $past(
      staged_write
  )) == '0)
  else $error("staged parity bit written out of step with its word");

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_soft_check
    a_soft_write_selected :
    assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen)
        soft_write && !apply && !load && !i_soft_select[m] |=> $stable(
        repair_r[m]
    ))
    else $error("soft repair wrote memory %0d outside the verify selection", m);
  end

  a_parity_error_cause :
  assert property (@(posedge i_clk) disable iff (!i_por_n || !por_seen) o_parity_error |-> $past(
      |parity_mismatch
  ))
  else $error("parity error without a mismatch");
`endif

endmodule
