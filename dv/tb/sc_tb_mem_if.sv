// Memory BIST pins of sc_top in the top-level testbench

interface sc_tb_mem_if;
  logic                                                  por_n;
  logic                                                  mbist_start;
  sc_mbist_pkg::mem_req_t                                mem_test_req;
  logic                     [sc_mbist_pkg::NUM_MEMS-1:0] mem_test_select;
  sc_mbist_pkg::mem_data_t  [sc_mbist_pkg::NUM_MEMS-1:0] mem_test_rdata;
  sc_mbist_pkg::repair_t    [sc_mbist_pkg::NUM_MEMS-1:0] mem_repair;
  logic                                                  fuse_req;
  sc_mbist_pkg::fuse_addr_t                              fuse_addr;
  logic                                                  fuse_valid;
  sc_mbist_pkg::fuse_word_t                              fuse_rdata;
endinterface
