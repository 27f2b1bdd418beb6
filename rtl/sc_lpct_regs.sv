// Configuration registers, counters and status

module sc_lpct_regs
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic     i_tap_reset,
    input  logic     i_req_valid,
    input  reg_req_t i_req,
    output logic     o_rsp_valid,
    output reg_rsp_t o_rsp,
    input  logic     i_rsp_ready,

    // LBIST register file
    output logic     o_lbist_req_valid,
    output reg_req_t o_lbist_req,
    input  logic     i_lbist_rsp_valid,
    input  reg_rsp_t i_lbist_rsp,

    // Configuration
    output logic               o_ate_en,
    output logic               o_chan_en,
    output logic               o_clear,
    output len_t               o_chain_len,
    output nibble_t            o_warmup,
    output capture_cfg_t       o_capture_cfg,
    output logic         [2:0] o_diag_sel0,
    output logic         [2:0] o_diag_sel1,
    output logic               o_mask_write,
    output mask_t              o_mask_value,
    input  mask_t              i_mask,
    output logic         [5:0] o_cfg_parity_error,

    // Events
    input logic i_capture,
    input logic i_load_error,
    input logic i_frame_error,
    input logic i_control_error,
    input logic i_commit,
    input logic i_overrun,
    input logic i_refused,
    input logic i_resume_wait,

    // Scan path and MISR state
    input owner_e                  i_owner,
    input logic                    i_lbist_path,
    input logic                    i_alarm,
    input logic   [MISR_WIDTH-1:0] i_misr_signature,
    input logic                    i_misr_compare_done,
    input logic                    i_misr_fail,
    input count_t                  i_misr_first_fail_index,
    input count_t                  i_misr_mismatch_count,

    // Counts for RESUME
    output count_t       o_capture_count,
    output logic   [7:0] o_commit_count,

    // Status and response pins
    output logic          o_snap_valid,
    output status_t       o_snap,
    input  logic          i_snap_ready,
    input  logic    [1:0] i_diag,
    output logic    [1:0] o_resp,

    // Fault detection partition
    output sc_fdm_pkg::fdm_regs_t o_fdm_state
);

  localparam int unsigned CTRL_ATE_EN = 0;
  localparam int unsigned CTRL_CHAN_EN = 1;
  localparam int unsigned CTRL_DIAG_EN = 2;
  localparam int unsigned CTRL_CLEAR = 3;
  localparam int unsigned PARITY_CTRL = 0;
  localparam int unsigned PARITY_CHAIN_LEN = 1;
  localparam int unsigned PARITY_WARMUP = 2;
  localparam int unsigned PARITY_CAPTURE = 3;
  localparam int unsigned PARITY_DIAG = 4;
  localparam logic [7:0] COUNT8_MAX = '1;

  // Stored fields and their parity bits
  logic                ate_en_r;
  logic                chan_en_r;
  logic                diag_en_r;
  logic                ctrl_parity_r;
  len_t                chain_len_r;
  logic                chain_len_parity_r;
  nibble_t             warmup_r;
  logic                warmup_parity_r;
  capture_cfg_t        capture_r;
  logic                capture_parity_r;
  logic         [ 2:0] sel0_r;
  logic         [ 2:0] sel1_r;
  logic                diag_parity_r;

  // Access handling
  logic                clear_r;
  logic                mask_write_r;
  mask_t               mask_value_r;
  logic                rsp_valid_r;
  reg_rsp_t            rsp_r;
  logic                lbist_wait_r;
  logic                lbist_req_valid_r;
  reg_req_t            lbist_req_r;
  logic                config_access;
  logic                write;
  logic                blocked;
  logic                refuse;
  logic         [31:0] read_data;
  len_t                new_chain_len;
  nibble_t             new_warmup;
  capture_cfg_t        new_capture;

  // Counters and sticky flags
  count_t              capture_count_r;
  count_t              load_error_count_r;
  count_t              frame_error_count_r;
  logic         [ 7:0] commit_count_r;
  logic         [ 7:0] control_error_count_r;
  logic         [15:0] snap_seq_r;
  logic                load_error_r;
  logic                frame_error_r;
  logic                control_error_r;
  logic                overrun_r;
  logic                refused_r;
  logic                snap_valid_r;
  logic         [ 1:0] resp_r;

  assign config_access = i_req_valid & (i_req.target == TARGET_CONFIG);
  assign write = i_req.write;
  assign new_chain_len = i_req.wdata[LEN_WIDTH-1:0];
  assign new_warmup = i_req.wdata[3:0];
  assign new_capture = '{
          rise_settle: i_req.wdata[7:4],
          fall_settle: i_req.wdata[3:0],
          double_pulse: i_req.wdata[8]
      };

  // Writes that would reach the MISR or the mask while the LBIST manager holds the path
  assign blocked = write & i_lbist_path &
                   (((i_req.addr == CFG_CTRL) & i_req.wdata[CTRL_CLEAR]) | (i_req.addr == CFG_MASK));

  // Decode a configuration access
  always_comb begin
    refuse    = 1'b0;
    read_data = '0;
    unique case (i_req.addr)
      CFG_CTRL: begin
        read_data[CTRL_DIAG_EN:CTRL_ATE_EN] = {diag_en_r, chan_en_r, ate_en_r};
        refuse = blocked;
      end
      CFG_CHAIN_LEN: begin
        read_data[LEN_WIDTH-1:0] = chain_len_r;
        refuse = write & (ate_en_r | (new_chain_len == '0) |
                          (new_chain_len > len_t'(MAX_CHAIN_LEN)));
      end
      CFG_WARMUP: begin
        read_data[3:0] = warmup_r;
        refuse = write & (ate_en_r | (new_warmup == '0));
      end
      CFG_CAPTURE: begin
        read_data[8:0] = {capture_r.double_pulse, capture_r.rise_settle, capture_r.fall_settle};
        refuse = write & (ate_en_r | (new_capture.fall_settle == '0) |
                          (new_capture.rise_settle == '0));
      end
      CFG_DIAG: begin
        read_data[2:0] = sel0_r;
        read_data[6:4] = sel1_r;
      end
      CFG_MASK: begin
        read_data[NUM_GROUPS-1:0] = i_mask;
        refuse = blocked;
      end
      CFG_VERSION: begin
        read_data = VERSION_VALUE;
        refuse    = write;
      end
      default: refuse = 1'b1;
    endcase
  end

  // Configuration writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ate_en_r <= 1'b0;
      chan_en_r <= 1'b0;
      diag_en_r <= 1'b0;
      ctrl_parity_r <= 1'b0;
      chain_len_r <= CHAIN_LEN_RESET;
      chain_len_parity_r <= ^CHAIN_LEN_RESET;
      warmup_r <= WARMUP_RESET;
      warmup_parity_r <= ^WARMUP_RESET;
      capture_r <= '{rise_settle: SETTLE_RESET, fall_settle: SETTLE_RESET, double_pulse: 1'b1};
      capture_parity_r <= ^{SETTLE_RESET, SETTLE_RESET, 1'b1};
      sel0_r <= '0;
      sel1_r <= '0;
      diag_parity_r <= 1'b0;
      clear_r <= 1'b0;
      mask_write_r <= 1'b0;
      mask_value_r <= '0;
    end else begin
      clear_r      <= 1'b0;
      mask_write_r <= 1'b0;
      if (config_access && write && !refuse) begin
        unique case (i_req.addr)
          CFG_CTRL: begin
            ate_en_r      <= i_req.wdata[CTRL_ATE_EN];
            chan_en_r     <= i_req.wdata[CTRL_CHAN_EN];
            diag_en_r     <= i_req.wdata[CTRL_DIAG_EN];
            ctrl_parity_r <= ^i_req.wdata[CTRL_DIAG_EN:CTRL_ATE_EN];
            clear_r       <= i_req.wdata[CTRL_CLEAR];
          end
          CFG_CHAIN_LEN: begin
            chain_len_r        <= new_chain_len;
            chain_len_parity_r <= ^new_chain_len;
          end
          CFG_WARMUP: begin
            warmup_r        <= new_warmup;
            warmup_parity_r <= ^new_warmup;
          end
          CFG_CAPTURE: begin
            capture_r        <= new_capture;
            capture_parity_r <= ^new_capture;
          end
          CFG_DIAG: begin
            sel0_r        <= i_req.wdata[2:0];
            sel1_r        <= i_req.wdata[6:4];
            diag_parity_r <= ^{i_req.wdata[6:4], i_req.wdata[2:0]};
          end
          CFG_MASK: begin
            mask_write_r <= 1'b1;
            mask_value_r <= i_req.wdata[NUM_GROUPS-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // Response, held until the crossing takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r       <= 1'b0;
      rsp_r             <= '0;
      lbist_wait_r      <= 1'b0;
      lbist_req_valid_r <= 1'b0;
      lbist_req_r       <= '0;
    end else begin
      lbist_req_valid_r <= i_req_valid & (i_req.target == TARGET_LBIST);
      if (i_req_valid && i_req.target == TARGET_LBIST) begin
        lbist_req_r  <= i_req;
        lbist_wait_r <= 1'b1;
      end
      if (rsp_valid_r && i_rsp_ready) rsp_valid_r <= 1'b0;

      // Drop an answer that the TAP side can no longer take
      if (i_tap_reset) begin
        rsp_valid_r  <= 1'b0;
        lbist_wait_r <= 1'b0;
      end else if (config_access) begin
        rsp_valid_r <= 1'b1;
        rsp_r       <= '{error: refuse, rdata: (write ? 32'h0 : read_data)};
      end else if (lbist_wait_r && i_lbist_rsp_valid) begin
        rsp_valid_r  <= 1'b1;
        rsp_r        <= i_lbist_rsp;
        lbist_wait_r <= 1'b0;
      end
    end
  end

  // Sticky flags and counters, where a clear wins over an event in the same cycle.
  // The capture count wraps, so that RESUME keeps the retry order for any
  // number of patterns, and the other counters saturate.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      capture_count_r       <= '0;
      load_error_count_r    <= '0;
      frame_error_count_r   <= '0;
      commit_count_r        <= '0;
      control_error_count_r <= '0;
      load_error_r          <= 1'b0;
      frame_error_r         <= 1'b0;
      control_error_r       <= 1'b0;
      overrun_r             <= 1'b0;
      refused_r             <= 1'b0;
    end else begin
      if (i_capture) capture_count_r <= capture_count_r + 1'b1;
      if (i_load_error && load_error_count_r != '1) begin
        load_error_count_r <= load_error_count_r + 1'b1;
      end
      if (i_frame_error && frame_error_count_r != '1) begin
        frame_error_count_r <= frame_error_count_r + 1'b1;
      end
      if (i_control_error && control_error_count_r != COUNT8_MAX) begin
        control_error_count_r <= control_error_count_r + 1'b1;
      end
      if (i_commit) commit_count_r <= commit_count_r + 1'b1;
      if (i_load_error) load_error_r <= 1'b1;
      if (i_frame_error) frame_error_r <= 1'b1;
      if (i_control_error) control_error_r <= 1'b1;
      if (i_overrun) overrun_r <= 1'b1;
      if (i_refused || (config_access && blocked)) refused_r <= 1'b1;
    end
  end

  // Snapshot offered every cycle, numbered as the crossing takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r <= 1'b0;
      snap_seq_r   <= '0;
      resp_r       <= '0;
    end else begin
      snap_valid_r <= 1'b1;
      if (snap_valid_r && i_snap_ready) snap_seq_r <= snap_seq_r + 1'b1;
      resp_r <= diag_en_r ? i_diag : {i_misr_fail | i_alarm, i_resume_wait};
    end
  end

  always_comb begin
    o_snap                      = '0;
    o_snap.core_ready           = 1'b1;
    o_snap.owned                = (i_owner == OWNER_ATE);
    o_snap.compare_done         = i_misr_compare_done;
    o_snap.fail                 = i_misr_fail | i_alarm;
    o_snap.load_error           = load_error_r;
    o_snap.frame_error          = frame_error_r;
    o_snap.control_error        = control_error_r;
    o_snap.resume_wait          = i_resume_wait;
    o_snap.overrun              = overrun_r;
    o_snap.alarm                = i_alarm;
    o_snap.refused              = refused_r;
    o_snap.capture_count        = capture_count_r;
    o_snap.first_fail_index     = i_misr_first_fail_index;
    o_snap.mismatch_count       = i_misr_mismatch_count;
    o_snap.load_error_count     = load_error_count_r;
    o_snap.frame_error_count    = frame_error_count_r;
    o_snap.control_commit_count = commit_count_r;
    o_snap.control_error_count  = control_error_count_r;
    o_snap.snapshot_seq         = snap_seq_r;
    o_snap.signature            = i_misr_signature;
  end

  // Parity check per register, bit 5 unused
  assign o_cfg_parity_error[PARITY_CTRL] = ^{ate_en_r, chan_en_r, diag_en_r, ctrl_parity_r};
  assign o_cfg_parity_error[PARITY_CHAIN_LEN] = ^{chain_len_r, chain_len_parity_r};
  assign o_cfg_parity_error[PARITY_WARMUP] = ^{warmup_r, warmup_parity_r};
  assign o_cfg_parity_error[PARITY_CAPTURE] = ^{capture_r, capture_parity_r};
  assign o_cfg_parity_error[PARITY_DIAG] = ^{sel1_r, sel0_r, diag_parity_r};
  assign o_cfg_parity_error[5] = 1'b0;

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;
  assign o_lbist_req_valid = lbist_req_valid_r;
  assign o_lbist_req = lbist_req_r;
  assign o_ate_en = ate_en_r;
  assign o_chan_en = chan_en_r;
  assign o_clear = clear_r;
  assign o_chain_len = chain_len_r;
  assign o_warmup = warmup_r;
  assign o_capture_cfg = capture_r;
  assign o_diag_sel0 = sel0_r;
  assign o_diag_sel1 = sel1_r;
  assign o_mask_write = mask_write_r;
  assign o_mask_value = mask_value_r;
  assign o_capture_count = capture_count_r;
  assign o_commit_count = commit_count_r;
  assign o_snap_valid = snap_valid_r;
  assign o_resp = resp_r;

  // Expose the control flops
  assign o_fdm_state = '{
          ate_en: ate_en_r,
          chan_en: chan_en_r,
          diag_en: diag_en_r,
          ctrl_parity: ctrl_parity_r,
          clear: clear_r,
          mask_write: mask_write_r,
          rsp_valid: rsp_valid_r,
          lbist_wait: lbist_wait_r,
          lbist_req_valid: lbist_req_valid_r,
          snap_valid: snap_valid_r
      };

`ifndef SYNTHESIS
  // Assertions
  a_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid_r && !i_rsp_ready && !i_tap_reset |=> rsp_valid_r && $stable(
      rsp_r
  ));

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> !rsp_valid_r && !lbist_wait_r);

  a_clear_self :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |=> !clear_r);

  a_blocked_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      config_access && blocked |=> !clear_r && !mask_write_r && refused_r);

  a_no_parameter_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      ate_en_r
  ) |-> $stable(
      chain_len_r
  ) && $stable(
      warmup_r
  ) && $stable(
      capture_r
  ));

  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_len_r != '0 && chain_len_r <= len_t'(MAX_CHAIN_LEN) && warmup_r != '0 &&
      capture_r.fall_settle != '0 && capture_r.rise_settle != '0);

  a_count_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      clear_r
  ) && $past(
      i_rst_n
  ) |-> load_error_count_r >= $past(
      load_error_count_r
  ) && frame_error_count_r >= $past(
      frame_error_count_r
  ) && control_error_count_r >= $past(
      control_error_count_r
  ));

  a_capture_count_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      clear_r
  ) && $past(
      i_rst_n
  ) |-> capture_count_r == $past(
      capture_count_r
  ) + count_t'($past(
      i_capture
  )));
`endif

endmodule
