// Control flop corruption for the fault detection tests

module tb_jtag_fdm (
    input  logic i_clk,
    input  int   i_request,
    output bit   o_done,
    output bit   o_found
);

  import sc_lbist_pkg::*;
  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;

  // Requests from PARITY_BASE on flip one parity bit of the LBIST register file
  localparam int PARITY_BASE = NUM_PARTITIONS;

  // A new request is served at the next falling edge
  int served = -1;

  assign o_done = (i_request >= 0) && (served == i_request);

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
      PART_SLICE: foreach (SLICE_LEGAL[i]) if (16'(SLICE_LEGAL[i]) == value) return 1'b1;
      PART_LB_RUN: foreach (LB_RUN_LEGAL[i]) if (16'(LB_RUN_LEGAL[i]) == value) return 1'b1;
      PART_LB_SESSION:
      foreach (LB_SESSION_LEGAL[i]) if (16'(LB_SESSION_LEGAL[i]) == value) return 1'b1;
      PART_LB_CAPTURE:
      foreach (LB_CAPTURE_LEGAL[i]) if (16'(LB_CAPTURE_LEGAL[i]) == value) return 1'b1;
      PART_LB_LOAD: foreach (LB_LOAD_LEGAL[i]) if (16'(LB_LOAD_LEGAL[i]) == value) return 1'b1;
      PART_LB_COMPARE:
      foreach (LB_COMPARE_LEGAL[i]) if (16'(LB_COMPARE_LEGAL[i]) == value) return 1'b1;
      PART_LB_CONTROL:
      foreach (LB_CONTROL_LEGAL[i]) if (16'(LB_CONTROL_LEGAL[i]) == value) return 1'b1;
      PART_LB_TAP: foreach (LB_TAP_LEGAL[i]) if (16'(LB_TAP_LEGAL[i]) == value) return 1'b1;
      PART_LB_PREFETCH:
      foreach (LB_PREFETCH_LEGAL[i]) if (16'(LB_PREFETCH_LEGAL[i]) == value) return 1'b1;
      PART_LB_RESULT_HI:
      foreach (LB_RESULT_HI_LEGAL[i]) if (16'(LB_RESULT_HI_LEGAL[i]) == value) return 1'b1;
      PART_LB_RESULT_LO:
      foreach (LB_RESULT_LO_LEGAL[i]) if (16'(LB_RESULT_LO_LEGAL[i]) == value) return 1'b1;
      default: foreach (CWDEC_LEGAL[i]) if (16'(CWDEC_LEGAL[i]) == value) return 1'b1;
    endcase
    return 1'b0;
  endfunction

  // Flip the stored parity bit of one register, which then holds the error
  task automatic flip_parity(int unsigned index);
    int unsigned session;
    int unsigned word;
    $display("  flipping LBIST parity bit %0d", index);
    if (index < LB_PARITY_GLOBAL) begin
      unique case (index)
        0:
        tb_jtag.dut.u_lbist.u_regs.u_config.ctrl_parity_r = !tb_jtag.dut.u_lbist.u_regs.u_config.ctrl_parity_r;
        1:
        tb_jtag.dut.u_lbist.u_regs.u_config.timing_parity_r = !tb_jtag.dut.u_lbist.u_regs.u_config.timing_parity_r;
        2:
        tb_jtag.dut.u_lbist.u_regs.u_config.quiesce_parity_r = !tb_jtag.dut.u_lbist.u_regs.u_config.quiesce_parity_r;
        3:
        tb_jtag.dut.u_lbist.u_regs.u_config.watchdog_parity_r = !tb_jtag.dut.u_lbist.u_regs.u_config.watchdog_parity_r;
        default:
        tb_jtag.dut.u_lbist.u_regs.u_config.tag_parity_r = !tb_jtag.dut.u_lbist.u_regs.u_config.tag_parity_r;
      endcase
    end else begin
      session = (index - LB_PARITY_GLOBAL) / LB_DESCRIPTOR_STORED;
      word = (index - LB_PARITY_GLOBAL) % LB_DESCRIPTOR_STORED;
      tb_jtag.dut.u_lbist.u_regs.u_config.descriptor_parity_r[session][word] =
          !tb_jtag.dut.u_lbist.u_regs.u_config.descriptor_parity_r[session][word];
    end
  endtask

  // Flip LBIST control flops, as an upset would, until the partition is unlisted
  task automatic corrupt_lbist(int unsigned part);
    fdm_lbist_t lbist;
    lbist   = tb_jtag.dut.lbist_fdm_state;
    o_found = 1'b0;
    for (int unsigned pick = 0; pick < 32 && !o_found; pick++) begin
      unique case (part)
        PART_LB_RUN: begin
          lbist.seq.run.state = 5'(pick);
          o_found = !listed(part, 16'(lbist.seq.run));
        end
        PART_LB_SESSION: begin
          lbist.seq.session.report_result = 4'(pick);
          o_found = !listed(part, 16'(lbist.seq.session));
        end
        PART_LB_CAPTURE: begin
          {lbist.seq.capture.capture_start, lbist.seq.capture.chain_last} = 2'(pick);
          o_found = !listed(part, 16'(lbist.seq.capture));
        end
        PART_LB_LOAD: begin
          {lbist.seq.load.chain_valid, lbist.seq.load.load_active, lbist.seq.load.drain} = 5'(pick);
          o_found = !listed(part, 16'(lbist.seq.load));
        end
        PART_LB_COMPARE: begin
          lbist.seq.compare = fdm_lb_compare_t'(pick);
          o_found = !listed(part, 16'(lbist.seq.compare));
        end
        PART_LB_CONTROL: begin
          {lbist.regs.control.irq, lbist.regs.control.irq_done} = 2'(pick);
          o_found = !listed(part, 16'(lbist.regs.control));
        end
        PART_LB_TAP: begin
          lbist.regs.tap = fdm_lb_tap_t'(pick);
          o_found = !listed(part, 16'(lbist.regs.tap));
        end
        PART_LB_PREFETCH: begin
          lbist.regs.prefetch = fdm_lb_prefetch_t'(pick);
          o_found = !listed(part, 16'(lbist.regs.prefetch));
        end
        PART_LB_RESULT_HI: begin
          lbist.regs.results_hi.result[1] = 4'(pick);
          o_found = !listed(part, 16'(lbist.regs.results_hi));
        end
        default: begin
          lbist.regs.results_lo.result[0] = 4'(pick);
          o_found = !listed(part, 16'(lbist.regs.results_lo));
        end
      endcase
    end
    if (!o_found) return;
    $display("  flipping LBIST flops of partition %0d", part);
    unique case (part)
      PART_LB_RUN: tb_jtag.dut.u_lbist.u_seq.state_r = lbist_state_e'(lbist.seq.run.state);
      PART_LB_SESSION:
      tb_jtag.dut.u_lbist.u_seq.report_r.result = lbist_result_e'(lbist.seq.session.report_result);
      PART_LB_CAPTURE: begin
        tb_jtag.dut.u_lbist.u_seq.u_load.capture_start_r = lbist.seq.capture.capture_start;
        tb_jtag.dut.u_lbist.u_seq.u_load.chain_last_r = lbist.seq.capture.chain_last;
      end
      PART_LB_LOAD: begin
        tb_jtag.dut.u_lbist.u_seq.u_load.chain_valid_r = lbist.seq.load.chain_valid;
        tb_jtag.dut.u_lbist.u_seq.u_load.load_active_r = lbist.seq.load.load_active;
        tb_jtag.dut.u_lbist.u_seq.u_load.drain_r = lbist.seq.load.drain;
      end
      PART_LB_COMPARE: begin
        tb_jtag.dut.u_lbist.u_seq.u_load.ram_en_r = lbist.seq.compare.ram_en;
        tb_jtag.dut.u_lbist.u_seq.u_load.table_read_r = lbist.seq.compare.table_read;
        tb_jtag.dut.u_lbist.u_seq.u_load.table_equal_valid_r = lbist.seq.compare.table_equal_valid;
        tb_jtag.dut.u_lbist.u_seq.u_load.final_sample_r = lbist.seq.compare.final_sample;
        tb_jtag.dut.u_lbist.u_seq.u_load.final_equal_valid_r = lbist.seq.compare.final_equal_valid;
      end
      PART_LB_CONTROL: begin
        tb_jtag.dut.u_lbist.u_regs.irq_r = lbist.regs.control.irq;
        tb_jtag.dut.u_lbist.u_regs.irq_done_r = lbist.regs.control.irq_done;
      end
      PART_LB_TAP: begin
        tb_jtag.dut.u_lbist.u_regs.tap_pending_r = lbist.regs.tap.tap_pending;
        tb_jtag.dut.u_lbist.u_regs.tap_rsp_valid_r = lbist.regs.tap.tap_rsp_valid;
        tb_jtag.dut.u_lbist.u_regs.tap_late_r = lbist.regs.tap.tap_late;
        tb_jtag.dut.u_lbist.u_regs.tap_late_high_r = lbist.regs.tap.tap_late_high;
      end
      PART_LB_PREFETCH: begin
        tb_jtag.dut.u_lbist.u_regs.u_table.current_valid_r = lbist.regs.prefetch.current_valid;
        tb_jtag.dut.u_lbist.u_regs.u_table.next_valid_r = lbist.regs.prefetch.next_valid;
        tb_jtag.dut.u_lbist.u_regs.u_table.read_current_r = lbist.regs.prefetch.read_current;
        tb_jtag.dut.u_lbist.u_regs.u_table.read_next_r = lbist.regs.prefetch.read_next;
        tb_jtag.dut.u_lbist.u_regs.u_table.post_valid_r = lbist.regs.prefetch.post_valid;
      end
      PART_LB_RESULT_HI:
      tb_jtag.dut.u_lbist.u_regs.result_r[3].result = lbist_result_e'(lbist.regs.results_hi.result[1]);
      default:
      tb_jtag.dut.u_lbist.u_regs.result_r[0].result = lbist_result_e'(lbist.regs.results_lo.result[0]);
    endcase
  endtask

  // Force one state register for one edge, with a value that makes its partition unlisted
  always @(negedge i_clk) begin
    if (i_request >= PART_LB_RUN && i_request <= PART_LB_RESULT_LO && served != i_request) begin
      $assertoff;
      tb_jtag.dut.u_fault_check.fault_injected = 1'b1;
      corrupt_lbist(i_request);
      @(negedge i_clk);
      served = i_request;
    end else if (i_request >= PARITY_BASE && served != i_request) begin
      $assertoff;
      tb_jtag.dut.u_fault_check.fault_injected = 1'b1;
      o_found = (i_request - PARITY_BASE) < LB_PARITY_BITS;
      if (o_found) flip_parity(i_request - PARITY_BASE);
      // Report one edge later, as for a forced flop: the parity check has a register
      @(negedge i_clk);
      served = i_request;
    end else if (i_request >= 0 && served != i_request) begin
      fdm_rx_t rx;
      fdm_seq_t seq;
      fdm_ctl_t ctl;
      fdm_regs_t regs;
      fdm_src_t src;
      fdm_occ_t occ;
      fdm_cwdec_t cwdec;
      fdm_slice_t slice;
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
      slice = tb_jtag.dut.lpct_fdm_state.slice;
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
          PART_SLICE: begin
            {slice.started, slice.crc_pend, slice.stage_mask_valid} = 3'(pick);
            o_found = !listed(PART_SLICE, 16'(slice));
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
          PART_SLICE: begin
            force tb_jtag.dut.u_lpct.u_slice.started_r = slice.started;
            force tb_jtag.dut.u_lpct.u_slice.crc_pend_r = slice.crc_pend;
            force tb_jtag.dut.u_lpct.u_slice.stage_mask_valid_r = slice.stage_mask_valid;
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
        release tb_jtag.dut.u_lpct.u_slice.started_r;
        release tb_jtag.dut.u_lpct.u_slice.crc_pend_r;
        release tb_jtag.dut.u_lpct.u_slice.stage_mask_valid_r;
      end
      served = i_request;
    end
  end

endmodule
