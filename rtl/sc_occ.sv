// On-chip clock controller and scan-path ownership

// i_slice_valid: o_chain_si holds a slice that has not been shifted yet.
// o_shift_pulse: the CUT shifts at the closing edge of this cycle; the slice
// must stay on o_chain_si through this cycle.
// i_capture_start: the last load shift has been issued, scan enable may fall.
// i_capture_decide with i_capture_take: pulse the capture (1) or skip it (0).
// o_capture_done: the capture window closed, scan enable is up and settled.
module sc_occ
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ownership
    input  logic   i_ate_req,
    input  logic   i_lbist_req,
    output owner_e o_owner,
    output logic   o_path_ready,
    output logic   o_refused,

    // Quiesce handshake
    output logic o_quiesce_req,
    input  logic i_quiesce_ack,

    input capture_cfg_t i_capture_cfg,

    // Shift and capture requests
    input  logic i_slice_valid,
    output logic o_shift_pulse,
    input  logic i_capture_start,
    input  logic i_capture_decide,
    input  logic i_capture_take,
    output logic o_capture_done,

    // CUT
    output logic o_cut_clk,
    output logic o_scan_en,
    output logic o_cut_rst_n
);
endmodule
