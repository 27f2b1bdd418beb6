// Gray-pointer asynchronous FIFO

module sc_afifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH_LOG2 = 3,
    parameter int unsigned SYNC_STAGES = 3,
    parameter bit WRITE_ASYNC_RESET = 1'b1,
    parameter bit READ_ASYNC_RESET = 1'b0
) (
    // Write side
    input  logic             i_wclk,
    input  logic             i_wrst_n,
    input  logic             i_wpeer_reset,
    input  logic             i_wvalid,
    input  logic [WIDTH-1:0] i_wdata,
    output logic             o_wready,

    // Read side
    input  logic             i_rclk,
    input  logic             i_rrst_n,
    input  logic             i_rpeer_reset,
    output logic             o_rvalid,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_rready
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PTR_WIDTH = DEPTH_LOG2 + 1;

  typedef logic [PTR_WIDTH-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PTR_WIDTH-1] = gray[PTR_WIDTH-1];
    for (int i = PTR_WIDTH - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Storage, written in the write domain only
  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write side
  ptr_t wbin_r;
  ptr_t wbin_nxt;
  ptr_t wgray_r;
  ptr_t wgray_nxt;
  ptr_t rgray_wsync;
  logic write_flag;
  logic write_enable;
  logic unused_write_open;
  logic unused_write_realign;
  logic full;
  logic push;

  // Read side
  ptr_t rbin_r;
  ptr_t rbin_nxt;
  ptr_t rgray_r;
  ptr_t rgray_nxt;
  ptr_t wgray_rsync;
  logic read_flag;
  logic read_enable;
  logic unused_read_open;
  logic realign;
  logic empty;
  logic pop;

  // Cross the pointers
  sc_sync #(
      .WIDTH      (PTR_WIDTH),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0),
      .ASYNC_RESET(WRITE_ASYNC_RESET)
  ) u_rptr_sync (
      .i_clk  (i_wclk),
      .i_rst_n(i_wrst_n),
      .i_d    (rgray_r),
      .o_q    (rgray_wsync)
  );

  sc_sync #(
      .WIDTH      (PTR_WIDTH),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0),
      .ASYNC_RESET(READ_ASYNC_RESET)
  ) u_wptr_sync (
      .i_clk  (i_rclk),
      .i_rst_n(i_rrst_n),
      .i_d    (wgray_r),
      .o_q    (wgray_rsync)
  );

  // Hold and realign each side. Only the read side, the core, realigns: it
  // loads the synchronized write pointer after its own reset and after the
  // write-side indication falls, which empties the FIFO without a transfer.
  // The write side keeps its pointer and waits for the settled flag. After
  // its own reset the write side trusts that flag only if the read side has
  // dropped it by then, so a write-side reset must last three read cycles.
  // In the top the TAP stays in Test-Logic-Reset after TRST, which holds the
  // read side off for longer than that.
  sc_xside #(
      .SYNC_STAGES (SYNC_STAGES),
      .ASYNC_RESET (WRITE_ASYNC_RESET),
      .REALIGN     (1'b0),
      .BLOCKED_FLAG(1'b0)
  ) u_write_side (
      .i_clk       (i_wclk),
      .i_rst_n     (i_wrst_n),
      .i_sync_rst_n(1'b1),
      .i_peer_reset(i_wpeer_reset),
      .i_peer_flag (read_flag),
      .o_flag      (write_flag),
      .o_open      (unused_write_open),
      .o_enable    (write_enable),
      .o_realign   (unused_write_realign)
  );

  sc_xside #(
      .SYNC_STAGES (SYNC_STAGES),
      .ASYNC_RESET (READ_ASYNC_RESET),
      .REALIGN     (1'b1),
      .BLOCKED_FLAG(1'b0)
  ) u_read_side (
      .i_clk       (i_rclk),
      .i_rst_n     (i_rrst_n),
      .i_sync_rst_n(1'b1),
      .i_peer_reset(i_rpeer_reset),
      .i_peer_flag (write_flag),
      .o_flag      (read_flag),
      .o_open      (unused_read_open),
      .o_enable    (read_enable),
      .o_realign   (realign)
  );

  // Decide whether the write side may push
  assign full = (wgray_r == {~rgray_wsync[PTR_WIDTH-1-:2], rgray_wsync[PTR_WIDTH-3:0]});
  assign o_wready = write_enable && !full;
  assign push = i_wvalid && o_wready;

  // Advance the write pointer
  always_comb begin
    wbin_nxt  = wbin_r;
    wgray_nxt = wgray_r;
    if (push) begin
      wbin_nxt  = wbin_r + ptr_t'(1);
      wgray_nxt = bin_to_gray(wbin_nxt);
    end
  end

  if (WRITE_ASYNC_RESET) begin : g_write_async
    always_ff @(posedge i_wclk or negedge i_wrst_n) begin
      if (!i_wrst_n) begin
        wbin_r  <= '0;
        wgray_r <= '0;
      end else begin
        wbin_r  <= wbin_nxt;
        wgray_r <= wgray_nxt;
      end
    end
  end else begin : g_write_sync
    always_ff @(posedge i_wclk) begin
      if (!i_wrst_n) begin
        wbin_r  <= '0;
        wgray_r <= '0;
      end else begin
        wbin_r  <= wbin_nxt;
        wgray_r <= wgray_nxt;
      end
    end
  end

  // Store the pushed entry
  always_ff @(posedge i_wclk) begin
    if (push) begin
      mem_r[wbin_r[DEPTH_LOG2-1:0]] <= i_wdata;
    end
  end

  // Read once settled, realign when the hold ends
  assign empty = (rgray_r == wgray_rsync);
  assign o_rvalid = read_enable && !empty;
  assign o_rdata = mem_r[rbin_r[DEPTH_LOG2-1:0]];
  assign pop = o_rvalid && i_rready;

  always_comb begin
    rbin_nxt  = rbin_r;
    rgray_nxt = rgray_r;
    if (pop) begin
      rbin_nxt  = rbin_r + ptr_t'(1);
      rgray_nxt = bin_to_gray(rbin_nxt);
    end
    if (realign) begin
      rgray_nxt = wgray_rsync;
      rbin_nxt  = gray_to_bin(wgray_rsync);
    end
  end

  if (READ_ASYNC_RESET) begin : g_read_async
    always_ff @(posedge i_rclk or negedge i_rrst_n) begin
      if (!i_rrst_n) begin
        rbin_r  <= '0;
        rgray_r <= '0;
      end else begin
        rbin_r  <= rbin_nxt;
        rgray_r <= rgray_nxt;
      end
    end
  end else begin : g_read_sync
    always_ff @(posedge i_rclk) begin
      if (!i_rrst_n) begin
        rbin_r  <= '0;
        rgray_r <= '0;
      end else begin
        rbin_r  <= rbin_nxt;
        rgray_r <= rgray_nxt;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS

  bit write_checked;

  if (WRITE_ASYNC_RESET) begin : g_write_checked_async
    always_ff @(posedge i_wclk or negedge i_wrst_n) begin
      if (!i_wrst_n) begin
        write_checked <= 1'b0;
      end else begin
        write_checked <= 1'b1;
      end
    end
  end else begin : g_write_checked_sync
    always_ff @(posedge i_wclk) begin
      write_checked <= i_wrst_n;
    end
  end

  bit read_checked;

  if (READ_ASYNC_RESET) begin : g_read_checked_async
    always_ff @(posedge i_rclk or negedge i_rrst_n) begin
      if (!i_rrst_n) begin
        read_checked <= 1'b0;
      end else begin
        read_checked <= 1'b1;
      end
    end
  end else begin : g_read_checked_sync
    always_ff @(posedge i_rclk) begin
      read_checked <= i_rrst_n;
    end
  end

  ptr_t write_level;
  ptr_t read_level;

  assign write_level = wbin_r - gray_to_bin(rgray_wsync);
  assign read_level  = gray_to_bin(wgray_rsync) - rbin_r;

  property p_write_level;
    @(posedge i_wclk) disable iff (!write_checked) write_enable |-> (write_level <= ptr_t'(DEPTH));
  endproperty
  a_write_level :
  assert property (p_write_level);

  property p_no_push_when_full;
    @(posedge i_wclk) disable iff (!write_checked) push |-> (write_level < ptr_t'(DEPTH));
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full);

  property p_read_level;
    @(posedge i_rclk) disable iff (!read_checked) read_enable |-> (read_level <= ptr_t'(DEPTH));
  endproperty
  a_read_level :
  assert property (p_read_level);

  property p_no_pop_when_empty;
    @(posedge i_rclk) disable iff (!read_checked) pop |-> (read_level != '0);
  endproperty
  a_no_pop_when_empty :
  assert property (p_no_pop_when_empty);

  property p_write_gray_step;
    @(posedge i_wclk) disable iff (!write_checked) ($countones(
        wgray_r ^ $past(wgray_r)
    ) <= 1);
  endproperty
  a_write_gray_step :
  assert property (p_write_gray_step);

  property p_read_gray_step;
    @(posedge i_rclk) disable iff (!read_checked) !$past(
        realign
    ) |-> ($countones(
        rgray_r ^ $past(rgray_r)
    ) <= 1);
  endproperty
  a_read_gray_step :
  assert property (p_read_gray_step);

  property p_realign_empty;
    @(posedge i_rclk) disable iff (!read_checked) realign |=> (rgray_r == $past(
        wgray_rsync
    ));
  endproperty
  a_realign_empty :
  assert property (p_realign_empty);

  property p_write_idle_in_peer_reset;
    @(posedge i_wclk) i_wpeer_reset |-> !o_wready;
  endproperty
  a_write_idle_in_peer_reset :
  assert property (p_write_idle_in_peer_reset);

  property p_read_idle_in_peer_reset;
    @(posedge i_rclk) i_rpeer_reset |-> !o_rvalid;
  endproperty
  a_read_idle_in_peer_reset :
  assert property (p_read_idle_in_peer_reset);
`endif

endmodule
