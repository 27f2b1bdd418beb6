// Memory BIST collar select proof harness

module sc_mbist_select_props
  import sc_mbist_pkg::*;
  import sc_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // Register page, start pin and functional side
    input logic     i_req_valid,
    input logic     i_req_enable,
    input apb_req_t i_req,
    input logic     i_mbist_start,
    input logic     i_wake_req,
    input logic     i_quiesce_ack,
    input logic     i_alarm,

    // Clock controller
    input logic i_occ_grant,
    input logic i_occ_held,
    input logic i_occ_refused,

    // Collars and fuse box
    input mem_data_t  [NUM_MEMS-1:0] i_test_rdata,
    input logic                      i_fuse_valid,
    input fuse_word_t                i_fuse_rdata
);

  logic                    started_r = 1'b0;
  logic                    occ_req;
  mem_req_t                test_req;
  logic     [NUM_MEMS-1:0] test_select;

  // The TAP side is held in reset, so the TDR issues nothing
  sc_mbist u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_por_n       (i_por_n),
      .i_req_valid   (i_req_valid),
      .i_req_enable  (i_req_enable),
      .i_req         (i_req),
      .o_rsp         (),
      .i_tck         (1'b0),
      .i_tap_reset   (1'b1),
      .i_tdr_select  (1'b0),
      .i_tdr_capture (1'b0),
      .i_tdr_shift   (1'b0),
      .i_tdr_update  (1'b0),
      .i_tdr_si      (1'b0),
      .o_tdr_so      (),
      .i_mbist_start (i_mbist_start),
      .i_wake_req    (i_wake_req),
      .i_quiesce_ack (i_quiesce_ack),
      .i_alarm       (i_alarm),
      .o_occ_req     (occ_req),
      .i_occ_grant   (i_occ_grant),
      .i_occ_held    (i_occ_held),
      .i_occ_refused (i_occ_refused),
      .o_test_req    (test_req),
      .o_test_select (test_select),
      .i_test_rdata  (i_test_rdata),
      .o_repair      (),
      .o_fuse_req    (),
      .o_fuse_addr   (),
      .i_fuse_valid  (i_fuse_valid),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_irq         (),
      .o_fault       (),
      .o_parity_error(),
      .o_fdm_state   ()
  );

  // Both resets in the first cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n && !i_por_n);
    end
  end

  // A test select or request only with the grant and the acknowledge
  always_comb begin
    if (started_r) begin
      assert (test_select == '0 || (i_occ_grant && i_quiesce_ack));
      assert (!test_req.enable || (i_occ_grant && i_quiesce_ack));
    end
  end

  // A test request is reachable
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (test_req.enable && test_select[NUM_MEMS-1]);
    end
  end

endmodule
