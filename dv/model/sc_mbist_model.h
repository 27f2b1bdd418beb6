/* Memory BIST reference model */

/*
 * Testbench use. Every function below imports over DPI-C as declared in
 * sc_mbist_model_pkg.sv: int, long long (longint) and pointers to them (output
 * arguments, fixed-size arrays) only.
 *
 *   sequencer     sc_mbist_algorithm_count/_checkerboard/_element, sc_mbist_user_set,
 *                 sc_mbist_stream_begin/_step/_ops for the expected request stream
 *   comparator    sc_mbist_stream_step for expect_t, sc_mbist_run and sc_mbist_run_fail
 *                 for the fail words and counts of a run on memory models
 *   BIRA          sc_mbist_bira_clear/_fail/_overflow/_repair/_new_spares/_analyzer_overflow,
 *                 sc_mbist_exhaustive_last, sc_mbist_failmap_generate for fail-word streams
 *   fuse          sc_mbist_fuse_build, sc_mbist_fuse_parse, sc_mbist_crc16_word
 *   run control   sc_mbist_session and its getters for the results, repair words,
 *                 counts, verify selection and fuse record of a run
 *   collar, top   sc_mbist_mem_create/_inject_fault/_set_repair/_write/_read/_idle
 *                 (dv/mbist/tb_mbist_mem.sv wraps one memory model)
 *   any           sc_mbist_words/_width/_col_bits/_rows/_data_mask, sc_mbist_repair_make,
 *                 sc_mbist_repair_field, sc_mbist_background_word
 *
 * The struct functions (pointer arguments to the structs below) are for C
 * programs; each has a flat counterpart for testbenches.
 */

#ifndef SC_MBIST_MODEL_H
#define SC_MBIST_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes of the package */
#define SC_MBIST_NUM_MEMS 4
#define SC_MBIST_SPARE_ROWS 2
#define SC_MBIST_SPARE_IOS 2
#define SC_MBIST_MAX_ELEMENTS 8
#define SC_MBIST_MAX_OPS 6
#define SC_MBIST_ANALYZERS 6
#define SC_MBIST_REPAIR_WIDTH 34
#define SC_MBIST_ELEMENT_WIDTH 18
#define SC_MBIST_COLLAR_LATENCY 3
#define SC_MBIST_READ_LATENCY 5
#define SC_MBIST_FAIL_COUNT_MAX 0xffff
#define SC_MBIST_FUSE_WORDS 11
#define SC_MBIST_FUSE_MARKER_BLANK 0x0000
#define SC_MBIST_FUSE_MARKER_PROGRAMMED 0x5a3c
#define SC_MBIST_CRC_POLY 0x1021
#define SC_MBIST_CRC_INIT 0xffff

/* algorithm_e */
enum {
  SC_MBIST_ALG_MATS_PLUS = 0,
  SC_MBIST_ALG_MARCH_C = 1,
  SC_MBIST_ALG_MARCH_SS = 2,
  SC_MBIST_ALG_CHECKERBOARD = 3,
  SC_MBIST_ALG_USER = 4
};

/* background_e */
enum {
  SC_MBIST_BG_SOLID = 0,
  SC_MBIST_BG_CHECKERBOARD = 1,
  SC_MBIST_BG_ROW_STRIPE = 2,
  SC_MBIST_BG_COLUMN_STRIPE = 3
};

/* fuse_status_e */
enum {
  SC_MBIST_FUSE_READING = 0,
  SC_MBIST_FUSE_BLANK = 1,
  SC_MBIST_FUSE_LOADED = 2,
  SC_MBIST_FUSE_CRC_ERROR = 3
};

/*
 * Fault kinds. A cell is (row, col, bit): physical row (spare row i is
 * rows + i), word column, data-bit position (spare IO j is width + j). The
 * guide Memory BIST reference model, section Faults, gives each behaviour.
 */
enum {
  SC_MBIST_FAULT_STUCK_AT = 0,         /* cell holds value; row, col or bit -1 for all */
  SC_MBIST_FAULT_TRANSITION = 1,       /* a write can not move the cell to value */
  SC_MBIST_FAULT_ADDRESS_NONE = 2,     /* word (row, col) never accessed, reads give value */
  SC_MBIST_FAULT_ADDRESS_ALIAS = 3,    /* word (row, col) accesses the aggressor word instead */
  SC_MBIST_FAULT_ADDRESS_MULTI = 4,    /* word (row, col) also accesses the aggressor word */
  SC_MBIST_FAULT_INVERSION = 5,        /* aggressor moving to aggressor_value inverts victim */
  SC_MBIST_FAULT_IDEMPOTENT = 6,       /* aggressor moving to aggressor_value sets victim */
  SC_MBIST_FAULT_STATE = 7,            /* victim held at value while aggressor holds its value */
  SC_MBIST_FAULT_READ_DESTRUCTIVE = 8, /* read of value flips the cell and returns the flip */
  SC_MBIST_FAULT_DECEPTIVE_READ = 9,   /* read of value returns it and flips the cell */
  SC_MBIST_FAULT_RETENTION = 10,       /* cell decays to value after hold cycles unwritten */
  SC_MBIST_FAULT_KINDS = 11
};

/* mem_result_e */
enum {
  SC_MBIST_RESULT_NOT_RUN = 0,
  SC_MBIST_RESULT_PASS = 1,
  SC_MBIST_RESULT_REPAIRED = 2,
  SC_MBIST_RESULT_FAIL = 3,
  SC_MBIST_RESULT_ABORTED = 4,
  SC_MBIST_RESULT_ABORTED_FAILS = 5
};

/* Fail-map kinds of the generator */
enum {
  SC_MBIST_MAP_CELLS = 0,
  SC_MBIST_MAP_ROWS = 1,
  SC_MBIST_MAP_IOS = 2,
  SC_MBIST_MAP_MIXED = 3,
  SC_MBIST_MAP_KINDS = 4
};

/* Neighbour directions of a cell */
enum {
  SC_MBIST_EAST = 0, /* physical column + 1 */
  SC_MBIST_WEST = 1, /* physical column - 1 */
  SC_MBIST_NORTH = 2, /* physical row - 1 */
  SC_MBIST_SOUTH = 3 /* physical row + 1 */
};

/* repair_t, unpacked */
struct sc_mbist_repair {
  int row_valid[SC_MBIST_SPARE_ROWS];
  int row[SC_MBIST_SPARE_ROWS];
  int io_valid[SC_MBIST_SPARE_IOS];
  int io[SC_MBIST_SPARE_IOS];
};

/* march_element_t, unpacked; op i is write[i], value[i] */
struct sc_mbist_element {
  int count;
  int down;
  int pause;
  int write[SC_MBIST_MAX_OPS];
  int value[SC_MBIST_MAX_OPS];
};

/* algorithm_t, unpacked */
struct sc_mbist_algorithm {
  int count;
  int checkerboard;
  struct sc_mbist_element elements[SC_MBIST_MAX_ELEMENTS];
};

/* Run configuration; user is read for SC_MBIST_ALG_USER only */
struct sc_mbist_config {
  int mem_select;
  int algorithm;
  int background;
  int row_fast;
  int addr_down;
  long long retention;
  struct sc_mbist_algorithm user;
};

/* One operation of the stream; data is the write data or the expected read data */
struct sc_mbist_op {
  int mem;
  int addr;
  int row;
  int col;
  int write;
  uint64_t data;
  int element;
  int op;
  int pause_before;
  int mem_first;
  int mem_last;
};

/* Stream iterator state */
struct sc_mbist_stream {
  struct sc_mbist_config config;
  struct sc_mbist_algorithm algorithm;
  int background;
  int mem;
  int element;
  int position;
  int op;
  int done;
  int first_element;
  int row_bits;
  uint64_t data_mask;
  uint64_t background_mask[4];
};

/* One fail word */
struct sc_mbist_fail {
  int mem;
  int row;
  int col;
  uint64_t mask;
  int element;
  int op;
};

/* Result of a March run; fails points to a caller buffer of capacity words (may be 0) */
struct sc_mbist_result {
  long long reads;
  long long fail_words;
  int fail_count[SC_MBIST_NUM_MEMS];
  int first_fail_valid;
  struct sc_mbist_fail first_fail;
  struct sc_mbist_fail *fails;
  long long capacity;
  long long stored;
};

/* One injected fault; aggressor fields name the second cell or word where the kind has one */
struct sc_mbist_fault {
  int kind;
  int row;
  int col;
  int bit;
  int value;
  int aggressor_row;
  int aggressor_col;
  int aggressor_bit;
  int aggressor_value;
  long long hold;
};

/* Redundancy analysis of one memory: six sub-analyzers */
struct sc_mbist_bira {
  int mem;
  uint64_t initial;
  int initial_rows[SC_MBIST_SPARE_ROWS];
  int initial_row_count;
  int initial_ios[SC_MBIST_SPARE_IOS];
  int initial_io_count;
  int overflow[SC_MBIST_ANALYZERS];
  int used[SC_MBIST_ANALYZERS];
  int new_rows[SC_MBIST_ANALYZERS][SC_MBIST_SPARE_ROWS + SC_MBIST_SPARE_IOS];
  int new_row_count[SC_MBIST_ANALYZERS];
  int new_ios[SC_MBIST_ANALYZERS][SC_MBIST_SPARE_ROWS + SC_MBIST_SPARE_IOS];
  int new_io_count[SC_MBIST_ANALYZERS];
};

/*
 * Outcome of a run: run 1, the repair decision of each memory, the soft
 * repair and the verify run. Counts and flags are those of the RESULT and
 * FAIL_COUNT registers, repair the words in use after the run, fuse the
 * record built from them.
 */
struct sc_mbist_outcome {
  int aborted;
  int verify_select;
  long long run_ops;
  long long verify_ops;
  int result[SC_MBIST_NUM_MEMS];
  int fail_count[SC_MBIST_NUM_MEMS];
  int verify_count[SC_MBIST_NUM_MEMS];
  int overflow[SC_MBIST_NUM_MEMS];
  int new_repair[SC_MBIST_NUM_MEMS];
  uint64_t repair[SC_MBIST_NUM_MEMS];
  int fault;
  int first_fail_valid;
  int first_fail_verify;
  struct sc_mbist_fail first_fail;
  int fuse[SC_MBIST_FUSE_WORDS];
};

/* Random fail map: initial (fuse) repair and the defects of one memory */
#define SC_MBIST_MAP_MAX_FAULTS 32
struct sc_mbist_failmap {
  int mem;
  int kind;
  uint64_t initial;
  int fault_count;
  struct sc_mbist_fault faults[SC_MBIST_MAP_MAX_FAULTS];
};

/* Geometry */
int sc_mbist_words(int mem);
int sc_mbist_width(int mem);
int sc_mbist_col_bits(int mem);
int sc_mbist_rows(int mem);
long long sc_mbist_data_mask(int mem);
int sc_mbist_neighbour(int mem, int row, int col, int bit, int direction, int *neighbour_row,
                       int *neighbour_col, int *neighbour_bit);

/* Repair word: field 0..7 is row_valid0, row0, row_valid1, row1, io_valid0, io0, io_valid1, io1 */
long long sc_mbist_repair_pack(const struct sc_mbist_repair *repair);
void sc_mbist_repair_unpack(long long word, struct sc_mbist_repair *repair);
long long sc_mbist_repair_make(int row_valid0, int row0, int row_valid1, int row1, int io_valid0,
                               int io0, int io_valid1, int io1);
int sc_mbist_repair_field(long long word, int field);

/* Algorithms and elements (18-bit register layout) */
int sc_mbist_element_encode(const struct sc_mbist_element *element);
void sc_mbist_element_decode(int word, struct sc_mbist_element *element);
void sc_mbist_algorithm_get(int algorithm, struct sc_mbist_algorithm *result);
int sc_mbist_algorithm_count(int algorithm);
int sc_mbist_algorithm_checkerboard(int algorithm);
int sc_mbist_algorithm_element(int algorithm, int element);
int sc_mbist_algorithm_ops_per_word(int algorithm);
int sc_mbist_algorithm_pauses(int algorithm);
void sc_mbist_user_set(int count, const int *elements);
long long sc_mbist_background_word(int mem, int background, int row, int col);
long long sc_mbist_op_data(int mem, int background, int row, int col, int value);

/* Operation stream of a run */
void sc_mbist_stream_init(struct sc_mbist_stream *stream, const struct sc_mbist_config *config);
int sc_mbist_stream_next(struct sc_mbist_stream *stream, struct sc_mbist_op *op);
long long sc_mbist_stream_length(const struct sc_mbist_config *config);
void sc_mbist_stream_begin(int mem_select, int algorithm, int background, int row_fast,
                           int addr_down);
int sc_mbist_stream_step(int *mem, int *addr, int *row, int *col, int *write, long long *data,
                         int *element, int *op, int *pause_before, int *mem_first,
                         int *mem_last);
long long sc_mbist_stream_ops(int mem_select, int algorithm, int background, int row_fast,
                              int addr_down);

/* Memory models by handle: contents 0, no repair, no fault, time 0 at creation */
int sc_mbist_mem_create(int mem);
void sc_mbist_mem_destroy(int handle);
void sc_mbist_mem_reset(int handle);
void sc_mbist_mem_randomize(int handle, long long seed);
int sc_mbist_mem_inject(int handle, const struct sc_mbist_fault *fault);
int sc_mbist_mem_inject_fault(int handle, int kind, int row, int col, int bit, int value,
                              int aggressor_row, int aggressor_col, int aggressor_bit,
                              int aggressor_value, long long hold);
void sc_mbist_mem_clear_faults(int handle);
void sc_mbist_mem_set_repair(int handle, long long repair);
long long sc_mbist_mem_repair(int handle);
void sc_mbist_mem_write(int handle, int addr, long long data);
long long sc_mbist_mem_read(int handle, int addr);
void sc_mbist_mem_idle(int handle, long long cycles);
long long sc_mbist_mem_time(int handle);
int sc_mbist_mem_cell(int handle, int row, int col, int bit);

/* March run on memory models, handles[m] for memory m (-1 where not selected) */
int sc_mbist_march(const int *handles, const struct sc_mbist_config *config,
                   struct sc_mbist_result *result);
int sc_mbist_march_limit(const int *handles, const struct sc_mbist_config *config,
                         long long limit, struct sc_mbist_result *result);
long long sc_mbist_run(const int *handles, int mem_select, int algorithm, int background,
                       int row_fast, int addr_down, long long retention);
int sc_mbist_run_fail(long long index, int *mem, int *row, int *col, long long *mask,
                      int *element, int *op);
int sc_mbist_run_fail_count(int mem);

/* BIRA, struct form */
void sc_mbist_bira_init(struct sc_mbist_bira *bira, int mem, uint64_t initial);
void sc_mbist_bira_take(struct sc_mbist_bira *bira, int row, uint64_t mask);
int sc_mbist_bira_all_overflow(const struct sc_mbist_bira *bira);
uint64_t sc_mbist_bira_result(const struct sc_mbist_bira *bira);
int sc_mbist_bira_adds_spares(const struct sc_mbist_bira *bira);

/* BIRA, one instance per memory for testbenches */
void sc_mbist_bira_clear(int mem, long long initial);
void sc_mbist_bira_fail(int mem, int row, long long mask);
int sc_mbist_bira_overflow(int mem);
int sc_mbist_bira_analyzer_overflow(int mem, int analyzer);
long long sc_mbist_bira_repair(int mem);
int sc_mbist_bira_new_spares(int mem);

/* Exhaustive redundancy search: 1 when repairable, repair (may be 0) gets one solution */
int sc_mbist_exhaustive(int mem, uint64_t initial, long long count, const int *rows,
                        const uint64_t *masks, uint64_t *repair);
int sc_mbist_exhaustive_last(int mem, long long initial);

/* Random fail maps; state is the generator state, advanced by each call */
void sc_mbist_failmap_random(struct sc_mbist_failmap *map, int mem, int kind, int fuse,
                             int faulty_spares, uint64_t *state);
int sc_mbist_failmap_apply(const struct sc_mbist_failmap *map, int handle);
long long sc_mbist_failmap_generate(int mem, int kind, int fuse, int faulty_spares, long long seed,
                                    int algorithm);
long long sc_mbist_failmap_initial(void);
long long sc_mbist_failmap_verify(long long repair, int algorithm);

/*
 * Run control. The decision takes the run 1 fail counts and the analysis of
 * each memory. A session runs the whole sequence on memory models from the
 * initial repair words; abort_after is the number of operations issued
 * before an abort, or -1 for none.
 */
void sc_mbist_decide(int mem_select, int repair_enable, const int *fail_count,
                     const struct sc_mbist_bira *bira, struct sc_mbist_outcome *outcome);
int sc_mbist_session_run(const int *handles, const struct sc_mbist_config *config,
                         int repair_enable, const uint64_t *initial, long long abort_after,
                         struct sc_mbist_outcome *outcome);

/* Run control, one session for testbenches */
int sc_mbist_session(const int *handles, int mem_select, int algorithm, int background,
                     int row_fast, int addr_down, long long retention, int repair_enable,
                     const long long *initial, long long abort_after);
int sc_mbist_session_result(int mem);
int sc_mbist_session_fail_count(int mem);
int sc_mbist_session_verify_count(int mem);
int sc_mbist_session_overflow(int mem);
int sc_mbist_session_new_repair(int mem);
long long sc_mbist_session_repair(int mem);
int sc_mbist_session_verify_select(void);
int sc_mbist_session_aborted(void);
int sc_mbist_session_fault(void);
long long sc_mbist_session_ops(int verify);
int sc_mbist_session_first_fail(int *verify, int *mem, int *row, int *col, long long *mask,
                                int *element, int *op);
long long sc_mbist_session_fail_words(void);
int sc_mbist_session_fail(long long index, int *mem, int *row, int *col, long long *mask,
                          int *element, int *op);
void sc_mbist_session_fuse(int *words);

/* Fuse record and CRC */
int sc_mbist_crc16_word(int crc, int word);
void sc_mbist_fuse_build(const long long *repairs, int *words);
int sc_mbist_fuse_parse(const int *words, long long *repairs);

#ifdef __cplusplus
}
#endif

#endif
