// Single-event upsets in the memory BIST control flops of sc_top

`define FLIP_DUT tb_mbist_campaign.u_dut

`define MB_REG(INDEX, PART, PATH) \
      `TB_FLIP_REG(INDEX, PART, `"PATH`", `FLIP_DUT.u_mbist.PATH)

// One register of the six sub-analyzers of the shared analyzer, the
// sub-analyzer taken from the high part of the bit number
`define MB_SUB_FLIP(SUB, REG) \
          SUB: begin \
            `TB_FLIP(`FLIP_DUT.u_mbist.u_core.u_bira.g_sub[SUB].u_sub.REG, bit_index % sub_width) \
          end

`define MB_SUB(INDEX, PART, REG) \
      INDEX: begin \
        part      = PART; \
        name      = `"u_core.u_bira.g_sub.u_sub.REG`"; \
        sub_width = $bits(`FLIP_DUT.u_mbist.u_core.u_bira.g_sub[0].u_sub.REG); \
        width     = ANALYZERS * sub_width; \
        if (apply) begin \
          case (bit_index / sub_width) \
            `MB_SUB_FLIP(0, REG) \
            `MB_SUB_FLIP(1, REG) \
            `MB_SUB_FLIP(2, REG) \
            `MB_SUB_FLIP(3, REG) \
            `MB_SUB_FLIP(4, REG) \
            `MB_SUB_FLIP(5, REG) \
            default: ; \
          endcase \
        end \
      end

module tb_mbist_campaign_flip;
  import sc_mbist_pkg::ANALYZERS;
  localparam int FLIP_BITS = 256;

  localparam int NUM_TARGETS = 131;

  `include "tb_flip.svh"

  // Name, class and width of a target, and its flip when apply is set
  task automatic target(input int index, input bit apply, input int bit_index, output string part,
                        output string name, output int width);
    int sub_width;
    part      = "";
    name      = "";
    width     = 0;
    sub_width = 1;
    case (index)
      `MB_REG(0, "CTL_RUN", u_core.u_ctl.state_r)
      `MB_REG(1, "CTL_RUN", u_core.u_ctl.request_r)
      `MB_REG(2, "CTL_RUN", u_core.u_ctl.busy_r)
      `MB_REG(3, "CTL_RUN", u_core.u_ctl.aborting_r)
      `MB_REG(4, "CTL_RUN", u_core.u_ctl.alarm_abort_r)
      `MB_REG(5, "CTL_RUN", u_core.u_ctl.drain_r)
      `MB_REG(6, "CTL_RUN", u_core.u_ctl.verify_r)
      `MB_REG(7, "CTL_RUN", u_core.u_ctl.start_pulse_r)
      `MB_REG(8, "CTL_RUN", u_core.u_ctl.soft_written_r)
      `MB_REG(9, "CTL_RUN", u_core.u_ctl.done_r)
      `MB_REG(10, "CTL_RUN", u_core.u_ctl.refused_r)
      `MB_REG(11, "CTL_RUN", u_core.u_ctl.started_r)
      `MB_REG(12, "CTL_MEM", u_core.u_ctl.selected_r)
      `MB_REG(13, "CTL_MEM", u_core.u_ctl.tested_r)
      `MB_REG(14, "CTL_MEM", u_core.u_ctl.failed_r)
      `MB_REG(15, "CTL_MEM", u_core.u_ctl.verify_select_r)
      `MB_REG(16, "CTL_RESULT", u_core.u_ctl.result_r)
      `MB_REG(17, "CTL_RESULT", u_core.u_ctl.overflow_r)
      `MB_REG(18, "CTL_OTHER", u_core.u_ctl.mbist_start_prev_r)
      `MB_REG(19, "CTL_OTHER", u_core.u_ctl.fault_r)
      `MB_REG(20, "CTL_OTHER", u_core.u_ctl.quiesce_count_r)
      `MB_REG(21, "CTL_OTHER", u_core.u_ctl.watchdog_count_r)
      `MB_REG(22, "CTL_OTHER", u_core.u_ctl.count_run_r[0])
      `MB_REG(23, "CTL_OTHER", u_core.u_ctl.count_run_r[1])
      `MB_REG(24, "CTL_OTHER", u_core.u_ctl.count_run_r[2])
      `MB_REG(25, "CTL_OTHER", u_core.u_ctl.count_run_r[3])
      `MB_REG(26, "SEQ_RUN", u_core.u_seq.state_r)
      `MB_REG(27, "SEQ_RUN", u_core.u_seq.mem_first_r)
      `MB_REG(28, "SEQ_RUN", u_core.u_seq.mem_r)
      `MB_REG(29, "SEQ_RUN", u_core.u_seq.remaining_r)
      `MB_REG(30, "SEQ_RUN", u_core.u_seq.select_r)
      `MB_REG(31, "SEQ_RUN", u_core.u_seq.busy_r)
      `MB_REG(32, "SEQ_RUN", u_core.u_seq.done_r)
      `MB_REG(33, "SEQ_STEP", u_core.u_seq.element_r)
      `MB_REG(34, "SEQ_STEP", u_core.u_seq.op_r)
      `MB_REG(35, "SEQ_STEP", u_core.u_seq.req_r.enable)
      `MB_REG(36, "SEQ_STEP", u_core.u_seq.req_r.write)
      `MB_REG(37, "SEQ_STEP", u_core.u_seq.expect_valid_r)
      `MB_REG(38, "SEQ_STEP", u_core.u_seq.mem_start_r)
      `MB_REG(39, "SEQ_STEP", u_core.u_seq.mem_end_r)
      `MB_REG(40, "SEQ_STEP", u_core.u_seq.last_r)
      `MB_REG(41, "SEQ_ELEMENT", u_core.u_seq.pause_left_r)
      `MB_REG(42, "SEQ_ELEMENT", u_core.u_seq.elem_r)
      `MB_REG(43, "SEQ_ELEMENT", u_core.u_seq.next_elem_r)
      `MB_REG(44, "SEQ_ELEMENT", u_core.u_seq.next_element_r)
      `MB_REG(45, "SEQ_ELEMENT", u_core.u_seq.has_next_r)
      `MB_REG(46, "SEQ_ELEMENT", u_core.u_seq.down_r)
      `MB_REG(47, "SEQ_ADDRESS", u_core.u_seq.row_r)
      `MB_REG(48, "SEQ_ADDRESS", u_core.u_seq.col_r)
      `MB_REG(49, "SEQ_ADDRESS", u_core.u_seq.row_last_r)
      `MB_REG(50, "SEQ_ADDRESS", u_core.u_seq.col_last_r)
      `MB_REG(51, "SEQ_ADDRESS", u_core.u_seq.req_r.addr)
      `MB_REG(52, "SEQ_ADDRESS", u_core.u_seq.req_r.data)
      `MB_REG(53, "SEQ_EXPECT", u_core.u_seq.mem_out_r)
      `MB_REG(54, "SEQ_EXPECT", u_core.u_seq.expect_mem_r)
      `MB_REG(55, "SEQ_EXPECT", u_core.u_seq.expect_row_r)
      `MB_REG(56, "SEQ_EXPECT", u_core.u_seq.expect_col_r)
      `MB_REG(57, "SEQ_EXPECT", u_core.u_seq.expect_element_r)
      `MB_REG(58, "SEQ_EXPECT", u_core.u_seq.expect_op_r)
      `MB_REG(59, "BIRA_CONTROL", u_core.u_bira.active_r)
      `MB_REG(60, "BIRA_CONTROL", u_core.u_bira.mem_r)
      `MB_REG(61, "BIRA_CONTROL", u_core.u_bira.restart_r)
      `MB_REG(62, "BIRA_CONTROL", u_core.u_bira.write_r)
      `MB_REG(63, "BIRA_CONTROL", u_core.u_bira.write_mem_r)
      `MB_REG(64, "BIRA_CONTROL", u_core.u_bira.control_parity_r)
      `MB_REG(65, "BIRA_CONTROL", u_core.u_bira.analysis_error_r)
      `MB_REG(66, "BIRA_ANALYSIS", u_core.u_bira.initial_r)
      `MB_REG(67, "BIRA_ANALYSIS", u_core.u_bira.initial_parity_r)
      `MB_SUB(68, "BIRA_ANALYSIS", overflow_r)
      `MB_SUB(69, "BIRA_ANALYSIS", row_new_r)
      `MB_SUB(70, "BIRA_ANALYSIS", io_new_r)
      `MB_SUB(71, "BIRA_ANALYSIS", row_r)
      `MB_SUB(72, "BIRA_ANALYSIS", io_r)
      `MB_REG(73, "BIRA_RESULT", u_core.u_bira.result_r[0])
      `MB_REG(74, "BIRA_RESULT", u_core.u_bira.result_r[1])
      `MB_REG(75, "BIRA_RESULT", u_core.u_bira.result_r[2])
      `MB_REG(76, "BIRA_RESULT", u_core.u_bira.result_r[3])
      `MB_REG(77, "BIRA_RESULT", u_core.u_bira.result_parity_r)
      `MB_REG(78, "CMP_MARKER", u_core.u_cmp.end_r)
      `MB_REG(79, "CMP_MARKER", u_core.u_cmp.end_mem_r)
      `MB_REG(80, "CMP_MARKER", u_core.u_cmp.end_out_r)
      `MB_REG(81, "CMP_MARKER", u_core.u_cmp.end_out_mem_r)
      `MB_REG(82, "FUSE_READ", u_core.u_fuse.fetch_state_r)
      `MB_REG(83, "FUSE_READ", u_core.u_fuse.request_r)
      `MB_REG(84, "FUSE_READ", u_core.u_fuse.addr_r)
      `MB_REG(85, "FUSE_READ", u_core.u_fuse.word_valid_r)
      `MB_REG(86, "FUSE_READ", u_core.u_fuse.word_addr_r)
      `MB_REG(87, "FUSE_READ", u_core.u_fuse.status_r)
      `MB_REG(88, "FUSE_RECORD", u_core.u_fuse.word_r)
      `MB_REG(89, "FUSE_RECORD", u_core.u_fuse.crc_r)
      `MB_REG(90, "FUSE_RECORD", u_core.u_fuse.data_r)
      `MB_REG(91, "FUSE_RECORD", u_core.u_fuse.record_crc_r)
      `MB_REG(92, "FUSE_HOLD", u_core.u_fuse.staged_valid_r)
      `MB_REG(93, "FUSE_HOLD", u_core.u_fuse.parity_r)
      `MB_REG(94, "FUSE_HOLD", u_core.u_fuse.parity_error_r)
      `MB_REG(95, "REPAIR", u_core.u_fuse.repair_r[0])
      `MB_REG(96, "REPAIR", u_core.u_fuse.repair_r[1])
      `MB_REG(97, "REPAIR", u_core.u_fuse.repair_r[2])
      `MB_REG(98, "REPAIR", u_core.u_fuse.repair_r[3])
      `MB_REG(99, "REPAIR_STAGED", u_core.u_fuse.staged_r[0])
      `MB_REG(100, "REPAIR_STAGED", u_core.u_fuse.staged_r[1])
      `MB_REG(101, "REPAIR_STAGED", u_core.u_fuse.staged_r[2])
      `MB_REG(102, "REPAIR_STAGED", u_core.u_fuse.staged_r[3])
      `MB_REG(103, "REPAIR_STAGED", u_regs.repair_lo_r[0])
      `MB_REG(104, "REPAIR_STAGED", u_regs.repair_lo_r[1])
      `MB_REG(105, "REPAIR_STAGED", u_regs.repair_lo_r[2])
      `MB_REG(106, "REPAIR_STAGED", u_regs.repair_lo_r[3])
      `MB_REG(107, "REPAIR_STAGED", u_regs.stage_repair_r)
      `MB_REG(108, "REGS_CONTROL", u_regs.start_r)
      `MB_REG(109, "REGS_CONTROL", u_regs.stop_r)
      `MB_REG(110, "REGS_CONTROL", u_regs.clear_r)
      `MB_REG(111, "REGS_CONTROL", u_regs.stage_write_r)
      `MB_REG(112, "REGS_CONTROL", u_regs.stage_mem_r)
      `MB_REG(113, "REGS_CONTROL", u_regs.done_r)
      `MB_REG(114, "REGS_CONTROL", u_regs.irq_done_r)
      `MB_REG(115, "REGS_CONTROL", u_regs.irq_r)
      `MB_REG(116, "REGS_CONTROL", u_regs.tdr_pending_r)
      `MB_REG(117, "REGS_CONTROL", u_regs.tdr_rsp_valid_r)
      `MB_REG(118, "REGS_CONFIG", u_regs.irq_en_r)
      `MB_REG(119, "REGS_CONFIG", u_regs.config_r)
      `MB_REG(120, "REGS_CONFIG", u_regs.retention_r)
      `MB_REG(121, "REGS_CONFIG", u_regs.watchdog_r)
      `MB_REG(122, "REGS_CONFIG", u_regs.quiesce_r)
      `MB_REG(123, "REGS_CONFIG", u_regs.user_count_r)
      `MB_REG(124, "REGS_CONFIG", u_regs.element_r)
      `MB_REG(125, "REGS_CONFIG", u_regs.parity_r)
      `MB_REG(126, "FUSE_HOLD", u_core.u_fuse.staged_parity_r)
      `MB_REG(127, "REGS_CONTROL", u_regs.stage_write_copy_r)
      `MB_REG(128, "CTL_MEM", u_core.u_ctl.verify_select_parity_r)
      `MB_REG(129, "SEQ_CHECK", u_core.u_seq.parity_r)
      `MB_REG(130, "SEQ_CHECK", u_core.u_seq.check_error_r)
      default: $fatal(1, "flip: no target %0d", index);
    endcase
    if (apply && bit_index >= width)
      $fatal(1, "flip: bit %0d of the %0d-bit %s", bit_index, width, name);
  endtask

endmodule

`undef FLIP_DUT
`undef MB_REG
`undef MB_SUB_FLIP
`undef MB_SUB
`undef TB_FLIP
`undef TB_FLIP_REG
`undef TB_FLIP_FIELD
