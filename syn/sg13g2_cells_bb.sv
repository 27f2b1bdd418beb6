// SG13G2 cell ports for lint

(* blackbox *)
module sg13g2_lgcp_1 (
    output logic GCLK,
    input  logic CLK,
    input  logic GATE
);
endmodule
