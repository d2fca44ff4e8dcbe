/* Level stimulus and component sizes for the token path testbench */
#include <stdint.h>

/* Verilator builds this file as C++ and the model as C */
#ifdef __cplusplus
extern "C" {
#endif

#include "rsl_model.h"

#define MAX_BLOCKS 64

static int levels[64 * MAX_BLOCKS];

void tb_token_set(int index, int level) { levels[index] = level; }

int tb_token_get(int index) { return levels[index]; }

/* Bits of the component held, from the reference model's coder */
int tb_token_bits(int n_blocks) { return rsl_code_component(levels, n_blocks, 0); }

/*
 * Block k of a component of n_blocks blocks: a 12-bit checkerboard of squares
 * square samples wide in low and high samples, transformed and quantized at scale 1
 * with unit weights, written in scan order.
 */
void tb_token_checker(int n_blocks, int block, int square, int phase, int low, int high) {
  int samples[64], coef[64];
  int y, x, position;
  for (y = 0; y < 8; y++) {
    for (x = 0; x < 8; x++) {
      int dark = ((x / square + y / square + phase) & 1) != 0;
      samples[y * 8 + x] = (dark ? high : low) - 2048;
    }
  }
  rsl_fdct(samples, coef);
  for (position = 0; position < 64; position++) {
    levels[position * n_blocks + block] = rsl_quantize(coef[rsl_zigzag[position]], 1, 1);
  }
}

#ifdef __cplusplus
}
#endif
