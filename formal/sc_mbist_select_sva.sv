// Memory BIST collar select assertions

module sc_mbist_select_sva
  import sc_mbist_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_occ_grant,
    input logic                    i_quiesce_ack,
    input mem_req_t                o_test_req,
    input logic     [NUM_MEMS-1:0] o_test_select
);

  // Selects and requests only with the grant and the acknowledge
  a_select_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_test_select != '0 |-> i_occ_grant && i_quiesce_ack)
  else $fatal(1, "sc_mbist: test select %b without the grant and the acknowledge", o_test_select);

  a_request_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_test_req.enable |-> i_occ_grant && i_quiesce_ack)
  else $fatal(1, "sc_mbist: test request without the grant and the acknowledge");

endmodule

bind sc_mbist sc_mbist_select_sva u_select_sva (.*);
