// SG13G2 cell ports for lint

(* blackbox *)
module sg13g2_lgcp_1 (
    output logic GCLK,
    input  logic CLK,
    input  logic GATE
);
endmodule

(* blackbox *)
module sg13g2_and2_1 (
    output logic X,
    input  logic A,
    input  logic B
);
endmodule

(* blackbox *)
module sg13g2_buf_16 (
    output logic X,
    input  logic A
);
endmodule

(* blackbox *)
module sg13g2_dlygate4sd3_1 (
    output logic X,
    input  logic A
);
endmodule
