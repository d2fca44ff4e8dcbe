/* Forward and inverse transforms */
#include <math.h>

#include "rsl_internal.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

static double basis[8][8]; /* basis[u][x] = c(u) cos((2x+1) u pi / 16) */
static int basis_ready;

static void make_basis(void) {
  int u, x;
  for (u = 0; u < 8; u++)
    for (x = 0; x < 8; x++)
      basis[u][x] = (u == 0 ? sqrt(0.125) : 0.5) * cos((2 * x + 1) * u * M_PI / 16.0);
  basis_ready = 1;
}

/* Constants k1 to k7 of each pass, index 0 unused */
static const int64_t row_constants[8] = {0, 46880, 44160, 39744, 33799, 26556, 18292, 9326};
static const int64_t column_constants[8] = {0, 22032, 20754, 18678, 15884, 12480, 8596, 4382};

static void butterfly(const int64_t i[8], const int64_t k[8], int64_t o[8]) {
  int64_t s0 = i[0] + i[7], d0 = i[0] - i[7];
  int64_t s1 = i[1] + i[6], d1 = i[1] - i[6];
  int64_t s2 = i[2] + i[5], d2 = i[2] - i[5];
  int64_t s3 = i[3] + i[4], d3 = i[3] - i[4];
  int64_t p0 = s0 + s3, q0 = s0 - s3;
  int64_t p1 = s1 + s2, q1 = s1 - s2;
  o[0] = k[4] * (p0 + p1);
  o[4] = k[4] * (p0 - p1);
  o[2] = k[2] * q0 + k[6] * q1;
  o[6] = k[6] * q0 - k[2] * q1;
  o[1] = k[1] * d0 + k[3] * d1 + k[5] * d2 + k[7] * d3;
  o[3] = k[3] * d0 - k[7] * d1 - k[1] * d2 - k[5] * d3;
  o[5] = k[5] * d0 - k[1] * d1 + k[7] * d2 + k[3] * d3;
  o[7] = k[7] * d0 - k[5] * d1 + k[3] * d2 - k[1] * d3;
}

/* Arithmetic shift right, floor for negative values too */
static int64_t shift_floor(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + ((int64_t)1 << bits) - 1) >> bits);
}

void rsl_fdct(const int in[64], int out[64]) {
  int64_t line[8], sums[8], rows[64];
  int y, u, n;

  /* Row pass, 3 fraction bits */
  for (y = 0; y < 8; y++) {
    for (n = 0; n < 8; n++) line[n] = in[y * 8 + n];
    butterfly(line, row_constants, sums);
    for (u = 0; u < 8; u++) rows[y * 8 + u] = shift_floor(sums[u] + 4096, 13);
  }

  /* Column pass */
  for (u = 0; u < 8; u++) {
    for (n = 0; n < 8; n++) line[n] = rows[n * 8 + u];
    butterfly(line, column_constants, sums);
    for (n = 0; n < 8; n++) out[n * 8 + u] = (int)shift_floor(sums[n] + 262144, 19);
  }
}

/* Orthonormal DCT-II in double precision, for accuracy checks */
void rsl_fdct_double(const int in[64], double out[64]) {
  double rows[64];
  int y, x, u, v;
  if (!basis_ready) make_basis();
  for (y = 0; y < 8; y++)
    for (u = 0; u < 8; u++) {
      double sum = 0.0;
      for (x = 0; x < 8; x++) sum += basis[u][x] * in[y * 8 + x];
      rows[y * 8 + u] = sum;
    }
  for (v = 0; v < 8; v++)
    for (u = 0; u < 8; u++) {
      double sum = 0.0;
      for (y = 0; y < 8; y++) sum += basis[v][y] * rows[y * 8 + u];
      out[v * 8 + u] = sum;
    }
}

void rsl_idct_double(const double in[64], double out[64]) {
  double cols[64];
  int y, x, u, v;
  if (!basis_ready) make_basis();

  /* Invert columns */
  for (y = 0; y < 8; y++)
    for (u = 0; u < 8; u++) {
      double sum = 0.0;
      for (v = 0; v < 8; v++) sum += basis[v][y] * in[v * 8 + u];
      cols[y * 8 + u] = sum;
    }

  /* Invert rows */
  for (y = 0; y < 8; y++)
    for (x = 0; x < 8; x++) {
      double sum = 0.0;
      for (u = 0; u < 8; u++) sum += basis[u][x] * cols[y * 8 + u];
      out[y * 8 + x] = sum;
    }
}
