// Single-event upsets in the control flops of sc_top

// Invert one bit of a stored register by a write from the testbench, which the
// register keeps until its next update. A force and release in the same step
// does the same in Verilator, but every forced register then costs a
// multiplexer in each evaluation and the campaign runs three times slower.
`define CAMPAIGN_FLIP(PATH, LOW) \
        old_value = 64'(tb_campaign.u_dut.PATH); \
        new_value = old_value ^ (64'h1 << ((LOW) + bit_index)); \
        tb_campaign.u_dut.PATH = type(tb_campaign.u_dut.PATH)'(new_value[$bits(tb_campaign.u_dut.PATH)-1:0]); \
        read_value = 64'(tb_campaign.u_dut.PATH);

`define CAMPAIGN_REG(INDEX, PART, PATH) \
      INDEX: begin \
        part  = PART; \
        name  = `"PATH`"; \
        width = $bits(tb_campaign.u_dut.PATH); \
        if (apply) begin \
          `CAMPAIGN_FLIP(PATH, 0) \
        end \
      end

`define CAMPAIGN_FIELD(INDEX, PART, PATH, LOW, WIDTH) \
      INDEX: begin \
        part  = PART; \
        name  = {`"PATH`", ".result"}; \
        width = WIDTH; \
        if (apply) begin \
          `CAMPAIGN_FLIP(PATH, LOW) \
        end \
      end

module tb_campaign_flip;
  import sc_fdm_pkg::RESULT_BITS;
  import sc_lbist_pkg::lbist_report_t;

  localparam int NUM_TARGETS = 202;
  localparam int REPORT_RESULT_LOW = $bits(lbist_report_t) - RESULT_BITS;

  logic [63:0] old_value;
  logic [63:0] new_value;
  logic [63:0] read_value;

  // Name, class and width of a target, and its flip when apply is set
  task automatic target(input int index, input bit apply, input int bit_index, output string part,
                        output string name, output int width);
    part  = "";
    name  = "";
    width = 0;
    case (index)
      `CAMPAIGN_REG(0, "RX_FRAME", u_lpct.u_rx.state_r)
      `CAMPAIGN_REG(1, "RX_FRAME", u_lpct.u_rx.mode_r)
      `CAMPAIGN_REG(2, "RX_FRAME", u_lpct.u_rx.idle_count_r)
      `CAMPAIGN_REG(3, "RX_FRAME", u_lpct.u_rx.waiting_r)
      `CAMPAIGN_REG(4, "RX_DECODE", u_lpct.u_rx.ctl_bad_r)
      `CAMPAIGN_REG(5, "RX_DECODE", u_lpct.u_rx.cw_done_r)
      `CAMPAIGN_REG(6, "RX_DECODE", u_lpct.u_rx.cw_error_r)
      `CAMPAIGN_REG(7, "RX_DECODE", u_lpct.u_rx.cw_nib_valid_r)
      `CAMPAIGN_REG(8, "RX_DECODE", u_lpct.u_rx.cw_nib_last_r)
      `CAMPAIGN_REG(9, "SEQ_LOAD", u_lpct.u_seq.ring_pending_r)
      `CAMPAIGN_REG(10, "SEQ_LOAD", u_lpct.u_seq.ring_last_r)
      `CAMPAIGN_REG(11, "SEQ_LOAD", u_lpct.u_seq.chain_valid_r)
      `CAMPAIGN_REG(12, "SEQ_LOAD", u_lpct.u_seq.chain_last_r)
      `CAMPAIGN_REG(13, "SEQ_LOAD", u_lpct.u_seq.chain_response_r)
      `CAMPAIGN_REG(14, "SEQ_LOAD", u_lpct.u_seq.fill_r)
      `CAMPAIGN_REG(15, "SEQ_LOAD", u_lpct.u_seq.owed_r)
      `CAMPAIGN_REG(16, "SEQ_LOAD", u_lpct.u_seq.drain_r)
      `CAMPAIGN_REG(17, "SEQ_CAPTURE", u_lpct.u_seq.cap_state_r)
      `CAMPAIGN_REG(18, "SEQ_CAPTURE", u_lpct.u_seq.dec_valid_r)
      `CAMPAIGN_REG(19, "SEQ_CAPTURE", u_lpct.u_seq.dec_take_r)
      `CAMPAIGN_REG(20, "SEQ_CAPTURE", u_lpct.u_seq.dec_mode_r)
      `CAMPAIGN_REG(21, "SEQ_CAPTURE", u_lpct.u_seq.suppress_r)
      `CAMPAIGN_REG(22, "SEQ_CAPTURE", u_lpct.u_seq.response_r)
      `CAMPAIGN_REG(23, "SEQ_CAPTURE", u_lpct.u_seq.capture_start_r)
      `CAMPAIGN_REG(24, "SEQ_CAPTURE", u_lpct.u_seq.capture_decide_r)
      `CAMPAIGN_REG(25, "SEQ_CAPTURE", u_lpct.u_seq.capture_take_r)
      `CAMPAIGN_REG(26, "SEQ_CAPTURE", u_lpct.u_seq.mask_write_r)
      `CAMPAIGN_REG(27, "CTL", u_lpct.u_ctl.open_r)
      `CAMPAIGN_REG(28, "CTL", u_lpct.u_ctl.error_r)
      `CAMPAIGN_REG(29, "CTL", u_lpct.u_ctl.pending_r)
      `CAMPAIGN_REG(30, "CTL", u_lpct.u_ctl.dict_count_r)
      `CAMPAIGN_REG(31, "CTL", u_lpct.u_ctl.mask_write_r)
      `CAMPAIGN_REG(32, "CTL", u_lpct.u_ctl.misr_clear_r)
      `CAMPAIGN_REG(33, "CTL", u_lpct.u_ctl.misr_compare_r)
      `CAMPAIGN_REG(34, "CTL", u_lpct.u_ctl.dict_write_r)
      `CAMPAIGN_REG(35, "CTL", u_lpct.u_ctl.committed_r)
      `CAMPAIGN_REG(36, "REGS", u_lpct.u_regs.ate_en_r)
      `CAMPAIGN_REG(37, "REGS", u_lpct.u_regs.chan_en_r)
      `CAMPAIGN_REG(38, "REGS", u_lpct.u_regs.diag_en_r)
      `CAMPAIGN_REG(39, "REGS", u_lpct.u_regs.ctrl_parity_r)
      `CAMPAIGN_REG(40, "REGS", u_lpct.u_regs.clear_r)
      `CAMPAIGN_REG(41, "REGS", u_lpct.u_regs.mask_write_r)
      `CAMPAIGN_REG(42, "REGS", u_lpct.u_regs.rsp_valid_r)
      `CAMPAIGN_REG(43, "REGS", u_lpct.u_regs.lbist_wait_r)
      `CAMPAIGN_REG(44, "REGS", u_lpct.u_regs.lbist_req_valid_r)
      `CAMPAIGN_REG(45, "REGS", u_lpct.u_regs.snap_valid_r)
      `CAMPAIGN_REG(46, "SRC", u_lpct.u_src.phase_r)
      `CAMPAIGN_REG(47, "SRC", u_lpct.u_src.src_tap_r)
      `CAMPAIGN_REG(48, "SRC", u_lpct.u_src.overrun_r)
      `CAMPAIGN_REG(49, "SRC", u_lpct.u_src.overflow_r)
      `CAMPAIGN_REG(50, "SLICE", u_lpct.u_slice.frame_r)
      `CAMPAIGN_REG(51, "SLICE", u_lpct.u_slice.ring_r)
      `CAMPAIGN_REG(52, "SLICE", u_lpct.u_slice.started_r)
      `CAMPAIGN_REG(53, "SLICE", u_lpct.u_slice.crc_pend_r)
      `CAMPAIGN_REG(54, "SLICE", u_lpct.u_slice.pend_mask_valid_r)
      `CAMPAIGN_REG(55, "SLICE", u_lpct.u_slice.stage_mask_valid_r)
      `CAMPAIGN_REG(56, "OCC_OWNER", u_occ.state_r)
      `CAMPAIGN_REG(57, "OCC_OWNER", u_occ.phase_r)
      `CAMPAIGN_REG(58, "OCC_OWNER", u_occ.holder_r)
      `CAMPAIGN_REG(59, "OCC_OWNER", u_occ.owner_r)
      `CAMPAIGN_REG(60, "OCC_OWNER", u_occ.quiesce_req_r)
      `CAMPAIGN_REG(61, "OCC_OWNER", u_occ.scan_en_r)
      `CAMPAIGN_REG(62, "OCC_OWNER", u_occ.path_ready_r)
      `CAMPAIGN_REG(63, "OCC_OWNER", u_occ.release_r)
      `CAMPAIGN_REG(64, "OCC_OWNER", u_occ.cut_rst_n_r)
      `CAMPAIGN_REG(65, "OCC_PULSE", u_occ.gate_en_r)
      `CAMPAIGN_REG(66, "OCC_PULSE", u_occ.shift_pulse_r)
      `CAMPAIGN_REG(67, "OCC_PULSE", u_occ.capture_pulse_r)
      `CAMPAIGN_REG(68, "OCC_PULSE", u_occ.second_pulse_r)
      `CAMPAIGN_REG(69, "OCC_PULSE", u_occ.decided_r)
      `CAMPAIGN_REG(70, "OCC_PULSE", u_occ.take_r)
      `CAMPAIGN_REG(71, "OCC_PULSE", u_occ.capture_done_r)
      `CAMPAIGN_REG(72, "OCC_PULSE", u_occ.refused_r)
      `CAMPAIGN_REG(73, "OCC_PULSE", u_occ.ate_blocked_r)
      `CAMPAIGN_REG(74, "OCC_PULSE", u_occ.lbist_blocked_r)
      `CAMPAIGN_REG(75, "CWDEC", u_cwdec.active_r)
      `CAMPAIGN_REG(76, "CWDEC", u_cwdec.state_r)
      `CAMPAIGN_REG(77, "CWDEC", u_cwdec.last_seen_r)
      `CAMPAIGN_REG(78, "CWDEC", u_cwdec.seg_valid_r)
      `CAMPAIGN_REG(79, "CWDEC", u_cwdec.ctl_valid_r)
      `CAMPAIGN_REG(80, "CWDEC", u_cwdec.ctl_op_r)
      `CAMPAIGN_REG(81, "CWDEC", u_cwdec.done_r)
      `CAMPAIGN_REG(82, "CWDEC", u_cwdec.error_r)
      `CAMPAIGN_REG(83, "CWDEC", u_cwdec.seg_last_r)
      `CAMPAIGN_REG(84, "CWDEC", u_cwdec.crc_wait_r)
      `CAMPAIGN_REG(85, "CWDEC", u_cwdec.crc_early_r)
      `CAMPAIGN_REG(86, "LB_RUN", u_lbist.u_seq.state_r)
      `CAMPAIGN_REG(87, "LB_RUN", u_lbist.u_seq.busy_r)
      `CAMPAIGN_REG(88, "LB_RUN", u_lbist.u_seq.started_r)
      `CAMPAIGN_REG(89, "LB_RUN", u_lbist.u_seq.done_r)
      `CAMPAIGN_REG(90, "LB_RUN", u_lbist.u_seq.request_r)
      `CAMPAIGN_REG(91, "LB_RUN", u_lbist.u_seq.requested_r)
      `CAMPAIGN_REG(92, "LB_RUN", u_lbist.u_seq.refused_seen_r)
      `CAMPAIGN_REG(93, "LB_RUN", u_lbist.u_seq.owned_r)
      `CAMPAIGN_REG(94, "LB_RUN", u_lbist.u_seq.u_abort.abort_pending_r)
      `CAMPAIGN_REG(95, "LB_RUN", u_lbist.u_seq.u_abort.ack_seen_r)
      `CAMPAIGN_REG(96, "LB_RUN", u_lbist.u_seq.u_abort.request_age_r)
      `CAMPAIGN_REG(97, "LB_SESSION", u_lbist.u_seq.session_started_r)
      `CAMPAIGN_REG(98, "LB_SESSION", u_lbist.u_seq.rerun_r)
      `CAMPAIGN_REG(99, "LB_SESSION", u_lbist.u_seq.session_failed_r)
      `CAMPAIGN_REG(100, "LB_SESSION", u_lbist.u_seq.session_ended_r)
      `CAMPAIGN_REG(101, "LB_SESSION", u_lbist.u_seq.report_write_r)
      `CAMPAIGN_FIELD(102, "LB_SESSION", u_lbist.u_seq.report_r, REPORT_RESULT_LOW, RESULT_BITS)
      `CAMPAIGN_REG(103, "LB_SESSION", u_lbist.u_seq.seed_load_r)
      `CAMPAIGN_REG(104, "LB_SESSION", u_lbist.u_seq.mask_write_r)
      `CAMPAIGN_REG(105, "LB_SESSION", u_lbist.u_seq.clear_signature_r)
      `CAMPAIGN_REG(106, "LB_CAPTURE", u_lbist.u_seq.u_load.capture_start_r)
      `CAMPAIGN_REG(107, "LB_CAPTURE", u_lbist.u_seq.u_load.capture_pending_r)
      `CAMPAIGN_REG(108, "LB_CAPTURE", u_lbist.u_seq.u_load.unload_pending_r)
      `CAMPAIGN_REG(109, "LB_CAPTURE", u_lbist.u_seq.u_load.chain_last_r)
      `CAMPAIGN_REG(110, "LB_CAPTURE", u_lbist.u_seq.u_load.chain_response_r)
      `CAMPAIGN_REG(111, "LB_LOAD", u_lbist.u_seq.u_load.load_active_r)
      `CAMPAIGN_REG(112, "LB_LOAD", u_lbist.u_seq.u_load.load_flush_r)
      `CAMPAIGN_REG(113, "LB_LOAD", u_lbist.u_seq.u_load.load_response_r)
      `CAMPAIGN_REG(114, "LB_LOAD", u_lbist.u_seq.u_load.chain_valid_r)
      `CAMPAIGN_REG(115, "LB_LOAD", u_lbist.u_seq.u_load.drain_r)
      `CAMPAIGN_REG(116, "LB_COMPARE", u_lbist.u_seq.u_load.ram_en_r)
      `CAMPAIGN_REG(117, "LB_COMPARE", u_lbist.u_seq.u_load.table_read_r)
      `CAMPAIGN_REG(118, "LB_COMPARE", u_lbist.u_seq.u_load.table_equal_valid_r)
      `CAMPAIGN_REG(119, "LB_COMPARE", u_lbist.u_seq.u_load.final_sample_r)
      `CAMPAIGN_REG(120, "LB_COMPARE", u_lbist.u_seq.u_load.final_equal_valid_r)
      `CAMPAIGN_REG(121, "LB_CONTROL", u_lbist.u_regs.start_r)
      `CAMPAIGN_REG(122, "LB_CONTROL", u_lbist.u_regs.stop_r)
      `CAMPAIGN_REG(123, "LB_CONTROL", u_lbist.u_regs.done_r)
      `CAMPAIGN_REG(124, "LB_CONTROL", u_lbist.u_regs.irq_done_r)
      `CAMPAIGN_REG(125, "LB_CONTROL", u_lbist.u_regs.irq_r)
      `CAMPAIGN_REG(126, "LB_CONTROL", u_lbist.u_regs.fail_r)
      `CAMPAIGN_REG(127, "LB_TAP", u_lbist.u_regs.tap_pending_r)
      `CAMPAIGN_REG(128, "LB_TAP", u_lbist.u_regs.tap_rsp_valid_r)
      `CAMPAIGN_REG(129, "LB_TAP", u_lbist.u_regs.tap_late_r)
      `CAMPAIGN_REG(130, "LB_TAP", u_lbist.u_regs.tap_late_high_r)
      `CAMPAIGN_REG(131, "LB_TAP", u_lbist.u_regs.table_answer_r)
      `CAMPAIGN_REG(132, "LB_PREFETCH", u_lbist.u_regs.u_table.current_valid_r)
      `CAMPAIGN_REG(133, "LB_PREFETCH", u_lbist.u_regs.u_table.next_valid_r)
      `CAMPAIGN_REG(134, "LB_PREFETCH", u_lbist.u_regs.u_table.read_current_r)
      `CAMPAIGN_REG(135, "LB_PREFETCH", u_lbist.u_regs.u_table.read_next_r)
      `CAMPAIGN_REG(136, "LB_PREFETCH", u_lbist.u_regs.u_table.post_valid_r)
      `CAMPAIGN_FIELD(137, "LB_RESULT_HI", u_lbist.u_regs.result_r[3], REPORT_RESULT_LOW, RESULT_BITS)
      `CAMPAIGN_FIELD(138, "LB_RESULT_HI", u_lbist.u_regs.result_r[2], REPORT_RESULT_LOW, RESULT_BITS)
      `CAMPAIGN_FIELD(139, "LB_RESULT_LO", u_lbist.u_regs.result_r[1], REPORT_RESULT_LOW, RESULT_BITS)
      `CAMPAIGN_FIELD(140, "LB_RESULT_LO", u_lbist.u_regs.result_r[0], REPORT_RESULT_LOW, RESULT_BITS)
      `CAMPAIGN_REG(141, "LB_CONFIG", u_lbist.u_regs.u_config.irq_en_r)
      `CAMPAIGN_REG(142, "LB_CONFIG", u_lbist.u_regs.u_config.diag_en_r)
      `CAMPAIGN_REG(143, "LB_CONFIG", u_lbist.u_regs.u_config.ctrl_parity_r)
      `CAMPAIGN_REG(144, "LB_CONFIG", u_lbist.u_regs.u_config.timing_r)
      `CAMPAIGN_REG(145, "LB_CONFIG", u_lbist.u_regs.u_config.timing_parity_r)
      `CAMPAIGN_REG(146, "LB_CONFIG", u_lbist.u_regs.u_config.quiesce_timeout_r)
      `CAMPAIGN_REG(147, "LB_CONFIG", u_lbist.u_regs.u_config.quiesce_parity_r)
      `CAMPAIGN_REG(148, "LB_CONFIG", u_lbist.u_regs.u_config.watchdog_r)
      `CAMPAIGN_REG(149, "LB_CONFIG", u_lbist.u_regs.u_config.watchdog_parity_r)
      `CAMPAIGN_REG(150, "LB_CONFIG", u_lbist.u_regs.u_config.tag_valid_r)
      `CAMPAIGN_REG(151, "LB_CONFIG", u_lbist.u_regs.u_config.tag_session_r)
      `CAMPAIGN_REG(152, "LB_CONFIG", u_lbist.u_regs.u_config.tag_parity_r)
      `CAMPAIGN_REG(153, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.seed_r[0])
      `CAMPAIGN_REG(154, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.patterns_r[0])
      `CAMPAIGN_REG(155, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.length_r[0])
      `CAMPAIGN_REG(156, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.double_r[0])
      `CAMPAIGN_REG(157, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.enable_r[0])
      `CAMPAIGN_REG(158, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.mask_r[0])
      `CAMPAIGN_REG(159, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.expect_r[0])
      `CAMPAIGN_REG(160, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.descriptor_parity_r[0])
      `CAMPAIGN_REG(161, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.seed_r[1])
      `CAMPAIGN_REG(162, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.patterns_r[1])
      `CAMPAIGN_REG(163, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.length_r[1])
      `CAMPAIGN_REG(164, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.double_r[1])
      `CAMPAIGN_REG(165, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.enable_r[1])
      `CAMPAIGN_REG(166, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.mask_r[1])
      `CAMPAIGN_REG(167, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.expect_r[1])
      `CAMPAIGN_REG(168, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.descriptor_parity_r[1])
      `CAMPAIGN_REG(169, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.seed_r[2])
      `CAMPAIGN_REG(170, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.patterns_r[2])
      `CAMPAIGN_REG(171, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.length_r[2])
      `CAMPAIGN_REG(172, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.double_r[2])
      `CAMPAIGN_REG(173, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.enable_r[2])
      `CAMPAIGN_REG(174, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.mask_r[2])
      `CAMPAIGN_REG(175, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.expect_r[2])
      `CAMPAIGN_REG(176, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.descriptor_parity_r[2])
      `CAMPAIGN_REG(177, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.seed_r[3])
      `CAMPAIGN_REG(178, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.patterns_r[3])
      `CAMPAIGN_REG(179, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.length_r[3])
      `CAMPAIGN_REG(180, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.double_r[3])
      `CAMPAIGN_REG(181, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.enable_r[3])
      `CAMPAIGN_REG(182, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.mask_r[3])
      `CAMPAIGN_REG(183, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.expect_r[3])
      `CAMPAIGN_REG(184, "LB_DESCRIPTOR", u_lbist.u_regs.u_config.descriptor_parity_r[3])
      `CAMPAIGN_REG(185, "CAPTURE_CHECK", u_fdm_capture.scan_en_r)
      `CAMPAIGN_REG(186, "CAPTURE_CHECK", u_fdm_capture.window_r)
      `CAMPAIGN_REG(187, "CAPTURE_CHECK", u_fdm_capture.pulse_count_r)
      `CAMPAIGN_REG(188, "CAPTURE_CHECK", u_fdm_capture.expected_r)
      `CAMPAIGN_REG(189, "CAPTURE_CHECK", u_fdm_capture.lbist_r)
      `CAMPAIGN_REG(190, "CAPTURE_CHECK", u_fdm_capture.loaded_r)
      `CAMPAIGN_REG(191, "CAPTURE_CHECK", u_fdm_capture.shift_count_r)
      `CAMPAIGN_REG(192, "CAPTURE_CHECK", u_fdm_capture.error_r)
      `CAMPAIGN_REG(193, "CUT_RESET_TIMER", u_occ.cut_hold_count_r)
      `CAMPAIGN_REG(194, "CUT_RESET_TIMER", u_occ.cut_hold_r)
      `CAMPAIGN_REG(195, "CUT_RESET_TIMER", u_occ.cut_hold_lbist_r)
      `CAMPAIGN_REG(196, "LB_APB", u_apb_fe.valid_r)
      `CAMPAIGN_REG(197, "LB_APB", u_apb_fe.unmapped_r)
      `CAMPAIGN_REG(198, "LB_APB", u_apb_fe.req_r.write)
      `CAMPAIGN_REG(199, "LB_APB", u_apb_fe.req_r.word)
      `CAMPAIGN_REG(200, "LB_APB", u_apb_fe.req_r.strobe)
      `CAMPAIGN_REG(201, "LB_APB", u_apb_fe.req_r.word_select)
      default: $fatal(1, "flip: no target %0d", index);
    endcase
    if (apply && bit_index >= width) $fatal(1, "flip: bit %0d of the %0d-bit %s", bit_index, width, name);
  endtask

  // Flip one bit and check that the register took it
  task automatic flip(input int index, input int bit_index);
    string part;
    string name;
    int width;
    target(index, 1'b1, bit_index, part, name, width);
    if (read_value !== new_value)
      $fatal(1, "flip: %s bit %0d reads %h after the flip, expected %h (was %h)", name, bit_index,
             read_value, new_value, old_value);
  endtask

  function automatic int count();
    return NUM_TARGETS;
  endfunction

endmodule

`undef CAMPAIGN_FLIP
`undef CAMPAIGN_REG
`undef CAMPAIGN_FIELD
