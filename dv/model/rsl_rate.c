/* Frame rate control */
#include "rsl_internal.h"

void rsl_rate_init(rsl_rate_state *st, uint32_t target, uint32_t data_offset,
                   uint32_t num_slices) {
  /* Invalid descriptors never get here, so the dividend is not negative */
  st->base = num_slices ? ((int64_t)target - (int64_t)data_offset) / (int64_t)num_slices : 0;
  st->size_sum = 0;
  st->last_budget = 0;
  st->last_size = 0;
  st->slice = 0;
}

int64_t rsl_rate_budget(rsl_rate_state *st) {
  int64_t granted_before = st->last_budget > 0 ? st->last_budget : 0;
  int64_t remaining = ((int64_t)st->slice + 1) * st->base - st->size_sum - granted_before;
  int64_t budget;
  if (remaining <= st->base)
    budget = remaining;
  else
    budget = st->base + ((remaining - st->base) >> 1);
  st->last_budget = budget;
  return budget;
}

void rsl_rate_commit(rsl_rate_state *st, uint32_t size) {
  /* Slice j-1 joins the sum only once slice j is decided */
  if (st->slice > 0) st->size_sum += st->last_size;
  st->last_size = size;
  st->slice++;
}

int rsl_choose_scale(const uint32_t size_at[65], int64_t budget) {
  int coarse = 64;
  int s;

  /* Coarse pass */
  for (s = 8; s <= 64; s += 8)
    if ((int64_t)size_at[s] <= budget) {
      coarse = s;
      break;
    }

  /* Fine pass */
  for (s = coarse - 7; s <= coarse; s++)
    if ((int64_t)size_at[s] <= budget) return s;
  return coarse;
}

void rsl_rate_control(const uint32_t *sizes, uint32_t num_slices, uint32_t target,
                      uint32_t data_offset, uint8_t *scale_out, int64_t *budget_out) {
  rsl_rate_state st;
  uint32_t j;
  rsl_rate_init(&st, target, data_offset, num_slices);
  for (j = 0; j < num_slices; j++) {
    uint32_t size_at[65];
    int64_t budget = rsl_rate_budget(&st);
    int s;
    size_at[0] = 0;
    for (s = 1; s <= 64; s++) size_at[s] = sizes[(uint64_t)j * 64u + (uint64_t)(s - 1)];
    s = rsl_choose_scale(size_at, budget);
    if (scale_out) scale_out[j] = (uint8_t)s;
    if (budget_out) budget_out[j] = budget;
    rsl_rate_commit(&st, size_at[s]);
  }
}
