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

/* Placeholder until the integer transform is specified: orthonormal DCT-II
   in double precision, rounded and clipped to the coefficient range. */
void rsl_fdct(const int in[64], int out[64]) {
  double rows[64];
  int y, x, u, v;
  if (!basis_ready) make_basis();

  /* Transform rows */
  for (y = 0; y < 8; y++)
    for (u = 0; u < 8; u++) {
      double sum = 0.0;
      for (x = 0; x < 8; x++) sum += basis[u][x] * in[y * 8 + x];
      rows[y * 8 + u] = sum;
    }

  /* Transform columns and round */
  for (v = 0; v < 8; v++)
    for (u = 0; u < 8; u++) {
      double sum = 0.0;
      long value;
      for (y = 0; y < 8; y++) sum += basis[v][y] * rows[y * 8 + u];
      value = lround(sum);
      if (value > 16383) value = 16383;
      if (value < -16384) value = -16384;
      out[v * 8 + u] = (int)value;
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
