/* Rate rule check of CODEWORD frames in the stream buffer */

#include <stdlib.h>

#include "sc_model_internal.h"

#define CHAIN_LIMIT 256
#define RING_LIMIT 32
#define CHAIN_EXTRA 8
#define RING_EXTRA 16
#define RUN_CHUNK 128
#define FRAME_HEADER_NIBBLES 7

/* Decoded output of one codeword, by the nibble it ends in */
struct output {
  int nibble;
  int bits;
  int run;
};

struct reader {
  int base;
  int bit;
};

static unsigned take(struct reader *reader, int width) {
  unsigned value = 0;
  for (int b = 0; b < width; b++) {
    int position = reader->bit++;
    int nibble = sc_model_stream_nibble(reader->base + position / 4);
    value = (value << 1) | (unsigned)((nibble >> (3 - position % 4)) & 1);
  }
  return value;
}

/* Data codewords of one payload, or -1 for a codeword that cannot be read */
static int read_outputs(int base, int payload, int length[], struct output *outputs) {
  struct reader reader = {base, 0};
  int count = 0;
  while (4 * payload - reader.bit >= 4) {
    int bits = 0;
    int run = 0;
    unsigned prefix = take(&reader, 4);
    if (!(prefix & 0x8)) {
      bits = length[prefix];
    } else if ((prefix & 0xc) == 0xc) {
      bits = length[8 + (prefix & 0x3)];
    } else if (prefix == 0x8) {
      bits = (int)take(&reader, 5) + 1;
      take(&reader, bits);
    } else if (prefix == 0x9) {
      bits = (int)take(&reader, 11) + 1;
      take(&reader, 1);
      run = 1;
    } else if (prefix == 0xa) {
      unsigned opcode = take(&reader, 4);
      if (opcode == 0x1 || opcode == 0x6) {
        take(&reader, 16);
      } else if (opcode == 0x5) {
        unsigned entry = take(&reader, 4);
        int width = (int)take(&reader, 5) + 1;
        take(&reader, width);
        if (entry < SC_DICT_ENTRIES) {
          length[entry] = width;
        }
      } else {
        return -1;
      }
    }
    if (reader.bit > 4 * payload) {
      return -1;
    }
    if (bits > 0) {
      outputs[count].nibble = (reader.bit - 1) / 4;
      outputs[count].bits = bits;
      outputs[count].run = run;
      count++;
    }
  }
  return count;
}

/*
 * Walk the stream buffer, which must hold only IDLE nibbles and CODEWORD
 * frames, and count the nibbles that break the rate rule: a bucket above its
 * limit, a data codeword that ends while an earlier run is still counted, and
 * a header less than a pause after the end of the previous frame's last load.
 * Dictionary lengths start from the model's dictionary. Returns the count, or
 * -1 for a stream that is not well formed.
 */
int sc_model_rate_check(int capture_config) {
  int length[SC_DICT_ENTRIES];
  int settle = (capture_config & 0xf) + ((capture_config >> 4) & 0xf);
  int count = sc_model_stream_length();
  int violations = 0;
  int last_load_end = -1;
  int last_pause = 0;
  struct output *outputs = (struct output *)malloc((size_t)(4 * count + 1) * sizeof(*outputs));

  if (!outputs) {
    abort();
  }
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    length[i] = sc_model_dict_length(i);
  }

  int index = 0;
  while (index < count) {
    if (sc_model_stream_nibble(index) == 0) {
      index++;
      continue;
    }
    if (sc_model_stream_nibble(index) != 0x9 || index + FRAME_HEADER_NIBBLES > count) {
      free(outputs);
      return -1;
    }
    if (last_load_end >= 0 && index - last_load_end - 1 < last_pause) {
      violations++;
    }

    int mode = sc_model_stream_nibble(index + 1);
    int payload = 0;
    for (int k = 2; k < 6; k++) {
      payload = (payload << 4) | sc_model_stream_nibble(index + k);
    }
    int base = index + FRAME_HEADER_NIBBLES;
    if (base + payload > count) {
      free(outputs);
      return -1;
    }
    int ring = mode & 1;
    int drain = ring ? 4 : SC_NUM_CHAINS;
    int limit = ring ? RING_LIMIT : CHAIN_LIMIT;
    int pause_length = settle + (ring ? sc_model_warmup_length() + RING_EXTRA : CHAIN_EXTRA);
    int load_size = ring ? 4 * (sc_model_warmup_length() + sc_model_load_length())
                         : SC_NUM_CHAINS * sc_model_load_length();
    int output_count = read_outputs(base, payload, length, outputs);
    if (output_count < 0) {
      free(outputs);
      return -1;
    }

    /* Nibble by nibble, on past the payload while a run is still counted */
    int fill = 0;
    int pause = pause_length;
    int run_left = 0;
    int counted = 0;
    int next = 0;
    for (int nibble = 0; nibble < payload || run_left > 0; nibble++) {
      int added = 0;
      if (pause > 0) {
        pause--;
      } else {
        fill = fill > drain ? fill - drain : 0;
      }
      int run_here = run_left > 0;
      if (run_left > 0) {
        int chunk = run_left < RUN_CHUNK ? run_left : RUN_CHUNK;
        run_left -= chunk;
        added += chunk;
      }
      for (; next < output_count && outputs[next].nibble == nibble; next++) {
        if (run_here) {
          violations++;
        }
        if (outputs[next].run) {
          int chunk = outputs[next].bits < RUN_CHUNK ? outputs[next].bits : RUN_CHUNK;
          run_left = outputs[next].bits - chunk;
          added += chunk;
          run_here = 1;
        } else {
          added += outputs[next].bits;
        }
      }
      fill += added;
      if (fill > limit) {
        violations++;
      }
      counted += added;
      while (counted >= load_size) {
        counted -= load_size;
        pause = pause_length;
        last_load_end = base + nibble;
      }
    }
    last_pause = pause_length;
    index = base + payload;
  }
  free(outputs);
  return violations;
}
