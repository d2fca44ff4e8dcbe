/* Forward DCT reference */

#include <stdint.h>

#include "rsl_fdct_ref.h"

/* Row constants, scale 2^16 times the row gain */
#define ROW_C4 33799
#define ROW_C1 46880
#define ROW_C2 44160
#define ROW_C3 39744
#define ROW_C5 26556
#define ROW_C6 18292
#define ROW_C7 9326

/* Column constants, scale 2^16 over the row gain */
#define COL_C4 15884
#define COL_C1 22032
#define COL_C2 20754
#define COL_C3 18678
#define COL_C5 12480
#define COL_C6 8596
#define COL_C7 4382

#define ROW_SHIFT 13
#define COL_SHIFT 19

struct rsl_fdct_consts {
  int64_t c4, c1, c2, c3, c5, c6, c7;
};

static const struct rsl_fdct_consts row_consts = {ROW_C4, ROW_C1, ROW_C2, ROW_C3,
                                                  ROW_C5, ROW_C6, ROW_C7};
static const struct rsl_fdct_consts col_consts = {COL_C4, COL_C1, COL_C2, COL_C3,
                                                  COL_C5, COL_C6, COL_C7};

/* Round half up, then floor shift */
static int64_t round_shift(int64_t value, int shift) {
  int64_t biased = value + ((int64_t)1 << (shift - 1));
  return biased >= 0 ? biased >> shift : -((-biased + ((int64_t)1 << shift) - 1) >> shift);
}

/* One 8-point pass with exact sums */
static void fdct8(const int64_t in[8], int64_t out[8], const struct rsl_fdct_consts *k) {
  int64_t s0 = in[0] + in[7], d0 = in[0] - in[7];
  int64_t s1 = in[1] + in[6], d1 = in[1] - in[6];
  int64_t s2 = in[2] + in[5], d2 = in[2] - in[5];
  int64_t s3 = in[3] + in[4], d3 = in[3] - in[4];

  int64_t p0 = s0 + s3, q0 = s0 - s3;
  int64_t p1 = s1 + s2, q1 = s1 - s2;

  out[0] = k->c4 * (p0 + p1);
  out[4] = k->c4 * (p0 - p1);
  out[2] = k->c2 * q0 + k->c6 * q1;
  out[6] = k->c6 * q0 - k->c2 * q1;

  out[1] = k->c1 * d0 + k->c3 * d1 + k->c5 * d2 + k->c7 * d3;
  out[3] = k->c3 * d0 - k->c7 * d1 - k->c1 * d2 - k->c5 * d3;
  out[5] = k->c5 * d0 - k->c1 * d1 + k->c7 * d2 + k->c3 * d3;
  out[7] = k->c7 * d0 - k->c5 * d1 + k->c3 * d2 - k->c1 * d3;
}

void rsl_fdct_ref(const int in[64], int out[64]) {
  int64_t line[8];
  int64_t sums[8];
  int64_t rows[8][8];

  /* Row pass */
  for (int y = 0; y < 8; y++) {
    for (int n = 0; n < 8; n++) {
      line[n] = in[y * 8 + n];
    }
    fdct8(line, sums, &row_consts);
    for (int u = 0; u < 8; u++) {
      rows[y][u] = round_shift(sums[u], ROW_SHIFT);
    }
  }

  /* Column pass */
  for (int u = 0; u < 8; u++) {
    for (int y = 0; y < 8; y++) {
      line[y] = rows[y][u];
    }
    fdct8(line, sums, &col_consts);
    for (int v = 0; v < 8; v++) {
      out[v * 8 + u] = (int)round_shift(sums[v], COL_SHIFT);
    }
  }
}
