// Clock controller assertions under random sessions

module tb_occ_sva;
  import sc_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ate_req = 1'b0;
  logic lbist_want = 1'b0;
  logic lbist_cut = 1'b0;
  logic lbist_req;
  logic mbist_req = 1'b0;
  int late_owner = 0;
  int late_delay = 0;
  logic ack_held = 1'b0;
  logic quiesce_ack = 1'b0;
  capture_cfg_t capture_cfg = '{rise_settle: 4'd2, fall_settle: 4'd2, double_pulse: 1'b1};
  logic [sc_lbist_pkg::RESET_CYCLES_WIDTH-1:0] reset_cycles = 8'd16;
  logic slice_valid = 1'b0;
  logic capture_start = 1'b0;
  logic capture_decide = 1'b0;
  logic capture_take = 1'b0;
  owner_e owner;
  owner_e holder;
  logic path_ready;
  logic path_drop;
  logic refused;
  logic lbist_refused;
  logic mbist_grant;
  logic mbist_held;
  logic mbist_refused;
  logic idle;
  logic quiesce_req;
  logic shift_pulse;
  logic capture_done;
  logic cut_clk;
  logic scan_en;
  logic cut_rst_n;
  sc_fdm_pkg::fdm_occ_t fdm_state;
  int unsigned decide_in = 0;
  bit capture_open = 1'b0;

  initial forever #6.25 clk = ~clk;

  sc_occ u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_req),
      .i_lbist_req     (lbist_req),
      .i_mbist_req     (mbist_req),
      .o_mbist_grant   (mbist_grant),
      .o_mbist_held    (mbist_held),
      .o_mbist_refused (mbist_refused),
      .o_owner         (owner),
      .o_holder        (holder),
      .o_path_ready    (path_ready),
      .o_path_drop     (path_drop),
      .o_refused       (refused),
      .o_lbist_refused (lbist_refused),
      .o_idle          (idle),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (quiesce_ack),
      .i_capture_cfg   (capture_cfg),
      .i_reset_cycles  (reset_cycles),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .i_capture_owed  (1'b0),
      .o_capture_pulsed(),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (cut_rst_n),
      .o_fdm_state     (fdm_state)
  );

  bind sc_occ sc_occ_sva u_sva (.*);

  // Withdraw the LBIST request now and then between the decision and the pair
  assign lbist_req = lbist_want && !lbist_cut;

  // Acknowledge the quiesce request after a few cycles, and drop it now and then
  always @(posedge clk) begin
    if (ack_held) begin
      quiesce_ack <= 1'b0;
    end else if (!quiesce_req) begin
      quiesce_ack <= ($urandom_range(99) < 5) ? 1'b1 : 1'b0;
    end else if (!quiesce_ack) begin
      quiesce_ack <= ($urandom_range(99) < 30);
    end else begin
      quiesce_ack <= ($urandom_range(999) >= 2);
    end
  end

  // Offer slices, start captures on an owned path and decide them later
  always @(posedge clk) begin
    slice_valid <= ($urandom_range(99) < 80);
    capture_start <= 1'b0;
    capture_decide <= 1'b0;
    if (path_ready && !capture_open && ($urandom_range(99) < 4)) begin
      capture_start <= 1'b1;
      capture_open <= 1'b1;
      decide_in <= $urandom_range(6);
    end else if (capture_open) begin
      if (decide_in == 0) begin
        capture_decide <= 1'b1;
        capture_take   <= ($urandom_range(99) < 80);
        capture_open   <= 1'b0;
      end else begin
        decide_in <= decide_in - 1;
      end
    end
    if (!path_ready && !capture_start) begin
      capture_open <= 1'b0;
    end
  end

  // Withdraw the LBIST request just after some launch pulses, in the high
  // phase of the clock, so that it falls between launch and capture
  always @(posedge clk) begin
    #1;
    if (!lbist_want) begin
      lbist_cut = 1'b0;
    end else if (cut_clk && !scan_en && path_ready && (holder == OWNER_LBIST) && ($urandom_range(
            99
        ) < 30)) begin
      lbist_cut = 1'b1;
    end
  end

  // Raise a second request some cycles into a session
  always @(posedge clk) begin
    if (late_delay > 1) begin
      late_delay <= late_delay - 1;
    end else if (late_delay == 1) begin
      late_delay <= 0;
      case (late_owner)
        0: ate_req <= 1'b1;
        1: lbist_want <= 1'b1;
        default: mbist_req <= 1'b1;
      endcase
    end
  end

  // Run sessions of the three owners, with conflicts and core resets
  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int session = 0; session < CYCLES / 400; session++) begin
      if (session % 20 == 0) begin
        $display("tb_occ_sva: session %0d at %0t", session, $time);
      end
      @(negedge clk);
      if (!quiesce_req) begin
        capture_cfg = '{
            rise_settle: 4'($urandom_range(6, 1)),
            fall_settle: 4'($urandom_range(6, 1)),
            double_pulse: 1'($urandom_range(1))
        };
        reset_cycles = ($urandom_range(9) == 0) ? 8'($urandom_range(255, 1)) :
            8'($urandom_range(8, 1));
      end

      // Withhold the acknowledge in some sessions, so scan enable never rises
      ack_held = ($urandom_range(4) == 0);
      case ($urandom_range(
          9
      ))
        0, 1: ate_req = 1'b1;
        2, 3: lbist_want = 1'b1;
        4: begin
          ate_req    = 1'b1;
          lbist_want = 1'b1;
        end
        5, 6: mbist_req = 1'b1;
        7: begin
          mbist_req  = 1'b1;
          lbist_want = 1'b1;
        end
        8: begin
          ate_req   = 1'b1;
          mbist_req = 1'b1;
        end
        default: begin
          ate_req    = 1'b1;
          lbist_want = 1'b1;
          mbist_req  = 1'b1;
        end
      endcase

      // Let another owner ask later in some sessions
      if ($urandom_range(2) == 0) begin
        late_owner = $urandom_range(2);
        late_delay = $urandom_range(80, 1);
      end
      repeat (ack_held ? $urandom_range(20, 1) : $urandom_range(500, 100)) @(posedge clk);
      @(negedge clk);
      if ($urandom_range(9) == 0) begin
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        @(negedge clk) rst_n = 1'b1;
      end
      late_delay = 0;
      ate_req    = 1'b0;
      lbist_want = 1'b0;
      mbist_req  = 1'b0;
      repeat ($urandom_range(60, 1)) @(posedge clk);
      ack_held = 1'b0;
    end
    repeat (50) @(posedge clk);

    // Every property must have been exercised
    $display(
        "tb_occ_sva: %0d owner changes, %0d scan enable rises, %0d shift pulses, %0d slice waits",
        u_dut.u_sva.hits_owner_change, u_dut.u_sva.hits_scan_en_rise, u_dut.u_sva.hits_shift_pulse,
        u_dut.u_sva.hits_shift_wait);
    $display("tb_occ_sva: %0d capture pulses, %0d pairs with the LBIST request withdrawn",
             u_dut.u_sva.hits_pair, u_dut.u_sva.hits_pair_drop);
    $display(
        "tb_occ_sva: %0d CUT reset sequences, %0d LBIST releases without scan enable, %0d LBIST refusals",
        u_dut.u_sva.hits_reset_sequence, u_dut.u_sva.hits_release_no_rise,
        u_dut.u_sva.hits_lbist_refused);
    $display(
        "tb_occ_sva: %0d memory BIST grant cycles, %0d releases, %0d refusals of it, %0d of LBIST under it, %0d takes with priority",
        u_dut.u_sva.hits_mbist_grant, u_dut.u_sva.hits_mbist_release,
        u_dut.u_sva.hits_mbist_refused, u_dut.u_sva.hits_mbist_refuses,
        u_dut.u_sva.hits_mbist_priority);
    if ((u_dut.u_sva.hits_owner_change == 0) || (u_dut.u_sva.hits_scan_en_rise == 0) ||
        (u_dut.u_sva.hits_shift_pulse == 0) || (u_dut.u_sva.hits_pair == 0) ||
        (u_dut.u_sva.hits_pair_drop == 0) || (u_dut.u_sva.hits_shift_wait == 0) ||
        (u_dut.u_sva.hits_reset_sequence == 0) || (u_dut.u_sva.hits_release_no_rise == 0) ||
        (u_dut.u_sva.hits_lbist_refused == 0) || (u_dut.u_sva.hits_mbist_grant == 0) ||
        (u_dut.u_sva.hits_mbist_release == 0) || (u_dut.u_sva.hits_mbist_refused == 0) ||
        (u_dut.u_sva.hits_mbist_refuses == 0) || (u_dut.u_sva.hits_mbist_priority == 0)) begin
      $error("tb_occ_sva: a property was never exercised");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
