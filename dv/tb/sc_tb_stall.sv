// Receiver link stall for the FIFO overflow tests

module sc_tb_stall (
    input logic i_clk
);
  import sc_pkg::*;

  localparam int unsigned HOLD_LIMIT = 200;
  localparam int unsigned WATCH_CYCLES = 64;

  // The receiver takes a nibble at the coming edge
  function automatic bit taking();
    return tb_top.u_dut.u_lpct.nib_valid && tb_top.u_dut.u_lpct.nib_ready;
  endfunction

  // Count the nibbles the receiver takes. At the count, hold the link from the
  // nibble source to the receiver until the channel FIFO is full with a sample
  // due. Release it in that cycle, so the receiver takes one more nibble while
  // the sample overflows, and the FIFO has room again at the next sample.
  always @(negedge i_clk) begin
    if (sc_tb_pkg::stall != null && sc_tb_pkg::stall.armed) begin
      if (taking() && (sc_tb_pkg::stall.taken != 0 || tb_top.u_dut.u_lpct.nib_data != NIB_IDLE))
        sc_tb_pkg::stall.taken++;
      if (sc_tb_pkg::stall.taken != 0 && sc_tb_pkg::stall.taken == sc_tb_pkg::stall.after) begin
        sc_tb_pkg::stall.armed = 1'b0;
        @(posedge i_clk);
        #1ns;
        force tb_top.u_dut.u_lpct.nib_valid = 1'b0;
        force tb_top.u_dut.u_lpct.nib_ready = 1'b0;
        $display("stall: link held after %0d nibbles", sc_tb_pkg::stall.taken);
        do begin
          @(negedge i_clk);
          sc_tb_pkg::stall.held_cycles++;
          if (sc_tb_pkg::stall.held_cycles > HOLD_LIMIT)
            $fatal(1, "stall: the channel FIFO did not fill in %0d cycles", HOLD_LIMIT);
        end while (!(tb_top.u_dut.u_lpct.u_src.chan_sample && tb_top.u_dut.u_lpct.u_src.chan_full));
        release tb_top.u_dut.u_lpct.nib_valid;
        release tb_top.u_dut.u_lpct.nib_ready;
        #1ns;
        if (taking()) sc_tb_pkg::stall.taken++;
        $display("stall: link released after %0d cycles, %0d nibbles taken",
                 sc_tb_pkg::stall.held_cycles, sc_tb_pkg::stall.taken);
        repeat (WATCH_CYCLES) begin
          @(negedge i_clk);
          if (tb_top.u_dut.u_lpct.src_overflow) sc_tb_pkg::stall.overflows++;
        end
        sc_tb_pkg::stall.done = 1'b1;
      end
    end
  end

endmodule
