// APB4 completer types

package sc_apb_pkg;

  // Bus widths
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned APB_STRB_WIDTH = APB_DATA_WIDTH / 8;
  localparam int unsigned APB_PROT_WIDTH = 3;

  // Byte address fields: page, word in the page, byte in the word
  localparam int unsigned APB_WORD_LSB = $clog2(APB_STRB_WIDTH);
  localparam int unsigned APB_PAGE_LSB = 8;
  localparam int unsigned APB_WORD_WIDTH = APB_PAGE_LSB - APB_WORD_LSB;
  localparam int unsigned APB_PAGE_WIDTH = APB_ADDR_WIDTH - APB_PAGE_LSB;

  // Register pages
  localparam int unsigned APB_PAGES = 2;
  localparam int unsigned APB_PAGE_LBIST = 0;
  localparam int unsigned APB_PAGE_MBIST = 1;

  localparam int unsigned APB_WORDS = 2 ** APB_WORD_WIDTH;

  typedef logic [APB_PAGE_WIDTH-1:0] apb_page_t;
  typedef logic [APB_WORD_WIDTH-1:0] apb_word_t;
  typedef logic [APB_DATA_WIDTH-1:0] apb_data_t;

  // Transfer of a setup phase. The word comes twice: as a number for the
  // write decode and one-hot for the read data, so that the read data of the
  // access phase passes no address decoder.
  typedef struct packed {
    logic                      write;
    apb_word_t                 word;
    logic [APB_WORDS-1:0]      word_select;
    logic [APB_STRB_WIDTH-1:0] strobe;
    apb_data_t                 wdata;
  } apb_fields_t;

  // Request to a register page: the transfer of the current setup phase,
  // which the page checks against its rules, and the transfer registered at
  // the end of the last setup phase with the verdict taken there
  typedef struct packed {
    apb_fields_t         setup;
    apb_fields_t access;
    logic                refused;
  } apb_req_t;

  // Answer of a register page: its verdict on the setup phase, and the read
  // data of the access phase, zero unless it answers its own read
  typedef struct packed {
    logic      refused;
    apb_data_t rdata;
  } apb_rsp_t;

endpackage
