// APB4 completer front end

module sc_apb_fe
  import sc_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic      [APB_ADDR_WIDTH-1:0] i_paddr,
    input  apb_data_t                      i_pwdata,
    input  logic      [APB_STRB_WIDTH-1:0] i_pstrb,
    input  logic      [APB_PROT_WIDTH-1:0] i_pprot,
    output logic                           o_pready,
    output apb_data_t                      o_prdata,
    output logic                           o_pslverr,

    // Register pages
    output logic     [APB_PAGES-1:0] o_page_valid,
    output logic                     o_page_enable,
    output apb_req_t                 o_page_req,
    input  apb_rsp_t                 i_page_rsp   [APB_PAGES]
);

  logic                             setup;
  apb_page_t                        setup_page;
  logic                             setup_aligned;
  logic        [     APB_PAGES-1:0] setup_select;
  logic        [     APB_PAGES-1:0] page_refused;
  logic                             setup_refused;
  apb_fields_t                      setup_transfer;
  logic        [     APB_PAGES-1:0] valid_r;
  logic                             read_r;
  apb_fields_t                      access_r;
  logic                             refused_r;
  apb_data_t                        page_rdata;

  // Answer registers of the port
  logic                             ready_r;
  logic                             ready_nxt;
  logic                             error_r;
  logic                             error_nxt;
  apb_data_t                        rdata_r;
  apb_data_t                        rdata_nxt;

  apb_word_t                        setup_word;
  logic        [     APB_WORDS-1:0] setup_word_select;

  logic        [APB_PROT_WIDTH-1:0] unused_pprot;

  assign unused_pprot = i_pprot;

  // Decode the page in the setup phase
  assign setup = i_psel & ~i_penable;
  assign setup_page = i_paddr[APB_PAGE_LSB+:APB_PAGE_WIDTH];
  assign setup_aligned = i_paddr[APB_WORD_LSB-1:0] == '0;

  assign setup_word = i_paddr[APB_WORD_LSB+:APB_WORD_WIDTH];

  for (genvar w = 0; w < APB_WORDS; w++) begin : g_word_select
    assign setup_word_select[w] = setup_word == apb_word_t'(w);
  end

  for (genvar p = 0; p < APB_PAGES; p++) begin : g_select
    assign setup_select[p] = setup_aligned & (setup_page == apb_page_t'(p));
    assign page_refused[p] = i_page_rsp[p].refused;
  end

  assign setup_transfer = '{
          write: i_pwrite,
          word: setup_word,
          word_select: setup_word_select,
          strobe: i_pstrb,
          wdata: i_pwdata
      };

  // Take the verdict of the selected page, or refuse off the page map
  assign setup_refused = ~|(setup_select & ~page_refused);

  // Register the request with its verdict. These flops are written in every
  // cycle and the request in every setup phase, without a reset, so a setup
  // phase in the last reset cycle gives an ordinary access in the first
  // cycle after it.
  always_ff @(posedge i_clk) begin
    valid_r <= setup ? setup_select : '0;
    read_r  <= setup & ~i_pwrite;
    if (setup) begin
      access_r  <= setup_transfer;
      refused_r <= setup_refused;
    end
  end

  // Pass the request on; PENABLE only qualifies it
  assign o_page_valid = valid_r & {APB_PAGES{i_rst_n}};
  assign o_page_enable = i_psel & i_penable;
  assign o_page_req = '{setup: setup_transfer, access : access_r, refused: refused_r};

  // Merge the page read data, each zero unless it answers its own read
  always_comb begin
    page_rdata = '0;
    for (int unsigned p = 0; p < APB_PAGES; p++) begin
      page_rdata |= i_page_rsp[p].rdata;
    end
  end

  // Answer from flops. A write ends in its first access cycle with the
  // verdict of its setup phase. A read waits there while its data are
  // taken, and ends in the second access cycle.
  assign ready_nxt = ~(setup & ~i_pwrite);
  assign error_nxt = setup ? i_pwrite & setup_refused : read_r & refused_r;
  assign rdata_nxt = read_r & i_rst_n & ~refused_r ? page_rdata : '0;

  always_ff @(posedge i_clk) begin
    ready_r <= ready_nxt;
    error_r <= error_nxt;
    rdata_r <= rdata_nxt;
  end

  // Refuse every transfer in reset. The reset comes from a flop of the
  // synchronizer and is asserted between edges, so it gates the answer.
  assign o_pready  = ready_r | ~i_rst_n;
  assign o_prdata  = rdata_r & {APB_DATA_WIDTH{i_rst_n}};
  assign o_pslverr = error_r | ~i_rst_n;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Check the requester: an access phase follows its setup phase, lasts
  // until o_pready is high and keeps the address and controls of the setup
  // phase
  a_enable_with_select :
  assert property (i_penable |-> i_psel);

  a_setup_then_access :
  assert property (i_psel && !i_penable |=> i_psel && i_penable);

  a_access_after_setup :
  assert property (i_psel && i_penable |-> $past(i_psel && (!i_penable || !o_pready)));

  a_access_held :
  assert property (i_psel && i_penable && !o_pready |=> i_psel && i_penable);

  a_access_ends :
  assert property (i_psel && i_penable && o_pready |=> !i_penable);

  a_access_stable :
  assert property (i_psel && i_penable |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pstrb
  ) && $stable(
      i_pprot
  ) && (!i_pwrite || $stable(
      i_pwdata
  )));

  // Check the completer: one page per request, only in its first access
  // cycle, reads with exactly one wait state and writes with none, every
  // transfer refused in reset
  a_word_select :
  assert property (disable iff (!i_rst_n) |o_page_valid |-> $onehot(
      o_page_req.access.word_select
  ) && o_page_req.access.word_select[o_page_req.access.word]);

  a_page_one_hot :
  assert property (disable iff (!i_rst_n) $onehot0(valid_r));

  a_page_in_access :
  assert property (|o_page_valid |-> o_page_enable);

  a_wait_in_read :
  assert property (!o_pready |-> read_r && o_page_enable && !i_pwrite);

  a_read_waits :
  assert property (disable iff (!i_rst_n) i_psel && i_penable && read_r |-> !o_pready);

  a_one_wait :
  assert property (!o_pready |=> o_pready);

  a_write_no_wait :
  assert property (i_psel && i_penable && i_pwrite |-> o_pready);

  a_reset_refused :
  assert property (!i_rst_n |-> o_pready && o_pslverr && o_prdata == '0 && o_page_valid == '0);

  // The answer carries the verdict of the setup phase, and a read the data
  // of its first access cycle
  a_answer_verdict :
  assert property (disable iff (!i_rst_n) i_psel && i_penable && o_pready |->
      o_pslverr == refused_r);

  a_answer_data :
  assert property (disable iff (!i_rst_n) i_psel && i_penable && !i_pwrite && o_pready &&
      !o_pslverr |-> o_prdata == $past(
      page_rdata
  ));

  a_answer_zero :
  assert property (i_psel && i_penable && o_pready && (i_pwrite || o_pslverr) |-> o_prdata == '0);

  a_idle_pages_quiet :
  assert property (disable iff (!i_rst_n) o_page_valid == '0 |-> page_rdata == '0);
`endif

endmodule
