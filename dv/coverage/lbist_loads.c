/* Scan-in slices of an LBIST session from the reference ring and phase shifter */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "sc_model.h"

int main(int argc, char **argv) {
  if (argc != 5) {
    fprintf(stderr, "usage: %s SEED PATTERNS CHAIN_LENGTH OUTPUT\n", argv[0]);
    return 2;
  }
  uint64_t ring = strtoull(argv[1], NULL, 16);
  long patterns = strtol(argv[2], NULL, 10);
  long length = strtol(argv[3], NULL, 10);
  if (patterns < 1 || length < 1 || length > SC_MAX_CHAIN_LEN) {
    fprintf(stderr, "lbist_loads: bad pattern count or chain length\n");
    return 2;
  }
  FILE *out = fopen(argv[4], "w");
  if (out == NULL) {
    perror(argv[4]);
    return 1;
  }

  /* One line per shift, the N loads and the flush load; chain 127 is the leftmost bit */
  long shifts = (patterns + 1) * length;
  for (long shift = 0; shift < shifts; shift++) {
    uint64_t words[2] = {0, 0};
    for (int chain = 0; chain < SC_NUM_CHAINS; chain++) {
      if (sc_ps_output(ring, chain)) {
        words[chain / 64] |= 1ULL << (chain % 64);
      }
    }
    fprintf(out, "%016llx%016llx\n", (unsigned long long)words[1], (unsigned long long)words[0]);
    ring = sc_ring_step(ring, 0);
  }
  if (fclose(out) != 0) {
    perror(argv[4]);
    return 1;
  }
  printf("lbist_loads: seed %016llx, %ld patterns of %ld shifts and a flush load, %ld slices\n",
         (unsigned long long)strtoull(argv[1], NULL, 16), patterns, length, shifts);
  return 0;
}
