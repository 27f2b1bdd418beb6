// Stream nibble source assertions under random traffic

module tb_lpct_src_sva;
  import sc_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CHAN_FIFO_DEPTH = 4;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chan_en = 1'b1;
  logic owned = 1'b0;
  logic boundary = 1'b0;
  nibble_t chan = '0;
  logic tap_reset = 1'b0;
  logic fifo_valid = 1'b0;
  logic fifo_ready;
  logic nib_valid;
  nibble_t nib_data;
  logic nib_ready = 1'b0;
  logic src_tap;
  logic overrun;
  logic overflow;
  sc_fdm_pkg::fdm_src_t fdm_state;

  initial forever #6.25 clk = ~clk;

  sc_lpct_src #(
      .CHAN_FIFO_DEPTH(CHAN_FIFO_DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_chan_en   (chan_en),
      .i_owned     (owned),
      .i_boundary  (boundary),
      .i_chan      (chan),
      .i_tap_reset (tap_reset),
      .i_fifo_valid(fifo_valid),
      .i_fifo_data ('0),
      .o_fifo_ready(fifo_ready),
      .o_nib_valid (nib_valid),
      .o_nib_data  (nib_data),
      .i_nib_ready (nib_ready),
      .o_src_tap   (src_tap),
      .o_overrun   (overrun),
      .o_overflow  (overflow),
      .o_fdm_state (fdm_state)
  );

  bind sc_lpct_src sc_lpct_src_sva #(.CHAN_FIFO_DEPTH(CHAN_FIFO_DEPTH)) u_sva (.*);

  // Present a running count on the channels and drive the rest at random
  always @(posedge clk) begin
    chan <= chan + 1'b1;
    nib_ready <= ($urandom_range(99) < 70);
    boundary <= ($urandom_range(99) < 5);
    fifo_valid <= ($urandom_range(99) < 10);
    tap_reset <= ($urandom_range(999) < 5);
  end

  // Switch the source, ownership and reset now and then
  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    owned = 1'b1;
    for (int step = 0; step < CYCLES / 100; step++) begin
      repeat ($urandom_range(150, 50)) @(posedge clk);
      if (step % 100 == 0) begin
        $display("tb_lpct_src_sva: step %0d at %0t", step, $time);
      end
      @(negedge clk);
      case ($urandom_range(
          9
      ))
        0: chan_en = !chan_en;
        1: begin
          owned = 1'b0;
          repeat ($urandom_range(4, 1)) @(posedge clk);
          @(negedge clk) owned = 1'b1;
        end
        2: begin
          rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(posedge clk);
          @(negedge clk) rst_n = 1'b1;
        end
        default: chan_en = 1'b1;
      endcase
    end
    repeat (50) @(posedge clk);

    // Every property must have been exercised
    $display("tb_lpct_src_sva: %0d nibbles delivered, %0d overflows, %0d waits",
             u_dut.u_sva.hits_delivered, u_dut.u_sva.hits_flagged, u_dut.u_sva.hits_progress);
    if ((u_dut.u_sva.hits_delivered == 0) || (u_dut.u_sva.hits_flagged == 0) ||
        (u_dut.u_sva.hits_progress == 0)) begin
      $error("tb_lpct_src_sva: a property was never exercised");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
