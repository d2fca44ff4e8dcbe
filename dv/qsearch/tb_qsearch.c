/* Synthetic slice size tables and the model's rate control */
#ifdef __cplusplus
extern "C" {
#endif

#include <stdint.h>
#include <stdlib.h>

#include "rsl_model.h"

enum { MODE_SMOOTH, MODE_BUMPY, MODE_OVERRUN, MODE_TINY, MODE_HALVES, MODE_MIXED, MODE_COUNT };
enum { ALPHA_OFF, ALPHA_RANDOM, ALPHA_SPIKY, ALPHA_HEAVY, ALPHA_MAX, ALPHA_COUNT };

static int table_mode;
static uint32_t table_seed;
static uint32_t table_slices;
static int alpha_mode;
static uint32_t alpha_limit;
static rsl_rate_state rate;
static uint32_t expect_next;
static int *expect_scale;
static int64_t *expect_budget;
static int *expect_top;

static uint32_t hash(uint32_t a, uint32_t b, uint32_t c) {
  uint32_t h = a * 0x9E3779B1u ^ (b + 0x7F4A7C15u) * 0x85EBCA77u ^ (c + 0x165667B1u) * 0xC2B2AE3Du;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  h *= 0x297A2D39u;
  h ^= h >> 15;
  return h;
}

static int slice_mode(uint32_t j) {
  if (table_mode == MODE_MIXED) return (int)(hash(table_seed, j, 99) % MODE_HALVES);
  if (table_mode == MODE_HALVES) return j < table_slices / 2 ? MODE_TINY : MODE_OVERRUN;
  return table_mode;
}

/* Luma or chroma bytes of slice j at scale s */
int tb_rate_part(int j, int s, int chroma) {
  uint32_t level = 100 + hash(table_seed, (uint32_t)j, 1) % 4000;
  int mode = slice_mode((uint32_t)j);
  int64_t bytes;
  switch (mode) {
    case MODE_TINY: bytes = 20 + (int64_t)(hash(table_seed, (uint32_t)j, 2) % 40); break;
    case MODE_OVERRUN: bytes = 4000 + (int64_t)(hash(table_seed, (uint32_t)j, 3) % 4000) - s; break;
    default:
      bytes = (int64_t)level * 64 / (s + 3);
      if (mode == MODE_BUMPY) bytes += (int64_t)(hash(table_seed, (uint32_t)j, (uint32_t)s) % 9);
      break;
  }
  if (chroma) bytes = bytes * (50 + (int64_t)(hash(table_seed, (uint32_t)j, 4) % 100)) / 100;
  if (bytes < 1) bytes = 1;
  if (bytes > (chroma ? 16384 : 8192)) bytes = chroma ? 16384 : 8192;
  return (int)bytes;
}

/* Alpha bytes of slice j, 1 to 1024 per macroblock, or 0 without alpha */
int tb_rate_alpha(int j) {
  uint32_t h = hash(table_seed, (uint32_t)j, 5);
  switch (alpha_mode) {
    case ALPHA_RANDOM: return (int)(1 + h % alpha_limit);
    case ALPHA_SPIKY: return (int)(h % 8 == 0 ? alpha_limit : 1 + (h >> 3) % 64);
    case ALPHA_HEAVY: return (int)(alpha_limit / 2 + h % (alpha_limit / 2 + 1));
    case ALPHA_MAX: return (int)alpha_limit;
    default: return 0;
  }
}

/* Whole slice size, with the longer header and the alpha bytes in a frame with alpha */
static uint32_t slice_bytes(uint32_t j, int s, int with_alpha) {
  uint32_t bytes = RSL_SLICE_HDR_BYTES + (uint32_t)tb_rate_part((int)j, s, 0) +
                   (uint32_t)tb_rate_part((int)j, s, 1);
  if (alpha_mode != ALPHA_OFF && with_alpha)
    bytes += RSL_ALPHA_HDR_BYTES + (uint32_t)tb_rate_alpha((int)j);
  return bytes;
}

void tb_rate_setup(int mode, int seed, int num_slices, int target, int data_offset) {
  table_mode = mode;
  table_seed = (uint32_t)seed;
  table_slices = (uint32_t)num_slices;
  free(expect_scale);
  free(expect_budget);
  free(expect_top);
  expect_scale = (int *)calloc((size_t)num_slices, sizeof(int));
  expect_budget = (int64_t *)calloc((size_t)num_slices, sizeof(int64_t));
  expect_top = (int *)calloc((size_t)num_slices, sizeof(int));
  rsl_rate_init(&rate, (uint32_t)target, (uint32_t)data_offset, (uint32_t)num_slices);
  expect_next = 0;
}

/* Alpha of the next frame, set before its table */
void tb_rate_alpha_setup(int mode, int slice_mbs) {
  alpha_mode = mode;
  alpha_limit = 1024u * (uint32_t)slice_mbs;
}

/* Frame byte target whose base budget sits near a slice's size at a scale */
int tb_rate_target(int num_slices, int data_offset, int scale, int with_alpha) {
  uint64_t total = 0;
  uint32_t j;
  for (j = 0; j < (uint32_t)num_slices; j++) total += slice_bytes(j, scale, with_alpha);
  total += (uint64_t)data_offset;
  return total > 0xFFFFFFFFu ? (int)0xFFFFFFFFu : (int)total;
}

/* Decisions of the model, made slice by slice as far as asked */
static void advance(uint32_t j) {
  while (expect_next <= j && expect_next < table_slices) {
    uint32_t size_at[65];
    int s, top = 64;
    int64_t budget = rsl_rate_budget(&rate);
    size_at[0] = 0;
    for (s = 1; s <= 64; s++) size_at[s] = slice_bytes(expect_next, s, 1);
    for (s = 8; s <= 64; s += 8)
      if ((int64_t)size_at[s] <= budget) {
        top = s;
        break;
      }
    s = rsl_choose_scale(size_at, budget);
    expect_scale[expect_next] = s;
    expect_budget[expect_next] = budget;
    expect_top[expect_next] = top;
    rsl_rate_commit(&rate, size_at[s]);
    expect_next++;
  }
}

int tb_rate_scale(int j) {
  if (j < 0 || (uint32_t)j >= table_slices) return 0;
  advance((uint32_t)j);
  return expect_scale[j];
}

long long tb_rate_budget(int j) {
  if (j < 0 || (uint32_t)j >= table_slices) return 0;
  advance((uint32_t)j);
  return (long long)expect_budget[j];
}

int tb_rate_top(int j) {
  if (j < 0 || (uint32_t)j >= table_slices) return 0;
  advance((uint32_t)j);
  return expect_top[j];
}

#ifdef __cplusplus
}
#endif
