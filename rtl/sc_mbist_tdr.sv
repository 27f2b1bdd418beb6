// Memory BIST register-access TDR

module sc_mbist_tdr
  import sc_mbist_regs_pkg::mb_access_req_t;
  import sc_mbist_regs_pkg::mb_access_rsp_t;
  import sc_mbist_regs_pkg::mb_data_t;
  import sc_mbist_regs_pkg::MB_DATA_WIDTH;
  import sc_mbist_regs_pkg::MB_WORD_WIDTH;
  import sc_mbist_tdr_pkg::*;
(
    // Instrument port of the network, TCK domain
    input  logic i_tck,
    input  logic i_tap_reset,
    input  logic i_select,
    input  logic i_capture,
    input  logic i_shift,
    input  logic i_update,
    input  logic i_si,
    output logic o_so,

    // Register access, core domain
    input  logic           i_clk,
    input  logic           i_rst_n,
    output logic           o_req_valid,
    output mb_access_req_t o_req,
    input  logic           i_rsp_valid,
    input  mb_access_rsp_t i_rsp
);

  // The crossings resume a few TCK cycles after the core reset indication
  // falls, once the core side has realigned. Report the core as ready only
  // after the indication has been low for READY_DELAY cycles, as the TAP's
  // access register does.
  localparam int unsigned READY_DELAY = 8;
  localparam int unsigned READY_COUNT_WIDTH = $clog2(READY_DELAY + 1);
  localparam logic [READY_COUNT_WIDTH-1:0] READY_LAST = READY_COUNT_WIDTH'(READY_DELAY);
  localparam int unsigned SYNC_STAGES = 3;

  // Shifts since Capture-DR, saturating at one full word
  localparam int unsigned SHIFT_COUNT_WIDTH = $clog2(TDR_WIDTH + 1);
  localparam logic [SHIFT_COUNT_WIDTH-1:0] SHIFT_FULL = SHIFT_COUNT_WIDTH'(TDR_WIDTH);
  localparam tdr_check_t CHECK_POLY = TDR_CHECK_WIDTH'(TDR_CHECK_POLY);
  localparam tdr_check_t CHECK_INIT = TDR_CHECK_WIDTH'(TDR_CHECK_INIT);
  localparam tdr_check_t CHECK_XOROUT = TDR_CHECK_WIDTH'(TDR_CHECK_XOROUT);

  // CRC of the payload, most significant bit first
  function automatic tdr_check_t payload_check(tdr_payload_t payload);
    tdr_check_t remainder;
    logic       feedback;
    remainder = CHECK_INIT;
    for (int b = TDR_CHECK - 1; b >= 0; b--) begin
      feedback  = remainder[TDR_CHECK_WIDTH-1] ^ payload[b];
      remainder = {remainder[TDR_CHECK_WIDTH-2:0], 1'b0} ^ (feedback ? CHECK_POLY : '0);
    end
    return remainder ^ CHECK_XOROUT;
  endfunction

  // Reset indications across the domains
  logic                                   tap_reset_n;
  logic                                   core_reset_tck;
  logic                                   tap_reset_core;

  // Scan and access state
  tdr_word_t                              shift_r;
  tdr_word_t                              shift_nxt;
  logic           [SHIFT_COUNT_WIDTH-1:0] shift_count_r;
  logic           [SHIFT_COUNT_WIDTH-1:0] shift_count_nxt;
  logic                                   tag_r;
  logic                                   tag_nxt;
  logic                                   awaiting_r;
  logic                                   awaiting_nxt;
  logic                                   done_r;
  logic                                   done_nxt;
  logic                                   error_r;
  logic                                   error_nxt;
  logic                                   dropped_r;
  logic                                   dropped_nxt;
  logic                                   rejected_r;
  logic                                   rejected_nxt;
  mb_data_t                               rdata_r;
  mb_data_t                               rdata_nxt;
  logic           [READY_COUNT_WIDTH-1:0] ready_count_r;
  logic           [READY_COUNT_WIDTH-1:0] ready_count_nxt;
  logic                                   core_ready;
  tdr_word_t                              captured;
  logic                                   capture;
  logic                                   shift;
  logic                                   update;
  logic                                   new_tag;
  tdr_check_t                             check_expected;
  logic                                   word_valid;
  logic                                   access_wanted;
  logic                                   access_reject;
  logic                                   access_issue;
  logic                                   access_drop;
  logic                                   rsp_take;

  // Crossings
  logic                                   req_ready;
  mb_access_req_t                         tck_req;
  logic                                   tck_rsp_valid;
  mb_access_rsp_t                         tck_rsp;
  logic                                   core_rsp_ready;

  assign tap_reset_n = ~i_tap_reset;

  // Bring each side's reset into the other domain
  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_tap_reset_sync (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_peer_rst_n(tap_reset_n),
      .o_peer_reset(tap_reset_core)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_core_reset_sync (
      .i_clk       (i_tck),
      .i_rst_n     (tap_reset_n),
      .i_peer_rst_n(i_rst_n),
      .o_peer_reset(core_reset_tck)
  );

  // Count TCK cycles since the core left reset
  always_comb begin
    ready_count_nxt = ready_count_r;
    if (core_reset_tck) begin
      ready_count_nxt = '0;
    end else if (ready_count_r != READY_LAST) begin
      ready_count_nxt = ready_count_r + 1'b1;
    end
  end

  // Drop readiness in the same cycle the indication rises
  assign core_ready = (ready_count_r == READY_LAST) && !core_reset_tck;

  // Qualify the shared enables with the select
  assign capture = i_select & i_capture;
  assign shift = i_select & i_shift;
  assign update = i_select & i_update;

  // Capture the result of the last access, or shift toward the TDO end
  always_comb begin
    captured                    = '0;
    captured[MB_DATA_WIDTH-1:0] = rdata_r;
    captured[TDR_DONE]          = done_r;
    captured[TDR_REFUSED]       = error_r;
    captured[TDR_READY]         = core_ready;
    captured[TDR_DROPPED]       = dropped_r;
    captured[TDR_REJECTED]      = rejected_r;
    captured[TDR_TAG]           = tag_r;
  end

  always_comb begin
    shift_nxt       = shift_r;
    shift_count_nxt = shift_count_r;
    if (capture) begin
      shift_nxt       = captured;
      shift_count_nxt = '0;
    end else if (shift) begin
      shift_nxt = {i_si, shift_r[TDR_WIDTH-1:1]};
      if (shift_count_r != SHIFT_FULL) begin
        shift_count_nxt = shift_count_r + 1'b1;
      end
    end
  end

  assign o_so = shift_r[0];

  // Issue an access at Update-DR only for a new tag, so that a scan that
  // shifts the last value back in repeats nothing. A word with a new tag also
  // needs a full word of shifts since Capture-DR and a matching check field.
  // Otherwise it is rejected, because five TMS high from Shift-DR pass
  // Update-DR with a partly shifted word on the way to Test-Logic-Reset.
  assign new_tag = shift_r[TDR_TAG] != tag_r;
  assign check_expected = payload_check(shift_r[TDR_CHECK-1:0]);
  assign word_valid = shift_count_r == SHIFT_FULL &&
      shift_r[TDR_CHECK+:TDR_CHECK_WIDTH] == check_expected;
  assign access_wanted = update && new_tag && word_valid;
  assign access_reject = update && new_tag && !word_valid;
  assign access_issue = access_wanted && !awaiting_r && core_ready && req_ready;
  assign access_drop = access_wanted && !access_issue;
  assign rsp_take = tck_rsp_valid && awaiting_r;

  assign tck_req = '{
          write: shift_r[TDR_WRITE],
          word: shift_r[TDR_WORD+:MB_WORD_WIDTH],
          wdata: shift_r[MB_DATA_WIDTH-1:0]
      };

  // Track the access in flight and its result
  always_comb begin
    tag_nxt      = tag_r;
    awaiting_nxt = awaiting_r;
    done_nxt     = done_r;
    error_nxt    = error_r;
    dropped_nxt  = dropped_r;
    rejected_nxt = rejected_r;
    rdata_nxt    = rdata_r;
    if (access_issue) begin
      tag_nxt      = shift_r[TDR_TAG];
      awaiting_nxt = 1'b1;
      done_nxt     = 1'b0;
    end
    if (rsp_take) begin
      awaiting_nxt = 1'b0;
      done_nxt     = 1'b1;
      error_nxt    = tck_rsp.error;
      rdata_nxt    = tck_rsp.rdata;
    end
    if (access_drop) begin
      dropped_nxt = 1'b1;
    end else if (capture) begin
      dropped_nxt = 1'b0;
    end
    if (access_reject) begin
      rejected_nxt = 1'b1;
    end else if (capture) begin
      rejected_nxt = 1'b0;
    end

    // A core reset loses the access in flight, so stop waiting for it
    if (core_reset_tck) begin
      awaiting_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_tck) begin
    if (i_tap_reset) begin
      shift_r       <= '0;
      shift_count_r <= '0;
      tag_r         <= 1'b0;
      awaiting_r    <= 1'b0;
      done_r        <= 1'b0;
      error_r       <= 1'b0;
      dropped_r     <= 1'b0;
      rejected_r    <= 1'b0;
      rdata_r       <= '0;
      ready_count_r <= '0;
    end else begin
      shift_r       <= shift_nxt;
      shift_count_r <= shift_count_nxt;
      tag_r         <= tag_nxt;
      awaiting_r    <= awaiting_nxt;
      done_r        <= done_nxt;
      error_r       <= error_nxt;
      dropped_r     <= dropped_nxt;
      rejected_r    <= rejected_nxt;
      rdata_r       <= rdata_nxt;
      ready_count_r <= ready_count_nxt;
    end
  end

  // Cross the request to the core and the response back. The TAP reset
  // clears the TCK sides at once, as TRST does for the TAP's own crossings,
  // so that the core side can realign to them.
  sc_xhs #(
      .WIDTH          ($bits(mb_access_req_t)),
      .SYNC_STAGES    (SYNC_STAGES),
      .SRC_ASYNC_RESET(1'b1),
      .DST_ASYNC_RESET(1'b0)
  ) u_req_xhs (
      .i_src_clk       (i_tck),
      .i_src_rst_n     (tap_reset_n),
      .i_src_sync_rst_n(tap_reset_n),
      .i_src_peer_reset(core_reset_tck),
      .i_src_valid     (access_issue),
      .i_src_data      (tck_req),
      .o_src_ready     (req_ready),
      .i_dst_clk       (i_clk),
      .i_dst_rst_n     (i_rst_n),
      .i_dst_sync_rst_n(1'b1),
      .i_dst_peer_reset(tap_reset_core),
      .o_dst_valid     (o_req_valid),
      .o_dst_data      (o_req)
  );

  sc_xhs #(
      .WIDTH          ($bits(mb_access_rsp_t)),
      .SYNC_STAGES    (SYNC_STAGES),
      .SRC_ASYNC_RESET(1'b0),
      .DST_ASYNC_RESET(1'b1)
  ) u_rsp_xhs (
      .i_src_clk       (i_clk),
      .i_src_rst_n     (i_rst_n),
      .i_src_sync_rst_n(1'b1),
      .i_src_peer_reset(tap_reset_core),
      .i_src_valid     (i_rsp_valid),
      .i_src_data      (i_rsp),
      .o_src_ready     (core_rsp_ready),
      .i_dst_clk       (i_tck),
      .i_dst_rst_n     (tap_reset_n),
      .i_dst_sync_rst_n(tap_reset_n),
      .i_dst_peer_reset(core_reset_tck),
      .o_dst_valid     (tck_rsp_valid),
      .o_dst_data      (tck_rsp)
  );

`ifndef SYNTHESIS
  // Check the TCK side: an access goes only with a new tag, a full word
  // with its check and nothing in flight, and the accepted tag moves only with it
  a_issue_new_tag :
  assert property (@(posedge i_tck) disable iff (i_tap_reset) access_issue |-> update &&
      !awaiting_r && shift_r[TDR_TAG] != tag_r);

  a_issue_full_word :
  assert property (@(posedge i_tck) disable iff (i_tap_reset) access_issue |->
      shift_count_r == SHIFT_FULL && shift_r[TDR_CHECK+:TDR_CHECK_WIDTH] == check_expected);

  a_reject_silent :
  assert property (@(posedge i_tck) disable iff (i_tap_reset) access_reject |-> !access_issue &&
      !access_drop ##1 rejected_r);

  a_count_bounded :
  assert property (@(posedge i_tck) disable iff (i_tap_reset) shift_count_r <= SHIFT_FULL);

  a_tag_with_issue :
  assert property (@(posedge i_tck) disable iff (i_tap_reset) !access_issue |=> $stable(tag_r));

  a_same_tag_silent :
  assert property (@(posedge i_tck) disable iff (i_tap_reset) update &&
      shift_r[TDR_TAG] == tag_r |-> !access_issue && !access_drop && !access_reject);

  // The enables come one at a time
  a_one_enable :
  assert property (@(posedge i_tck) $onehot0({i_capture, i_shift, i_update}));

  // Check the core side: the response crossing is free for every response,
  // since one access at a time is in flight. A TAP reset may leave the
  // answer of a request without its crossing.
  logic stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || tap_reset_core) begin
      stale_r <= tap_reset_core;
    end else if (o_req_valid) begin
      stale_r <= 1'b0;
    end
  end

  a_response_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || tap_reset_core) i_rsp_valid &&
      !stale_r |-> core_rsp_ready);
`endif

endmodule
