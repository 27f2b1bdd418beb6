// IEEE 1149.1 TAP controller and data registers

module sc_tap
  import sc_pkg::*;
#(
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT
) (
    input  logic i_tck,
    input  logic i_trst_n,
    input  logic i_tms,
    input  logic i_tdi,
    output logic o_tdo,
    output logic o_tdo_en,

    // Boundary-scan register control
    output logic o_bsr_capture,
    output logic o_bsr_shift,
    output logic o_bsr_update,
    output logic o_bsr_extest,
    input  logic i_bsr_tdo,

    // High in Test-Logic-Reset and during TRST, registered
    output logic o_tap_reset,

    // Core state, synchronized into TCK
    input logic i_core_reset,
    input logic i_owned,

    // Nibbles to the TCK-to-core FIFO
    output logic    o_nib_valid,
    output nibble_t o_nib_data,
    input  logic    i_nib_ready,

    // Register access request and response
    output logic     o_req_valid,
    output reg_req_t o_req,
    input  logic     i_req_ready,
    input  logic     i_rsp_valid,
    input  reg_rsp_t i_rsp,

    // Status snapshot
    input logic    i_snap_valid,
    input status_t i_snap
);
endmodule
