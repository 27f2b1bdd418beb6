/* Command-line access to the model arithmetic */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"

static unsigned hex_digit(char c) {
  if (c >= '0' && c <= '9') {
    return (unsigned)(c - '0');
  }
  if (c >= 'a' && c <= 'f') {
    return (unsigned)(c - 'a' + 10);
  }
  if (c >= 'A' && c <= 'F') {
    return (unsigned)(c - 'A' + 10);
  }
  fprintf(stderr, "bad hex digit '%c'\n", c);
  exit(2);
}

/* Read input number i from a hex string of the given digits per step */
static unsigned step_input(const char *inputs, int step, int digits) {
  unsigned value = 0;
  if (!inputs || (int)strlen(inputs) < (step + 1) * digits) {
    return 0;
  }
  for (int d = 0; d < digits; d++) {
    value = (value << 4) | hex_digit(inputs[step * digits + d]);
  }
  return value;
}

static void usage(const char *name) {
  fprintf(stderr,
          "usage: %s ring SEED STEPS [NIBBLES]\n"
          "       %s misr SEED STEPS [BYTES]\n"
          "       %s ps STATE\n"
          "       %s crc TEXT\n",
          name, name, name, name);
  exit(2);
}

int main(int argc, char **argv) {
  if (argc < 3) {
    usage(argv[0]);
  }

  /* Ring states after each step, with one injected nibble per step */
  if (!strcmp(argv[1], "ring") && argc >= 4) {
    uint64_t ring = strtoull(argv[2], NULL, 16);
    int steps = atoi(argv[3]);
    for (int t = 0; t < steps; t++) {
      ring = sc_ring_step(ring, step_input(argc > 4 ? argv[4] : NULL, t, 1));
      printf("%016llx\n", (unsigned long long)ring);
    }
    return 0;
  }

  /* MISR states after each step, with one compactor byte per step */
  if (!strcmp(argv[1], "misr") && argc >= 4) {
    uint64_t misr = strtoull(argv[2], NULL, 16);
    int steps = atoi(argv[3]);
    for (int t = 0; t < steps; t++) {
      misr = sc_misr_step(misr, step_input(argc > 4 ? argv[4] : NULL, t, 2));
      printf("%016llx\n", (unsigned long long)misr);
    }
    return 0;
  }

  /* Phase-shifter outputs 0 to 143 of one ring state */
  if (!strcmp(argv[1], "ps")) {
    uint64_t ring = strtoull(argv[2], NULL, 16);
    for (int o = 0; o < SC_PS_OUTPUTS; o++) {
      putchar('0' + sc_ps_output(ring, o));
    }
    putchar('\n');
    return 0;
  }

  if (!strcmp(argv[1], "crc")) {
    printf("%04x\n", sc_crc16_bytes((const uint8_t *)argv[2], (int)strlen(argv[2])));
    return 0;
  }

  usage(argv[0]);
  return 2;
}
