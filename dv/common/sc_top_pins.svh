// Pins of sc_top

// Included in the body of each interface that carries the pins

  // Core reset
  logic                            rst_n;

  // TAP
  logic                            tck;
  logic                            trst_n;
  logic                            tms;
  logic                            tdi;
  logic                            tdo;
  logic                            tdo_en;

  // Boundary-scan register control
  logic                            bsr_capture;
  logic                            bsr_shift;
  logic                            bsr_update;
  logic                            bsr_extest;
  logic                            bsr_tdo;

  // External instrument ports of the IEEE 1687 network. Icarus Verilog does
  // not read the table arrays of sc_ijtag_pkg, so the gate-level build passes
  // the port count as a define.
`ifndef SC_IJTAG_PORT_COUNT
`define SC_IJTAG_PORT_COUNT sc_ijtag_pkg::IJTAG_PORT_COUNT
`endif
  logic [`SC_IJTAG_PORT_COUNT-1:0] ijtag_sel;
  logic                            ijtag_capture;
  logic                            ijtag_shift;
  logic                            ijtag_update;
  logic [`SC_IJTAG_PORT_COUNT-1:0] ijtag_si;
  logic [`SC_IJTAG_PORT_COUNT-1:0] ijtag_so;
  logic                            ijtag_reset;

  // Low-pin-count channels
  logic [sc_pkg::NUM_CHANNELS-1:0] chan;
  logic [                     1:0] resp;

  // Scan chains of the CUT
  logic [  sc_pkg::NUM_CHAINS-1:0] chain_si;
  logic [  sc_pkg::NUM_CHAINS-1:0] chain_so;
  logic                            scan_en;
  logic                            cut_clk;
  logic                            cut_rst_n;

  // Functional side
  logic                            quiesce_req;
  logic                            quiesce_ack;
  logic                            wake_req;
  logic                            lbist_start;

  // APB4
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [                    11:0] paddr;
  logic [                    31:0] pwdata;
  logic [                     3:0] pstrb;
  logic [                     2:0] pprot;
  logic                            pready;
  logic [                    31:0] prdata;
  logic                            pslverr;

  // Safety controller and host
  logic                            fault;
  logic                            irq;
