/* Alpha coder testbench pictures and expected slices */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "rsl_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 512
#define MAX_SAMPLES (256 * 8)
#define MAX_BYTES (RSL_ALPHA_MAX_BYTES_PER_MB * 8)

enum {
  KIND_NOISE = 0,
  KIND_OPAQUE = 1,
  KIND_TRANSPARENT = 2,
  KIND_MATTE = 3,
  KIND_LONGEST = 4,
  KIND_SMOOTH = 5,
  KIND_SPARSE = 6,
  KIND_HALF = 7,
  KIND_NO_END = 8,
  KIND_MIXED = 9,
  KIND_CHECKER = 10,
  KIND_LONG_RUNS = 11,
  KIND_RUN_STATES = 12,
  KIND_HALF_CHECKER = 13
};

enum {
  STAT_SLICES = 0,
  STAT_TOKENS = 1,
  STAT_TOKEN_ESCAPES = 2,
  STAT_END_RUNS = 3,
  STAT_END_ESCAPES = 4,
  STAT_LONGEST = 5,
  STAT_RUN_STATE = 6,
  STAT_VALUE_STATE = 7,
  STAT_NO_END_RUN = 8,
  STAT_ONLY_END_RUN = 9,
  STAT_MAX_BYTES = 10
};

typedef struct {
  int mbs;
  uint16_t samples[MAX_SAMPLES];
  uint8_t bytes[MAX_BYTES];
  uint32_t num_bytes;
  rsl_alpha_stats stats;
} slice_slot;

static slice_slot *slots;
static uint64_t rng_state;
static uint16_t *plane;
static int plane_width, plane_height, plane_depth;
static rsl_alpha_stats totals;
static uint32_t slices_checked, no_end_run, only_end_run, max_bytes;

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static int random_below(int n) { return n <= 1 ? 0 : (int)(next_random() % (uint32_t)n); }

static uint16_t *at(int x, int y) { return &plane[(size_t)y * (size_t)plane_width + (size_t)x]; }

/* Fill a rectangle of the picture, clipped to its edges */
static void fill_rect(int x0, int y0, int w, int h, int value) {
  for (int y = y0; y < y0 + h && y < plane_height; y++) {
    for (int x = x0; x < x0 + w && x < plane_width; x++) {
      if (x >= 0 && y >= 0) *at(x, y) = (uint16_t)value;
    }
  }
}

/* Hard-edged shapes at 0 and full range on a transparent or opaque ground */
static void fill_matte(int x0, int y0, int w, int h) {
  int full = (1 << plane_depth) - 1;
  int shapes = 1 + random_below(6);
  fill_rect(x0, y0, w, h, random_below(2) ? full : 0);
  for (int s = 0; s < shapes; s++) {
    int cx = x0 + random_below(w), cy = y0 + random_below(h);
    int r = 1 + random_below(24);
    int value = random_below(2) ? full : 0;
    for (int y = cy - r; y <= cy + r; y++) {
      for (int x = cx - r; x <= cx + r; x++) {
        if (x < x0 || y < y0 || x >= x0 + w || y >= y0 + h) continue;
        if (x >= plane_width || y >= plane_height) continue;
        if ((x - cx) * (x - cx) + (y - cy) * (y - cy) <= r * r) *at(x, y) = (uint16_t)value;
      }
    }
  }
}

/*
 * Steps of half the range, the longest codes: a checkerboard of 0 and
 * 2^(depth-1), or flat runs of random length between such steps
 */
static void fill_longest(int x0, int y0, int w, int h) {
  int half = 1 << (plane_depth - 1);
  int value = 0;
  int left = 0;
  int style = random_below(3);
  for (int y = y0; y < y0 + h && y < plane_height; y++) {
    for (int x = x0; x < x0 + w && x < plane_width; x++) {
      if (style == 0) {
        *at(x, y) = (uint16_t)(((x + y) & 1) ? half : 0);
        continue;
      }
      if (left == 0) {
        value ^= half;
        if (style == 1) left = 1 + random_below(4);
        else left = random_below(4) ? 1 + random_below(3) : 1 + random_below(300);
      }
      left--;
      *at(x, y) = (uint16_t)value;
    }
  }
}

/* Flat ground with isolated steps, spaced so that runs cross lines and macroblocks */
static void fill_sparse(int x0, int y0, int w, int h, int spacing) {
  int full = (1 << plane_depth) - 1;
  int ground = random_below(2) ? random_below(full + 1) : (random_below(2) ? full : 0);
  fill_rect(x0, y0, w, h, ground);
  for (int y = y0; y < y0 + h && y < plane_height; y++) {
    for (int x = x0; x < x0 + w && x < plane_width; x++) {
      if (random_below(spacing) == 0) *at(x, y) = (uint16_t)random_below(full + 1);
    }
  }
}

/*
 * Level changes that hold to the end of their line, in a picture as wide as
 * its slices, so that each change is one token after a chosen run. Runs of
 * 128 or more move the run chain from 0 to 4, 6 and 7. A slice of one
 * macroblock has room for runs of 65, 17 and 130, which reach state 6.
 */
static void fill_run_states(void) {
  static const int short_changes[] = {65, 83, 214};
  int full = (1 << plane_depth) - 1;
  int spacing = 130 + random_below(40);
  for (int y = 0; y < plane_height; y++) {
    int value = 1 << (plane_depth - 1);
    for (int x = 0; x < plane_width; x++) {
      int position = (x >> 4) * 256 + (y & 15) * 16 + (x & 15);
      int change = 0;
      if (plane_width <= 16) {
        for (int i = 0; i < 3; i++) change |= position == short_changes[i];
      } else {
        change = x > 0 && position % spacing == 0;
      }
      if (change) value = (value + 1 + random_below(full)) & full;
      *at(x, y) = (uint16_t)value;
    }
  }
}

/* Ramps with small noise, a soft matte */
static void fill_smooth(int x0, int y0, int w, int h) {
  int full = (1 << plane_depth) - 1;
  int base = random_below(full + 1);
  int dx = random_below(9) - 4, dy = random_below(9) - 4;
  int noise = random_below(4);
  for (int y = y0; y < y0 + h && y < plane_height; y++) {
    for (int x = x0; x < x0 + w && x < plane_width; x++) {
      int v = base + dx * (x - x0) + dy * (y - y0) + random_below(2 * noise + 1) - noise;
      *at(x, y) = (uint16_t)(v < 0 ? 0 : v > full ? full : v);
    }
  }
}

static void fill_region(int kind, int x0, int y0, int w, int h) {
  int full = (1 << plane_depth) - 1;
  switch (kind) {
    case KIND_OPAQUE: fill_rect(x0, y0, w, h, full); break;
    case KIND_TRANSPARENT: fill_rect(x0, y0, w, h, 0); break;
    case KIND_MATTE: fill_matte(x0, y0, w, h); break;
    case KIND_LONGEST: fill_longest(x0, y0, w, h); break;
    case KIND_SMOOTH: fill_smooth(x0, y0, w, h); break;
    case KIND_SPARSE: fill_sparse(x0, y0, w, h, 4 + random_below(400)); break;
    case KIND_LONG_RUNS: fill_sparse(x0, y0, w, h, 150 + random_below(400)); break;
    case KIND_HALF: fill_rect(x0, y0, w, h, 1 << (plane_depth - 1)); break;
    case KIND_RUN_STATES: fill_run_states(); break;
    case KIND_HALF_CHECKER:
      for (int y = y0; y < y0 + h && y < plane_height; y++) {
        for (int x = x0; x < x0 + w && x < plane_width; x++) {
          *at(x, y) = (uint16_t)(((x + y) & 1) << (plane_depth - 1));
        }
      }
      break;
    case KIND_CHECKER:
      for (int y = y0; y < y0 + h && y < plane_height; y++) {
        for (int x = x0; x < x0 + w && x < plane_width; x++) {
          *at(x, y) = (uint16_t)(((x + y) & 1) ? full : 0);
        }
      }
      break;
    default:
      for (int y = y0; y < y0 + h && y < plane_height; y++) {
        for (int x = x0; x < x0 + w && x < plane_width; x++) {
          *at(x, y) = (uint16_t)random_below(full + 1);
        }
      }
      break;
  }
}

/* Pick a kind for one tile of a mixed picture */
static int mixed_kind(void) {
  static const int kinds[] = {KIND_NOISE,  KIND_OPAQUE, KIND_TRANSPARENT, KIND_MATTE,
                              KIND_LONGEST, KIND_SMOOTH, KIND_SPARSE,     KIND_SPARSE,
                              KIND_MATTE,  KIND_HALF,   KIND_LONG_RUNS,   KIND_SMOOTH};
  return kinds[random_below((int)(sizeof(kinds) / sizeof(kinds[0])))];
}

void alpha_tb_init(int seed) {
  if (!slots) slots = (slice_slot *)calloc(SLOTS, sizeof(slice_slot));
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull);
  if (!rng_state) rng_state = 1;
}

int alpha_tb_random(int n) { return random_below(n); }

int alpha_tb_slots(void) { return SLOTS; }

/* Make a picture of one kind, or of mixed tiles of random size */
void alpha_tb_frame(int kind, int width, int height, int depth) {
  free(plane);
  plane = (uint16_t *)calloc((size_t)width * (size_t)height, sizeof(uint16_t));
  plane_width = width;
  plane_height = height;
  plane_depth = depth;
  if (kind != KIND_MIXED && kind != KIND_NO_END) {
    fill_region(kind, 0, 0, width, height);
  } else if (kind == KIND_MIXED) {
    int tile_w = 8 << random_below(4), tile_h = 8 << random_below(3);
    for (int y = 0; y < height; y += tile_h) {
      for (int x = 0; x < width; x += tile_w) fill_region(mixed_kind(), x, y, tile_w, tile_h);
    }
  } else {
    /* The last sample of every macroblock differs from its left neighbour, so
       a slice ends on a token */
    fill_region(KIND_SPARSE, 0, 0, width, height);
    for (int y = 15; y < height; y += 16) {
      for (int x = 15; x < width; x += 16) {
        *at(x, y) = (uint16_t)((*at(x - 1, y) + 1 + random_below(7)) & ((1 << depth) - 1));
      }
    }
  }

  /* Junk above the bit depth, which the gather must drop like the fetch */
  for (int i = 0; i < width * height; i++) {
    plane[i] |= (uint16_t)(random_below(16) << 12);
    if (depth == 10) plane[i] |= (uint16_t)(random_below(4) << 10);
  }
}

/* Gather and code one slice; returns alpha_bytes */
int alpha_tb_slice(int slice, int mb_x, int mb_y, int mbs) {
  slice_slot *s = &slots[slice % SLOTS];
  s->mbs = mbs;
  rsl_alpha_gather(plane, plane_width, plane_width, plane_height, plane_depth, mb_x, mb_y, mbs,
                   s->samples);
  memset(s->bytes, 0, sizeof(s->bytes));
  memset(&s->stats, 0, sizeof(s->stats));
  s->num_bytes = rsl_alpha_code_slice(s->samples, mbs, plane_depth, s->bytes, &s->stats);
  return (int)s->num_bytes;
}

int alpha_tb_sample(int slice, int index) { return slots[slice % SLOTS].samples[index]; }

int alpha_tb_byte(int slice, int index) { return slots[slice % SLOTS].bytes[index]; }

/* Count the code statistics of a slice that has been checked */
void alpha_tb_tally(int slice) {
  const rsl_alpha_stats *s = &slots[slice % SLOTS].stats;
  slices_checked++;
  totals.tokens += s->tokens;
  totals.token_escapes += s->token_escapes;
  totals.end_runs += s->end_runs;
  totals.end_escapes += s->end_escapes;
  if (s->longest_code > totals.longest_code) totals.longest_code = s->longest_code;
  for (int i = 0; i < 8; i++) {
    totals.run_states[i] += s->run_states[i];
    totals.value_states[i] += s->value_states[i];
  }
  if (s->end_runs == 0) no_end_run++;
  if (s->tokens == 0) only_end_run++;
  if (slots[slice % SLOTS].num_bytes > max_bytes) max_bytes = slots[slice % SLOTS].num_bytes;
}

int alpha_tb_stat(int which, int index) {
  switch (which) {
    case STAT_SLICES: return (int)slices_checked;
    case STAT_TOKENS: return (int)totals.tokens;
    case STAT_TOKEN_ESCAPES: return (int)totals.token_escapes;
    case STAT_END_RUNS: return (int)totals.end_runs;
    case STAT_END_ESCAPES: return (int)totals.end_escapes;
    case STAT_LONGEST: return (int)totals.longest_code;
    case STAT_RUN_STATE: return (int)totals.run_states[index & 7];
    case STAT_VALUE_STATE: return (int)totals.value_states[index & 7];
    case STAT_NO_END_RUN: return (int)no_end_run;
    case STAT_ONLY_END_RUN: return (int)only_end_run;
    case STAT_MAX_BYTES: return (int)max_bytes;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
