// Pins of sc_top for the testbenches

interface sc_top_if (
    input logic clk
);
  `include "sc_top_pins.svh"
endinterface
