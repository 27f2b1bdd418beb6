/* Expected MISR signature of an LBIST session from its unload stream */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_model.h"

static int parse_slice(const char *line, uint8_t bits[SC_NUM_CHAINS]) {
  if (strlen(line) < SC_NUM_CHAINS / 4) {
    return -1;
  }
  for (int digit = 0; digit < SC_NUM_CHAINS / 4; digit++) {
    char text[2] = {line[digit], 0};
    char *end;
    long value = strtol(text, &end, 16);
    if (*end != 0) {
      return -1;
    }
    int base = SC_NUM_CHAINS - 4 * (digit + 1);
    for (int b = 0; b < 4; b++) {
      bits[base + b] = (uint8_t)((value >> b) & 1);
    }
  }
  return 0;
}

int main(int argc, char **argv) {
  if (argc != 5) {
    fprintf(stderr, "usage: %s CHAIN_FILE CHAIN_LENGTH GROUP_MASK UNLOAD_FILE\n", argv[0]);
    return 2;
  }
  long length = strtol(argv[2], NULL, 10);
  unsigned group_mask = (unsigned)strtoul(argv[3], NULL, 16);

  /* Read the chain lengths from the stitching file */
  int chain_length[SC_NUM_CHAINS] = {0};
  FILE *chains = fopen(argv[1], "r");
  if (chains == NULL) {
    perror(argv[1]);
    return 1;
  }
  char line[512];
  while (fgets(line, sizeof line, chains) != NULL) {
    int chain;
    int cell;
    if (line[0] == '#' || sscanf(line, "%d %d", &chain, &cell) != 2) {
      continue;
    }
    if (chain < 0 || chain >= SC_NUM_CHAINS || cell < 0) {
      fprintf(stderr, "lbist_signature: bad line in %s: %s", argv[1], line);
      return 1;
    }
    if (cell + 1 > chain_length[chain]) {
      chain_length[chain] = cell + 1;
    }
  }
  fclose(chains);
  for (int chain = 0; chain < SC_NUM_CHAINS; chain++) {
    if (chain_length[chain] < 1 || chain_length[chain] > length) {
      fprintf(stderr, "lbist_signature: chain %d has %d cells for L = %ld\n", chain,
              chain_length[chain], length);
      return 1;
    }
  }

  /* Compact and MISR every unload that carries a response; the first one does not */
  FILE *unload = fopen(argv[4], "r");
  if (unload == NULL) {
    perror(argv[4]);
    return 1;
  }
  uint64_t misr = 0;
  long shift = 0;
  while (fgets(line, sizeof line, unload) != NULL) {
    uint8_t bits[SC_NUM_CHAINS];
    long position = shift % length;
    if (shift >= length) {
      if (parse_slice(line, bits) != 0) {
        fprintf(stderr, "lbist_signature: bad slice at line %ld\n", shift + 1);
        return 1;
      }
      for (int chain = 0; chain < SC_NUM_CHAINS; chain++) {
        if (position >= chain_length[chain] || ((group_mask >> (chain / 8)) & 1)) {
          bits[chain] = 0;
        }
      }
      misr = sc_misr_step(misr, sc_compact(bits));
    }
    shift++;
  }
  fclose(unload);
  if (shift == 0 || shift % length != 0) {
    fprintf(stderr, "lbist_signature: %ld unload shifts is not a whole number of loads\n", shift);
    return 1;
  }
  printf("signature %016llx responses %ld group_mask %04x\n", (unsigned long long)misr,
         shift / length - 1, group_mask);
  return 0;
}
