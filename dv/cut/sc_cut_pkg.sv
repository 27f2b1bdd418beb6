// Circuit under test: range-FFT butterfly and decimation filter

package sc_cut_pkg;

  // Samples and twiddles, Q1.15
  localparam int unsigned SAMPLE_WIDTH = 16;
  localparam int unsigned TWIDDLE_WIDTH = 16;
  localparam int unsigned FRACTION_BITS = 15;

  // Range FFT of 256 points, so 128 twiddle factors
  localparam int unsigned FFT_POINTS = 256;
  localparam int unsigned TWIDDLE_COUNT = FFT_POINTS / 2;
  localparam int unsigned TWIDDLE_ADDR_WIDTH = $clog2(TWIDDLE_COUNT);

  // Butterfly widths
  localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + TWIDDLE_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned ROTATED_WIDTH = SUM_WIDTH - FRACTION_BITS;
  localparam int unsigned BUTTERFLY_WIDTH = ROTATED_WIDTH + 1;

  // CIC decimator: 4 stages, decimation by 8, differential delay 1
  localparam int unsigned CIC_STAGES = 4;
  localparam int unsigned DECIMATION = 8;
  localparam int unsigned PHASE_WIDTH = $clog2(DECIMATION);
  localparam int unsigned CIC_GROWTH = CIC_STAGES * PHASE_WIDTH;
  localparam int unsigned CIC_WIDTH = SAMPLE_WIDTH + CIC_GROWTH;

  // Decimated outputs held back after reset until the filter state is flushed
  localparam int unsigned CIC_WARMUP = 12;
  localparam int unsigned WARMUP_WIDTH = $clog2(CIC_WARMUP + 1);

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;
  typedef logic signed [TWIDDLE_WIDTH-1:0] twiddle_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [ROTATED_WIDTH-1:0] rotated_t;
  typedef logic signed [CIC_WIDTH-1:0] cic_t;
  typedef logic [TWIDDLE_ADDR_WIDTH-1:0] twiddle_addr_t;
  typedef logic [PHASE_WIDTH-1:0] phase_t;
  typedef logic [WARMUP_WIDTH-1:0] warmup_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
  } complex_t;

  typedef struct packed {
    twiddle_t re;
    twiddle_t im;
  } complex_twiddle_t;

endpackage
