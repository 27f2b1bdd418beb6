// Clock ports as tick enables of the formal step

// Every flop samples on the global formal step. Its clock port becomes the
// enable, so a domain advances only in the steps where the harness ticks it.
(* techmap_celltype = "$dff" *)
module sc_tick_dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire tick = (CLK == CLK_POLARITY);

  $ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(tick ? D : Q),
      .Q(Q)
  );
endmodule

// The asynchronous reset acts in the same step and is held by the flop
(* techmap_celltype = "$adff" *)
module sc_tick_adff (
    CLK,
    ARST,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ARST_POLARITY = 1'b1;
  parameter ARST_VALUE = 0;

  input CLK;
  input ARST;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire tick = (CLK == CLK_POLARITY);
  wire reset = (ARST == ARST_POLARITY);
  wire [WIDTH-1:0] stored;

  $ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(reset ? ARST_VALUE : (tick ? D : stored)),
      .Q(stored)
  );

  assign Q = reset ? ARST_VALUE : stored;
endmodule

// Asynchronous load, which is how the asynchronous resets are read in
(* techmap_celltype = "$aldff" *)
module sc_tick_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire tick = (CLK == CLK_POLARITY);
  wire load = (ALOAD == ALOAD_POLARITY);
  wire [WIDTH-1:0] stored;

  $ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(load ? AD : (tick ? D : stored)),
      .Q(stored)
  );

  assign Q = load ? AD : stored;
endmodule
