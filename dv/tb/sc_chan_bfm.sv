// Channel driver and response monitor

module sc_chan_bfm
  import sc_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic [NUM_CHANNELS-1:0] o_chan,
    input  logic [             1:0] i_resp
);

  longint       edge_count;
  bit           out_of_reset;
  longint       resp0_rise_count;
  logic   [1:0] resp_r;

  initial begin
    o_chan           = NIB_IDLE;
    edge_count       = 0;
    out_of_reset     = 1'b0;
    resp0_rise_count = 0;
    resp_r           = '0;
  end

  // Count edges from reset release and change the nibble after even edges
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset = 1'b0;
      edge_count   = 0;
    end else begin
      if (out_of_reset) edge_count++;
      out_of_reset = 1'b1;
      if (edge_count[0] == 1'b0) begin
        if (sc_tb_pkg::chan != null && sc_tb_pkg::chan.nibbles.size() > 0) begin
          o_chan <= #1ns sc_tb_pkg::chan.nibbles.pop_front();
          sc_tb_pkg::chan.sent_count++;
        end else begin
          o_chan <= #1ns NIB_IDLE;
        end
      end
    end
  end

  // Monitor the response pins
  always @(posedge i_clk) begin
    if (i_rst_n && out_of_reset && i_resp[0] && !resp_r[0]) begin
      resp0_rise_count++;
      if (sc_tb_pkg::chan != null) sc_tb_pkg::chan.resp0_rises++;
    end
    resp_r <= i_resp;
  end

endmodule
