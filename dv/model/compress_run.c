/* Compressor run on ATPG-like pattern sets */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"

static const char *fill_names[3] = {"zero", "one", "repeat"};

/* Push the stream and check every captured load against its pattern */
static int replay(int *captured) {
  int load = sc_model_load_length();
  int pattern = 0;
  int events_seen = 0;
  for (int i = 0; i < sc_model_stream_length(); i++) {
    int events = sc_model_push_nibble(sc_model_stream_nibble(i));
    events_seen |= events;
    if (events & (SC_EV_LOAD_ERROR | SC_EV_FRAME_ERROR)) {
      printf("  nibble %d: receiver error 0x%x\n", i, events);
      return -1;
    }
    if (!(events & SC_EV_LOAD_DONE)) {
      continue;
    }
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      for (int cell = 0; cell < load && cell < sc_model_chain_length(c); cell++) {
        int slice = load - 1 - cell;
        int expected = sc_model_cw_bit(pattern, slice * SC_NUM_CHAINS + c);
        if (sc_model_loaded(c, cell) != expected) {
          printf("  pattern %d chain %d cell %d: loaded %d, pattern %d\n", pattern, c, cell,
                 sc_model_loaded(c, cell), expected);
          return -1;
        }
      }
    }
    pattern++;
  }
  (void)events_seen;
  *captured = sc_model_status(SC_ST_CAPTURE_COUNT);
  return pattern;
}

int main(int argc, char **argv) {
  static const int densities[3] = {20, 50, 100};
  int patterns = argc > 1 ? atoi(argv[1]) : 8;
  int load = argc > 2 ? atoi(argv[2]) : SC_MAX_CHAIN_LEN;
  int per_frame = argc > 3 ? atoi(argv[3]) : 2;
  double ratio_floor = argc > 4 ? atof(argv[4]) : 0.0;
  int failures = 0;

  printf("%-8s %-7s %8s %10s %8s %6s %6s %6s %6s\n", "care", "fill", "patterns", "bits",
         "nibbles", "ratio", "writes", "mid", "span");
  for (int d = 0; d < 3; d++) {
    for (int fill = 0; fill < 3; fill++) {
      int captured = 0;
      sc_model_reset();
      sc_model_config(load, 8);
      sc_model_take_path();
      sc_model_stream_clear();
      sc_model_cw_clear();
      sc_model_cw_dict_reset();
      for (int p = 0; p < patterns; p++) {
        sc_model_cw_add_atpg(1000 * d + 10 * fill + p, densities[d], fill);
      }
      if (sc_model_build_cw_frames(0, SC_MASK_HOLD, per_frame, 0x144) < 0) {
        printf("build failed\n");
        return 1;
      }
      int violations = sc_model_rate_check(0x144);
      int loads = replay(&captured);
      double bits = (double)sc_model_cw_stat(SC_CW_STAT_DECODED_BITS);
      double nibbles = (double)sc_model_cw_stat(SC_CW_STAT_STREAM_NIBBLES);
      double ratio = bits / (4.0 * nibbles);
      printf("%5.1f%%   %-7s %8d %10.0f %8.0f %6.2f %6lld %6lld %6lld\n", densities[d] / 10.0,
             fill_names[fill], patterns, bits, nibbles, ratio,
             sc_model_cw_stat(SC_CW_STAT_DICT_WRITES), sc_model_cw_stat(SC_CW_STAT_MIDLOAD_WRITES),
             sc_model_cw_stat(SC_CW_STAT_SPANNING_RUNS));
      if (violations != 0) {
        printf("  rate rule broken at %d nibbles\n", violations);
        failures++;
      }
      if (loads != patterns || captured != patterns) {
        printf("  %d loads checked, %d captured, expected %d\n", loads, captured, patterns);
        failures++;
      }
      if (ratio < ratio_floor) {
        printf("  ratio below %.2f\n", ratio_floor);
        failures++;
      }
    }
  }
  if (failures) {
    printf("COMPRESS FAILED: %d sets\n", failures);
    return 1;
  }
  printf("COMPRESS PASSED\n");
  return 0;
}
