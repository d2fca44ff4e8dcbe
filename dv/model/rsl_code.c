/* Quantizer and code families */
#include <stdlib.h>

#include "rsl_internal.h"

const uint8_t rsl_zigzag[64] = {
    0,  1,  8,  16, 9,  2,  3,  10, 17, 24, 32, 25, 18, 11, 4,  5,
    12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6,  7,  14, 21, 28,
    35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
    58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63};

const uint8_t rsl_field_scan[64] = {
    0,  8,  1,  16, 9,  24, 2,  17, 32, 10, 25, 40, 3,  18, 33, 48,
    11, 26, 41, 56, 4,  19, 34, 49, 12, 27, 42, 57, 5,  20, 35, 50,
    13, 28, 43, 58, 6,  21, 36, 51, 14, 29, 44, 59, 7,  22, 37, 52,
    15, 30, 45, 60, 23, 38, 53, 31, 46, 61, 39, 54, 47, 62, 55, 63};

const uint8_t *rsl_frame_scan(int interlaced) { return interlaced ? rsl_field_scan : rsl_zigzag; }

static const uint16_t scale_table[64] = {
    16, 18, 20, 22, 24, 26, 29, 32,
    35, 39, 43, 48, 53, 58, 64, 71,
    78, 86, 95, 105, 116, 128, 141, 156,
    172, 190, 210, 232, 256, 283, 312, 345,
    380, 420, 464, 512, 565, 624, 689, 761,
    840, 927, 1024, 1131, 1248, 1378, 1522, 1680,
    1855, 2048, 2261, 2497, 2756, 3043, 3360, 3710,
    4096, 4522, 4993, 5513, 6087, 6720, 7420, 8192};

int rsl_scale_multiplier(int scale) {
  if (scale < 1 || scale > 64) return 0;
  return scale_table[scale - 1];
}

int rsl_recip_w(int w) {
  if (w < 1 || w > 255) return 0;
  return (65536 + (w >> 1)) / w;
}

int rsl_recip_s(int scale) {
  int m = rsl_scale_multiplier(scale);
  if (m == 0) return 0;
  return (1048576 + (m >> 1)) / m;
}

int rsl_quantize(int coef, int w, int scale) {
  uint64_t a = (uint64_t)(coef < 0 ? -(int64_t)coef : coef);
  uint64_t p = (a * (uint64_t)rsl_recip_w(w)) >> 12;
  uint64_t m = (p * (uint64_t)rsl_recip_s(scale) + 393216u) >> 20;
  if (m > RSL_LEVEL_MAX) m = RSL_LEVEL_MAX;
  return coef < 0 ? -(int)m : (int)m;
}

/* Bit writer */
void rsl_put_bits(rsl_bit_writer *bw, uint32_t value, int count) {
  int i;
  if (bw->data) {
    for (i = count - 1; i >= 0; i--) {
      uint64_t byte = bw->bits >> 3;
      int bit = 7 - (int)(bw->bits & 7);
      if ((value >> i) & 1u)
        bw->data[byte] |= (uint8_t)(1u << bit);
      else
        bw->data[byte] &= (uint8_t) ~(1u << bit);
      bw->bits++;
    }
  } else {
    bw->bits += (uint64_t)count;
  }
}

void rsl_put_ones(rsl_bit_writer *bw, int count) {
  while (count > 16) {
    rsl_put_bits(bw, 0xFFFFu, 16);
    count -= 16;
  }
  rsl_put_bits(bw, (1u << count) - 1u, count);
}

/* Bit reader */
uint32_t rsl_get_bits(rsl_bit_reader *br, int count) {
  uint32_t value = 0;
  int i;
  if (br->bits + (uint64_t)count > br->limit) {
    br->error = 1;
    br->bits = br->limit;
    return 0;
  }
  for (i = 0; i < count; i++) {
    uint64_t byte = br->bits >> 3;
    int bit = 7 - (int)(br->bits & 7);
    value = (value << 1) | ((br->data[byte] >> bit) & 1u);
    br->bits++;
  }
  return value;
}

/* Count leading ones up to max_ones. The terminating zero is consumed only
   when fewer than max_ones ones were read. */
int rsl_count_ones(rsl_bit_reader *br, int max_ones) {
  int ones = 0;
  while (ones < max_ones) {
    if (rsl_get_bits(br, 1) == 0) break;
    if (br->error) break;
    ones++;
  }
  return ones;
}

/* Hybrid code */
int rsl_bitlen(uint32_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

int rsl_hybrid_len(uint32_t v, int k, int rice) {
  uint32_t q = v >> k;
  uint32_t u, t;
  int n;
  if (q < (uint32_t)rice) return (int)q + 1 + k;
  u = v - ((uint32_t)rice << k);
  t = (u >> k) + 1;
  n = rsl_bitlen(t) - 1;
  return rice + 2 * n + 1 + k;
}

int rsl_hybrid_ones(uint32_t v, int k, int rice) {
  uint32_t q = v >> k;
  uint32_t u, t;
  if (q < (uint32_t)rice) return (int)q;
  u = v - ((uint32_t)rice << k);
  t = (u >> k) + 1;
  return rice + rsl_bitlen(t) - 1;
}

void rsl_hybrid_put(rsl_bit_writer *bw, uint32_t v, int k, int rice) {
  uint32_t q = v >> k;
  uint32_t low_mask = (1u << k) - 1u;
  uint32_t u, t;
  int n;
  if (q < (uint32_t)rice) {
    rsl_put_ones(bw, (int)q);
    rsl_put_bits(bw, 0, 1);
    rsl_put_bits(bw, v & low_mask, k);
    return;
  }
  u = v - ((uint32_t)rice << k);
  t = (u >> k) + 1;
  n = rsl_bitlen(t) - 1;
  rsl_put_ones(bw, rice + n);
  rsl_put_bits(bw, 0, 1);
  rsl_put_bits(bw, t & ((1u << n) - 1u), n);
  rsl_put_bits(bw, u & low_mask, k);
}

uint32_t rsl_hybrid_rest(rsl_bit_reader *br, int ones, int k, int rice) {
  uint32_t t, u;
  int n;
  if (ones < rice) return ((uint32_t)ones << k) | rsl_get_bits(br, k);
  n = ones - rice;
  if (n > 20) {
    br->error = 1;
    return 0;
  }
  t = (1u << n) | rsl_get_bits(br, n);
  u = ((t - 1u) << k) | rsl_get_bits(br, k);
  return u + ((uint32_t)rice << k);
}

int rsl_next_state(int state, uint32_t v) {
  int b = rsl_bitlen(v);
  if (b > 8) b = 8;
  return (state + b) >> 1;
}

/* Code families with their escapes */
int rsl_put_dc(rsl_bit_writer *bw, uint32_t v, int state) {
  int len = rsl_hybrid_len(v, state, RSL_DC_RICE);
  if (rsl_hybrid_ones(v, state, RSL_DC_RICE) < RSL_DC_ESC_ONES &&
      len <= RSL_TOKEN_MAX_BITS) {
    rsl_hybrid_put(bw, v, state, RSL_DC_RICE);
    return len;
  }
  rsl_put_ones(bw, RSL_DC_ESC_ONES);
  rsl_put_bits(bw, v, RSL_DC_ESC_BITS);
  return RSL_DC_ESC_ONES + RSL_DC_ESC_BITS;
}

int rsl_put_token(rsl_bit_writer *bw, uint32_t run, uint32_t level_minus1,
                  int negative, int run_state, int level_state) {
  int run_len = rsl_hybrid_len(run, run_state, RSL_RUN_RICE);
  int level_len = rsl_hybrid_len(level_minus1, level_state, RSL_LEVEL_RICE);
  if (rsl_hybrid_ones(run, run_state, RSL_RUN_RICE) < RSL_RUN_ESC_ONES &&
      run_len + level_len + 1 <= RSL_TOKEN_MAX_BITS) {
    rsl_hybrid_put(bw, run, run_state, RSL_RUN_RICE);
    rsl_hybrid_put(bw, level_minus1, level_state, RSL_LEVEL_RICE);
    rsl_put_bits(bw, negative ? 1u : 0u, 1);
    return run_len + level_len + 1;
  }
  rsl_put_ones(bw, RSL_RUN_ESC_ONES);
  rsl_put_bits(bw, run, RSL_RUN_ESC_BITS);
  rsl_put_bits(bw, level_minus1, RSL_LEVEL_ESC_BITS);
  rsl_put_bits(bw, negative ? 1u : 0u, 1);
  return RSL_RUN_ESC_ONES + RSL_RUN_ESC_BITS + RSL_LEVEL_ESC_BITS + 1;
}

int rsl_put_end_run(rsl_bit_writer *bw, uint32_t run, int run_state) {
  if (rsl_hybrid_ones(run, run_state, RSL_RUN_RICE) < RSL_RUN_ESC_ONES) {
    rsl_hybrid_put(bw, run, run_state, RSL_RUN_RICE);
    return rsl_hybrid_len(run, run_state, RSL_RUN_RICE);
  }
  rsl_put_ones(bw, RSL_RUN_ESC_ONES);
  rsl_put_bits(bw, run, RSL_RUN_ESC_BITS);
  return RSL_RUN_ESC_ONES + RSL_RUN_ESC_BITS;
}

/* Component coder */
int rsl_code_component(const int *levels, int n_blocks, uint8_t *out) {
  rsl_bit_writer bw;
  int dc_state = RSL_DC_STATE_INIT;
  int run_state = RSL_RUN_STATE_INIT;
  int level_state = RSL_LEVEL_STATE_INIT;
  int total = 63 * n_blocks;
  const int *ac = levels + n_blocks;
  int pos = 0;
  int coded_bits;
  int k;

  bw.data = out;
  bw.bits = 0;

  /* DC differences */
  for (k = 0; k < n_blocks; k++) {
    int pred = k >= 2 ? levels[k - 2] : 0;
    int d = levels[k] - pred;
    uint32_t v = d >= 0 ? (uint32_t)(2 * d) : (uint32_t)(-2 * d - 1);
    rsl_put_dc(&bw, v, dc_state);
    dc_state = rsl_next_state(dc_state, v);
  }

  /* AC tokens and end run */
  while (pos < total) {
    int next = pos;
    uint32_t run, magnitude;
    while (next < total && ac[next] == 0) next++;
    run = (uint32_t)(next - pos);
    if (next == total) {
      rsl_put_end_run(&bw, run, run_state);
      break;
    }
    magnitude = (uint32_t)(ac[next] < 0 ? -ac[next] : ac[next]) - 1u;
    rsl_put_token(&bw, run, magnitude, ac[next] < 0, run_state, level_state);
    run_state = rsl_next_state(run_state, run);
    level_state = rsl_next_state(level_state, magnitude);
    pos = next + 1;
  }

  /* Pad to a byte */
  coded_bits = (int)bw.bits;
  if (out && (bw.bits & 7)) rsl_put_bits(&bw, 0, (int)(8 - (bw.bits & 7)));
  return coded_bits;
}

/* Component decoder */
int rsl_decode_component(const uint8_t *data, uint32_t bytes, int n_blocks,
                         int *levels) {
  rsl_bit_reader br;
  int dc_state = RSL_DC_STATE_INIT;
  int run_state = RSL_RUN_STATE_INIT;
  int level_state = RSL_LEVEL_STATE_INIT;
  int total = 63 * n_blocks;
  int *ac = levels + n_blocks;
  int pos = 0;
  int k, ones;

  br.data = data;
  br.bits = 0;
  br.limit = (uint64_t)bytes * 8u;
  br.error = 0;

  /* DC differences */
  for (k = 0; k < n_blocks; k++) {
    uint32_t v;
    int d, pred;
    ones = rsl_count_ones(&br, RSL_DC_ESC_ONES);
    if (ones == RSL_DC_ESC_ONES) {
      v = rsl_get_bits(&br, RSL_DC_ESC_BITS);
      /* A value the regular code could carry must not be escaped */
      if (rsl_hybrid_ones(v, dc_state, RSL_DC_RICE) < RSL_DC_ESC_ONES &&
          rsl_hybrid_len(v, dc_state, RSL_DC_RICE) <= RSL_TOKEN_MAX_BITS)
        return -10;
    } else {
      v = rsl_hybrid_rest(&br, ones, dc_state, RSL_DC_RICE);
      if (rsl_hybrid_len(v, dc_state, RSL_DC_RICE) > RSL_TOKEN_MAX_BITS)
        return -11;
    }
    if (br.error) return -12;
    d = (v & 1u) ? -(int)((v + 1u) >> 1) : (int)(v >> 1);
    pred = k >= 2 ? levels[k - 2] : 0;
    levels[k] = pred + d;
    if (levels[k] > RSL_LEVEL_MAX || levels[k] < -RSL_LEVEL_MAX) return -13;
    dc_state = rsl_next_state(dc_state, v);
  }

  /* AC tokens and end run */
  for (k = 0; k < total; k++) ac[k] = 0;
  while (pos < total) {
    uint32_t run, magnitude;
    int negative;
    int escaped = 0;
    ones = rsl_count_ones(&br, RSL_RUN_ESC_ONES);
    if (ones == RSL_RUN_ESC_ONES) {
      escaped = 1;
      run = rsl_get_bits(&br, RSL_RUN_ESC_BITS);
    } else {
      run = rsl_hybrid_rest(&br, ones, run_state, RSL_RUN_RICE);
    }
    if (br.error) return -20;
    if ((uint32_t)pos + run > (uint32_t)total) return -21;
    if ((uint32_t)pos + run == (uint32_t)total) {
      if (escaped &&
          rsl_hybrid_ones(run, run_state, RSL_RUN_RICE) < RSL_RUN_ESC_ONES)
        return -22;
      pos = total;
      break;
    }
    if (escaped) {
      magnitude = rsl_get_bits(&br, RSL_LEVEL_ESC_BITS);
    } else {
      ones = rsl_count_ones(&br, 32);
      if (ones == 32) return -23;
      magnitude = rsl_hybrid_rest(&br, ones, level_state, RSL_LEVEL_RICE);
    }
    negative = (int)rsl_get_bits(&br, 1);
    if (br.error) return -24;
    if (magnitude + 1u > RSL_LEVEL_MAX) return -25;

    /* Escape only where the regular token does not apply */
    {
      int regular =
          rsl_hybrid_ones(run, run_state, RSL_RUN_RICE) < RSL_RUN_ESC_ONES &&
          rsl_hybrid_len(run, run_state, RSL_RUN_RICE) +
                  rsl_hybrid_len(magnitude, level_state, RSL_LEVEL_RICE) + 1 <=
              RSL_TOKEN_MAX_BITS;
      if (regular == escaped) return -26;
    }

    ac[pos + (int)run] = negative ? -(int)(magnitude + 1u) : (int)(magnitude + 1u);
    run_state = rsl_next_state(run_state, run);
    level_state = rsl_next_state(level_state, magnitude);
    pos += (int)run + 1;
  }

  /* Padding: whole bytes used, zero pad bits */
  if ((br.bits + 7) / 8 != bytes) return -30;
  while (br.bits < br.limit)
    if (rsl_get_bits(&br, 1) != 0) return -31;
  return 0;
}
