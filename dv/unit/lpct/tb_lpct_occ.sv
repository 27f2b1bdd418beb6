// Clock controller stand-in for the receiver testbench

module tb_lpct_occ
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_ate_req,
    output owner_e       o_owner,
    output logic         o_path_ready,
    input  capture_cfg_t i_capture_cfg,
    input  logic         i_stall,

    input  logic i_slice_valid,
    output logic o_shift_pulse,
    input  logic i_capture_start,
    input  logic i_capture_decide,
    input  logic i_capture_take,
    output logic o_capture_pulsed,
    output logic o_capture_done,

    output int o_capture_pulses,
    output int o_decisions,
    output int o_suppressed
);

  localparam int GRANT_DELAY = 4;

  typedef enum int {
    PH_SHIFT,
    PH_FALL,
    PH_PULSE,
    PH_RISE
  } phase_e;

  phase_e phase;
  int     wait_count;
  int     grant_count;
  logic   decided;
  logic   take;
  int     pulses_left;

  // Grant the path a few cycles after the request, drop it at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_ate_req) begin
      o_owner      <= OWNER_NONE;
      o_path_ready <= 1'b0;
      grant_count  <= 0;
    end else if (o_owner != OWNER_ATE) begin
      grant_count <= grant_count + 1;
      if (grant_count == GRANT_DELAY) begin
        o_owner      <= OWNER_ATE;
        o_path_ready <= 1'b1;
      end
    end
  end

  // Shift pulses at most every second cycle, then the capture window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_owner != OWNER_ATE) begin
      phase            <= PH_SHIFT;
      o_shift_pulse    <= 1'b0;
      o_capture_done   <= 1'b0;
      o_capture_pulsed <= 1'b0;
      decided          <= 1'b0;
      take             <= 1'b0;
      wait_count       <= 0;
      pulses_left      <= 0;
      o_capture_pulses <= 0;
      o_decisions      <= 0;
      o_suppressed     <= 0;
    end else begin
      o_shift_pulse    <= 1'b0;
      o_capture_done   <= 1'b0;
      o_capture_pulsed <= 1'b0;
      if (i_capture_decide) begin
        if (decided) $fatal(1, "occ: second capture decision");
        decided     <= 1'b1;
        take        <= i_capture_take;
        o_decisions <= o_decisions + 1;
        if (!i_capture_take) o_suppressed <= o_suppressed + 1;
      end
      unique case (phase)
        PH_SHIFT: begin
          if (i_capture_start) begin
            if (o_shift_pulse) $fatal(1, "occ: capture start in the cycle of a shift");
            phase      <= PH_FALL;
            wait_count <= 1;
          end else begin
            o_shift_pulse <= i_slice_valid & ~o_shift_pulse & ~i_stall;
          end
          if (i_capture_decide && !i_capture_start) $fatal(1, "occ: decision without capture");
        end
        PH_FALL: begin
          if (wait_count < int'(i_capture_cfg.fall_settle)) begin
            wait_count <= wait_count + 1;
          end else if (decided || i_capture_decide) begin
            if (take || (i_capture_decide && i_capture_take)) begin
              phase       <= PH_PULSE;
              pulses_left <= i_capture_cfg.double_pulse ? 2 : 1;
            end else begin
              phase      <= PH_RISE;
              wait_count <= 1;
            end
          end
          if (i_slice_valid) $fatal(1, "occ: slice offered during the capture window");
        end
        PH_PULSE: begin
          if (i_slice_valid) $fatal(1, "occ: slice offered during the capture pulses");
          o_capture_pulses <= o_capture_pulses + 1;
          pulses_left      <= pulses_left - 1;
          if (pulses_left == 1) begin
            o_capture_pulsed <= 1'b1;
            phase      <= PH_RISE;
            wait_count <= 1;
          end
        end
        PH_RISE: begin
          if (i_slice_valid) $fatal(1, "occ: slice offered before the capture window closed");
          if (wait_count < int'(i_capture_cfg.rise_settle)) begin
            wait_count <= wait_count + 1;
          end else begin
            phase          <= PH_SHIFT;
            o_capture_done <= 1'b1;
            decided        <= 1'b0;
            take           <= 1'b0;
          end
        end
        default: phase <= PH_SHIFT;
      endcase
    end
  end

endmodule
