/* Alpha plane coder */
#include <string.h>

#include "rsl_internal.h"

void rsl_alpha_gather(const uint16_t *plane, int stride, int width, int height,
                      int bit_depth, int mb_x, int mb_y, int mbs, uint16_t *samples) {
  uint16_t mask = (uint16_t)((1u << bit_depth) - 1u);
  int m, y, x;
  for (m = 0; m < mbs; m++)
    for (y = 0; y < 16; y++) {
      int line = mb_y * 16 + y;
      const uint16_t *row;
      if (line >= height) line = height - 1;
      row = plane + (size_t)line * (size_t)stride;
      for (x = 0; x < 16; x++) {
        int column = (mb_x + m) * 16 + x;
        if (column >= width) column = width - 1;
        samples[m * 256 + y * 16 + x] = (uint16_t)(row[column] & mask);
      }
    }
}

/* Prediction of scan sample n from the samples before it */
static uint32_t alpha_prediction(const uint16_t *samples, int n, int bit_depth) {
  int m = n >> 8, y = (n >> 4) & 15, x = n & 15;
  if (x > 0) return samples[n - 1];
  if (m > 0) return samples[(m - 1) * 256 + y * 16 + 15];
  if (y > 0) return samples[(y - 1) * 16];
  return 1u << (bit_depth - 1);
}

/* Mapped difference v of sample n */
static uint32_t alpha_value(const uint16_t *samples, int n, int bit_depth) {
  uint32_t range = 1u << bit_depth;
  uint32_t d = (samples[n] + range - alpha_prediction(samples, n, bit_depth)) & (range - 1u);
  if (d < range / 2) return 2u * d;
  return 2u * (range - d) - 1u;
}

int rsl_put_alpha_token(rsl_bit_writer *bw, uint32_t run, uint32_t value_minus1,
                        int run_state, int value_state) {
  int run_len = rsl_hybrid_len(run, run_state, RSL_ALPHA_RUN_RICE);
  int value_len = rsl_hybrid_len(value_minus1, value_state, RSL_ALPHA_VALUE_RICE);
  if (rsl_hybrid_ones(run, run_state, RSL_ALPHA_RUN_RICE) < RSL_ALPHA_ESC_ONES &&
      run_len + value_len <= RSL_TOKEN_MAX_BITS) {
    rsl_hybrid_put(bw, run, run_state, RSL_ALPHA_RUN_RICE);
    rsl_hybrid_put(bw, value_minus1, value_state, RSL_ALPHA_VALUE_RICE);
    return run_len + value_len;
  }
  rsl_put_ones(bw, RSL_ALPHA_ESC_ONES);
  rsl_put_bits(bw, run, RSL_ALPHA_ESC_RUN_BITS);
  rsl_put_bits(bw, value_minus1, RSL_ALPHA_ESC_VALUE_BITS);
  return RSL_ALPHA_ESC_ONES + RSL_ALPHA_ESC_RUN_BITS + RSL_ALPHA_ESC_VALUE_BITS;
}

int rsl_put_alpha_end_run(rsl_bit_writer *bw, uint32_t run, int run_state) {
  if (rsl_hybrid_ones(run, run_state, RSL_ALPHA_RUN_RICE) < RSL_ALPHA_ESC_ONES) {
    rsl_hybrid_put(bw, run, run_state, RSL_ALPHA_RUN_RICE);
    return rsl_hybrid_len(run, run_state, RSL_ALPHA_RUN_RICE);
  }
  rsl_put_ones(bw, RSL_ALPHA_ESC_ONES);
  rsl_put_bits(bw, run, RSL_ALPHA_ESC_RUN_BITS);
  return RSL_ALPHA_ESC_ONES + RSL_ALPHA_ESC_RUN_BITS;
}

uint32_t rsl_alpha_code_slice(const uint16_t *samples, int mbs, int bit_depth,
                              uint8_t *out, rsl_alpha_stats *stats) {
  rsl_bit_writer bw;
  int run_state = RSL_ALPHA_STATE_INIT;
  int value_state = RSL_ALPHA_STATE_INIT;
  int total = 256 * mbs;
  int pos = 0;

  bw.data = out;
  bw.bits = 0;
  while (pos < total) {
    int next = pos, bits;
    uint32_t run, value = 0;

    /* Find the next nonzero value */
    while (next < total && (value = alpha_value(samples, next, bit_depth)) == 0) next++;
    run = (uint32_t)(next - pos);
    if (stats) stats->run_states[run_state]++;

    /* End run */
    if (next == total) {
      bits = rsl_put_alpha_end_run(&bw, run, run_state);
      if (stats) {
        stats->end_runs++;
        if (rsl_hybrid_ones(run, run_state, RSL_ALPHA_RUN_RICE) >= RSL_ALPHA_ESC_ONES)
          stats->end_escapes++;
        if ((uint32_t)bits > stats->longest_code) stats->longest_code = (uint32_t)bits;
      }
      break;
    }

    /* Token */
    if (stats) stats->value_states[value_state]++;
    bits = rsl_put_alpha_token(&bw, run, value - 1u, run_state, value_state);
    if (stats) {
      stats->tokens++;
      if (rsl_hybrid_ones(run, run_state, RSL_ALPHA_RUN_RICE) >= RSL_ALPHA_ESC_ONES ||
          rsl_hybrid_len(run, run_state, RSL_ALPHA_RUN_RICE) +
                  rsl_hybrid_len(value - 1u, value_state, RSL_ALPHA_VALUE_RICE) >
              RSL_TOKEN_MAX_BITS)
        stats->token_escapes++;
      if ((uint32_t)bits > stats->longest_code) stats->longest_code = (uint32_t)bits;
    }
    run_state = rsl_next_state(run_state, run);
    value_state = rsl_next_state(value_state, value - 1u);
    pos = next + 1;
  }

  /* Pad to a byte */
  if (out && (bw.bits & 7)) rsl_put_bits(&bw, 0, (int)(8 - (bw.bits & 7)));
  return (uint32_t)((bw.bits + 7) / 8);
}

int rsl_alpha_decode_slice(const uint8_t *in, uint32_t bytes, int mbs, int bit_depth,
                           uint16_t *samples) {
  rsl_bit_reader br;
  int run_state = RSL_ALPHA_STATE_INIT;
  int value_state = RSL_ALPHA_STATE_INIT;
  int total = 256 * mbs;
  uint32_t range = 1u << bit_depth;
  int pos = 0, n;

  if (mbs < 1 || mbs > RSL_MAX_SLICE_MBS || (bit_depth != 10 && bit_depth != 12)) return -1;
  br.data = in;
  br.bits = 0;
  br.limit = (uint64_t)bytes * 8u;
  br.error = 0;

  while (pos < total) {
    uint32_t run, value_minus1, value, d;
    int escaped = 0, ones, regular;

    /* Run code or escape */
    ones = rsl_count_ones(&br, RSL_ALPHA_ESC_ONES);
    if (ones == RSL_ALPHA_ESC_ONES) {
      escaped = 1;
      run = rsl_get_bits(&br, RSL_ALPHA_ESC_RUN_BITS);
    } else {
      run = rsl_hybrid_rest(&br, ones, run_state, RSL_ALPHA_RUN_RICE);
    }
    if (br.error) return -2;
    if ((uint32_t)pos + run > (uint32_t)total) return -3;

    /* Zeros of the run, each equal to its prediction */
    for (n = pos; n < pos + (int)run; n++)
      samples[n] = (uint16_t)alpha_prediction(samples, n, bit_depth);

    /* End run */
    if ((uint32_t)pos + run == (uint32_t)total) {
      /* An escape where the regular code applies is malformed */
      if (escaped && rsl_hybrid_ones(run, run_state, RSL_ALPHA_RUN_RICE) < RSL_ALPHA_ESC_ONES)
        return -4;
      pos = total;
      break;
    }

    /* Value code */
    if (escaped) {
      value_minus1 = rsl_get_bits(&br, RSL_ALPHA_ESC_VALUE_BITS);
    } else {
      ones = rsl_count_ones(&br, 32);
      if (ones == 32) return -5;
      value_minus1 = rsl_hybrid_rest(&br, ones, value_state, RSL_ALPHA_VALUE_RICE);
    }
    if (br.error) return -6;
    if (value_minus1 + 1u >= range) return -7;
    regular = rsl_hybrid_ones(run, run_state, RSL_ALPHA_RUN_RICE) < RSL_ALPHA_ESC_ONES &&
              rsl_hybrid_len(run, run_state, RSL_ALPHA_RUN_RICE) +
                      rsl_hybrid_len(value_minus1, value_state, RSL_ALPHA_VALUE_RICE) <=
                  RSL_TOKEN_MAX_BITS;
    if (regular == escaped) return -8;

    /* Undo the mapping and add the prediction */
    value = value_minus1 + 1u;
    d = (value & 1u) ? range - ((value + 1u) >> 1) : value >> 1;
    n = pos + (int)run;
    samples[n] = (uint16_t)((alpha_prediction(samples, n, bit_depth) + d) & (range - 1u));

    run_state = rsl_next_state(run_state, run);
    value_state = rsl_next_state(value_state, value_minus1);
    pos = n + 1;
  }

  /* Whole bytes used and zero padding */
  if ((br.bits + 7) / 8 != bytes) return -9;
  while (br.bits < br.limit)
    if (rsl_get_bits(&br, 1) != 0) return -10;
  return 0;
}
