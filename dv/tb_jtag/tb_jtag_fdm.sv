// Control flop corruption for the fault detection tests

module tb_jtag_fdm (
    input  logic i_clk,
    input  int   i_request,
    output bit   o_done,
    output bit   o_found
);

  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;

  // Search a table without the checker of the design
  function automatic bit listed(int unsigned part, logic [15:0] value);
    unique case (part)
      PART_RX_FRAME: foreach (RX_FRAME_LEGAL[i]) if (16'(RX_FRAME_LEGAL[i]) == value) return 1'b1;
      PART_RX_DECODE:
      foreach (RX_DECODE_LEGAL[i]) if (16'(RX_DECODE_LEGAL[i]) == value) return 1'b1;
      PART_SEQ_LOAD: foreach (SEQ_LOAD_LEGAL[i]) if (16'(SEQ_LOAD_LEGAL[i]) == value) return 1'b1;
      PART_SEQ_CAPTURE:
      foreach (SEQ_CAPTURE_LEGAL[i]) if (16'(SEQ_CAPTURE_LEGAL[i]) == value) return 1'b1;
      PART_CTL: foreach (CTL_LEGAL[i]) if (16'(CTL_LEGAL[i]) == value) return 1'b1;
      PART_REGS: foreach (REGS_LEGAL[i]) if (16'(REGS_LEGAL[i]) == value) return 1'b1;
      PART_SRC: foreach (SRC_LEGAL[i]) if (16'(SRC_LEGAL[i]) == value) return 1'b1;
      PART_OCC_OWNER:
      foreach (OCC_OWNER_LEGAL[i]) if (16'(OCC_OWNER_LEGAL[i]) == value) return 1'b1;
      PART_OCC_PULSE:
      foreach (OCC_PULSE_LEGAL[i]) if (16'(OCC_PULSE_LEGAL[i]) == value) return 1'b1;
      default: foreach (CWDEC_LEGAL[i]) if (16'(CWDEC_LEGAL[i]) == value) return 1'b1;
    endcase
    return 1'b0;
  endfunction

  // Force one state register for one edge, with a value that makes its partition unlisted
  always @(negedge i_clk) begin
    if (i_request >= 0 && !o_done) begin
      fdm_rx_t rx;
      fdm_seq_t seq;
      fdm_ctl_t ctl;
      fdm_regs_t regs;
      fdm_src_t src;
      fdm_occ_t occ;
      fdm_cwdec_t cwdec;
      int unsigned pick;

      // The forced flop breaks the unit's own invariants on purpose
      $assertoff;
      tb_jtag.dut.u_fault_check.fault_injected = 1'b1;
      o_found = 1'b0;
      rx = tb_jtag.dut.lpct_fdm_state.rx;
      seq = tb_jtag.dut.lpct_fdm_state.seq;
      ctl = tb_jtag.dut.lpct_fdm_state.ctl;
      regs = tb_jtag.dut.lpct_fdm_state.regs;
      src = tb_jtag.dut.lpct_fdm_state.src;
      occ = tb_jtag.dut.occ_fdm_state;
      cwdec = tb_jtag.dut.cw_fdm_state;
      for (pick = 0; pick < 16 && !o_found; pick++) begin
        unique case (i_request)
          PART_RX_FRAME: begin
            rx.frame.state = 4'(pick);
            o_found = !listed(PART_RX_FRAME, 16'(rx.frame));
          end
          PART_RX_DECODE: begin
            {rx.decode.cw_error, rx.decode.cw_nib_valid} = 2'(pick);
            o_found = !listed(PART_RX_DECODE, 16'(rx.decode));
          end
          PART_SEQ_LOAD: begin
            seq.load.drain = 3'(pick);
            o_found = !listed(PART_SEQ_LOAD, 16'(seq.load));
          end
          PART_SEQ_CAPTURE: begin
            {seq.capture.cap_state, seq.capture.capture_start} = 3'(pick);
            o_found = !listed(PART_SEQ_CAPTURE, 16'(seq.capture));
          end
          PART_CTL: begin
            ctl.dict_count = 3'(pick);
            o_found = !listed(PART_CTL, 16'(ctl));
          end
          PART_REGS: begin
            {regs.snap_valid, regs.rsp_valid, regs.lbist_wait} = 3'(pick);
            o_found = !listed(PART_REGS, 16'(regs));
          end
          PART_SRC: begin
            {src.overrun, src.overflow} = 2'(pick);
            o_found = !listed(PART_SRC, 16'(src));
          end
          PART_OCC_OWNER: begin
            occ.owner.holder = 2'(pick);
            o_found = !listed(PART_OCC_OWNER, 16'(occ.owner));
          end
          PART_OCC_PULSE: begin
            {occ.pulse.shift_pulse, occ.pulse.capture_pulse} = 2'(pick);
            o_found = !listed(PART_OCC_PULSE, 16'(occ.pulse));
          end
          default: begin
            cwdec.ctl_op = 4'(pick);
            o_found = !listed(PART_CWDEC, 16'(cwdec));
          end
        endcase
      end
      if (o_found) begin
        $display("  forcing partition %0d for one edge", i_request);
        unique case (i_request)
          PART_RX_FRAME:
          force tb_jtag.dut.u_lpct.u_rx.state_r = type(tb_jtag.dut.u_lpct.u_rx.state_r)'(rx.frame.state);
          PART_RX_DECODE: begin
            force tb_jtag.dut.u_lpct.u_rx.cw_nib_valid_r = rx.decode.cw_nib_valid;
            force tb_jtag.dut.u_lpct.u_rx.cw_error_r = rx.decode.cw_error;
          end
          PART_SEQ_LOAD: force tb_jtag.dut.u_lpct.u_seq.drain_r = seq.load.drain;
          PART_SEQ_CAPTURE: begin
            force tb_jtag.dut.u_lpct.u_seq.cap_state_r = type(tb_jtag.dut.u_lpct.u_seq.cap_state_r)'(seq.capture.cap_state);
            force tb_jtag.dut.u_lpct.u_seq.capture_start_r = seq.capture.capture_start;
          end
          PART_CTL: force tb_jtag.dut.u_lpct.u_ctl.dict_count_r = ctl.dict_count;
          PART_REGS: begin
            force tb_jtag.dut.u_lpct.u_regs.snap_valid_r = regs.snap_valid;
            force tb_jtag.dut.u_lpct.u_regs.rsp_valid_r = regs.rsp_valid;
            force tb_jtag.dut.u_lpct.u_regs.lbist_wait_r = regs.lbist_wait;
          end
          PART_SRC: begin
            force tb_jtag.dut.u_lpct.u_src.overrun_r = src.overrun;
            force tb_jtag.dut.u_lpct.u_src.overflow_r = src.overflow;
          end
          PART_OCC_OWNER:
          force tb_jtag.dut.u_occ.holder_r = type (tb_jtag.dut.u_occ.holder_r)'(occ.owner.holder);
          PART_OCC_PULSE: begin
            force tb_jtag.dut.u_occ.shift_pulse_r = occ.pulse.shift_pulse;
            force tb_jtag.dut.u_occ.capture_pulse_r = occ.pulse.capture_pulse;
          end
          default:
          force tb_jtag.dut.u_cwdec.ctl_op_r = type (tb_jtag.dut.u_cwdec.ctl_op_r)'(cwdec.ctl_op);
        endcase
        @(negedge i_clk);
        release tb_jtag.dut.u_lpct.u_rx.state_r;
        release tb_jtag.dut.u_lpct.u_rx.cw_nib_valid_r;
        release tb_jtag.dut.u_lpct.u_rx.cw_error_r;
        release tb_jtag.dut.u_lpct.u_seq.drain_r;
        release tb_jtag.dut.u_lpct.u_seq.cap_state_r;
        release tb_jtag.dut.u_lpct.u_seq.capture_start_r;
        release tb_jtag.dut.u_lpct.u_ctl.dict_count_r;
        release tb_jtag.dut.u_lpct.u_regs.snap_valid_r;
        release tb_jtag.dut.u_lpct.u_regs.rsp_valid_r;
        release tb_jtag.dut.u_lpct.u_regs.lbist_wait_r;
        release tb_jtag.dut.u_lpct.u_src.overrun_r;
        release tb_jtag.dut.u_lpct.u_src.overflow_r;
        release tb_jtag.dut.u_occ.holder_r;
        release tb_jtag.dut.u_occ.shift_pulse_r;
        release tb_jtag.dut.u_occ.capture_pulse_r;
        release tb_jtag.dut.u_cwdec.ctl_op_r;
      end
      o_done = 1'b1;
    end
  end

endmodule
