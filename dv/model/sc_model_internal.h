/* Reference model internals shared by its source files */

#ifndef SC_MODEL_INTERNAL_H
#define SC_MODEL_INTERNAL_H

#include <stdint.h>

#include "sc_model.h"

#define SC_RING_BITS 64
#define SC_PS_OUTPUTS 144
#define SC_MASK_OUTPUT_BASE 128

int sc_model_chain_length(int chain);
int sc_model_load_length(void);
int sc_model_warmup_length(void);

/* Injection buffer shared by the builders and the encoder */
extern uint8_t sc_inject_buffer[SC_MAX_NIBBLES];
extern int sc_inject_count;

/* Deterministic generator for seeds and fills */
uint64_t sc_random_next(uint64_t *state);
uint64_t sc_random_seed(uint64_t seed);

/* Phase-shifter slice of one ring state, chains 0 to 127 */
void sc_ps_slice(uint64_t ring, uint64_t slice[2]);
int sc_ps_mask(uint64_t ring);

#endif
