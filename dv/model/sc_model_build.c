/* Stream builders */

#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"

#define HEADER_SALT 0x5
#define PAYLOAD_MAX 4095
#define CONTROL_PREFIX 0xa
#define PAD_PREFIX 0xb

uint8_t sc_inject_buffer[SC_MAX_NIBBLES];
int sc_inject_count;

static uint8_t *stream;
static int stream_count;
static int stream_capacity;

static uint8_t control_bits[PAYLOAD_MAX * 4];
static int control_bit_count;

/* Output stream */

void sc_model_stream_clear(void) { stream_count = 0; }

int sc_model_stream_length(void) { return stream_count; }

int sc_model_stream_nibble(int index) {
  return index >= 0 && index < stream_count ? stream[index] : -1;
}

static void append(int nibble) {
  if (stream_count == stream_capacity) {
    stream_capacity = stream_capacity ? 2 * stream_capacity : 4096;
    stream = (uint8_t *)realloc(stream, (size_t)stream_capacity);
    if (!stream) {
      abort();
    }
  }
  stream[stream_count++] = (uint8_t)(nibble & 0xf);
}

static void append_field(uint32_t value, int nibbles) {
  for (int i = nibbles - 1; i >= 0; i--) {
    append((int)(value >> (4 * i)));
  }
}

void sc_model_build_idle(int count) {
  for (int i = 0; i < count; i++) {
    append(0);
  }
}

void sc_model_build_raw(int nibble) { append(nibble); }

/* Injection buffer */

void sc_model_inject_clear(void) { sc_inject_count = 0; }

void sc_model_inject_push(int nibble) {
  if (sc_inject_count < SC_MAX_NIBBLES) {
    sc_inject_buffer[sc_inject_count++] = (uint8_t)(nibble & 0xf);
  }
}

void sc_model_inject_random(int seed) {
  uint64_t state = sc_random_seed((uint64_t)(uint32_t)seed);
  int total = sc_model_warmup_length() + sc_model_load_length();
  sc_inject_count = 0;
  for (int i = 0; i < total; i++) {
    sc_inject_buffer[sc_inject_count++] = (uint8_t)(sc_random_next(&state) & 0xf);
  }
}

int sc_model_inject_length(void) { return sc_inject_count; }

int sc_model_inject_nibble(int index) {
  return index >= 0 && index < sc_inject_count ? sc_inject_buffer[index] : -1;
}

/* CRC-16 of the L slices that the injection buffer gives, or -1 without W + L nibbles */
int sc_model_inject_crc(void) {
  int warmup = sc_model_warmup_length();
  int total = warmup + sc_model_load_length();
  uint64_t ring = 0;
  uint64_t slice[2];
  uint16_t crc = 0xffff;

  if (sc_inject_count != total) {
    return -1;
  }
  for (int i = 0; i < total; i++) {
    ring = sc_ring_step(ring, sc_inject_buffer[i]);
    if (i < warmup) {
      continue;
    }
    sc_ps_slice(ring, slice);
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      crc = sc_crc16_bit(crc, (int)((slice[c >> 6] >> (c & 63)) & 1));
    }
  }
  return crc;
}

/* LINEAR frame from the injection buffer */
int sc_model_build_linear(int mask_mode, int crc_flip) {
  static const int header[3] = {0x3, 0x5, 0x6};
  int crc = sc_model_inject_crc();

  if (mask_mode < 0 || mask_mode > 2 || crc < 0) {
    return -1;
  }

  append(header[mask_mode]);
  for (int i = 0; i < sc_inject_count; i++) {
    append(sc_inject_buffer[i]);
  }
  append_field((uint32_t)(crc ^ (crc_flip & 0xffff)), 4);
  return 0;
}

/* CODEWORD header, with the payload to follow from sc_model_build_raw */
void sc_model_build_codeword(int mode, int length, int check_flip) {
  int check = HEADER_SALT ^ (mode & 0xf);
  for (int i = 0; i < 4; i++) {
    check ^= (length >> (4 * i)) & 0xf;
  }
  append(0x9);
  append(mode);
  append_field((uint32_t)length, 4);
  append(check ^ check_flip);
}

/* CRC-16 of the 24 count bits of a RESUME frame, in stream order */
int sc_model_resume_crc(int index, int control_count) {
  uint32_t fields = ((uint32_t)(index & 0xffff) << 8) | (uint32_t)(control_count & 0xff);
  uint16_t crc = 0xffff;
  for (int b = 23; b >= 0; b--) {
    crc = sc_crc16_bit(crc, (int)((fields >> b) & 1));
  }
  return crc;
}

void sc_model_build_resume(int index, int control_count, int crc_flip) {
  append(0xc);
  append_field((uint32_t)index, 4);
  append_field((uint32_t)control_count, 2);
  append_field((uint32_t)(sc_model_resume_crc(index, control_count) ^ (crc_flip & 0xffff)), 4);
}

/* Control codeword list */

void sc_model_ctl_clear(void) { control_bit_count = 0; }

void sc_model_ctl_bits(int value, int count) {
  for (int b = count - 1; b >= 0; b--) {
    if (control_bit_count < PAYLOAD_MAX * 4) {
      control_bits[control_bit_count++] = (uint8_t)(((uint32_t)value >> b) & 1);
    }
  }
}

static void control_codeword(int opcode) {
  sc_model_ctl_bits(CONTROL_PREFIX, 4);
  sc_model_ctl_bits(opcode, 4);
}

void sc_model_ctl_mask(int mask) {
  control_codeword(0x1);
  sc_model_ctl_bits(mask, 16);
}

void sc_model_ctl_expect_lo(int value) {
  control_codeword(0x2);
  sc_model_ctl_bits(value, 32);
}

void sc_model_ctl_expect_hi(int value) {
  control_codeword(0x3);
  sc_model_ctl_bits(value, 32);
}

void sc_model_ctl_expect(long long value) {
  sc_model_ctl_expect_lo((int)(uint32_t)value);
  sc_model_ctl_expect_hi((int)(uint32_t)((uint64_t)value >> 32));
}

void sc_model_ctl_misr_reset(void) { control_codeword(0x4); }

void sc_model_ctl_dict_write(int entry, int length, int data) {
  control_codeword(0x5);
  sc_model_ctl_bits(entry, 4);
  sc_model_ctl_bits(length - 1, 5);
  sc_model_ctl_bits(data, length);
}

void sc_model_ctl_pad(void) { sc_model_ctl_bits(PAD_PREFIX, 4); }

/* Build a CONTROL frame from the list and empty the list */
int sc_model_build_control(int crc_flip, int check_flip) {
  uint16_t crc = 0xffff;
  int length;

  while (control_bit_count % 4) {
    control_bits[control_bit_count++] = 0;
  }
  length = control_bit_count / 4;
  if (length == 0 || length > PAYLOAD_MAX) {
    control_bit_count = 0;
    return -1;
  }

  append(0xa);
  append_field((uint32_t)length, 3);
  append(HEADER_SALT ^ (length >> 8) ^ ((length >> 4) & 0xf) ^ (length & 0xf) ^ check_flip);
  for (int i = 0; i < length; i++) {
    int nibble = 0;
    for (int b = 0; b < 4; b++) {
      int bit = control_bits[4 * i + b];
      nibble = (nibble << 1) | bit;
      crc = sc_crc16_bit(crc, bit);
    }
    append(nibble);
  }
  append_field((uint32_t)(crc ^ (crc_flip & 0xffff)), 4);
  control_bit_count = 0;
  return length;
}
