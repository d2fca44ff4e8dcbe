/* Reference model self-test */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rsl_internal.h"

static int passed, failed;

static void check(int ok, const char *name, const char *detail) {
  if (ok) {
    passed++;
    printf("  pass  %s\n", name);
  } else {
    failed++;
    printf("  FAIL  %s%s%s\n", name, detail ? ": " : "", detail ? detail : "");
  }
  fflush(stdout);
}

static uint32_t rng_state = 1;
static void seed(uint32_t s) { rng_state = s ? s : 1; }
static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}
static int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

/* Independent bit-string coder written from the code family rules */
typedef struct {
  char bits[1 << 18];
  int length;
} bit_string;

typedef struct {
  char bits[64];
  int length;
} code_string;

static void str_ones(char *bits, int *length, int n) {
  while (n-- > 0) bits[(*length)++] = '1';
}
static void str_value(char *bits, int *length, uint32_t v, int n) {
  int i;
  for (i = n - 1; i >= 0; i--) bits[(*length)++] = (char)('0' + ((v >> i) & 1u));
}
static int str_bitlen(uint32_t v) {
  int n = 0;
  for (; v; v >>= 1) n++;
  return n;
}
static void str_hybrid(code_string *c, uint32_t v, int k, int rice) {
  uint32_t q = v >> k;
  if (q < (uint32_t)rice) {
    str_ones(c->bits, &c->length, (int)q);
    str_value(c->bits, &c->length, 0, 1);
    str_value(c->bits, &c->length, v, k);
  } else {
    uint32_t u = v - ((uint32_t)rice << k);
    uint32_t t = (u >> k) + 1;
    int n = str_bitlen(t) - 1;
    str_ones(c->bits, &c->length, rice + n);
    str_value(c->bits, &c->length, 0, 1);
    str_value(c->bits, &c->length, t, n);
    str_value(c->bits, &c->length, u, k);
  }
}
static int leading_ones(const char *s, int length) {
  int n = 0;
  while (n < length && s[n] == '1') n++;
  return n;
}
static void str_append(bit_string *b, const code_string *c) {
  memcpy(b->bits + b->length, c->bits, (size_t)c->length);
  b->length += c->length;
}
static void str_dc(bit_string *b, uint32_t v, int state) {
  code_string code;
  code.length = 0;
  str_hybrid(&code, v, state, 3);
  if (leading_ones(code.bits, code.length) < 16 && code.length <= 32) {
    str_append(b, &code);
  } else {
    str_ones(b->bits, &b->length, 16);
    str_value(b->bits, &b->length, v, 16);
  }
}
static void str_token(bit_string *b, uint32_t run, uint32_t level_minus1, int negative,
                      int run_state, int level_state) {
  code_string code;
  int run_ones;
  code.length = 0;
  str_hybrid(&code, run, run_state, 2);
  run_ones = leading_ones(code.bits, code.length);
  str_hybrid(&code, level_minus1, level_state, 3);
  str_value(code.bits, &code.length, (uint32_t)negative, 1);
  if (run_ones < 5 && code.length <= 32) {
    str_append(b, &code);
  } else {
    str_ones(b->bits, &b->length, 5);
    str_value(b->bits, &b->length, run, 12);
    str_value(b->bits, &b->length, level_minus1, 14);
    str_value(b->bits, &b->length, (uint32_t)negative, 1);
  }
}
static void str_end_run(bit_string *b, uint32_t run, int run_state) {
  code_string code;
  code.length = 0;
  str_hybrid(&code, run, run_state, 2);
  if (leading_ones(code.bits, code.length) < 5) {
    str_append(b, &code);
  } else {
    str_ones(b->bits, &b->length, 5);
    str_value(b->bits, &b->length, run, 12);
  }
}

/* Adaptation table as printed in the format */
static const int adaptation[8][9] = {
    {0, 0, 1, 1, 2, 2, 3, 3, 4}, {0, 1, 1, 2, 2, 3, 3, 4, 4}, {1, 1, 2, 2, 3, 3, 4, 4, 5},
    {1, 2, 2, 3, 3, 4, 4, 5, 5}, {2, 2, 3, 3, 4, 4, 5, 5, 6}, {2, 3, 3, 4, 4, 5, 5, 6, 6},
    {3, 3, 4, 4, 5, 5, 6, 6, 7}, {3, 4, 4, 5, 5, 6, 6, 7, 7}};
static int table_state(int state, uint32_t v) {
  int b = str_bitlen(v);
  return adaptation[state][b > 8 ? 8 : b];
}

/* Whole component as a bit string, walking the scan from the rules */
static void str_component(bit_string *b, const int *levels, int n) {
  int dc_state = 3, run_state = 0, level_state = 0;
  int k, i, run = 0, last = -1;
  b->length = 0;
  for (k = 0; k < n; k++) {
    int d = levels[k] - (k >= 2 ? levels[k - 2] : 0);
    uint32_t v = d >= 0 ? (uint32_t)(2 * d) : (uint32_t)(-2 * d - 1);
    str_dc(b, v, dc_state);
    dc_state = table_state(dc_state, v);
  }
  for (i = 0; i < 63 * n; i++)
    if (levels[n + i]) last = i;
  for (i = 0; i <= last; i++) {
    int level = levels[n + i];
    if (level == 0) {
      run++;
      continue;
    }
    str_token(b, (uint32_t)run, (uint32_t)abs(level) - 1u, level < 0, run_state, level_state);
    run_state = table_state(run_state, (uint32_t)run);
    level_state = table_state(level_state, (uint32_t)abs(level) - 1u);
    run = 0;
  }
  if (last < 63 * n - 1) str_end_run(b, (uint32_t)(63 * n - 1 - last), run_state);
}

/* Library output as a bit string */
static void bytes_to_string(const uint8_t *data, int bits, char *out) {
  int i;
  for (i = 0; i < bits; i++) out[i] = (char)('0' + ((data[i >> 3] >> (7 - (i & 7))) & 1));
}

/* Code a component with the library, compare with the rules, decode it back */
static int round_trip(const int *levels, int n, char *detail) {
  static uint8_t data[65536];
  static char text[1 << 19];
  static bit_string expected;
  static int decoded[64 * 64];
  int bits, i, status;
  memset(data, 0xA5, sizeof(data));
  bits = rsl_code_component(levels, n, data);
  str_component(&expected, levels, n);
  if (bits != expected.length || bits != rsl_code_component(levels, n, NULL)) {
    sprintf(detail, "%d bits, rules give %d", bits, expected.length);
    return 0;
  }
  bytes_to_string(data, bits, text);
  if (memcmp(text, expected.bits, (size_t)bits) != 0) {
    sprintf(detail, "bits differ from the rules");
    return 0;
  }
  for (i = bits; i < (bits + 7) / 8 * 8; i++)
    if ((data[i >> 3] >> (7 - (i & 7))) & 1) {
      sprintf(detail, "padding not zero");
      return 0;
    }
  status = rsl_decode_component(data, (uint32_t)(bits + 7) / 8, n, decoded);
  if (status) {
    sprintf(detail, "decode error %d", status);
    return 0;
  }
  for (i = 0; i < 64 * n; i++)
    if (decoded[i] != levels[i]) {
      sprintf(detail, "level %d decoded %d, coded %d", i, decoded[i], levels[i]);
      return 0;
    }
  return 1;
}

static void test_tables(void) {
  int s, w, ok = 1, wide = 1;
  printf("tables\n");
  for (s = 1; s <= 64; s++)
    if (rsl_scale_multiplier(s) != (int)floor(16.0 * pow(2.0, (s - 1) / 7.0) + 0.5)) ok = 0;
  check(ok, "M(s) equals round(16 * 2^((s-1)/7))", NULL);
  for (w = 1; w <= 255; w++)
    if (rsl_recip_w(w) >= (1 << 17) || rsl_recip_w(w) != (int)floor(65536.0 / w + 0.5)) wide = 0;
  for (s = 1; s <= 64; s++)
    if (rsl_recip_s(s) >= (1 << 17)) wide = 0;
  check(wide, "RW and RS fit 17 bits and round to nearest", NULL);
  ok = 1;
  for (s = 0; s < 8; s++)
    for (w = 0; w < 512; w++)
      if (rsl_next_state(s, (uint32_t)w) != table_state(s, (uint32_t)w)) ok = 0;
  check(ok, "state update matches the adaptation table", NULL);
}

static void test_quantizer(void) {
  int i, ok = 1, zero_bin = 1;
  char detail[128] = "";
  printf("quantizer\n");
  check(rsl_quantize(100, 1, 1) == 100 && rsl_quantize(-100, 1, 1) == -100 &&
            rsl_quantize(0, 255, 64) == 0,
        "unit step passes levels through", NULL);
  check(rsl_quantize(16383, 1, 1) == 16383 && rsl_quantize(-16384, 1, 1) == -16383,
        "levels clip to 16383", NULL);

  /* Against the real-valued step */
  seed(7);
  for (i = 0; i < 200000; i++) {
    int coef = rnd_range(-16384, 16383);
    int w = rnd_range(1, 255), s = rnd_range(1, 64);
    double step = w * rsl_scale_multiplier(s) / 16.0;
    double ideal = floor(fabs((double)coef) / step + 0.375);
    int level = rsl_quantize(coef, w, s);
    if (ideal > 16383) ideal = 16383;
    if (fabs(fabs((double)level) - ideal) > 1 || (coef < 0 && level > 0) || (coef > 0 && level < 0)) {
      ok = 0;
      sprintf(detail, "C=%d w=%d s=%d level %d ideal %.0f", coef, w, s, level, ideal);
    }
  }
  check(ok, "within one level of floor(|C|/step + 3/8)", detail);

  /* Zero bin: 5/8 of a step rounds down, 0.7 of a step rounds up */
  for (i = 1; i <= 64 && zero_bin; i++) {
    int step16 = 16 * rsl_scale_multiplier(i); /* w = 16, step = M(s) */
    int below = (int)(0.60 * step16 / 16), above = (int)ceil(0.70 * step16 / 16);
    if (rsl_quantize(below, 16, i) != 0 || rsl_quantize(above, 16, i) != 1) zero_bin = 0;
  }
  check(zero_bin, "zero bin widened by the 3/8 offset", NULL);
}

/* Transform vectors computed by hand from the forward transform rules */
static const int checker_coef[64] = {
     -4, 0, 0, 0, 0, 0, 0, 0, 0, -532, 0, -628,
     0, -939, 0, -2675, 0, 0, 0, 0, 0, 0, 0, 0,
     0, -628, 0, -740, 0, -1108, 0, -3156, 0, 0, 0, 0,
     0, 0, 0, 0, 0, -939, 0, -1108, 0, -1658, 0, -4723,
     0, 0, 0, 0, 0, 0, 0, 0, 0, -2675, 0, -3156,
     0, -4723, 0, -13449,};
static const int ramp_coef[64] = {
     -12800, -674, 0, -71, 0, -21, 0, -5, -1658, 0, 0, 0,
     0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
     -173, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
     0, 0, 0, 0, -52, 0, 0, 0, 0, 0, 0, 0,
     0, 0, 0, 0, 0, 0, 0, 0, -13, 0, 0, 0,
     0, 0, 0, 0,};

static void test_transform(void) {
  int in[64], out[64], i, trial, pos, ok = 1, ok_range = 1;
  double exact[64], worst = 0.0;
  char detail[160] = "";
  printf("forward transform\n");

  /* Flat, checkerboard and ramp blocks */
  for (i = 0; i < 64; i++) in[i] = 2047;
  rsl_fdct(in, out);
  for (i = 1; i < 64; i++) ok &= out[i] == 0;
  check(ok && out[0] == 16376, "flat 2047 gives DC 16376 only", NULL);
  for (i = 0; i < 64; i++) in[i] = -2048;
  rsl_fdct(in, out);
  check(out[0] == -16384, "flat -2048 gives DC -16384", NULL);
  for (i = 0; i < 64; i++) in[i] = ((i / 8 + i % 8) % 2) ? 2047 : -2048;
  rsl_fdct(in, out);
  check(memcmp(out, checker_coef, sizeof(out)) == 0, "full-range checkerboard vector", NULL);
  for (i = 0; i < 64; i++) in[i] = ((i % 8) * 37 + (i / 8) * 91) % 4096 - 2048;
  rsl_fdct(in, out);
  check(memcmp(out, ramp_coef, sizeof(out)) == 0, "ramp vector", NULL);

  /* Within one of the rounded exact transform */
  seed(5);
  for (trial = 0; trial < 20000; trial++) {
    int kind = trial % 5;
    for (i = 0; i < 64; i++) {
      switch (kind) {
        case 0: in[i] = rnd_range(-2048, 2047); break;
        case 1: in[i] = (rnd() & 1) ? 2047 : -2048; break;
        case 2: in[i] = i == (trial / 5) % 64 ? (trial & 1 ? 2047 : -2048) : 0; break;
        case 3: in[i] = ((i % 8) * (trial % 13) + (i / 8) * (trial % 7)) * 31 % 4096 - 2048; break;
        default: in[i] = rnd_range(-40, 40) + (trial % 4000) - 2000; break;
      }
    }
    rsl_fdct(in, out);
    rsl_fdct_double(in, exact);
    for (pos = 0; pos < 64; pos++) {
      double error = fabs(out[pos] - floor(exact[pos] + 0.5));
      if (error > worst) worst = error;
      if (error > 1.0) {
        ok = 0;
        sprintf(detail, "trial %d coefficient %d: %d, exact %.3f", trial, pos, out[pos], exact[pos]);
      }
      if (out[pos] < -16384 || out[pos] > 16383) ok_range = 0;
    }
  }
  check(ok && worst <= 1.0, "20000 blocks within 1 of the rounded exact DCT", detail);
  check(ok_range, "coefficients stay in [-16384, 16383]", NULL);
}

static void test_hybrid_vectors(void) {
  static const struct {
    uint32_t v;
    int k, rice;
    const char *bits;
  } vectors[] = {{0, 0, 2, "0"},       {1, 0, 2, "10"},          {2, 0, 2, "110"},
                 {3, 0, 2, "11100"},   {5, 1, 2, "1101"},        {3, 2, 3, "011"},
                 {13, 1, 3, "111110001"}, {7, 0, 3, "11111001"},  {24, 3, 3, "1110000"}};
  int i;
  printf("hybrid code vectors\n");
  for (i = 0; i < (int)(sizeof(vectors) / sizeof(vectors[0])); i++) {
    uint8_t data[8] = {0};
    char text[64] = {0}, name[96];
    rsl_bit_writer bw;
    bw.data = data;
    bw.bits = 0;
    rsl_hybrid_put(&bw, vectors[i].v, vectors[i].k, vectors[i].rice);
    bytes_to_string(data, (int)bw.bits, text);
    sprintf(name, "H(%u; %d, %d) = %s", vectors[i].v, vectors[i].k, vectors[i].rice,
            vectors[i].bits);
    check(strcmp(text, vectors[i].bits) == 0 &&
              rsl_hybrid_len(vectors[i].v, vectors[i].k, vectors[i].rice) == (int)bw.bits,
          name, text);
  }
}

/* Every value of every family at every state against the rules */
static void test_families(void) {
  static bit_string expected;
  uint8_t data[8];
  char text[64], detail[160] = "";
  int state, ok, longest;
  uint32_t v, r;
  printf("code families, every state\n");

  ok = 1;
  longest = 0;
  for (state = 0; state < 8; state++)
    for (v = 0; v <= 65532; v++) {
      rsl_bit_writer bw = {data, 0};
      int bits = rsl_put_dc(&bw, v, state);
      expected.length = 0;
      str_dc(&expected, v, state);
      bytes_to_string(data, bits, text);
      if (bits != expected.length || memcmp(text, expected.bits, (size_t)bits)) {
        ok = 0;
        sprintf(detail, "v=%u state %d", v, state);
      }
      if (bits > longest) longest = bits;
    }
  check(ok && longest == 32, "DC code, v 0 to 65532", detail);

  ok = 1;
  for (state = 0; state < 8; state++)
    for (r = 0; r < 4096; r++) {
      rsl_bit_writer bw = {data, 0};
      int bits = rsl_put_end_run(&bw, r, state);
      expected.length = 0;
      str_end_run(&expected, r, state);
      bytes_to_string(data, bits, text);
      if (bits != expected.length || memcmp(text, expected.bits, (size_t)bits) || bits > 17) {
        ok = 0;
        sprintf(detail, "r=%u state %d", r, state);
      }
    }
  check(ok, "end run code, r 0 to 4095", detail);

  ok = 1;
  longest = 0;
  seed(11);
  for (state = 0; state < 64; state++) {
    int i;
    for (i = 0; i < 20000; i++) {
      rsl_bit_writer bw = {data, 0};
      uint32_t run = i < 64 ? (uint32_t)i : (rnd() & 1 ? rnd() % 40u : rnd() % 4032u);
      uint32_t level = i < 64 ? 16382u - (uint32_t)i : (rnd() & 1 ? rnd() % 60u : rnd() % 16383u);
      int negative = (int)(rnd() & 1);
      int bits = rsl_put_token(&bw, run, level, negative, state & 7, state >> 3);
      expected.length = 0;
      str_token(&expected, run, level, negative, state & 7, state >> 3);
      bytes_to_string(data, bits, text);
      if (bits != expected.length || memcmp(text, expected.bits, (size_t)bits)) {
        ok = 0;
        sprintf(detail, "run %u level-1 %u states %d/%d", run, level, state & 7, state >> 3);
      }
      if (bits > longest) longest = bits;
    }
  }
  check(ok && longest == 32, "tokens at every run and level state", detail);
}

/* Directed components through coder and decoder */
static void test_components(void) {
  static int levels[64 * 64];
  char detail[160] = "", name[96];
  int n, i, trial;
  printf("component round trips\n");

  /* DC at both extremes */
  for (i = 0; i < 64; i++) levels[i] = (i & 2) ? -16383 : 16383;
  for (i = 64; i < 64 * 64; i++) levels[i] = 0;
  check(round_trip(levels, 64, detail), "DC alternating +-16383", detail);

  /* DC escape after the state has fallen to 0 */
  {
    uint8_t data[64];
    int bits, ones = 0;
    memset(levels, 0, sizeof(int) * 4 * 64);
    levels[2] = 16383;
    bits = rsl_code_component(levels, 4, data);
    for (i = 6; i < 22; i++) ones += (data[i >> 3] >> (7 - (i & 7))) & 1;
    check(round_trip(levels, 4, detail) && ones == 16 && bits > 38,
          "DC escape: 16 ones then v in 16 bits", detail);
  }

  /* All-zero AC: a single escaped end run of 63N */
  for (n = 4; n <= 64; n *= 2) {
    uint8_t data[64];
    int bits;
    memset(levels, 0, sizeof(int) * 64u * (size_t)n);
    bits = rsl_code_component(levels, n, data);
    sprintf(name, "N=%d flat: DC zeros and end run of %d", n, 63 * n);
    check(round_trip(levels, n, detail) && bits == 4 + 2 + 1 * (n - 2) + 17, name, detail);
  }

  /* Last AC coefficient nonzero: no end run */
  memset(levels, 0, sizeof(int) * 4 * 64);
  levels[4 * 64 - 1] = -3;
  check(round_trip(levels, 4, detail), "last coefficient nonzero, no end run", detail);

  /* Every AC coefficient at the largest level: token escapes back to back */
  for (i = 0; i < 8 * 64; i++) levels[i] = (i & 1) ? 16383 : -16383;
  check(round_trip(levels, 8, detail), "every level 16383", detail);

  /* Token escape from a long run, then from a long level */
  memset(levels, 0, sizeof(int) * 64 * 64);
  levels[64 + 4000] = 5;
  levels[64 + 4001] = -16383;
  levels[64 + 4002] = 2;
  check(round_trip(levels, 64, detail), "run 4000 escape, run 0 level 16383", detail);

  /* Regular token of exactly 32 bits and escape at 33 */
  {
    uint8_t data[64];
    memset(levels, 0, sizeof(int) * 4 * 64);
    levels[4] = 16383; /* run 0, level-1 16382: 1 + 30 + 1 bits */
    check(round_trip(levels, 4, detail) && rsl_code_component(levels, 4, data) == 4 + 2 + 1 + 1 + 32 + 17,
          "32-bit regular token", detail);
    memset(levels, 0, sizeof(int) * 4 * 64);
    levels[5] = 16383; /* run 1: 2 + 30 + 1 bits, escaped */
    check(round_trip(levels, 4, detail), "33-bit token takes the escape", detail);
  }

  /* Longest run in the largest component */
  memset(levels, 0, sizeof(int) * 64 * 64);
  levels[64 + 63 * 64 - 1] = 1;
  check(round_trip(levels, 64, detail), "run of 4031 then a level", detail);

  /* Random components at every size, sparse to dense */
  seed(23);
  for (trial = 0; trial < 3000; trial++) {
    int density = rnd_range(0, 100), magnitude = rnd_range(1, 16383);
    n = 4 << rnd_range(0, 4);
    for (i = 0; i < 64 * n; i++)
      levels[i] = rnd_range(0, 99) < density ? rnd_range(-magnitude, magnitude) : 0;
    if (!round_trip(levels, n, detail)) break;
  }
  check(trial == 3000, "3000 random components", detail);
}

/* Picture helpers */
typedef struct {
  int width, height, chroma444, bit_depth;
  uint16_t *plane[3];
  int stride[3];
} picture;

static void picture_alloc(picture *pic, int width, int height, int chroma444, int depth) {
  int p;
  pic->width = width;
  pic->height = height;
  pic->chroma444 = chroma444;
  pic->bit_depth = depth;
  pic->stride[0] = width;
  pic->stride[1] = pic->stride[2] = chroma444 ? width : (width + 1) / 2;
  for (p = 0; p < 3; p++) pic->plane[p] = calloc((size_t)pic->stride[p] * (size_t)height, 2);
}

static void picture_free(picture *pic) {
  int p;
  for (p = 0; p < 3; p++) free(pic->plane[p]);
}

enum { FLAT, GRADIENT, CHECKER, NOISE, TEXTURE, SMOOTH, WOVEN };

static void picture_fill(picture *pic, int kind) {
  int p, x, y, top = (1 << pic->bit_depth) - 1;
  for (p = 0; p < 3; p++)
    for (y = 0; y < pic->height; y++)
      for (x = 0; x < pic->stride[p]; x++) {
        int value;
        switch (kind) {
          case FLAT: value = 1 << (pic->bit_depth - 1); break;
          case GRADIENT: value = (x * 7 + y * 5 + p * 100) % (top + 1); break;
          case CHECKER: value = ((x ^ y) & 1) ? top : 0; break;
          case NOISE: value = rnd_range(0, top); break;
          case SMOOTH:
          case WOVEN:
            value = (int)((top + 1) / 2 + (top / 4) * sin(x * 0.05 + p) * cos(y * 0.04)) +
                    rnd_range(-2, 2);
            /* Odd lines inverted, so the two fields are unlike pictures */
            if (kind == WOVEN && (y & 1)) value = top - value;
            break;
          default:
            value = (int)((top + 1) / 2 + (top / 4) * sin(x * 0.11 + p) * cos(y * 0.07) +
                          (top / 16) * sin(x * 0.9 + y * 0.6)) +
                    rnd_range(-4, 4);
            if (value < 0) value = 0;
            if (value > top) value = top;
        }
        /* Upper container bits are ignored */
        pic->plane[p][y * pic->stride[p] + x] = (uint16_t)(value | (rnd() & 0xF000u));
      }
}

static void default_params(rsl_params *p, const picture *pic, int slice_mbs, double bpp) {
  int i;
  memset(p, 0, sizeof(*p));
  p->width = pic->width;
  p->height = pic->height;
  p->chroma444 = pic->chroma444;
  p->bit_depth = pic->bit_depth;
  p->slice_mbs = slice_mbs;
  for (i = 0; i < 64; i++) p->matrix_y[i] = p->matrix_c[i] = (uint8_t)(4 + ((i % 8 + i / 8) >> 1));
  p->target = (uint32_t)floor(pic->width * (double)pic->height * bpp / 8.0);
  p->out_size = 64u << 20;
}

static void as_picture(const picture *pic, rsl_picture *view) {
  int p;
  for (p = 0; p < 3; p++) {
    view->plane[p] = pic->plane[p];
    view->stride[p] = pic->stride[p];
  }
}

static double plane_psnr(const picture *a, const picture *b, int p) {
  double sum = 0.0, peak = (1 << a->bit_depth) - 1;
  int x, y, mask = (1 << a->bit_depth) - 1;
  for (y = 0; y < a->height; y++)
    for (x = 0; x < a->stride[p]; x++) {
      double d = (a->plane[p][y * a->stride[p] + x] & mask) - b->plane[p][y * b->stride[p] + x];
      sum += d * d;
    }
  sum /= (double)a->height * a->stride[p];
  return sum == 0.0 ? 999.0 : 10.0 * log10(peak * peak / sum);
}

/* Independent budget rule and two-pass choice, from the rate control text */
static void reference_rate(const uint32_t *sizes, uint32_t count, uint32_t target,
                           uint32_t data_offset, uint8_t *scales, int64_t *budgets) {
  int64_t b = (int64_t)(target - data_offset) / count;
  uint32_t j;
  for (j = 0; j < count; j++) {
    int64_t a = (int64_t)(j + 1) * b, previous = j ? budgets[j - 1] : 0;
    uint32_t i;
    int s, coarse = 64, chosen;
    for (i = 0; i + 2 <= j; i++) a -= sizes[i * 64 + scales[i] - 1];
    a -= previous > 0 ? previous : 0;
    budgets[j] = a <= b ? a : b + (a - b) / 2;
    for (s = 64; s >= 8; s -= 8)
      if (sizes[j * 64 + s - 1] <= budgets[j]) coarse = s;
    chosen = coarse;
    for (s = coarse; s >= coarse - 7; s--)
      if (sizes[j * 64 + s - 1] <= budgets[j]) chosen = s;
    scales[j] = (uint8_t)chosen;
  }
}

/* Header, table, index and decode checks shared by the picture tests */
static int frame_consistent(const rsl_params *p, const rsl_result *r, char *detail) {
  rsl_header h;
  rsl_geometry g;
  uint32_t j, offset, header = p->alpha ? 6u : 4u;
  uint32_t largest = (p->chroma444 ? 24580u : 16388u) + (p->alpha ? 8194u : 0u);
  int field_mode = p->interlaced ? 1 + (p->bottom_first != 0) : 0;
  rsl_frame_geometry_ex(p->width, p->height, p->slice_mbs, p->interlaced, p->bottom_first, &g);
  if (r->code != RSL_OK) return sprintf(detail, "code %d", r->code), 0;
  if (rsl_parse_header(r->frame, r->frame_bytes, &h)) return sprintf(detail, "header"), 0;
  if (h.version != 1 + p->interlaced || r->frame[4] != 1 + p->interlaced ||
      h.field_mode != field_mode || r->frame[25] != field_mode || r->frame[26] || r->frame[27] ||
      h.first_slices != g.first_slices ||
      ((uint32_t)r->frame[28] << 24 | (uint32_t)r->frame[29] << 16 |
       (uint32_t)r->frame[30] << 8 | r->frame[31]) != g.first_slices)
    return sprintf(detail, "version, field mode or n0"), 0;
  if (h.width != p->width || h.height != p->height || h.chroma444 != p->chroma444 ||
      h.bit_depth != p->bit_depth || h.slice_mbs != p->slice_mbs || h.frame_bytes != r->frame_bytes ||
      h.num_slices != g.num_slices || h.data_offset != g.data_offset || h.alpha != p->alpha ||
      r->frame[24] != p->alpha ||
      memcmp(h.matrix_y, p->matrix_y, 64) || memcmp(h.matrix_c, p->matrix_c, 64))
    return sprintf(detail, "header fields"), 0;
  offset = g.data_offset;
  for (j = 0; j < g.num_slices; j++) {
    const uint8_t *slice = r->frame + offset;
    uint32_t entry = (uint32_t)r->frame[160 + 2 * j] << 8 | r->frame[161 + 2 * j];
    if (r->index[j] != offset || entry != r->size[j] || slice[0] != r->scale[j] ||
        ((uint32_t)slice[2] << 8 | slice[3]) != r->luma_bytes[j])
      return sprintf(detail, "slice %u table, index or header", j), 0;
    if (p->alpha && ((uint32_t)slice[4] << 8 | slice[5]) != r->alpha_bytes[j])
      return sprintf(detail, "slice %u alpha_bytes", j), 0;
    if (r->size[j] < header + r->luma_bytes[j] + r->alpha_bytes[j] + 1)
      return sprintf(detail, "slice %u data sizes", j), 0;
    if (r->size[j] > largest) return sprintf(detail, "slice too big"), 0;
    offset += r->size[j];
  }
  if (offset != r->frame_bytes || r->frame_bytes > p->out_size)
    return sprintf(detail, "frame size"), 0;
  return 1;
}

/* Coefficients of a slice in a scan, from the forward transform rules */
static void slice_coefficients_scan(const picture *pic, const rsl_params *params,
                                    const rsl_slice_geom *sg, const uint8_t *scan, int *coef_y,
                                    int *coef_c) {
  int component, k;
  for (component = 0; component < 2; component++) {
    int n = component ? sg->n_chroma : sg->n_luma;
    int *dest = component ? coef_c : coef_y;
    for (k = 0; k < n; k++) {
      int plane, x0, y0, x, y, in[64], coef[64], pos, pw;
      int mask = (1 << pic->bit_depth) - 1;
      rsl_block_origin(component, params->chroma444, sg->first_mb, k, sg->row, &plane, &x0, &y0);
      pw = pic->stride[plane];
      for (y = 0; y < 8; y++)
        for (x = 0; x < 8; x++) {
          int xx = x0 + x < pw ? x0 + x : pw - 1;
          int yy = y0 + y < pic->height ? y0 + y : pic->height - 1;
          in[y * 8 + x] = ((pic->plane[plane][yy * pw + xx] & mask) << (12 - pic->bit_depth)) - 2048;
        }
      rsl_fdct(in, coef);
      for (pos = 0; pos < 64; pos++) dest[pos * n + k] = coef[scan[pos]];
    }
  }
}

static void slice_coefficients(const picture *pic, const rsl_params *params,
                               const rsl_slice_geom *sg, int *coef_y, int *coef_c) {
  slice_coefficients_scan(pic, params, sg, rsl_zigzag, coef_y, coef_c);
}

static int decode_into(const rsl_result *r, picture *out, char *detail) {
  int status = rsl_decode(r->frame, r->frame_bytes, out->plane, out->stride);
  if (status) sprintf(detail, "decode error %d", status);
  return status == 0;
}

static void test_pictures(void) {
  static const struct {
    int width, height, chroma444, depth, slice_mbs, kind;
    double bpp, floor_db;
  } cases[] = {
      {64, 48, 0, 10, 8, TEXTURE, 6.0, 40.0},  {200, 40, 0, 10, 4, TEXTURE, 6.0, 40.0},
      {33, 17, 0, 10, 2, GRADIENT, 6.0, 40.0}, {130, 32, 1, 12, 8, TEXTURE, 9.0, 40.0},
      {72, 24, 1, 12, 1, GRADIENT, 9.0, 40.0}, {48, 32, 0, 12, 2, FLAT, 1.5, 60.0},
      {48, 32, 1, 10, 8, FLAT, 2.25, 60.0},    {40, 16, 0, 10, 1, NOISE, 6.0, 0.0},
      {96, 32, 1, 12, 4, NOISE, 2.25, 0.0},    {17, 16, 0, 10, 8, TEXTURE, 40.0, 40.0},
  };
  int c;
  printf("generated pictures\n");
  seed(31);
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    picture pic, out;
    rsl_params params;
    rsl_picture view;
    rsl_result result;
    char detail[160] = "", name[160];
    uint8_t scales[4096];
    int64_t budgets[4096];
    uint32_t *sizes, j;
    int ok, p;
    double worst = 999.0;
    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    picture_alloc(&out, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    picture_fill(&pic, cases[c].kind);
    default_params(&params, &pic, cases[c].slice_mbs, cases[c].bpp);
    as_picture(&pic, &view);
    rsl_encode(&params, &view, &result);
    ok = frame_consistent(&params, &result, detail) && decode_into(&result, &out, detail);
    for (p = 0; ok && p < 3; p++) {
      double value = plane_psnr(&pic, &out, p);
      if (value < worst) worst = value;
    }
    sprintf(name, "%dx%d %s %d-bit slices of %d at %.2f bpp: decode, PSNR %.1f dB >= %.0f",
            cases[c].width, cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth,
            cases[c].slice_mbs, cases[c].bpp, worst, cases[c].floor_db);
    check(ok && worst >= cases[c].floor_db, name, detail);

    /* Rate control against the independent rule, with sizes from rsl_slice_bytes */
    if (ok) {
      rsl_geometry g;
      static int coef_y[64 * 32], coef_c[64 * 64];
      rsl_frame_geometry(params.width, params.height, params.slice_mbs, &g);
      sizes = malloc(sizeof(uint32_t) * 64u * g.num_slices);
      for (j = 0; j < g.num_slices; j++) {
        rsl_slice_geom sg;
        int s;
        rsl_slice_geometry(&g, params.slice_mbs, params.chroma444, j, &sg);
        slice_coefficients(&pic, &params, &sg, coef_y, coef_c);
        for (s = 1; s <= 64; s++) {
          uint32_t luma;
          sizes[j * 64 + s - 1] = rsl_slice_bytes(coef_y, sg.n_luma, coef_c, sg.n_chroma,
                                                  params.matrix_y, params.matrix_c, s, &luma, NULL);
          if (s == result.scale[j] && luma != result.luma_bytes[j]) ok = 0;
        }
      }
      reference_rate(sizes, g.num_slices, params.target, g.data_offset, scales, budgets);
      for (j = 0; j < g.num_slices; j++)
        if (scales[j] != result.scale[j] || budgets[j] != result.budget[j] ||
            sizes[j * 64 + scales[j] - 1] != result.size[j])
          ok = 0;
      sprintf(name, "%dx%d: scales, budgets and sizes match the rate rule", cases[c].width,
              cases[c].height);
      check(ok, name, NULL);
      free(sizes);
    }
    rsl_result_free(&result);
    picture_free(&pic);
    picture_free(&out);
  }
}

static void test_rate_control(void) {
  static uint32_t sizes[64 * 512];
  static uint8_t scales[512], expected_scales[512];
  static int64_t budgets[512], expected_budgets[512];
  int trial, ok = 1;
  printf("rate control\n");
  seed(41);
  for (trial = 0; trial < 400 && ok; trial++) {
    uint32_t count = (uint32_t)rnd_range(1, 512), j;
    uint32_t data_offset = 160 + 32 * ((2 * count + 31) / 32);
    uint32_t target = data_offset + (uint32_t)rnd_range(0, 400) * count;
    for (j = 0; j < count; j++) {
      int s, base = rnd_range(20, 4000);
      for (s = 1; s <= 64; s++) {
        /* Falling sizes with small rises */
        int size = base * 40 / (s + 39) + rnd_range(-3, 3);
        sizes[j * 64 + s - 1] = (uint32_t)(size < 5 ? 5 : size);
      }
    }
    rsl_rate_control(sizes, count, target, data_offset, scales, budgets);
    reference_rate(sizes, count, target, data_offset, expected_scales, expected_budgets);
    for (j = 0; j < count; j++)
      if (scales[j] != expected_scales[j] || budgets[j] != expected_budgets[j]) ok = 0;
  }
  check(ok, "400 random frames against the budget rule", NULL);
}

/* Every slice overruns at 64 */
static void test_overrun(void) {
  picture pic, out;
  rsl_params params;
  rsl_picture view;
  rsl_result result;
  rsl_geometry g;
  char detail[160] = "";
  uint32_t j, all64 = 1, budget_ok = 1;
  int64_t b;
  printf("overrun at 64\n");
  seed(53);
  picture_alloc(&pic, 128, 64, 0, 10);
  picture_alloc(&out, 128, 64, 0, 10);
  picture_fill(&pic, NOISE);
  default_params(&params, &pic, 1, 0.0);
  rsl_frame_geometry(128, 64, 1, &g);
  params.target = g.data_offset + g.num_slices * 8;
  as_picture(&pic, &view);
  rsl_encode(&params, &view, &result);
  check(frame_consistent(&params, &result, detail) && decode_into(&result, &out, detail),
        "noise frame at 8 bytes a slice codes and decodes", detail);

  /* Budgets from the rule with every slice at 64 */
  b = 8;
  for (j = 0; j < result.num_slices; j++) {
    int64_t a = (int64_t)(j + 1) * b, previous = j ? result.budget[j - 1] : 0;
    uint32_t i;
    for (i = 0; i + 2 <= j; i++) a -= result.size[i];
    a -= previous > 0 ? previous : 0;
    if (result.scale[j] != 64 || (int64_t)result.size[j] <= result.budget[j]) all64 = 0;
    if (result.budget[j] != (a <= b ? a : b + ((a - b) >> 1))) budget_ok = 0;
  }
  check(all64, "every slice at 64 and over its budget", NULL);
  check(budget_ok, "budgets carry the overrun", NULL);
  check(result.frame_bytes > params.target, "frame larger than its target", NULL);
  rsl_result_free(&result);
  picture_free(&pic);
  picture_free(&out);
}

/* Output buffer too small, and invalid descriptors */
static void test_limits(void) {
  picture pic;
  rsl_params params, bad;
  rsl_picture view;
  rsl_result full, result;
  rsl_geometry g;
  uint32_t fit, end;
  int ok = 1, i;
  printf("overflow and invalid descriptors\n");
  seed(61);
  picture_alloc(&pic, 96, 48, 0, 10);
  picture_fill(&pic, TEXTURE);
  default_params(&params, &pic, 2, 6.0);
  as_picture(&pic, &view);
  rsl_encode(&params, &view, &full);
  rsl_frame_geometry(96, 48, 2, &g);

  /* Buffer ends inside slice 5, and exactly at the frame end */
  params.out_size = full.index[5] + full.size[5] - 1;
  rsl_encode(&params, &view, &result);
  check(result.code == RSL_OVERFLOW && result.slices_fit == 5 && result.frame == NULL &&
            result.frame_bytes == 0,
        "buffer one byte short of slice 5: overflow, 5 slices fit", NULL);
  rsl_result_free(&result);
  params.out_size = full.frame_bytes;
  rsl_encode(&params, &view, &result);
  check(result.code == RSL_OK && result.frame_bytes == full.frame_bytes &&
            memcmp(result.frame, full.frame, full.frame_bytes) == 0,
        "buffer of exactly the frame size", NULL);
  rsl_result_free(&result);
  params.out_size = g.data_offset;
  rsl_encode(&params, &view, &result);
  check(result.code == RSL_OVERFLOW && result.slices_fit == 0, "buffer of header and table only",
        NULL);
  rsl_result_free(&result);
  end = g.data_offset;
  for (fit = 0; fit < full.num_slices; fit++) end += full.size[fit];
  check(end == full.frame_bytes, "slice sizes add up to the frame", NULL);

  /* Invalid fields */
  for (i = 0; i < 12; i++) {
    bad = params;
    bad.out_size = 1u << 20;
    switch (i) {
      case 0: bad.width = 15; break;
      case 1: bad.width = 8193; break;
      case 2: bad.height = 15; break;
      case 3: bad.height = 4321; break;
      case 4: bad.chroma444 = 2; break;
      case 5: bad.bit_depth = 8; break;
      case 6: bad.slice_mbs = 3; break;
      case 7: bad.matrix_y[63] = 0; break;
      case 8: bad.matrix_c[0] = 0; break;
      case 9: bad.target = g.data_offset - 1; break;
      case 10: bad.out_size = g.data_offset - 1; break;
      default: bad.slice_mbs = 16; break;
    }
    rsl_encode(&bad, &view, &result);
    if (result.code != RSL_INVALID) {
      printf("    invalid case %d gave code %d\n", i, result.code);
      ok = 0;
    }
    rsl_result_free(&result);
  }
  bad = params;
  bad.target = g.data_offset;
  bad.out_size = 1u << 20;
  rsl_encode(&bad, &view, &result);
  check(ok && result.code == RSL_OK, "invalid fields give code 5, target of data_offset is valid",
        NULL);
  rsl_result_free(&result);
  rsl_result_free(&full);
  picture_free(&pic);
}

/* DC escape and scale-1 checkerboard through the whole frame */
static void test_extreme_pictures(void) {
  picture pic, out;
  rsl_params params;
  rsl_picture view;
  rsl_result result;
  char detail[160] = "";
  int x, y, i, ones = 0, ok;
  printf("extreme pictures\n");

  /* Gray top blocks and a white bottom-left block with a unit luma matrix */
  picture_alloc(&pic, 16, 16, 0, 12);
  picture_alloc(&out, 16, 16, 0, 12);
  for (i = 0; i < 3; i++)
    for (y = 0; y < 16; y++)
      for (x = 0; x < pic.stride[i]; x++)
        pic.plane[i][y * pic.stride[i] + x] = (uint16_t)(i == 0 && y >= 8 && x < 8 ? 4095 : 2048);
  default_params(&params, &pic, 1, 64.0);
  memset(params.matrix_y, 1, 64);
  as_picture(&pic, &view);
  rsl_encode(&params, &view, &result);
  ok = frame_consistent(&params, &result, detail) && decode_into(&result, &out, detail);
  if (ok)
    for (i = 6; i < 22; i++) {
      const uint8_t *luma = result.frame + result.data_offset + 4;
      ones += (luma[i >> 3] >> (7 - (i & 7))) & 1;
    }
  check(ok && result.scale[0] == 1 && ones == 16 && plane_psnr(&pic, &out, 0) > 60.0,
        "DC escape in a coded frame decodes", detail);
  rsl_result_free(&result);
  picture_free(&pic);
  picture_free(&out);

  /* Full-range 12-bit checkerboard at scale 1 */
  picture_alloc(&pic, 64, 32, 1, 12);
  picture_alloc(&out, 64, 32, 1, 12);
  picture_fill(&pic, CHECKER);
  default_params(&params, &pic, 8, 200.0);
  memset(params.matrix_y, 1, 64);
  memset(params.matrix_c, 1, 64);
  as_picture(&pic, &view);
  rsl_encode(&params, &view, &result);
  ok = frame_consistent(&params, &result, detail) && decode_into(&result, &out, detail);
  for (i = 0; ok && i < (int)result.num_slices; i++)
    if (result.scale[i] != 1) ok = 0;
  check(ok && plane_psnr(&pic, &out, 0) > 50.0, "12-bit checkerboard at scale 1", detail);
  rsl_result_free(&result);
  picture_free(&pic);
  picture_free(&out);
}

/* A slice whose size rises with scale, so the two passes miss a fitting scale */
static void test_rising(const char *dump) {
  picture pic;
  rsl_params params;
  rsl_picture view;
  rsl_result result;
  rsl_geometry g;
  int trial, found = 0, k, pos, s, plane;
  uint32_t budget = 0;
  int smallest = 0, chosen = 0;
  printf("size rising with scale\n");
  seed(71);
  picture_alloc(&pic, 16, 16, 0, 10);
  default_params(&params, &pic, 1, 0.0);
  rsl_frame_geometry(16, 16, 1, &g);
  as_picture(&pic, &view);

  for (trial = 0; trial < 5000 && !found; trial++) {
    static int coef_y[256], coef_c[256];
    uint32_t size_at[65];
    int amplitude = rnd_range(8, 400), x, y;
    uint32_t candidate;
    picture_fill(&pic, FLAT);
    for (y = 0; y < 16; y++)
      for (x = 0; x < 16; x++) pic.plane[0][y * 16 + x] = (uint16_t)(512 + rnd_range(-amplitude, amplitude));

    /* Sizes at every scale */
    for (k = 0; k < 4; k++) {
      int in[64], coef[64];
      rsl_block_origin(0, 0, 0, k, 0, &plane, &x, &y);
      for (pos = 0; pos < 64; pos++)
        in[pos] = (pic.plane[0][(y + pos / 8) * 16 + x + pos % 8] << 2) - 2048;
      rsl_fdct(in, coef);
      for (pos = 0; pos < 64; pos++) coef_y[pos * 4 + k] = coef[rsl_zigzag[pos]];
    }
    memset(coef_c, 0, sizeof(coef_c));
    for (s = 1; s <= 64; s++)
      size_at[s] = rsl_slice_bytes(coef_y, 4, coef_c, 4, params.matrix_y, params.matrix_c, s,
                                   NULL, NULL);

    /* A budget at which the procedure passes over a smaller fitting scale */
    for (candidate = 5; candidate < 400 && !found; candidate++) {
      int c = rsl_choose_scale(size_at, candidate);
      for (s = 1; s < c; s++)
        if (size_at[s] <= candidate) {
          found = 1;
          budget = candidate;
          smallest = s;
          chosen = c;
          break;
        }
    }
  }
  check(found, "search finds a rising slice", NULL);
  if (!found) return;

  /* Through the whole encoder */
  params.target = g.data_offset + budget;
  rsl_encode(&params, &view, &result);
  printf("    trial %d: budget %u, smallest fitting scale %d, chosen %d\n", trial, budget,
         smallest, chosen);
  check(result.code == RSL_OK && result.scale[0] == chosen && result.smaller_fit == 1 &&
            result.budget[0] == (int64_t)budget,
        "encoder codes the procedure's scale and counts the smaller fit", NULL);
  if (dump) {
    FILE *file = fopen(dump, "wb");
    int p;
    for (p = 0; file && p < 3; p++)
      for (k = 0; k < pic.stride[p] * 16; k++) {
        uint8_t pair[2] = {(uint8_t)pic.plane[p][k], (uint8_t)(pic.plane[p][k] >> 8)};
        fwrite(pair, 1, 2, file);
      }
    if (file) fclose(file);
    printf("    picture written to %s (16x16 422 10-bit, slices of 1, target %u)\n", dump,
           params.target);
  }
  rsl_result_free(&result);
  picture_free(&pic);
}

/* Sizes at every scale against the encoder's own choices */
static void test_slice_sizes(void) {
  static const struct {
    int width, height, chroma444, depth, slice_mbs, kind, interlaced, alpha;
    double bpp;
  } cases[] = {
      {72, 32, 0, 10, 2, TEXTURE, 0, 0, 1.5},  {40, 48, 1, 12, 1, NOISE, 0, 0, 4.0},
      {96, 32, 1, 12, 4, TEXTURE, 0, 1, 2.25}, {48, 64, 0, 10, 1, WOVEN, 1, 0, 3.0},
      {130, 16, 0, 12, 8, GRADIENT, 0, 0, 1.0},
  };
  int c;
  printf("slice sizes at every scale\n");
  seed(83);
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    picture pic;
    rsl_params params;
    rsl_picture view;
    rsl_result result;
    char name[160], detail[160] = "";
    uint32_t j, sizes[65], smaller = 0;
    int ok = 1;

    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    picture_fill(&pic, cases[c].kind);
    default_params(&params, &pic, cases[c].slice_mbs, cases[c].bpp);
    params.interlaced = cases[c].interlaced;
    params.alpha = cases[c].alpha;
    memset(&view, 0, sizeof(view));
    as_picture(&pic, &view);
    view.plane[3] = pic.plane[0];
    view.stride[3] = pic.stride[0];
    rsl_encode(&params, &view, &result);
    if (result.code != RSL_OK) {
      ok = 0;
      sprintf(detail, "code %d", result.code);
    }

    /* Chosen size, two-pass choice and the smaller-fit count */
    for (j = 0; ok && j < result.num_slices; j++) {
      int s;
      if (rsl_slice_sizes(&params, &view, j, sizes)) {
        ok = 0;
        sprintf(detail, "slice %u refused", j);
        break;
      }
      if (sizes[result.scale[j]] != result.size[j] ||
          rsl_choose_scale(sizes, result.budget[j]) != result.scale[j]) {
        ok = 0;
        sprintf(detail, "slice %u: scale %d, size %u, sizes gives %u", j, result.scale[j],
                result.size[j], sizes[result.scale[j]]);
      }
      for (s = 1; s < result.scale[j]; s++)
        if ((int64_t)sizes[s] <= result.budget[j]) {
          smaller++;
          break;
        }
    }
    if (ok && smaller != result.smaller_fit) {
      ok = 0;
      sprintf(detail, "%u smaller fits, encoder counts %u", smaller, result.smaller_fit);
    }
    if (ok && rsl_slice_sizes(&params, &view, result.num_slices, sizes) != -1) {
      ok = 0;
      sprintf(detail, "slice past the frame accepted");
    }
    sprintf(name, "%dx%d %s %d-bit slices of %d%s%s: sizes at every scale, %u slices, %u %s",
            cases[c].width,
            cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth, cases[c].slice_mbs,
            cases[c].interlaced ? " interlaced" : "", cases[c].alpha ? " with alpha" : "",
            result.num_slices, smaller, "smaller fits");
    check(ok, name, detail);
    rsl_result_free(&result);
    picture_free(&pic);
  }
}

/* Independent alpha coder, walking each slice line by line from the rules */
typedef struct {
  uint32_t tokens, token_escapes, end_runs, end_escapes, longest;
  uint32_t run_states[8], value_states[8];
} alpha_count;

static void str_alpha_code(bit_string *b, uint32_t run, uint32_t value_minus1, int has_value,
                           int run_state, int value_state, alpha_count *count) {
  code_string code;
  int run_ones, start = b->length;
  code.length = 0;
  count->run_states[run_state]++;
  if (has_value) count->value_states[value_state]++;
  str_hybrid(&code, run, run_state, 2);
  run_ones = leading_ones(code.bits, code.length);
  if (has_value) str_hybrid(&code, value_minus1, value_state, 3);
  if (run_ones < 5 && (!has_value || code.length <= 32)) {
    str_append(b, &code);
  } else {
    str_ones(b->bits, &b->length, 5);
    str_value(b->bits, &b->length, run, 12);
    if (has_value) str_value(b->bits, &b->length, value_minus1, 12);
    if (has_value)
      count->token_escapes++;
    else
      count->end_escapes++;
  }
  if (has_value)
    count->tokens++;
  else
    count->end_runs++;
  if ((uint32_t)(b->length - start) > count->longest) count->longest = (uint32_t)(b->length - start);
}

/* Slice of mbs macroblocks at (mb_x, mb_y) of a plane, as lines of 16 * mbs samples */
static void str_alpha_slice(bit_string *b, const uint16_t *plane, int stride, int width,
                            int height, int depth, int mb_x, int mb_y, int mbs,
                            alpha_count *count) {
  static uint16_t area[16][16 * 8];
  int range = 1 << depth, run_state = 0, value_state = 0, m, y, x;
  uint32_t run = 0;
  b->length = 0;
  memset(count, 0, sizeof(*count));

  /* Area with the edges replicated */
  for (y = 0; y < 16; y++)
    for (x = 0; x < 16 * mbs; x++) {
      int column = mb_x * 16 + x, line = mb_y * 16 + y;
      if (column > width - 1) column = width - 1;
      if (line > height - 1) line = height - 1;
      area[y][x] = (uint16_t)(plane[line * stride + column] % range);
    }

  /* Macroblocks, then lines, then samples */
  for (m = 0; m < mbs; m++)
    for (y = 0; y < 16; y++)
      for (x = 0; x < 16; x++) {
        int column = 16 * m + x, prediction, e;
        uint32_t v;
        if (column > 0)
          prediction = area[y][column - 1];
        else if (y > 0)
          prediction = area[y - 1][0];
        else
          prediction = range / 2;
        e = area[y][column] - prediction;
        if (e >= range / 2) e -= range;
        if (e < -range / 2) e += range;
        v = e >= 0 ? (uint32_t)(2 * e) : (uint32_t)(-2 * e - 1);
        if (v == 0) {
          run++;
          continue;
        }
        str_alpha_code(b, run, v - 1, 1, run_state, value_state, count);
        run_state = table_state(run_state, run);
        value_state = table_state(value_state, v - 1);
        run = 0;
      }
  if (run) str_alpha_code(b, run, 0, 0, run_state, 0, count);
}

/* Scan order and the slice area as lines of 16 * mbs samples */
static void scan_to_area(const uint16_t *samples, int mbs, uint16_t *area) {
  int n;
  for (n = 0; n < 256 * mbs; n++) area[((n >> 4) & 15) * 16 * mbs + (n >> 8) * 16 + (n & 15)] = samples[n];
}

static void area_to_scan(const uint16_t *area, int mbs, uint16_t *samples) {
  int n;
  for (n = 0; n < 256 * mbs; n++) samples[n] = area[((n >> 4) & 15) * 16 * mbs + (n >> 8) * 16 + (n & 15)];
}

/* Slice samples whose mapped values are the given sequence */
static void samples_from_values(const uint32_t *values, int mbs, int depth, uint16_t *samples) {
  int range = 1 << depth, n;
  for (n = 0; n < 256 * mbs; n++) {
    int m = n >> 8, y = (n >> 4) & 15, x = n & 15, prediction, e;
    if (x > 0)
      prediction = samples[n - 1];
    else if (m > 0)
      prediction = samples[n - 256 + 15];
    else if (y > 0)
      prediction = samples[n - 16];
    else
      prediction = range / 2;
    e = (values[n] & 1u) ? -(int)((values[n] + 1u) / 2u) : (int)(values[n] / 2u);
    samples[n] = (uint16_t)((prediction + e + range) % range);
  }
}

/* Code one slice of samples with the library, check against the rules and decode it */
static int alpha_round_trip(const uint16_t *samples, int mbs, int depth, char *detail,
                            rsl_alpha_stats *stats_out) {
  static uint8_t data[16384];
  static char text[1 << 17];
  static bit_string expected;
  static uint16_t decoded[2048], area[2048];
  rsl_alpha_stats stats;
  alpha_count count;
  uint32_t bytes;
  int i, status;
  memset(&stats, 0, sizeof(stats));
  memset(data, 0xA5, sizeof(data));
  bytes = rsl_alpha_code_slice(samples, mbs, depth, data, &stats);
  scan_to_area(samples, mbs, area);
  str_alpha_slice(&expected, area, 16 * mbs, 16 * mbs, 16, depth, 0, 0, mbs, &count);
  if (stats_out) *stats_out = stats;
  if (bytes != (uint32_t)(expected.length + 7) / 8 ||
      bytes != rsl_alpha_code_slice(samples, mbs, depth, NULL, NULL))
    return sprintf(detail, "%u bytes, rules give %d bits", bytes, expected.length), 0;
  bytes_to_string(data, expected.length, text);
  if (memcmp(text, expected.bits, (size_t)expected.length) != 0)
    return sprintf(detail, "bits differ from the rules"), 0;
  for (i = expected.length; i < (int)bytes * 8; i++)
    if ((data[i >> 3] >> (7 - (i & 7))) & 1) return sprintf(detail, "padding not zero"), 0;
  if (stats.tokens != count.tokens || stats.token_escapes != count.token_escapes ||
      stats.end_runs != count.end_runs || stats.end_escapes != count.end_escapes ||
      stats.longest_code != count.longest ||
      memcmp(stats.run_states, count.run_states, sizeof(count.run_states)) ||
      memcmp(stats.value_states, count.value_states, sizeof(count.value_states)))
    return sprintf(detail, "statistics %u/%u/%u/%u/%u, rules give %u/%u/%u/%u/%u", stats.tokens,
                   stats.token_escapes, stats.end_runs, stats.end_escapes, stats.longest_code,
                   count.tokens, count.token_escapes, count.end_runs, count.end_escapes,
                   count.longest), 0;
  status = rsl_alpha_decode_slice(data, bytes, mbs, depth, decoded);
  if (status) return sprintf(detail, "decode error %d", status), 0;
  for (i = 0; i < 256 * mbs; i++)
    if (decoded[i] != (samples[i] & ((1 << depth) - 1)))
      return sprintf(detail, "sample %d decoded %u, coded %u", i, decoded[i], samples[i]), 0;
  return 1;
}

enum { ALPHA_OPAQUE, ALPHA_CLEAR, ALPHA_HALF, ALPHA_MATTE, ALPHA_NOISE, ALPHA_SOFT, ALPHA_KINDS };
static const char *const alpha_kind_names[ALPHA_KINDS] = {
    "flat opaque", "flat transparent", "flat half", "hard-edged matte", "noise", "soft"};

static void alpha_fill(uint16_t *plane, int stride, int width, int height, int depth, int kind) {
  int top = (1 << depth) - 1, x, y;
  for (y = 0; y < height; y++)
    for (x = 0; x < width; x++) {
      int value;
      switch (kind) {
        case ALPHA_OPAQUE: value = top; break;
        case ALPHA_CLEAR: value = 0; break;
        case ALPHA_HALF: value = (top + 1) / 2; break;
        case ALPHA_MATTE:
          value = (x - width / 3) * (x - width / 3) + (y - height / 2) * (y - height / 2) * 3 <
                          width * width / 9 ||
                      (x > width * 3 / 4 && y < height / 2)
                      ? top
                      : 0;
          break;
        case ALPHA_NOISE: value = rnd_range(0, top); break;
        default:
          value = (int)((top + 1) / 2 + (top / 3) * sin(x * 0.07) * cos(y * 0.13)) + rnd_range(-2, 2);
          if (value < 0) value = 0;
          if (value > top) value = top;
      }
      /* Upper container bits are ignored */
      plane[y * stride + x] = (uint16_t)(value | (rnd() & (0xFFFFu << depth)));
    }
}

static void test_alpha_slices(void) {
  static uint16_t samples[2048], area[2048];
  static uint32_t values[2048];
  rsl_alpha_stats stats;
  char detail[200] = "", name[160];
  int depth, mbs, kind, i, ok, trial;
  printf("alpha slices\n");
  seed(83);

  /* Directed slices at both depths and every width */
  for (depth = 10; depth <= 12; depth += 2)
    for (kind = 0; kind < ALPHA_KINDS; kind++) {
      ok = 1;
      for (mbs = 1; mbs <= 8 && ok; mbs *= 2) {
        alpha_fill(area, 16 * mbs, 16 * mbs, 16, depth, kind);
        area_to_scan(area, mbs, samples);
        ok = alpha_round_trip(samples, mbs, depth, detail, &stats);
        if (ok && kind <= ALPHA_HALF)
          ok = stats.tokens == (kind == ALPHA_HALF ? 0u : 1u) && stats.end_runs == 1 &&
               stats.end_escapes == 1;
      }
      sprintf(name, "%d-bit %s, slices of 1 to 8", depth, alpha_kind_names[kind]);
      check(ok, name, detail);
    }

  /* All-zero values: one escaped end run of 256 mbs, 3 bytes */
  for (i = 0; i < 2048; i++) samples[i] = 512;
  ok = alpha_round_trip(samples, 8, 10, detail, &stats) && stats.tokens == 0 &&
       stats.end_runs == 1 && stats.end_escapes == 1 && rsl_alpha_code_slice(samples, 8, 10, NULL, NULL) == 3;
  check(ok, "all-zero slice is one end run of 2048 (17 bits)", detail);

  /* Last value nonzero: no end run */
  samples[2047] = 513;
  ok = alpha_round_trip(samples, 8, 10, detail, &stats) && stats.tokens == 1 &&
       stats.token_escapes == 1 && stats.end_runs == 0;
  check(ok, "last value nonzero, no end run", detail);

  /* Short regular end run after noise */
  memset(values, 0, sizeof(values));
  for (i = 0; i < 253; i++) values[i] = (uint32_t)rnd_range(1, 60);
  samples_from_values(values, 1, 12, samples);
  ok = alpha_round_trip(samples, 1, 12, detail, &stats) && stats.end_runs == 1 &&
       stats.end_escapes == 0;
  check(ok, "regular end run of 3", detail);

  /* Token escape from a long run, at both depths */
  for (depth = 10; depth <= 12; depth += 2) {
    memset(values, 0, sizeof(values));
    values[0] = 5;
    values[300] = 7;
    values[301] = 1;
    samples_from_values(values, 2, depth, samples);
    ok = alpha_round_trip(samples, 2, depth, detail, &stats) && stats.token_escapes == 1;
    sprintf(name, "%d-bit token escape from a run of 299", depth);
    check(ok, name, detail);
  }

  /*
   * Token escape from length: runs of 255 raise the run state to 7 while
   * values of 1 keep the value state at 0, then a long run code and the
   * largest value exceed 32 bits together.
   */
  for (depth = 10; depth <= 12; depth += 2) {
    int top = (1 << depth) - 1;
    memset(values, 0, sizeof(values));
    for (i = 0; i < 3; i++) values[256 * i + 255] = 1;
    values[768 + 700] = (uint32_t)top;
    values[768 + 701] = (uint32_t)top;
    samples_from_values(values, 8, depth, samples);
    ok = alpha_round_trip(samples, 8, depth, detail, &stats) && stats.token_escapes == 3;
    sprintf(name, "%d-bit token escape from a run code and value over 32 bits", depth);
    check(ok, name, detail);
  }

  /* Regular token of exactly 32 bits, and the escape at 33 */
  memset(values, 0, sizeof(values));
  values[255] = 1;
  values[511] = 4 + 1;    /* run state 6, value state 1 */
  values[512] = 2052 + 1; /* run code 7 bits, value code 25 bits */
  samples_from_values(values, 4, 12, samples);
  ok = alpha_round_trip(samples, 4, 12, detail, &stats) && stats.longest_code == 32 &&
       stats.token_escapes == 2;
  check(ok, "32-bit regular alpha token", detail);
  memset(values, 0, sizeof(values));
  values[255] = 1;
  values[511] = 1;
  values[767] = 4 + 1;    /* regular token, run state 7, value state 1 */
  values[768] = 2052 + 1; /* 8 + 25 bits, escaped */
  samples_from_values(values, 4, 12, samples);
  ok = alpha_round_trip(samples, 4, 12, detail, &stats) && stats.longest_code == 29 &&
       stats.token_escapes == 3;
  check(ok, "33-bit alpha token takes the escape", detail);

  /* Alternating 0 and the largest sample gives only values 1 and 2 after the first */
  for (i = 0; i < 256; i++) samples[i] = (uint16_t)(((i ^ (i >> 4)) & 1) ? 4095 : 0);
  ok = alpha_round_trip(samples, 1, 12, detail, &stats) &&
       rsl_alpha_code_slice(samples, 1, 12, NULL, NULL) * 8 < 3 * 256;
  check(ok, "checkerboard of 0 and 4095 codes below 3 bits a sample", detail);

  /* Random slices, sparse to dense, small to full-range values */
  for (trial = 0; trial < 4000; trial++) {
    int density = rnd_range(0, 100), top;
    depth = (trial & 1) ? 12 : 10;
    mbs = 1 << rnd_range(0, 3);
    top = (1 << depth) - 1;
    if (trial % 3 == 0) {
      int magnitude = 1 << rnd_range(0, depth);
      for (i = 0; i < 256 * mbs; i++)
        values[i] = rnd_range(0, 99) < density ? (uint32_t)rnd_range(1, magnitude < top ? magnitude : top) : 0;
      samples_from_values(values, mbs, depth, samples);
    } else {
      int level = rnd_range(0, top);
      for (i = 0; i < 256 * mbs; i++) {
        if (rnd_range(0, 999) < density) level = rnd_range(0, top);
        samples[i] = (uint16_t)(trial % 3 == 1 ? level : rnd_range(0, top));
      }
    }
    if (!alpha_round_trip(samples, mbs, depth, detail, NULL)) break;
  }
  check(trial == 4000, "4000 random slices against the rules", detail);
}

/* Malformed alpha data must be refused */
static void test_alpha_malformed(void) {
  static uint16_t samples[2048], decoded[2048];
  uint8_t data[16];
  uint32_t bytes;
  int i;
  printf("malformed alpha data\n");
  for (i = 0; i < 256; i++) samples[i] = 512;
  samples[5] = 600;
  bytes = rsl_alpha_code_slice(samples, 1, 10, data, NULL);
  check(rsl_alpha_decode_slice(data, bytes - 1, 1, 10, decoded) < 0, "truncated data", NULL);
  check(rsl_alpha_decode_slice(data, bytes + 1, 1, 10, decoded) < 0, "extra byte", NULL);
  data[bytes - 1] |= 1;
  check(rsl_alpha_decode_slice(data, bytes, 1, 10, decoded) < 0, "nonzero padding", NULL);

  /* Escaped token of run 0 and value 1, which the regular code carries in 2 bits */
  memset(data, 0, sizeof(data));
  data[0] = 0xF8;
  check(rsl_alpha_decode_slice(data, 4, 1, 10, decoded) < 0,
        "escape where the regular code applies", NULL);

  /* Escaped token whose value is beyond 10 bits */
  memset(data, 0, sizeof(data));
  data[0] = 0xF8;                   /* 5 ones, r = 0 */
  data[2] = 0x1F;                   /* v - 1 = 1023 in the next 12 bits */
  data[3] = 0xF8;                   /* then an end run of 255, escaped */
  data[4] = 0x0F;
  data[5] = 0xF0;
  check(rsl_alpha_decode_slice(data, 6, 1, 10, decoded) < 0, "escaped value 1024 at 10 bits",
        NULL);
}

/* Alpha field of the descriptor and alpha flag of the header */
static void test_alpha_fields(void) {
  picture pic;
  rsl_params params;
  rsl_picture view;
  rsl_result result;
  rsl_header h;
  uint16_t alpha[32 * 16];
  int ok;
  printf("alpha descriptor and header fields\n");
  seed(107);
  picture_alloc(&pic, 32, 16, 0, 10);
  picture_fill(&pic, TEXTURE);
  alpha_fill(alpha, 32, 32, 16, 10, ALPHA_MATTE);
  default_params(&params, &pic, 1, 6.0);
  as_picture(&pic, &view);
  view.plane[3] = alpha;
  view.stride[3] = 32;
  params.alpha = 2;
  check(!rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS), "alpha field of 2 is invalid",
        NULL);
  params.alpha = 1;
  rsl_encode(&params, &view, &result);
  ok = result.code == RSL_OK && rsl_parse_header(result.frame, result.frame_bytes, &h) == 0 &&
       h.alpha == 1 && result.frame[24] == 1;
  check(ok, "alpha flag 1 in byte 24 parses", NULL);
  if (ok) {
    result.frame[24] = 2;
    check(rsl_parse_header(result.frame, result.frame_bytes, &h) != 0, "alpha flag 2 is refused",
          NULL);
    result.frame[24] = 1;
    result.frame[25] = 1;
    check(rsl_parse_header(result.frame, result.frame_bytes, &h) != 0,
          "nonzero byte after the alpha flag is refused", NULL);
  }
  rsl_result_free(&result);
  picture_free(&pic);
}

/* Alpha frame checks: data against the rules, exact alpha, rate rule with alpha sizes */
static int alpha_frame_checks(const picture *pic, const uint16_t *alpha, const rsl_params *params,
                              const rsl_result *result, char *detail) {
  static bit_string expected;
  static char text[1 << 17];
  static int coef_y[64 * 32], coef_c[64 * 64];
  picture out, plain;
  uint16_t *planes[4];
  int strides[4];
  rsl_geometry g;
  uint32_t *sizes = NULL, j;
  uint8_t *scales;
  int64_t *budgets;
  int ok, p, x, y, mask = (1 << params->bit_depth) - 1;

  if (!frame_consistent(params, result, detail)) return 0;
  rsl_frame_geometry(params->width, params->height, params->slice_mbs, &g);

  /* Alpha data of every slice against the independent coder */
  for (j = 0; j < g.num_slices; j++) {
    rsl_slice_geom sg;
    alpha_count count;
    const uint8_t *data = result->frame + result->index[j] + result->size[j] - result->alpha_bytes[j];
    rsl_slice_geometry(&g, params->slice_mbs, params->chroma444, j, &sg);
    str_alpha_slice(&expected, alpha, params->width, params->width, params->height,
                    params->bit_depth, sg.first_mb, sg.row, sg.mbs, &count);
    if (result->alpha_bytes[j] != (uint32_t)(expected.length + 7) / 8)
      return sprintf(detail, "slice %u: %u alpha bytes, rules give %d bits", j,
                     result->alpha_bytes[j], expected.length), 0;
    bytes_to_string(data, expected.length, text);
    if (memcmp(text, expected.bits, (size_t)expected.length))
      return sprintf(detail, "slice %u: alpha bits differ from the rules", j), 0;
  }

  /* Decode with and without alpha */
  picture_alloc(&out, params->width, params->height, params->chroma444, params->bit_depth);
  picture_alloc(&plain, params->width, params->height, params->chroma444, params->bit_depth);
  for (p = 0; p < 3; p++) {
    planes[p] = out.plane[p];
    strides[p] = out.stride[p];
  }
  planes[3] = calloc((size_t)params->width * (size_t)params->height, 2);
  strides[3] = params->width;
  ok = rsl_decode_ex(result->frame, result->frame_bytes, planes, strides) == 0;
  if (!ok) sprintf(detail, "rsl_decode_ex failed");
  if (ok && rsl_decode(result->frame, result->frame_bytes, plain.plane, plain.stride) != 0)
    ok = 0, sprintf(detail, "rsl_decode failed on an alpha frame");
  for (p = 0; ok && p < 3; p++)
    if (memcmp(out.plane[p], plain.plane[p], (size_t)out.stride[p] * (size_t)out.height * 2))
      ok = 0, sprintf(detail, "rsl_decode and rsl_decode_ex differ in plane %d", p);
  for (y = 0; ok && y < params->height; y++)
    for (x = 0; ok && x < params->width; x++)
      if (planes[3][y * params->width + x] != (alpha[y * params->width + x] & mask))
        ok = 0, sprintf(detail, "alpha at (%d, %d) decoded %u, source %u", x, y,
                        planes[3][y * params->width + x], alpha[y * params->width + x] & mask);
  free(planes[3]);
  picture_free(&out);
  picture_free(&plain);
  if (!ok) return 0;

  /* Rate control against the independent rule, sizes with header and alpha */
  sizes = calloc(64u * g.num_slices, sizeof(uint32_t));
  scales = calloc(g.num_slices, 1);
  budgets = calloc(g.num_slices, sizeof(int64_t));
  for (j = 0; j < g.num_slices; j++) {
    rsl_slice_geom sg;
    int s;
    rsl_slice_geometry(&g, params->slice_mbs, params->chroma444, j, &sg);
    slice_coefficients(pic, params, &sg, coef_y, coef_c);
    for (s = 1; s <= 64; s++) {
      uint32_t luma;
      sizes[j * 64 + s - 1] = rsl_slice_bytes(coef_y, sg.n_luma, coef_c, sg.n_chroma,
                                              params->matrix_y, params->matrix_c, s, &luma, NULL) +
                              2 + result->alpha_bytes[j];
      if (s == result->scale[j] && luma != result->luma_bytes[j]) ok = 0;
    }
  }
  reference_rate(sizes, g.num_slices, params->target, g.data_offset, scales, budgets);
  for (j = 0; j < g.num_slices; j++)
    if (scales[j] != result->scale[j] || budgets[j] != result->budget[j] ||
        sizes[j * 64 + scales[j] - 1] != result->size[j])
      ok = 0;
  if (!ok) sprintf(detail, "scales, budgets or sizes differ from the rate rule");
  free(sizes);
  free(scales);
  free(budgets);
  return ok;
}

static void test_alpha_frames(void) {
  static const struct {
    int width, height, chroma444, depth;
    double bpp;
  } formats[] = {{129, 33, 0, 10, 6.0}, {83, 20, 0, 10, 3.0}, {129, 33, 1, 12, 9.0},
                 {81, 17, 1, 12, 4.5}};
  int f, slice_mbs, kind;
  printf("alpha frames\n");
  seed(89);
  for (f = 0; f < 4; f++)
    for (slice_mbs = 1; slice_mbs <= 8; slice_mbs *= 2) {
      int ok = 1, kinds = 0;
      char detail[200] = "", name[200];
      picture pic;
      uint16_t *alpha;
      picture_alloc(&pic, formats[f].width, formats[f].height, formats[f].chroma444, formats[f].depth);
      alpha = malloc((size_t)formats[f].width * (size_t)formats[f].height * 2);
      for (kind = 0; kind < ALPHA_KINDS && ok; kind++) {
        rsl_params params;
        rsl_picture view;
        rsl_result result;
        picture_fill(&pic, TEXTURE);
        alpha_fill(alpha, formats[f].width, formats[f].width, formats[f].height, formats[f].depth,
                   kind);
        default_params(&params, &pic, slice_mbs, formats[f].bpp);
        params.alpha = 1;
        as_picture(&pic, &view);
        view.plane[3] = alpha;
        view.stride[3] = formats[f].width;
        rsl_encode(&params, &view, &result);
        ok = alpha_frame_checks(&pic, alpha, &params, &result, detail);

        /* Same frame with the coarse and fine passes alone */
        if (ok) {
          rsl_result quick;
          rsl_encode_ex(&params, &view, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 0, &quick);
          if (quick.code != RSL_OK || quick.frame_bytes != result.frame_bytes ||
              memcmp(quick.frame, result.frame, result.frame_bytes))
            ok = 0, sprintf(detail, "frame differs without the smaller-fit statistic");
          rsl_result_free(&quick);
        }

        /* Buffer one byte short of the last slice */
        if (ok) {
          rsl_result short_buffer;
          uint32_t last = result.num_slices - 1;
          params.out_size = result.index[last] + result.size[last] - 1;
          rsl_encode(&params, &view, &short_buffer);
          if (short_buffer.code != RSL_OVERFLOW || short_buffer.slices_fit != last ||
              short_buffer.alpha_bytes[last] != result.alpha_bytes[last])
            ok = 0, sprintf(detail, "overflow one byte short of the last slice");
          rsl_result_free(&short_buffer);
        }
        if (!ok) {
          sprintf(name, "%s alpha: %s", alpha_kind_names[kind], detail);
          strcpy(detail, name);
        }
        kinds += ok;
        rsl_result_free(&result);
      }
      sprintf(name, "%dx%d %s %d-bit slices of %d at %.1f bpp, %d alpha kinds exact", formats[f].width,
              formats[f].height, formats[f].chroma444 ? "444" : "422", formats[f].depth, slice_mbs,
              formats[f].bpp, kinds);
      check(ok, name, detail);
      free(alpha);
      picture_free(&pic);
    }
}

/* Noise alpha larger than every budget: each slice at 64, overrun carried */
static void test_alpha_overrun(void) {
  static const struct {
    int width, height, chroma444, depth, slice_mbs;
    double bpp;
  } cases[] = {{128, 64, 0, 10, 1, 1.5}, {136, 48, 1, 12, 8, 2.25}};
  int c;
  printf("alpha over the budget\n");
  seed(97);
  for (c = 0; c < 2; c++) {
    picture pic;
    uint16_t *alpha;
    rsl_params params;
    rsl_picture view;
    rsl_result result;
    char detail[200] = "", name[200];
    uint32_t j, over = 0, all64 = 1, budget_ok = 1;
    int64_t b;
    int ok;
    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    alpha = malloc((size_t)cases[c].width * (size_t)cases[c].height * 2);
    picture_fill(&pic, TEXTURE);
    alpha_fill(alpha, cases[c].width, cases[c].width, cases[c].height, cases[c].depth, ALPHA_NOISE);
    default_params(&params, &pic, cases[c].slice_mbs, cases[c].bpp);
    params.alpha = 1;
    as_picture(&pic, &view);
    view.plane[3] = alpha;
    view.stride[3] = cases[c].width;
    rsl_encode(&params, &view, &result);
    ok = alpha_frame_checks(&pic, alpha, &params, &result, detail);

    /* Budgets from the rule, every slice at 64 */
    b = ((int64_t)params.target - result.data_offset) / result.num_slices;
    for (j = 0; ok && j < result.num_slices; j++) {
      int64_t a = (int64_t)(j + 1) * b, previous = j ? result.budget[j - 1] : 0;
      uint32_t i;
      for (i = 0; i + 2 <= j; i++) a -= result.size[i];
      a -= previous > 0 ? previous : 0;
      if (6 + (int64_t)result.alpha_bytes[j] > result.budget[j]) over++;
      if (result.scale[j] != 64 || (int64_t)result.size[j] <= result.budget[j]) all64 = 0;
      if (result.budget[j] != (a <= b ? a : b + ((a - b) >> 1))) budget_ok = 0;
    }
    sprintf(name, "%dx%d %s %d-bit slices of %d at %.2f bpp: %u of %u slices have alpha over budget",
            cases[c].width, cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth,
            cases[c].slice_mbs, cases[c].bpp, over, result.num_slices);
    check(ok && over == result.num_slices, name, detail);
    check(ok && all64, "every slice at 64 and over its budget", NULL);
    check(ok && budget_ok && result.frame_bytes > params.target, "budgets carry the overrun", NULL);
    rsl_result_free(&result);
    free(alpha);
    picture_free(&pic);
  }
}

/* Frames without alpha. The sizes and FNV-1a hashes were recorded with the
   model before alpha support was added. */
static uint32_t fnv1a(const uint8_t *data, uint32_t bytes) {
  uint32_t hash = 2166136261u, i;
  for (i = 0; i < bytes; i++) hash = (hash ^ data[i]) * 16777619u;
  return hash;
}

static void test_alpha_off(void) {
  static const struct {
    int width, height, chroma444, depth, slice_mbs, kind;
    double bpp;
    uint32_t bytes, hash;
  } cases[] = {
      {129, 33, 0, 10, 8, TEXTURE, 3.0, 1162, 0xf46435a9u},
      {83, 20, 0, 10, 1, NOISE, 1.5, 761, 0x4409b1e1u},
      {129, 33, 1, 12, 2, TEXTURE, 9.0, 4061, 0x3314b81du},
      {81, 17, 1, 12, 4, GRADIENT, 2.25, 355, 0xcc0779e3u},
      {64, 32, 0, 12, 8, CHECKER, 6.0, 1512, 0xa59d700bu},
  };
  int c;
  printf("frames without alpha\n");
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    picture pic;
    uint16_t garbage[16] = {0xFFFF, 1, 2, 3};
    rsl_params params;
    rsl_picture view;
    rsl_result result, ignored;
    char detail[200] = "", name[200];
    uint32_t hash = 0, j, zero = 1;
    int ok;
    seed(101 + (uint32_t)c);
    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    picture_fill(&pic, cases[c].kind);
    default_params(&params, &pic, cases[c].slice_mbs, cases[c].bpp);
    as_picture(&pic, &view);
    view.plane[3] = NULL;
    view.stride[3] = 0;
    rsl_encode(&params, &view, &result);

    /* The alpha plane fields are ignored with alpha off */
    view.plane[3] = garbage;
    view.stride[3] = -7;
    rsl_encode(&params, &view, &ignored);
    ok = result.code == RSL_OK && ignored.code == RSL_OK;
    if (ok) {
      hash = fnv1a(result.frame, result.frame_bytes);
      for (j = 0; j < result.num_slices; j++) zero &= result.alpha_bytes[j] == 0;
      ok = ignored.frame_bytes == result.frame_bytes &&
           memcmp(ignored.frame, result.frame, result.frame_bytes) == 0 &&
           result.frame[24] == 0 && zero && frame_consistent(&params, &result, detail);
    }
    if (ok && (result.frame_bytes != cases[c].bytes || hash != cases[c].hash))
      ok = 0, sprintf(detail, "%u bytes hash 0x%08x, recorded %u bytes hash 0x%08x",
                      result.frame_bytes, hash, cases[c].bytes, cases[c].hash);
    sprintf(name, "%dx%d %s %d-bit slices of %d: alpha off is the frame without alpha support",
            cases[c].width, cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth,
            cases[c].slice_mbs);
    check(ok, name, detail);
    rsl_result_free(&result);
    rsl_result_free(&ignored);
    picture_free(&pic);
  }
}

/* Progressive frames with alpha. The sizes and FNV-1a hashes were recorded
   with the model before interlace support was added. */
static void test_progressive_alpha_hashes(void) {
  static const struct {
    int width, height, chroma444, depth, slice_mbs, kind, alpha_kind;
    double bpp;
    uint32_t bytes, hash;
  } cases[] = {
      {129, 33, 0, 10, 8, TEXTURE, ALPHA_MATTE, 6.0, 2031, 0x5611e6a9u},
      {83, 34, 1, 12, 1, TEXTURE, ALPHA_SOFT, 4.5, 4750, 0x4c7a164au},
      {64, 48, 0, 12, 2, NOISE, ALPHA_NOISE, 3.0, 7395, 0x910f66cau},
  };
  int c;
  printf("progressive frames with alpha\n");
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    picture pic;
    uint16_t *alpha;
    rsl_params params;
    rsl_picture view;
    rsl_result result;
    char detail[200] = "", name[200];
    uint32_t hash = 0;
    seed(241 + (uint32_t)c);
    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    alpha = malloc((size_t)cases[c].width * (size_t)cases[c].height * 2);
    picture_fill(&pic, cases[c].kind);
    alpha_fill(alpha, cases[c].width, cases[c].width, cases[c].height, cases[c].depth,
               cases[c].alpha_kind);
    default_params(&params, &pic, cases[c].slice_mbs, cases[c].bpp);
    params.alpha = 1;
    as_picture(&pic, &view);
    view.plane[3] = alpha;
    view.stride[3] = cases[c].width;
    rsl_encode(&params, &view, &result);
    if (result.code == RSL_OK) hash = fnv1a(result.frame, result.frame_bytes);
    if (result.frame_bytes != cases[c].bytes || hash != cases[c].hash)
      sprintf(detail, "%u bytes hash 0x%08x, recorded %u bytes hash 0x%08x", result.frame_bytes,
              hash, cases[c].bytes, cases[c].hash);
    sprintf(name, "%dx%d %s %d-bit slices of %d with %s alpha: the frame before interlace support",
            cases[c].width, cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth,
            cases[c].slice_mbs, alpha_kind_names[cases[c].alpha_kind]);
    check(result.code == RSL_OK && !detail[0], name, detail);
    rsl_result_free(&result);
    free(alpha);
    picture_free(&pic);
  }
}

/*
 * Largest alpha bits of one slice over every value sequence. The mapping from
 * a sample to its value is one to one for any prediction, so every value
 * sequence is the scan of some slice, and a dynamic program over the scan
 * position and both chain states covers every slice. A token is at most 32
 * bits, so the run loop stops once 32 bits plus the best of any later
 * position cannot win.
 */
static int alpha_longest_bits(int mbs, int depth) {
  int total = 256 * mbs, top_value = (1 << depth) - 2;
  int *best = calloc((size_t)(total + 1) * 64u, sizeof(int));
  int *later = calloc((size_t)total + 2, sizeof(int));
  static int value_fit[8][9][33], value_over[8][9][33];
  int vs, b, cap, pos, rs, r, result;
  uint32_t v;

  /* Longest value code of each length class that fits a cap, and whether one exceeds it */
  for (vs = 0; vs < 8; vs++)
    for (b = 0; b < 9; b++)
      for (cap = 0; cap <= 32; cap++) {
        value_fit[vs][b][cap] = -1;
        value_over[vs][b][cap] = 0;
      }
  for (vs = 0; vs < 8; vs++)
    for (v = 0; v <= (uint32_t)top_value; v++) {
      int length = rsl_hybrid_len(v, vs, 3);
      b = str_bitlen(v) > 8 ? 8 : str_bitlen(v);
      for (cap = 0; cap <= 32; cap++)
        if (length <= cap) {
          if (length > value_fit[vs][b][cap]) value_fit[vs][b][cap] = length;
        } else {
          value_over[vs][b][cap] = 1;
        }
    }

  /* Positions from the end */
  for (pos = total - 1; pos >= 0; pos--) {
    int position_best = 0;
    for (rs = 0; rs < 8; rs++)
      for (vs = 0; vs < 8; vs++) {
        int left = total - pos;
        int choice = rsl_hybrid_ones((uint32_t)left, rs, 2) < 5 ? rsl_hybrid_len((uint32_t)left, rs, 2) : 17;
        for (r = 0; r < left && 32 + later[pos + r + 1] > choice; r++) {
          int run_ones = rsl_hybrid_ones((uint32_t)r, rs, 2);
          int run_len = rsl_hybrid_len((uint32_t)r, rs, 2);
          int next_rs = table_state(rs, (uint32_t)r);
          for (b = 0; b < 9; b++) {
            int token = -1;
            if (value_fit[vs][b][32] < 0 && !value_over[vs][b][32]) continue;
            if (run_ones >= 5) {
              token = 29;
            } else {
              cap = run_len > 32 ? 0 : 32 - run_len;
              if (value_fit[vs][b][cap] >= 0) token = run_len + value_fit[vs][b][cap];
              if (value_over[vs][b][cap] && token < 29) token = 29;
            }
            if (token >= 0 && token + best[(pos + r + 1) * 64 + next_rs * 8 + ((vs + b) >> 1)] > choice)
              choice = token + best[(pos + r + 1) * 64 + next_rs * 8 + ((vs + b) >> 1)];
          }
        }
        best[pos * 64 + rs * 8 + vs] = choice;
        if (choice > position_best) position_best = choice;
      }
    later[pos] = position_best > later[pos + 1] ? position_best : later[pos + 1];
  }
  result = best[0];
  free(best);
  free(later);
  return result;
}

/* Every sample half the range from its prediction: a checkerboard of 0 and 2^(depth-1) */
static void alpha_longest_pattern(uint16_t *plane, int stride, int width, int height, int depth) {
  int x, y;
  for (y = 0; y < height; y++)
    for (x = 0; x < width; x++) plane[y * stride + x] = (uint16_t)(((x + y) & 1) << (depth - 1));
}

static void test_alpha_longest(void) {
  static const struct {
    int depth, bits, bytes, longest;
  } expected[] = {{10, 32779, 4098, 23}, {12, 40971, 5122, 27}};
  static uint16_t samples[2048], area[2048];
  static bit_string string;
  int i, largest_slice = 0;
  printf("longest alpha codes (8 macroblocks)\n");

  for (i = 0; i < 2; i++) {
    int depth = expected[i].depth, search;
    rsl_alpha_stats stats;
    alpha_count count;
    uint32_t bytes;
    char detail[200] = "", name[200];
    memset(&stats, 0, sizeof(stats));
    alpha_longest_pattern(area, 128, 128, 16, depth);
    area_to_scan(area, 8, samples);
    bytes = rsl_alpha_code_slice(samples, 8, depth, NULL, &stats);
    str_alpha_slice(&string, area, 128, 128, 16, depth, 0, 0, 8, &count);
    search = alpha_longest_bits(8, depth);
    printf("    %d-bit: half-range steps give %d bits, %u bytes, longest code %u bits, "
           "%u tokens, %u escapes\n",
           depth, string.length, bytes, stats.longest_code, stats.tokens, stats.token_escapes);
    printf("    %d-bit: search over every slice gives at most %d bits, %d bytes, bound 8192 "
           "bytes\n",
           depth, search, (search + 7) / 8);
    sprintf(detail, "pattern %d bits, search %d bits", string.length, search);
    sprintf(name, "%d-bit: the half-range pattern is the largest slice, %d bytes", depth,
            expected[i].bytes);
    check(search == string.length && string.length == expected[i].bits &&
              bytes == (uint32_t)expected[i].bytes && bytes <= 8192 &&
              stats.longest_code == (uint32_t)expected[i].longest,
          name, detail);
  }

  /* Largest 4:4:4 12-bit slice with the pattern, over colour pictures at scale 1 */
  {
    static const char *const kinds[3] = {"checkerboard", "uniform noise", "random 0 and 4095"};
    int kind;
    seed(103);
    for (kind = 0; kind < 3; kind++) {
      picture pic;
      uint16_t alpha[128 * 16];
      rsl_params params;
      rsl_picture view;
      rsl_result result;
      int p, x, y;
      picture_alloc(&pic, 128, 16, 1, 12);
      for (p = 0; p < 3; p++)
        for (y = 0; y < 16; y++)
          for (x = 0; x < 128; x++)
            pic.plane[p][y * 128 + x] =
                (uint16_t)(kind == 0 ? ((x + y) & 1) * 4095
                                     : kind == 1 ? rnd_range(0, 4095) : (int)(rnd() & 1) * 4095);
      alpha_longest_pattern(alpha, 128, 128, 16, 12);
      default_params(&params, &pic, 8, 64.0);
      memset(params.matrix_y, 1, 64);
      memset(params.matrix_c, 1, 64);
      params.target = 1u << 20;
      params.alpha = 1;
      as_picture(&pic, &view);
      view.plane[3] = alpha;
      view.stride[3] = 128;
      rsl_encode(&params, &view, &result);
      if (result.code == RSL_OK) {
        printf("    444 12-bit %s at scale %d: slice %u bytes (luma %u, alpha %u)\n", kinds[kind],
               result.scale[0], result.size[0], result.luma_bytes[0], result.alpha_bytes[0]);
        if (result.scale[0] == 1 && (int)result.size[0] > largest_slice)
          largest_slice = (int)result.size[0];
      }
      rsl_result_free(&result);
      picture_free(&pic);
    }
    printf("    largest 444 slice with alpha %d bytes, bound 32774, slice table entry 65535\n",
           largest_slice);
    check(largest_slice == 18478 && largest_slice <= 32774,
          "largest 4:4:4 slice with alpha 18478 bytes, within the bound", NULL);
  }
}

/* Field scan against its rule: positions by 2u + v, ties by rising v */
static void test_field_scan(void) {
  int order[64], seen[64], i, j, ok = 1;
  printf("field scan\n");
  for (i = 0; i < 64; i++) {
    order[i] = i;
    seen[i] = 0;
  }
  for (i = 1; i < 64; i++) {
    int raster = order[i], key = (2 * (raster % 8) + raster / 8) * 8 + raster / 8;
    for (j = i - 1; j >= 0 && (2 * (order[j] % 8) + order[j] / 8) * 8 + order[j] / 8 > key; j--)
      order[j + 1] = order[j];
    order[j + 1] = raster;
  }
  for (i = 0; i < 64; i++)
    if (rsl_field_scan[i] > 63 || seen[rsl_field_scan[i]]++) ok = 0;
  check(ok && rsl_field_scan[0] == 0, "field scan is a permutation with DC at position 0", NULL);
  for (i = 0; i < 64; i++)
    if (rsl_field_scan[i] != order[i]) ok = 0;
  check(ok, "field scan ordered by 2u + v, then by rising v", NULL);
}

/* Slice counts and sizes of interlaced frames against the interface table */
static void test_interlaced_geometry(void) {
  static const struct {
    int width, height, slice_mbs, bottom_first;
    int lines_first, rows_first, lines_second, rows_second;
    uint32_t first_slices, num_slices, data_offset;
  } cases[] = {
      {8192, 16, 1, 0, 8, 1, 8, 1, 512, 1024, 2208},
      {8192, 16, 1, 1, 8, 1, 8, 1, 512, 1024, 2208},
      {64, 33, 1, 0, 17, 2, 16, 1, 8, 12, 192},
      {64, 33, 1, 1, 16, 1, 17, 2, 4, 12, 192},
      {64, 34, 2, 0, 17, 2, 17, 2, 4, 8, 192},
      {64, 48, 4, 1, 24, 2, 24, 2, 2, 4, 192},
      {1920, 1080, 8, 0, 540, 34, 540, 34, 510, 1020, 2208},
      {1920, 1072, 8, 1, 536, 34, 536, 34, 510, 1020, 2208},
      {8192, 4320, 1, 0, 2160, 135, 2160, 135, 69120, 138240, 276640},
  };
  int c;
  printf("interlaced geometry\n");
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    rsl_geometry g;
    char name[200];
    int top = (cases[c].height + 1) / 2, bottom = cases[c].height / 2;
    int first = cases[c].bottom_first ? bottom : top, second = cases[c].bottom_first ? top : bottom;
    int per_row = ((cases[c].width + 15) / 16 + cases[c].slice_mbs - 1) / cases[c].slice_mbs;
    uint32_t slices = (uint32_t)per_row * (uint32_t)((top + 15) / 16 + (bottom + 15) / 16);
    rsl_frame_geometry_ex(cases[c].width, cases[c].height, cases[c].slice_mbs, 1,
                          cases[c].bottom_first, &g);
    sprintf(name, "%dx%d slices of %d, %s first: fields of %d and %d lines, %u + %u slices, "
            "index table %u bytes, data_offset %u",
            cases[c].width, cases[c].height, cases[c].slice_mbs,
            cases[c].bottom_first ? "bottom" : "top", g.lines_first, g.lines_second,
            g.first_slices, g.num_slices - g.first_slices, 4 * g.num_slices, g.data_offset);
    check(g.lines_first == cases[c].lines_first && g.lines_second == cases[c].lines_second &&
              g.lines_first == first && g.lines_second == second &&
              g.mb_rows_first == cases[c].rows_first && g.mb_rows_second == cases[c].rows_second &&
              g.mb_rows == g.mb_rows_first + g.mb_rows_second &&
              g.first_slices == cases[c].first_slices &&
              g.first_slices == (uint32_t)per_row * (uint32_t)((first + 15) / 16) &&
              g.num_slices == cases[c].num_slices && g.num_slices == slices &&
              g.data_offset == cases[c].data_offset &&
              g.data_offset == 160 + 32 * ((2 * slices + 31) / 32) &&
              g.field_mode == 1 + cases[c].bottom_first,
          name, NULL);
  }

  /* Progressive frames, whatever the field order says */
  {
    rsl_geometry plain, ignored;
    rsl_frame_geometry(8192, 16, 1, &plain);
    rsl_frame_geometry_ex(8192, 16, 1, 0, 1, &ignored);
    check(memcmp(&plain, &ignored, sizeof(plain)) == 0 && plain.num_slices == 512 &&
              plain.data_offset == 1184 && plain.mb_rows_first == plain.mb_rows &&
              plain.mb_rows_second == 0 && plain.first_slices == 0 && plain.field_mode == 0,
          "8192x16 progressive: 512 slices, data_offset 1184, n0 0, field order ignored", NULL);
  }
}

/* One field of a picture as a picture of its own */
static void field_picture(const picture *frame, int parity, picture *field) {
  int lines = (frame->height + 1 - parity) / 2, p, y;
  picture_alloc(field, frame->width, lines, frame->chroma444, frame->bit_depth);
  for (p = 0; p < 3; p++)
    for (y = 0; y < lines; y++)
      memcpy(field->plane[p] + y * field->stride[p],
             frame->plane[p] + (2 * y + parity) * frame->stride[p], (size_t)field->stride[p] * 2);
}

/*
 * Interlaced frame checks: header and table, every slice's size, luma bytes
 * and alpha bits from its own field in the field scan, the rate rule over
 * both fields, and the decoded frame (alpha exact, luma and chroma PSNR per
 * field at least floor_db).
 */
static int interlaced_checks(const picture *pic, const uint16_t *alpha, const rsl_params *params,
                             const rsl_result *result, double floor_db, double *worst_out,
                             char *detail) {
  static bit_string expected;
  static char text[1 << 17];
  static int coef_y[64 * 32], coef_c[64 * 64];
  picture field[2], decoded_field[2], out, plain;
  uint16_t *planes[4], *field_alpha[2];
  int strides[4], lines[2], parity_of[2], per_row, ok = 1, p, f, x, y;
  int mask = (1 << params->bit_depth) - 1;
  uint32_t n[2], j, total, data_offset, *sizes;
  uint8_t *scales;
  int64_t *budgets;
  double worst = 999.0;

  if (worst_out) *worst_out = 0.0;
  if (!frame_consistent(params, result, detail)) return 0;

  /* Fields in coded order and the interface formulas */
  per_row = ((params->width + 15) / 16 + params->slice_mbs - 1) / params->slice_mbs;
  parity_of[0] = params->bottom_first;
  parity_of[1] = !params->bottom_first;
  for (f = 0; f < 2; f++) {
    field_picture(pic, parity_of[f], &field[f]);
    lines[f] = field[f].height;
    n[f] = (uint32_t)per_row * (uint32_t)((lines[f] + 15) / 16);
    field_alpha[f] = malloc((size_t)params->width * (size_t)(lines[f] + 1) * 2);
    for (y = 0; alpha && y < lines[f]; y++)
      memcpy(field_alpha[f] + y * params->width, alpha + (2 * y + parity_of[f]) * params->width,
             (size_t)params->width * 2);
  }
  total = n[0] + n[1];
  data_offset = 160 + 32 * ((2 * total + 31) / 32);
  if (result->num_slices != total || result->data_offset != data_offset ||
      (uint32_t)result->frame[31] + ((uint32_t)result->frame[30] << 8) != n[0])
    ok = 0, sprintf(detail, "%u slices, data_offset %u, formulas give %u + %u and %u",
                    result->num_slices, result->data_offset, n[0], n[1], data_offset);

  /* Every slice from its own field */
  sizes = calloc(64u * total, sizeof(uint32_t));
  scales = calloc(total, 1);
  budgets = calloc(total, sizeof(int64_t));
  for (j = 0; ok && j < total; j++) {
    rsl_geometry g;
    rsl_slice_geom sg;
    uint32_t extra = 0;
    int s;
    f = j >= n[0];
    rsl_frame_geometry(params->width, lines[f], params->slice_mbs, &g);
    rsl_slice_geometry(&g, params->slice_mbs, params->chroma444, j - (f ? n[0] : 0), &sg);
    slice_coefficients_scan(&field[f], params, &sg, rsl_field_scan, coef_y, coef_c);
    if (alpha) {
      alpha_count count;
      const uint8_t *data =
          result->frame + result->index[j] + result->size[j] - result->alpha_bytes[j];
      str_alpha_slice(&expected, field_alpha[f], params->width, params->width, lines[f],
                      params->bit_depth, sg.first_mb, sg.row, sg.mbs, &count);
      bytes_to_string(data, expected.length, text);
      if (result->alpha_bytes[j] != (uint32_t)(expected.length + 7) / 8 ||
          memcmp(text, expected.bits, (size_t)expected.length))
        ok = 0, sprintf(detail, "slice %u: alpha bits differ from the rules", j);
      extra = 2 + result->alpha_bytes[j];
    }
    for (s = 1; s <= 64; s++) {
      uint32_t luma;
      sizes[j * 64 + s - 1] = rsl_slice_bytes_scan(coef_y, sg.n_luma, coef_c, sg.n_chroma,
                                                   params->matrix_y, params->matrix_c,
                                                   rsl_field_scan, s, &luma, NULL) + extra;
      if (s == result->scale[j] && luma != result->luma_bytes[j])
        ok = 0, sprintf(detail, "slice %u: luma bytes differ from its field", j);
    }
  }
  if (ok) {
    reference_rate(sizes, total, params->target, data_offset, scales, budgets);
    for (j = 0; j < total; j++)
      if (scales[j] != result->scale[j] || budgets[j] != result->budget[j] ||
          sizes[j * 64 + scales[j] - 1] != result->size[j])
        ok = 0;
    if (!ok) sprintf(detail, "scales, budgets or sizes differ from the rate rule");
  }
  free(sizes);
  free(scales);
  free(budgets);

  /* Decode with and without alpha */
  picture_alloc(&out, params->width, params->height, params->chroma444, params->bit_depth);
  picture_alloc(&plain, params->width, params->height, params->chroma444, params->bit_depth);
  for (p = 0; p < 3; p++) {
    planes[p] = out.plane[p];
    strides[p] = out.stride[p];
  }
  planes[3] = calloc((size_t)params->width * (size_t)params->height, 2);
  strides[3] = params->width;
  if (ok && rsl_decode_ex(result->frame, result->frame_bytes, planes, strides) != 0)
    ok = 0, sprintf(detail, "rsl_decode_ex failed");
  if (ok && rsl_decode(result->frame, result->frame_bytes, plain.plane, plain.stride) != 0)
    ok = 0, sprintf(detail, "rsl_decode failed");
  for (p = 0; ok && p < 3; p++)
    if (memcmp(out.plane[p], plain.plane[p], (size_t)out.stride[p] * (size_t)out.height * 2))
      ok = 0, sprintf(detail, "rsl_decode and rsl_decode_ex differ in plane %d", p);
  for (y = 0; ok && alpha && y < params->height; y++)
    for (x = 0; ok && x < params->width; x++)
      if (planes[3][y * params->width + x] != (alpha[y * params->width + x] & mask))
        ok = 0, sprintf(detail, "alpha at (%d, %d) decoded %u, source %u", x, y,
                        planes[3][y * params->width + x], alpha[y * params->width + x] & mask);

  /* PSNR per field, and rsl_field_psnr against the fields taken apart */
  for (f = 0; f < 2; f++) field_picture(&out, parity_of[f], &decoded_field[f]);
  for (p = 0; ok && p < 3; p++) {
    double value[2];
    rsl_field_psnr(pic->plane[p], out.plane[p], pic->stride[p], pic->stride[p], pic->height,
                   params->bit_depth, value);
    for (f = 0; f < 2; f++) {
      double apart = plane_psnr(&field[f], &decoded_field[f], p);
      double own = value[parity_of[f]];
      if (apart == 999.0 ? own != RSL_PSNR_CAP : fabs(apart - own) > 1e-9)
        ok = 0, sprintf(detail, "rsl_field_psnr %.4f, field apart %.4f", own, apart);
      if (own < worst) worst = own;
    }
  }
  if (ok && worst < floor_db) ok = 0, sprintf(detail, "field PSNR %.2f dB", worst);
  if (worst_out) *worst_out = worst;
  for (f = 0; f < 2; f++) {
    picture_free(&field[f]);
    picture_free(&decoded_field[f]);
    free(field_alpha[f]);
  }
  free(planes[3]);
  picture_free(&out);
  picture_free(&plain);
  return ok;
}

static void test_interlaced_frames(void) {
  static const struct {
    int width, height, chroma444, depth, kind;
    double bpp, floor_db;
  } formats[] = {{129, 33, 0, 10, SMOOTH, 6.0, 40.0},  {64, 48, 1, 12, SMOOTH, 9.0, 40.0},
                 {83, 34, 0, 12, SMOOTH, 3.0, 40.0},   {48, 16, 1, 10, SMOOTH, 4.5, 40.0},
                 {200, 40, 0, 10, TEXTURE, 3.0, 28.0}, {72, 24, 1, 12, TEXTURE, 9.0, 34.0},
                 {96, 34, 0, 10, WOVEN, 6.0, 40.0},    {65, 33, 1, 12, WOVEN, 9.0, 40.0}};
  int f, order;
  printf("interlaced frames\n");
  seed(211);
  for (f = 0; f < (int)(sizeof(formats) / sizeof(formats[0])); f++)
    for (order = 0; order < 2; order++) {
      int slice_mbs, ok = 1;
      double worst = 999.0;
      char detail[200] = "", name[200];
      picture pic;
      picture_alloc(&pic, formats[f].width, formats[f].height, formats[f].chroma444,
                    formats[f].depth);
      picture_fill(&pic, formats[f].kind);
      for (slice_mbs = 1; slice_mbs <= 8 && ok; slice_mbs *= 2) {
        rsl_params params;
        rsl_picture view;
        rsl_result result, quick;
        double value;
        default_params(&params, &pic, slice_mbs, formats[f].bpp);
        params.interlaced = 1;
        params.bottom_first = order;
        as_picture(&pic, &view);
        rsl_encode(&params, &view, &result);
        ok = interlaced_checks(&pic, NULL, &params, &result, 0.0, &value, detail);
        if (value < worst) worst = value;

        /* Same frame with the coarse and fine passes alone */
        rsl_encode_ex(&params, &view, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 0, &quick);
        if (ok && (quick.code != RSL_OK || quick.frame_bytes != result.frame_bytes ||
                   memcmp(quick.frame, result.frame, result.frame_bytes)))
          ok = 0, sprintf(detail, "frame differs without the smaller-fit statistic");
        rsl_result_free(&quick);
        rsl_result_free(&result);
      }
      sprintf(name, "%dx%d %s %d-bit %s %s first, slices of 1 to 8 at %.1f bpp: field PSNR "
              "%.1f dB >= %.0f",
              formats[f].width, formats[f].height, formats[f].chroma444 ? "444" : "422",
              formats[f].depth,
              formats[f].kind == SMOOTH ? "smooth" : formats[f].kind == WOVEN ? "woven" : "texture",
              order ? "bottom" : "top", formats[f].bpp, worst, formats[f].floor_db);
      check(ok && worst >= formats[f].floor_db, name, detail);
      picture_free(&pic);
    }
}

/* The field order changes only the coded order of the same slices */
static void test_field_order(void) {
  picture pic, decoded[2];
  rsl_params params;
  rsl_picture view;
  rsl_result result[2];
  uint32_t n_top, n_bottom, i;
  int order, ok = 1, p;
  char detail[200] = "";
  printf("field order\n");
  seed(223);
  picture_alloc(&pic, 96, 33, 0, 10);
  picture_fill(&pic, TEXTURE);
  for (order = 0; order < 2; order++) {
    default_params(&params, &pic, 2, 40.0);
    params.interlaced = 1;
    params.bottom_first = order;
    as_picture(&pic, &view);
    rsl_encode(&params, &view, &result[order]);
    picture_alloc(&decoded[order], 96, 33, 0, 10);
    if (!frame_consistent(&params, &result[order], detail) ||
        !decode_into(&result[order], &decoded[order], detail))
      ok = 0;
  }

  /* Top field slices 0 to n_top - 1 top first, n_bottom and on bottom first */
  n_top = (uint32_t)result[0].frame[31];
  n_bottom = (uint32_t)result[1].frame[31];
  if (ok && (n_top != 6 || n_bottom != 3 || result[0].num_slices != 9 ||
             result[1].num_slices != 9 || result[0].frame_bytes != result[1].frame_bytes))
    ok = 0, sprintf(detail, "n0 %u and %u", n_top, n_bottom);
  for (i = 0; ok && i < result[0].num_slices; i++) {
    uint32_t other = i < n_top ? n_bottom + i : i - n_top;
    if (result[0].scale[i] != 1 || result[0].size[i] != result[1].size[other] ||
        memcmp(result[0].frame + result[0].index[i], result[1].frame + result[1].index[other],
               result[0].size[i]))
      ok = 0, sprintf(detail, "slice %u top first and slice %u bottom first differ", i, other);
  }
  check(ok, "96x33 at scale 1: the same 9 slices in both orders, the top field's 6 first or last",
        detail);
  for (p = 0; ok && p < 3; p++)
    if (memcmp(decoded[0].plane[p], decoded[1].plane[p],
               (size_t)decoded[0].stride[p] * 33 * 2))
      ok = 0;
  check(ok, "both orders decode to the same frame", NULL);
  for (order = 0; order < 2; order++) {
    rsl_result_free(&result[order]);
    picture_free(&decoded[order]);
  }
  picture_free(&pic);
}

/* Version, field mode and n0, and the descriptor's interlace fields */
static void test_interlaced_header(void) {
  static const struct {
    int offset, value;
    const char *name;
  } damage[] = {{4, 3, "version 3"},          {4, 1, "version 1 with a field mode"},
                {25, 0, "version 2, field mode 0"}, {25, 3, "field mode 3"},
                {25, 2, "field mode 2 with the top field's n0"}, {26, 2, "proxy flag of 2"},
                {27, 1, "nonzero byte 27"},
                {31, 9, "n0 of 9"},             {28, 1, "n0 above 2^24"}};
  picture pic;
  rsl_params params, plain;
  rsl_picture view;
  rsl_result result, progressive, ignored;
  rsl_header h;
  int order, i, ok;
  printf("interlaced header and descriptor fields\n");
  seed(227);
  picture_alloc(&pic, 64, 33, 1, 12);
  picture_fill(&pic, TEXTURE);
  as_picture(&pic, &view);
  for (order = 0; order < 2; order++) {
    char name[200];
    default_params(&params, &pic, 1, 9.0);
    params.interlaced = 1;
    params.bottom_first = order;
    rsl_encode(&params, &view, &result);
    ok = result.code == RSL_OK && rsl_parse_header(result.frame, result.frame_bytes, &h) == 0 &&
         h.version == 2 && result.frame[4] == 2 && h.field_mode == 1 + order &&
         result.frame[25] == 1 + order && h.first_slices == (order ? 4u : 8u) &&
         result.frame[28] == 0 && result.frame[29] == 0 && result.frame[30] == 0 &&
         result.frame[31] == (order ? 4 : 8) && h.num_slices == 12;
    sprintf(name, "64x33 %s first: version 2, field mode %d, n0 %u of 12 slices",
            order ? "bottom" : "top", 1 + order, h.first_slices);
    check(ok, name, NULL);

    /* Damaged headers */
    for (i = 0; ok && order == 0 && i < (int)(sizeof(damage) / sizeof(damage[0])); i++) {
      uint8_t keep = result.frame[damage[i].offset];
      result.frame[damage[i].offset] = (uint8_t)damage[i].value;
      sprintf(name, "%s is refused", damage[i].name);
      check(rsl_parse_header(result.frame, result.frame_bytes, &h) != 0, name, NULL);
      result.frame[damage[i].offset] = keep;
    }
    rsl_result_free(&result);
  }

  /* Descriptor fields */
  default_params(&params, &pic, 1, 9.0);
  params.interlaced = 2;
  ok = !rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  params.interlaced = 1;
  params.bottom_first = 2;
  ok &= !rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  check(ok, "interlaced of 2, or bottom first of 2 when interlaced, is invalid", NULL);
  default_params(&plain, &pic, 1, 9.0);
  params = plain;
  params.bottom_first = 2;
  rsl_encode(&plain, &view, &progressive);
  rsl_encode(&params, &view, &ignored);
  check(progressive.code == RSL_OK && ignored.code == RSL_OK &&
            progressive.frame_bytes == ignored.frame_bytes &&
            memcmp(progressive.frame, ignored.frame, progressive.frame_bytes) == 0 &&
            progressive.frame[4] == 1 && progressive.frame[25] == 0 &&
            frame_consistent(&plain, &progressive, NULL),
        "bottom first is ignored in a progressive frame, version 1 and field mode 0", NULL);
  rsl_result_free(&progressive);
  rsl_result_free(&ignored);
  picture_free(&pic);
}

/* Interlaced frames with alpha: alpha split into fields and decoded exactly */
static void test_interlaced_alpha(void) {
  static const struct {
    int width, height, chroma444, depth;
    double bpp;
  } formats[] = {{129, 33, 0, 10, 6.0}, {81, 34, 1, 12, 4.5}};
  int f, order, slice_mbs, kind;
  printf("interlaced frames with alpha\n");
  seed(229);
  for (f = 0; f < 2; f++)
    for (order = 0; order < 2; order++) {
      int ok = 1, frames = 0;
      char detail[200] = "", name[260];
      picture pic;
      uint16_t *alpha;
      picture_alloc(&pic, formats[f].width, formats[f].height, formats[f].chroma444,
                    formats[f].depth);
      alpha = malloc((size_t)formats[f].width * (size_t)formats[f].height * 2);
      for (slice_mbs = 1; slice_mbs <= 8 && ok; slice_mbs *= 2)
        for (kind = 0; kind < ALPHA_KINDS && ok; kind++) {
          rsl_params params;
          rsl_picture view;
          rsl_result result;
          picture_fill(&pic, TEXTURE);
          alpha_fill(alpha, formats[f].width, formats[f].width, formats[f].height,
                     formats[f].depth, kind);
          default_params(&params, &pic, slice_mbs, formats[f].bpp);
          params.alpha = 1;
          params.interlaced = 1;
          params.bottom_first = order;
          as_picture(&pic, &view);
          view.plane[3] = alpha;
          view.stride[3] = formats[f].width;
          rsl_encode(&params, &view, &result);
          ok = interlaced_checks(&pic, alpha, &params, &result, 20.0, NULL, detail);
          if (!ok) {
            sprintf(name, "slices of %d, %s alpha: %s", slice_mbs, alpha_kind_names[kind], detail);
            strcpy(detail, name);
          }
          frames += ok;
          rsl_result_free(&result);
        }
      sprintf(name, "%dx%d %s %d-bit %s first, slices of 1 to 8: alpha of %d frames exact",
              formats[f].width, formats[f].height, formats[f].chroma444 ? "444" : "422",
              formats[f].depth, order ? "bottom" : "top", frames);
      check(ok, name, detail);
      free(alpha);
      picture_free(&pic);
    }
}

/* Smallest valid target of an interlaced frame with one macroblock row per field */
static void test_interlaced_limits(void) {
  picture pic;
  rsl_params params;
  rsl_picture view;
  rsl_result result;
  char detail[200] = "";
  uint32_t j;
  int ok, all64 = 1;
  printf("interlaced limits\n");
  seed(233);
  picture_alloc(&pic, 8192, 16, 0, 10);
  picture_fill(&pic, TEXTURE);
  as_picture(&pic, &view);
  default_params(&params, &pic, 1, 0.0);
  params.interlaced = 1;
  params.target = params.out_size = 2208;
  ok = rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  params.target = 2207;
  ok &= !rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  params.target = 2208;
  params.out_size = 2207;
  ok &= !rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  params.interlaced = 0;
  params.target = params.out_size = 1184;
  ok &= rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  params.target = 1183;
  ok &= !rsl_params_valid(&params, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS);
  check(ok, "8192x16 slices of 1: target 2208 valid and 2207 invalid interlaced, 1184 progressive",
        NULL);

  /* Coded at the smallest target, and into a buffer of the header and table only */
  params.interlaced = 1;
  params.target = 2208;
  params.out_size = 64u << 20;
  rsl_encode_ex(&params, &view, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 0, &result);
  ok = frame_consistent(&params, &result, detail) && result.num_slices == 1024 &&
       result.data_offset == 2208;
  for (j = 0; ok && j < result.num_slices; j++)
    if (result.budget[j] > 0 || result.scale[j] != 64) all64 = 0;
  check(ok && all64, "target of data_offset: 1024 slices, every budget 0 or less, every scale 64",
        detail);
  rsl_result_free(&result);
  params.out_size = 2208;
  rsl_encode_ex(&params, &view, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 0, &result);
  check(result.code == RSL_OVERFLOW && result.slices_fit == 0 && result.num_slices == 1024,
        "buffer of 2208 bytes: overflow with no slice", NULL);
  rsl_result_free(&result);
  picture_free(&pic);
}

/* Full-range 12-bit patterns at scale 1, interlaced, against the slice bound */
static void test_field_checkerboard(void) {
  static const char *const names[4] = {"field checkerboard (x + floor(y/2)) mod 2",
                                        "field stripes floor(y/2) mod 2",
                                        "frame checkerboard (x + y) mod 2", "random 0 and 4095"};
  int chroma444, kind;
  printf("interlaced checkerboards at scale 1\n");
  seed(239);
  for (chroma444 = 1; chroma444 >= 0; chroma444--) {
    uint32_t bound = chroma444 ? 24580u : 16388u, largest[4] = {0, 0, 0, 0};
    int ok = 1;
    char name[200], detail[200] = "";
    for (kind = 0; kind < 4; kind++) {
      picture pic;
      rsl_params params;
      rsl_picture view;
      rsl_result result;
      double worst;
      int p, x, y;
      uint32_t j;
      picture_alloc(&pic, 128, 32, chroma444, 12);
      for (p = 0; p < 3; p++)
        for (y = 0; y < 32; y++)
          for (x = 0; x < pic.stride[p]; x++) {
            int bit = kind == 0 ? (x + y / 2) & 1
                                : kind == 1 ? (y / 2) & 1 : kind == 2 ? (x + y) & 1 : (int)(rnd() & 1);
            pic.plane[p][y * pic.stride[p] + x] = (uint16_t)(bit * 4095);
          }
      default_params(&params, &pic, 8, 64.0);
      memset(params.matrix_y, 1, 64);
      memset(params.matrix_c, 1, 64);
      params.target = 1u << 20;
      params.interlaced = 1;
      as_picture(&pic, &view);
      rsl_encode(&params, &view, &result);
      if (!interlaced_checks(&pic, NULL, &params, &result, 50.0, &worst, detail)) ok = 0;
      for (j = 0; ok && j < result.num_slices; j++) {
        if (result.scale[j] != 1) ok = 0, sprintf(detail, "%s: slice %u at %d", names[kind], j,
                                                  result.scale[j]);
        if (result.size[j] > largest[kind]) largest[kind] = result.size[j];
      }
      printf("    %s %s: largest slice %u bytes, field PSNR %.1f dB\n",
             chroma444 ? "444" : "422", names[kind], largest[kind], worst);
      rsl_result_free(&result);
      picture_free(&pic);
    }
    sprintf(name, "%s 12-bit at scale 1: largest slices %u, %u, %u and %u bytes, bound %u",
            chroma444 ? "444" : "422", largest[0], largest[1], largest[2], largest[3], bound);
    check(ok && largest[0] <= bound && largest[1] <= bound && largest[2] <= bound &&
              largest[3] <= bound,
          name, detail);
    check(ok && largest[0] > largest[2], "the field checkerboard codes more than the frame one",
          NULL);
  }
}

/* Proxy geometry against the format's rules, worked cases included */
static void test_proxy_geometry(void) {
  int width, height, interlaced, ok = 1;
  char detail[160] = "";
  rsl_params params, proxy;
  rsl_geometry g;
  picture pic;
  printf("proxy geometry\n");

  /* Every height mod 4 in both field modes */
  for (interlaced = 0; interlaced < 2; interlaced++)
    for (height = 32; height <= 4320 && ok; height += height < 64 ? 1 : 997)
      for (width = 32; width <= 8192 && ok; width += width < 40 ? 1 : 1531) {
        int proxy_width, proxy_height;
        int top = (height + 1) / 2, bottom = height / 2;
        rsl_proxy_size(width, height, interlaced, &proxy_width, &proxy_height);
        if (proxy_width != (width + 1) / 2) ok = 0;
        if (!interlaced && proxy_height != (height + 1) / 2) ok = 0;
        if (interlaced && ((proxy_height + 1) / 2 != (top + 1) / 2 || proxy_height / 2 != (bottom + 1) / 2))
          ok = 0;
        if (!ok)
          sprintf(detail, "%dx%d %s: proxy %dx%d", width, height,
                  interlaced ? "interlaced" : "progressive", proxy_width, proxy_height);
      }
  check(ok, "W_p and H_p for heights 32 to 63 in both field modes, proxy fields as the interlaced split", detail);

  /* 1082 interlaced lines give proxy fields of 271 and 271 */
  picture_alloc(&pic, 1920, 1082, 0, 10);
  default_params(&params, &pic, 1, 3.0);
  params.interlaced = 1;
  rsl_proxy_params(&params, 100000, 100000, &proxy);
  rsl_frame_geometry_ex(proxy.width, proxy.height, 1, 1, 0, &g);
  sprintf(detail, "%dx%d, fields of %d and %d lines, %u slices, data_offset %u", proxy.width,
          proxy.height, g.lines_first, g.lines_second, g.num_slices, g.data_offset);
  check(proxy.width == 960 && proxy.height == 542 && g.lines_first == 271 &&
            g.lines_second == 271 && g.num_slices == 2040 && g.data_offset == 4256 &&
            proxy.interlaced == 1 && proxy.slice_mbs == 1,
        "1920x1082 interlaced: proxy 960x542, fields of 271 and 271, 2040 slices, data_offset 4256",
        detail);
  picture_free(&pic);

  /* Sizes and targets that the proxy check refuses */
  picture_alloc(&pic, 33, 33, 0, 10);
  default_params(&params, &pic, 2, 6.0);
  rsl_frame_geometry(17, 17, 2, &g);
  ok = rsl_proxy_valid(&params, g.data_offset, g.data_offset) &&
       !rsl_proxy_valid(&params, g.data_offset - 1, g.data_offset) &&
       !rsl_proxy_valid(&params, g.data_offset, g.data_offset - 1);
  params.width = 31;
  ok &= !rsl_proxy_valid(&params, 100000, 100000);
  params.width = 33;
  params.height = 31;
  ok &= !rsl_proxy_valid(&params, 100000, 100000);
  params.height = 32;
  ok &= rsl_proxy_valid(&params, 100000, 100000);
  check(ok, "proxy needs W and H of 32, and a target and buffer of data_offset_p", NULL);
  picture_free(&pic);
}

/* Proxy sample from the format's text: frame lines 4y + f and 4y + 2 + f in a field */
static int proxy_reference(const uint16_t *plane, int stride, int width, int height, int depth,
                           int interlaced, int x, int line) {
  int mask = (1 << depth) - 1;
  int x0 = 2 * x, x1 = 2 * x + 1 < width ? 2 * x + 1 : width - 1;
  int y0, y1;
  if (interlaced) {
    int parity = line & 1, y = line >> 1;
    y0 = 4 * y + parity;
    y1 = y0 + 2 < height ? y0 + 2 : y0;
  } else {
    y0 = 2 * line;
    y1 = y0 + 1 < height ? y0 + 1 : y0;
  }
  return ((plane[y0 * stride + x0] & mask) + (plane[y0 * stride + x1] & mask) +
          (plane[y1 * stride + x0] & mask) + (plane[y1 * stride + x1] & mask) + 2) >> 2;
}

/* Proxy of a picture and its alpha, planes sized from the proxy descriptor */
typedef struct {
  rsl_params params;
  uint16_t *plane[4];
  int stride[4];
} proxy_picture;

static void proxy_make(const rsl_params *params, const picture *pic, const uint16_t *alpha,
                       proxy_picture *proxy) {
  rsl_picture view;
  rsl_geometry g;
  int c;
  memset(&view, 0, sizeof(view));
  as_picture(pic, &view);
  view.plane[3] = alpha;
  view.stride[3] = pic->width;

  /* A quarter of the main target's slice bytes, after the proxy's own header and table */
  rsl_proxy_params(params, 0, params->out_size, &proxy->params);
  rsl_frame_geometry_ex(proxy->params.width, proxy->params.height, params->slice_mbs,
                        params->interlaced, params->bottom_first, &g);
  proxy->params.target = g.data_offset + params->target / 4;
  rsl_plane_widths(&proxy->params, proxy->stride);
  for (c = 0; c < 4; c++) {
    proxy->plane[c] = calloc((size_t)proxy->stride[c] * (size_t)proxy->params.height, 2);
    /* Poison, so that a sample the model skips shows */
    memset(proxy->plane[c], 0xEE, (size_t)proxy->stride[c] * (size_t)proxy->params.height * 2);
  }
  rsl_proxy_picture(params, &view, proxy->plane, proxy->stride);
}

static void proxy_release(proxy_picture *proxy) {
  int c;
  for (c = 0; c < 4; c++) free(proxy->plane[c]);
}

static void test_proxy_picture(void) {
  static const struct {
    int width, height, chroma444, depth, interlaced, bottom_first, alpha, kind;
  } cases[] = {
      {33, 33, 0, 10, 0, 0, 0, TEXTURE}, {35, 33, 0, 10, 0, 0, 0, NOISE},
      {35, 33, 1, 12, 0, 0, 0, TEXTURE}, {32, 32, 0, 12, 0, 0, 0, CHECKER},
      {64, 34, 0, 10, 1, 0, 0, WOVEN},   {64, 34, 1, 12, 1, 1, 0, WOVEN},
      {37, 35, 0, 10, 1, 0, 1, NOISE},   {33, 45, 1, 12, 0, 0, 1, TEXTURE},
      {50, 33, 0, 10, 1, 1, 1, NOISE},
  };
  int c;
  printf("proxy picture\n");
  seed(811);
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    picture pic;
    uint16_t *alpha = NULL;
    rsl_params params;
    proxy_picture proxy;
    int widths[4], p, x, y, wrong = 0, expected_height;
    char name[200], detail[160] = "";
    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    picture_fill(&pic, cases[c].kind);
    default_params(&params, &pic, 2, 6.0);
    params.interlaced = cases[c].interlaced;
    params.bottom_first = cases[c].bottom_first;
    params.alpha = cases[c].alpha;
    if (params.alpha) {
      alpha = calloc((size_t)pic.width * (size_t)pic.height, 2);
      alpha_fill(alpha, pic.width, pic.width, pic.height, pic.bit_depth, ALPHA_SOFT);
    }
    proxy_make(&params, &pic, alpha, &proxy);
    rsl_plane_widths(&params, widths);
    expected_height = cases[c].interlaced
                          ? ((cases[c].height + 1) / 2 + 1) / 2 + (cases[c].height / 2 + 1) / 2
                          : (cases[c].height + 1) / 2;
    if (proxy.params.height != expected_height) wrong++;
    for (p = 0; p < (params.alpha ? 4 : 3); p++) {
      const uint16_t *source = p < 3 ? pic.plane[p] : alpha;
      if (proxy.stride[p] != (widths[p] + 1) / 2) wrong++;
      for (y = 0; y < proxy.params.height; y++)
        for (x = 0; x < proxy.stride[p]; x++) {
          int expected = proxy_reference(source, widths[p], widths[p], pic.height, pic.bit_depth,
                                         params.interlaced, x, y);
          int seen = proxy.plane[p][y * proxy.stride[p] + x];
          if (seen != expected && !wrong++)
            sprintf(detail, "plane %d (%d, %d): %d, expected %d", p, x, y, seen, expected);
        }
    }
    sprintf(name, "%dx%d %s %d-bit%s%s: proxy %dx%d matches the 2 x 2 mean of every plane",
            cases[c].width, cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth,
            !cases[c].interlaced ? "" : cases[c].bottom_first ? " bottom first" : " top first",
            cases[c].alpha ? " with alpha" : "", proxy.params.width, proxy.params.height);
    check(!wrong, name, detail);
    proxy_release(&proxy);
    free(alpha);
    picture_free(&pic);
  }

  /* A constant picture gives a constant proxy, and 2 x 2 blocks give their decimation */
  {
    picture pic;
    rsl_params params;
    proxy_picture proxy;
    int p, x, y, constant = 1, decimated = 1, interlaced;
    for (interlaced = 0; interlaced < 2; interlaced++) {
      picture_alloc(&pic, 67, 37, 0, 12);
      default_params(&params, &pic, 1, 6.0);
      params.interlaced = interlaced;
      for (p = 0; p < 3; p++)
        for (y = 0; y < pic.height; y++)
          for (x = 0; x < pic.stride[p]; x++)
            pic.plane[p][y * pic.stride[p] + x] = (uint16_t)((0x7A5 + p) | 0xF000);
      proxy_make(&params, &pic, NULL, &proxy);
      for (p = 0; p < 3; p++)
        for (y = 0; y < proxy.params.height; y++)
          for (x = 0; x < proxy.stride[p]; x++)
            if (proxy.plane[p][y * proxy.stride[p] + x] != 0x7A5 + p) constant = 0;
      proxy_release(&proxy);

      /* Blocks of 2 x 2 in each field */
      for (p = 0; p < 3; p++)
        for (y = 0; y < pic.height; y++)
          for (x = 0; x < pic.stride[p]; x++) {
            int block_line = interlaced ? (y >> 2) * 2 + (y & 1) : y >> 1;
            pic.plane[p][y * pic.stride[p] + x] =
                (uint16_t)(((x >> 1) * 37 + block_line * 101 + p * 500) & 0xFFF);
          }
      proxy_make(&params, &pic, NULL, &proxy);
      for (p = 0; p < 3; p++)
        for (y = 0; y < proxy.params.height; y++)
          for (x = 0; x < proxy.stride[p]; x++)
            if (proxy.plane[p][y * proxy.stride[p] + x] != ((x * 37 + y * 101 + p * 500) & 0xFFF))
              decimated = 0;
      proxy_release(&proxy);
      picture_free(&pic);
    }
    check(constant, "a constant picture gives a constant proxy, upper container bits ignored", NULL);
    check(decimated, "a picture of 2 x 2 blocks gives its decimation, also field by field", NULL);
  }
}

/* Proxy frames: the flag in byte 26, the rest as any frame of the proxy picture */
static void test_proxy_frames(void) {
  static const struct {
    int width, height, chroma444, depth, slice_mbs, interlaced, bottom_first, alpha, kind;
    double bpp, floor_db;
  } cases[] = {
      {33, 33, 0, 10, 2, 0, 0, 0, SMOOTH, 6.0, 40.0},  {35, 33, 0, 10, 1, 0, 0, 0, SMOOTH, 6.0, 40.0},
      {35, 33, 1, 12, 8, 0, 0, 0, SMOOTH, 9.0, 40.0},  {32, 32, 1, 12, 4, 0, 0, 0, SMOOTH, 9.0, 40.0},
      {64, 34, 0, 10, 2, 1, 0, 0, WOVEN, 6.0, 40.0},    {64, 34, 1, 12, 1, 1, 1, 0, WOVEN, 9.0, 40.0},
      {48, 40, 0, 10, 4, 0, 0, 1, SMOOTH, 12.0, 40.0},  {50, 35, 1, 12, 2, 1, 1, 1, SMOOTH, 9.0, 40.0},
      {200, 72, 0, 10, 8, 0, 0, 0, NOISE, 1.5, 0.0},
  };
  int c;
  printf("proxy frames\n");
  seed(823);
  for (c = 0; c < (int)(sizeof(cases) / sizeof(cases[0])); c++) {
    picture pic;
    uint16_t *alpha = NULL;
    rsl_params params;
    proxy_picture proxy;
    rsl_picture view;
    rsl_result main_frame, flagged, plain;
    rsl_header h;
    uint16_t *decoded[4], *decoded_plain[4];
    int p, ok, same = 1;
    double worst = RSL_PSNR_CAP;
    char name[240], detail[160] = "";

    picture_alloc(&pic, cases[c].width, cases[c].height, cases[c].chroma444, cases[c].depth);
    picture_fill(&pic, cases[c].kind);
    default_params(&params, &pic, cases[c].slice_mbs, cases[c].bpp);
    params.interlaced = cases[c].interlaced;
    params.bottom_first = cases[c].bottom_first;
    params.alpha = cases[c].alpha;
    if (params.alpha) {
      alpha = calloc((size_t)pic.width * (size_t)pic.height, 2);
      alpha_fill(alpha, pic.width, pic.width, pic.height, pic.bit_depth, ALPHA_MATTE);
    }
    memset(&view, 0, sizeof(view));
    as_picture(&pic, &view);
    view.plane[3] = alpha;
    view.stride[3] = pic.width;
    rsl_encode(&params, &view, &main_frame);
    proxy_make(&params, &pic, alpha, &proxy);
    memset(&view, 0, sizeof(view));
    for (p = 0; p < 4; p++) {
      view.plane[p] = proxy.plane[p];
      view.stride[p] = proxy.stride[p];
    }
    rsl_encode_proxy(&proxy.params, &view, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 1, &flagged);
    rsl_encode(&proxy.params, &view, &plain);

    /* Same frame as the plain one but for byte 26 */
    ok = main_frame.code == RSL_OK && main_frame.frame[26] == 0 && flagged.code == RSL_OK &&
         plain.code == RSL_OK && flagged.frame_bytes == plain.frame_bytes &&
         flagged.frame[26] == 1 && flagged.frame[27] == 0 && plain.frame[26] == 0 &&
         memcmp(flagged.frame, plain.frame, 26) == 0 &&
         memcmp(flagged.frame + 27, plain.frame + 27, plain.frame_bytes - 27) == 0 &&
         frame_consistent(&proxy.params, &plain, detail);
    if (ok && (rsl_parse_header(flagged.frame, flagged.frame_bytes, &h) != 0 || h.proxy != 1 ||
               h.width != proxy.params.width || h.height != proxy.params.height))
      ok = 0, sprintf(detail, "proxy header fields");

    /* Decodes like the plain frame, close to the proxy picture */
    for (p = 0; p < 4; p++) {
      decoded[p] = calloc((size_t)proxy.stride[p] * (size_t)proxy.params.height, 2);
      decoded_plain[p] = calloc((size_t)proxy.stride[p] * (size_t)proxy.params.height, 2);
    }
    if (ok && (rsl_decode_ex(flagged.frame, flagged.frame_bytes, decoded, proxy.stride) != 0 ||
               rsl_decode_ex(plain.frame, plain.frame_bytes, decoded_plain, proxy.stride) != 0))
      ok = 0, sprintf(detail, "decode error");
    for (p = 0; ok && p < (params.alpha ? 4 : 3); p++) {
      size_t bytes = (size_t)proxy.stride[p] * (size_t)proxy.params.height * 2;
      double value = rsl_plane_psnr(proxy.plane[p], proxy.stride[p], decoded[p], proxy.stride[p],
                                    proxy.stride[p], proxy.params.height, proxy.params.bit_depth);
      if (memcmp(decoded[p], decoded_plain[p], bytes) != 0) same = 0;
      if (p < 3 && value < worst) worst = value;
      if (p == 3 && value != RSL_PSNR_CAP) ok = 0, sprintf(detail, "proxy alpha not exact");
    }
    sprintf(name,
            "%dx%d %s %d-bit slices of %d%s%s: proxy frame %dx%d, flag in byte 26, decodes like a "
            "plain frame, PSNR %.1f dB >= %.0f",
            cases[c].width, cases[c].height, cases[c].chroma444 ? "444" : "422", cases[c].depth,
            cases[c].slice_mbs,
            !cases[c].interlaced ? "" : cases[c].bottom_first ? " bottom first" : " top first",
            cases[c].alpha ? " with alpha" : "", proxy.params.width, proxy.params.height, worst,
            cases[c].floor_db);
    check(ok && same && worst >= cases[c].floor_db, name, detail);
    for (p = 0; p < 4; p++) {
      free(decoded[p]);
      free(decoded_plain[p]);
    }
    rsl_result_free(&main_frame);
    rsl_result_free(&flagged);
    rsl_result_free(&plain);
    proxy_release(&proxy);
    free(alpha);
    picture_free(&pic);
  }
}

int main(int argc, char **argv) {
  const char *dump = NULL;
  if (argc == 2 && strcmp(argv[1], "--alpha-longest") == 0) {
    test_alpha_longest();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }
  if (argc == 3 && strcmp(argv[1], "--dump-rising") == 0) dump = argv[2];
  test_tables();
  test_quantizer();
  test_transform();
  test_hybrid_vectors();
  test_families();
  test_components();
  test_rate_control();
  test_pictures();
  test_overrun();
  test_limits();
  test_extreme_pictures();
  test_rising(dump);
  test_slice_sizes();
  test_alpha_slices();
  test_alpha_malformed();
  test_alpha_fields();
  test_alpha_frames();
  test_alpha_overrun();
  test_alpha_off();
  test_progressive_alpha_hashes();
  test_alpha_longest();
  test_field_scan();
  test_interlaced_geometry();
  test_interlaced_frames();
  test_field_order();
  test_interlaced_header();
  test_interlaced_alpha();
  test_interlaced_limits();
  test_field_checkerboard();
  test_proxy_geometry();
  test_proxy_picture();
  test_proxy_frames();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
