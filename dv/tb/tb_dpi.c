/* Top-level testbench memory and model glue */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "rsl_model.h"
#include "rsl_venc_regs.h"

#define PAGE_BITS 16
#define PAGE_BYTES (1u << PAGE_BITS)
#define PAGE_BUCKETS 4096
#define MAX_JOBS 64
#define MAX_REPORTS 8

/* Sparse byte memory */

typedef struct page {
  uint64_t number;
  struct page *next;
  uint8_t bytes[PAGE_BYTES];
} page;

static page *page_table[PAGE_BUCKETS];
static page *page_last;

/* Fill never-written memory with a pattern that depends on the address, so
   a read outside the picture gives data that is unlikely to match. */
static uint8_t unwritten_byte(uint64_t address) {
  uint64_t h = address * 0x9E3779B97F4A7C15ull;
  return (uint8_t)(h >> 56);
}

static page *page_get(uint64_t address, int create) {
  uint64_t number = address >> PAGE_BITS;
  page *p;
  uint32_t bucket;
  uint32_t i;

  if (page_last && page_last->number == number) return page_last;
  bucket = (uint32_t)(number * 2654435761u) % PAGE_BUCKETS;
  for (p = page_table[bucket]; p; p = p->next) {
    if (p->number == number) {
      page_last = p;
      return p;
    }
  }
  if (!create) return NULL;
  p = (page *)malloc(sizeof(page));
  if (!p) {
    fprintf(stderr, "tb: out of memory for page 0x%llx\n", (unsigned long long)number);
    exit(2);
  }
  p->number = number;
  for (i = 0; i < PAGE_BYTES; i++) p->bytes[i] = unwritten_byte((number << PAGE_BITS) + i);
  p->next = page_table[bucket];
  page_table[bucket] = p;
  page_last = p;
  return p;
}

static uint8_t mem_get(uint64_t address) {
  page *p = page_get(address, 0);
  if (!p) return unwritten_byte(address);
  return p->bytes[address & (PAGE_BYTES - 1)];
}

static void mem_set(uint64_t address, uint8_t value) {
  page_get(address, 1)->bytes[address & (PAGE_BYTES - 1)] = value;
}

/* Writable regions and the write log */

typedef struct {
  uint64_t low, high; /* [low, high) */
  int job;
  uint32_t stride, line_bytes; /* with a stride, only the first line_bytes of each line */
} region;

static region regions[8 * MAX_JOBS];
static int region_count;
static int outside_reports;

static int address_writable(uint64_t address) {
  int i;
  for (i = 0; i < region_count; i++) {
    if (address < regions[i].low || address >= regions[i].high) continue;
    if (!regions[i].stride || (address - regions[i].low) % regions[i].stride < regions[i].line_bytes)
      return 1;
  }
  return 0;
}

static void region_add_lines(uint64_t low, uint64_t bytes, int job, uint32_t stride,
                             uint32_t line_bytes) {
  if (region_count >= 8 * MAX_JOBS) {
    fprintf(stderr, "tb: too many writable regions\n");
    exit(2);
  }
  regions[region_count].low = low;
  regions[region_count].high = low + bytes;
  regions[region_count].job = job;
  regions[region_count].stride = stride;
  regions[region_count].line_bytes = line_bytes;
  region_count++;
}

static void region_add(uint64_t low, uint64_t bytes, int job) { region_add_lines(low, bytes, job, 0, 0); }

static void region_remove_job(int job) {
  int i, j = 0;
  for (i = 0; i < region_count; i++) {
    if (regions[i].job != job) regions[j++] = regions[i];
  }
  region_count = j;
}

/* Frame jobs */

/* Proxy picture and proxy frame of a job */
typedef struct {
  int enabled;
  rsl_params params;
  rsl_geometry geometry;
  uint64_t plane_addr[4];
  uint32_t stride[4]; /* bytes, alpha at the luma stride */
  int plane_width[4];
  uint16_t *plane[4]; /* expected proxy picture */
  uint64_t out_addr;
  uint64_t index_addr;
} tb_proxy;

/* Planes Y, Cb, Cr and alpha; the alpha plane exists only with params.alpha */
typedef struct {
  int used;
  rsl_params params;
  rsl_geometry geometry;
  uint64_t plane_addr[4];
  uint32_t stride[4]; /* bytes */
  int plane_width[4];
  uint16_t *plane[4];
  uint64_t out_addr;
  uint64_t index_addr;
  int have_buffers;
  int submitted;
  int canary;
  tb_proxy proxy;
} tb_job;

static tb_job jobs[MAX_JOBS];
static uint64_t next_address = 0x00FFFFC000ull;
static uint32_t rng_state = 1;
static int build_max_width = 8192;
static int build_max_slice_mbs = 8;
static int smaller_fit_stat = 1;

/* Plane placement and read beat in bytes, both 64 on the three-lane build */
static uint32_t plane_align = RSL_ALIGN;
static uint32_t read_unit = 32u;

/* Middle-rate fill, summed over the run */
static double fill_sum;
static uint32_t fill_slices;
static uint32_t fill_left_out;

static uint32_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static uint64_t allocate(uint64_t bytes) {
  uint64_t address;
  next_address += plane_align * (rng_next() % 128u);
  address = next_address;
  next_address = (address + bytes + plane_align - 1u) & ~(uint64_t)(plane_align - 1u);
  return address;
}

/* Allocate from address on, for example below 4 GB so that every high address word is zero */
void tb_mem_next(long long address) { next_address = (uint64_t)address; }

static uint32_t align_plane(uint32_t bytes) { return (bytes + plane_align - 1u) & ~(plane_align - 1u); }

static uint64_t round_read(uint64_t bytes) { return (bytes + read_unit - 1u) / read_unit * read_unit; }

static tb_job *job_get(int id) {
  if (id < 0 || id >= MAX_JOBS || !jobs[id].used) {
    fprintf(stderr, "tb: bad job %d\n", id);
    exit(2);
  }
  return &jobs[id];
}

/* Model sizes of one slice at every scale, kept for the last slice asked */
static int sizes_job = -1;
static uint32_t sizes_slice;
static uint32_t sizes_at[65];

static void sizes_forget(int id) {
  if (id == sizes_job) sizes_job = -1;
}

void tb_setup(int seed, int max_width, int max_slice_mbs, int stat) {
  rng_state = 0x2545F491u ^ (uint32_t)seed * 0x9E3779B9u;
  if (rng_state == 0) rng_state = 1;
  build_max_width = max_width;
  build_max_slice_mbs = max_slice_mbs;
  smaller_fit_stat = stat;
}

/* Place planes and count reads for the build's lane count */
void tb_setup_lanes(int lanes) {
  plane_align = lanes == 3 ? RSL_ALIGN_THREE_LANE : RSL_ALIGN;
  read_unit = lanes == 3 ? 64u : 32u;
}

int tb_job_create(int width, int height, int chroma444, int bit_depth, int slice_mbs) {
  int id, c;
  tb_job *job;

  for (id = 0; id < MAX_JOBS; id++) {
    if (!jobs[id].used) break;
  }
  if (id == MAX_JOBS) {
    fprintf(stderr, "tb: too many jobs\n");
    exit(2);
  }
  job = &jobs[id];
  memset(job, 0, sizeof(*job));
  job->used = 1;
  job->params.width = width;
  job->params.height = height;
  job->params.chroma444 = chroma444;
  job->params.bit_depth = bit_depth;
  job->params.slice_mbs = slice_mbs;
  for (c = 0; c < 64; c++) {
    int u = c & 7, v = c >> 3;
    job->params.matrix_y[c] = (uint8_t)(1 + ((u + v) >> 1));
    job->params.matrix_c[c] = (uint8_t)(1 + ((u + v) >> 1));
  }
  rsl_frame_geometry(width, height, slice_mbs, &job->geometry);

  /* Place planes with padded strides, some lines crossing 4 KB and 4 GB */
  job->plane_width[0] = width;
  job->plane_width[1] = chroma444 ? width : (width + 1) / 2;
  job->plane_width[2] = job->plane_width[1];
  for (c = 0; c < 3; c++) {
    uint32_t line = (uint32_t)job->plane_width[c] * 2u;
    uint32_t pad = plane_align * (rng_next() % 3u);
    uint64_t bytes;
    if (c == 2) {
      job->stride[2] = job->stride[1];
    } else {
      job->stride[c] = align_plane(line) + pad;
    }
    bytes = (uint64_t)job->stride[c] * (uint64_t)height;
    job->plane_addr[c] = allocate(bytes);
    job->plane[c] = (uint16_t *)calloc((size_t)job->plane_width[c] * (size_t)height, 2);
    if (!job->plane[c]) {
      fprintf(stderr, "tb: out of memory for a plane\n");
      exit(2);
    }
  }
  return id;
}

/*
 * Code a job as an interlaced frame. Call it before tb_job_buffers, which
 * sizes the index table from the slice count.
 */
void tb_job_fields(int id, int interlaced, int bottom_first) {
  tb_job *job = job_get(id);
  sizes_forget(id);
  job->params.interlaced = interlaced;
  job->params.bottom_first = interlaced ? bottom_first : 0;
  rsl_frame_geometry_ex(job->params.width, job->params.height, job->params.slice_mbs, interlaced,
                        job->params.bottom_first, &job->geometry);
}

/* Picture sources */

static int load_clip(tb_job *job, const char *path) {
  FILE *file = fopen(path, "rb");
  int c;
  if (!file) {
    fprintf(stderr, "tb: clip %s is missing\n", path);
    return -1;
  }
  for (c = 0; c < 3; c++) {
    size_t count = (size_t)job->plane_width[c] * (size_t)job->params.height;
    if (fread(job->plane[c], 2, count, file) != count) {
      fprintf(stderr, "tb: clip %s is too short\n", path);
      fclose(file);
      return -1;
    }
  }
  fclose(file);
  return 0;
}

static void make_pattern(tb_job *job, const char *kind, uint32_t seed) {
  int c, x, y;
  int depth = job->params.bit_depth;
  uint32_t top = (1u << depth) - 1u;
  uint32_t saved = rng_state;
  uint32_t amplitude;

  rng_state = seed * 0x2C1B3C6Du + 0x297A2D39u;
  if (rng_state == 0) rng_state = 1;

  /* Draw the low-noise amplitude once a picture */
  amplitude = !strcmp(kind, "lownoise") ? 4u + rng_next() % (top / 16u) : 0u;
  for (c = 0; c < 3; c++) {
    int pw = job->plane_width[c];
    for (y = 0; y < job->params.height; y++) {
      for (x = 0; x < pw; x++) {
        uint32_t value;
        if (!strcmp(kind, "gray")) {
          value = 1u << (depth - 1);
        } else if (!strcmp(kind, "random")) {
          value = rng_next() & top;
        } else if (!strcmp(kind, "flatnoise")) {
          /* Noise of a quarter of full range, so the bottom half can fit its budget */
          value = (y < job->params.height / 2) ? (1u << (depth - 1)) + 37u
                                               : (3u << (depth - 3)) + (rng_next() & (top >> 2));
        } else if (!strcmp(kind, "checker")) {
          value = ((x ^ y) & 1) ? top : 0;
        } else if (!strcmp(kind, "fieldchecker")) {
          /* A checkerboard within each field, where the frame pattern gives stripes */
          value = ((x + y / 2) & 1) ? top : 0;
        } else if (!strcmp(kind, "fieldstripes")) {
          /* Lines of each field alternate, the highest vertical frequency of a field */
          value = ((y / 2) & 1) ? top : 0;
        } else if (!strcmp(kind, "columns")) {
          value = (x & 1) ? top : 0;
        } else if (!strcmp(kind, "lownoise")) {
          value = (1u << (depth - 1)) - amplitude + rng_next() % (2u * amplitude + 1u);
        } else if (!strcmp(kind, "ramp")) {
          value = ((uint32_t)(x * 7 + y * 3 + c * 100)) & top;
        } else {
          value = (uint32_t)(((x >> 3) ^ (y >> 2)) * 97u + c * 31u) & top;
        }
        job->plane[c][(size_t)y * pw + x] = (uint16_t)value;
      }
    }
  }
  rng_state = saved;
}

/* Put a plane in memory with junk in the line padding and the unused high
   bits of every container, which the format says are ignored. */
static void store_plane(tb_job *job, int c) {
  int x, y;
  int pw = job->plane_width[c];
  uint16_t junk_mask = (uint16_t)~((1u << job->params.bit_depth) - 1u);
  for (y = 0; y < job->params.height; y++) {
    uint64_t line = job->plane_addr[c] + (uint64_t)y * job->stride[c];
    uint32_t b;
    for (x = 0; x < pw; x++) {
      uint16_t v = job->plane[c][(size_t)y * pw + x];
      v = (uint16_t)(v | (rng_next() & junk_mask));
      mem_set(line + 2u * x, (uint8_t)v);
      mem_set(line + 2u * x + 1u, (uint8_t)(v >> 8));
    }
    for (b = 2u * pw; b < job->stride[c]; b++) mem_set(line + b, (uint8_t)rng_next());
  }
}

static void store_picture(tb_job *job) {
  int c;
  for (c = 0; c < 3; c++) store_plane(job, c);
}

/*
 * Move plane c (0 Y, 1 Cb, 2 Cr, 3 alpha) to a new stride, or keep it with
 * stride 0, at offset bytes past a fresh allocation, and store it again.
 * Cb and Cr share C_STRIDE, so move both when you change it.
 */
void tb_job_place(int id, int c, int stride, int offset) {
  tb_job *job = job_get(id);
  if (stride > 0) job->stride[c] = (uint32_t)stride;
  job->plane_addr[c] =
      allocate((uint64_t)job->stride[c] * (uint64_t)job->params.height + (uint64_t)offset) +
      (uint64_t)offset;
  store_plane(job, c);
}

int tb_job_picture(int id, const char *kind, const char *path, int seed) {
  tb_job *job = job_get(id);
  sizes_forget(id);
  if (!strcmp(kind, "clip")) {
    if (load_clip(job, path)) return -1;
  } else {
    make_pattern(job, kind, (uint32_t)seed);
  }
  store_picture(job);
  return 0;
}

/* Alpha samples of one kind at one position */
static uint32_t alpha_sample(const tb_job *job, const char *kind, int x, int y) {
  int depth = job->params.bit_depth;
  uint32_t top = (1u << depth) - 1u;
  uint32_t half = 1u << (depth - 1);
  int width = job->params.width, height = job->params.height;

  if (!strcmp(kind, "luma")) return job->plane[0][(size_t)y * width + x] & top;
  if (!strcmp(kind, "opaque")) return top;
  if (!strcmp(kind, "transparent")) return 0;
  if (!strcmp(kind, "noise")) return rng_next() & top;
  if (!strcmp(kind, "ramp")) return (uint32_t)(x * 5 + y * 11) & top;
  if (!strcmp(kind, "matte")) {
    /* Opaque disc and diagonal band on a transparent ground, with no soft edge */
    int dx = 2 * x - width, dy = 2 * y - height;
    int radius = (width < height ? width : height) * 2 / 3;
    int band = (x + 2 * y) % 37 < 9;
    return (dx * dx + dy * dy < radius * radius || band) ? top : 0;
  }
  if (!strcmp(kind, "longest")) {
    /* Checkerboard of 0 and half range, every sample half the range from its prediction */
    return ((x ^ y) & 1) ? half : 0;
  }
  if (!strcmp(kind, "runs")) {
    /* In each macroblock line a flat run of 0 to 7 samples that grows line by
       line, then 0 and half range in turn, so each run ends in a half-range step */
    int column = x & 15;
    int run = ((y & 15) + (x >> 4)) & 7;
    if (column < run) return 0;
    return ((column - run) & 1) ? 0 : half;
  }
  return (uint32_t)(((x >> 2) ^ (y >> 3)) * 53u) & top;
}

/*
 * Give a job an alpha plane of a kind, at ALPHA_STRIDE of 2W rounded up to
 * the plane alignment plus pad_units more (a random 0 to 2 when negative).
 */
int tb_job_alpha(int id, const char *kind, int seed, int pad_units) {
  tb_job *job = job_get(id);
  int x, y;
  int width = job->params.width, height = job->params.height;
  uint32_t line = (uint32_t)width * 2u;
  uint32_t saved = rng_state;
  uint32_t pad = plane_align * (pad_units < 0 ? rng_next() % 3u : (uint32_t)pad_units);

  sizes_forget(id);
  free(job->plane[3]);
  job->plane_width[3] = width;
  job->stride[3] = align_plane(line) + pad;
  job->plane_addr[3] = allocate((uint64_t)job->stride[3] * (uint64_t)height);
  job->plane[3] = (uint16_t *)calloc((size_t)width * (size_t)height, 2);
  if (!job->plane[3]) {
    fprintf(stderr, "tb: out of memory for an alpha plane\n");
    exit(2);
  }
  rng_state = (uint32_t)seed * 0x2C1B3C6Du + 0x6A09E667u;
  if (rng_state == 0) rng_state = 1;
  for (y = 0; y < height; y++) {
    for (x = 0; x < width; x++) {
      job->plane[3][(size_t)y * width + x] = (uint16_t)alpha_sample(job, kind, x, y);
    }
  }
  rng_state = saved;
  store_plane(job, 3);
  job->params.alpha = 1;
  return 0;
}

/* Output buffer and index table, poisoned so that unwritten bytes show */
void tb_job_buffers(int id, int target, int out_size) {
  tb_job *job = job_get(id);
  uint64_t i;
  uint64_t index_bytes = 4ull * job->geometry.num_slices;
  job->params.target = (uint32_t)target;
  job->params.out_size = (uint32_t)out_size;
  job->out_addr = allocate((uint32_t)out_size);
  job->index_addr = allocate(index_bytes);
  for (i = 0; i < (uint32_t)out_size; i++) mem_set(job->out_addr + i, 0xA5);
  for (i = 0; i < index_bytes; i++) mem_set(job->index_addr + i, 0x5A);
  job->have_buffers = 1;
}

/*
 * Put a canary word right after the last index-table entry, and keep later
 * allocations clear of it, so that a write past the table shows.
 */
#define CANARY_WORD 0xC0DEFACEu

static uint64_t canary_addr(const tb_job *job) {
  return job->index_addr + 4ull * job->geometry.num_slices;
}

void tb_job_canary(int id) {
  tb_job *job = job_get(id);
  uint64_t a = canary_addr(job);
  int i;
  if (next_address < a + 4u) next_address = (a + 4u + plane_align - 1u) & ~(uint64_t)(plane_align - 1u);
  for (i = 0; i < 4; i++) mem_set(a + (uint64_t)i, (uint8_t)(CANARY_WORD >> (8 * i)));
  job->canary = 1;
}

static int check_canary(const tb_job *job, const char *label) {
  uint64_t a = canary_addr(job);
  uint32_t seen = (uint32_t)mem_get(a) | (uint32_t)mem_get(a + 1) << 8 |
                  (uint32_t)mem_get(a + 2) << 16 | (uint32_t)mem_get(a + 3) << 24;
  if (seen != CANARY_WORD) {
    printf("  FAIL %scanary word after index entry %u: 0x%08x, expected 0x%08x\n", label,
           job->geometry.num_slices - 1u, seen, CANARY_WORD);
    return 1;
  }
  printf("  %scanary word after index entry %u untouched\n", label, job->geometry.num_slices - 1u);
  return 0;
}

void tb_job_set_matrix(int id, int chroma, int entry, int value) {
  tb_job *job = job_get(id);
  if (chroma) {
    job->params.matrix_c[entry & 63] = (uint8_t)value;
  } else {
    job->params.matrix_y[entry & 63] = (uint8_t)value;
  }
}

int tb_job_matrix_word(int id, int chroma, int word) {
  tb_job *job = job_get(id);
  const uint8_t *m = chroma ? job->params.matrix_c : job->params.matrix_y;
  int n = (word & 15) * 4;
  return (int)((uint32_t)m[n] | (uint32_t)m[n + 1] << 8 | (uint32_t)m[n + 2] << 16 |
               (uint32_t)m[n + 3] << 24);
}

/*
 * Addresses: 0 Y, 1 Cb, 2 Cr, 3 output, 4 index table, 5 alpha, and for a
 * proxy job 6 PROXY_Y, 7 PROXY_CB, 8 PROXY_CR, 9 PROXY_ALPHA, 10 PROXY_OUT,
 * 11 PROXY_INDEX
 */
long long tb_job_addr(int id, int which) {
  tb_job *job = job_get(id);
  switch (which) {
    case 6:
    case 7:
    case 8:
    case 9:
      return (long long)job->proxy.plane_addr[which - 6];
    case 10:
      return (long long)job->proxy.out_addr;
    case 11:
      return (long long)job->proxy.index_addr;
    case 0:
    case 1:
    case 2:
      return (long long)job->plane_addr[which];
    case 3:
      return (long long)job->out_addr;
    case 5:
      return (long long)job->plane_addr[3];
    default:
      return (long long)job->index_addr;
  }
}

/*
 * Descriptor fields: 0 W, 1 H, 2 chroma444, 3 bit depth, 4 slice_mbs, 5
 * target, 6 output size, 7 alpha, 8 interlaced, 9 bottom first, 10 n0, and
 * for the proxy 11 FORMAT bit 27, 12 PROXY_OUT_SIZE, 13 PROXY_TARGET, 14
 * W_p, 15 H_p, 16 proxy num_slices, 17 proxy data_offset, 18 proxy n0
 */
int tb_job_param(int id, int which) {
  tb_job *job = job_get(id);
  switch (which) {
    case 11:
      return job->proxy.enabled;
    case 12:
      return (int)job->proxy.params.out_size;
    case 13:
      return (int)job->proxy.params.target;
    case 14:
      return job->proxy.params.width;
    case 15:
      return job->proxy.params.height;
    case 16:
      return (int)job->proxy.geometry.num_slices;
    case 17:
      return (int)job->proxy.geometry.data_offset;
    case 18:
      return (int)job->proxy.geometry.first_slices;
    case 0:
      return job->params.width;
    case 1:
      return job->params.height;
    case 2:
      return job->params.chroma444;
    case 3:
      return job->params.bit_depth;
    case 4:
      return job->params.slice_mbs;
    case 5:
      return (int)job->params.target;
    case 7:
      return job->params.alpha;
    case 8:
      return job->params.interlaced;
    case 9:
      return job->params.bottom_first;
    case 10:
      return (int)job->geometry.first_slices;
    default:
      return (int)job->params.out_size;
  }
}

/* Line pitch of luma (0), chroma (1), alpha (2), PROXY_Y_STRIDE (3) or PROXY_C_STRIDE (4) */
int tb_job_stride(int id, int which) {
  tb_job *job = job_get(id);
  if (which == 3) return (int)job->proxy.stride[0];
  if (which == 4) return (int)job->proxy.stride[1];
  return (int)job->stride[which >= 2 ? 3 : which ? 1 : 0];
}

int tb_data_offset(int width, int height, int slice_mbs) {
  rsl_geometry g;
  rsl_frame_geometry(width, height, slice_mbs, &g);
  return (int)g.data_offset;
}

int tb_num_slices(int width, int height, int slice_mbs) {
  rsl_geometry g;
  rsl_frame_geometry(width, height, slice_mbs, &g);
  return (int)g.num_slices;
}

/*
 * Geometry of an interlaced frame (field_mode 1 top first, 2 bottom first)
 * or a progressive one (0): which 0 gives num_slices, 1 data_offset, 2 the
 * slices of the first coded field
 */
int tb_field_geometry(int width, int height, int slice_mbs, int field_mode, int which) {
  rsl_geometry g;
  rsl_frame_geometry_ex(width, height, slice_mbs, field_mode != 0, field_mode == 2, &g);
  switch (which) {
    case 0:
      return (int)g.num_slices;
    case 1:
      return (int)g.data_offset;
    default:
      return (int)g.first_slices;
  }
}

/* data_offset by the register header's formulas, which software sizes its buffers from */
int tb_header_data_offset(int width, int height, int slice_mbs, int interlaced) {
  return (int)rsl_data_offset(
      rsl_num_slices((unsigned)width, (unsigned)height, (unsigned)slice_mbs, interlaced));
}

int tb_job_data_offset(int id) { return (int)job_get(id)->geometry.data_offset; }
int tb_job_num_slices(int id) { return (int)job_get(id)->geometry.num_slices; }

/* Macroblocks of a frame, which an interlaced frame counts field by field */
static int job_mbs(const tb_job *job) {
  const rsl_geometry *g = &job->geometry;
  if (job->params.interlaced) return g->mb_cols * (g->mb_rows_first + g->mb_rows_second);
  return g->mb_cols * g->mb_rows;
}

int tb_job_mbs(int id) { return job_mbs(job_get(id)); }

int tb_job_blocks(int id) {
  tb_job *job = job_get(id);
  int mbs = job_mbs(job);
  return mbs * (job->params.chroma444 ? 12 : 8);
}

/* Read units the picture spans in memory, for choosing error points. A unit
   is 32 bytes, or the 64-byte read beat on the three-lane build. */
int tb_job_read_beats(int id) {
  tb_job *job = job_get(id);
  uint64_t bytes = 0;
  int c;
  for (c = 0; c < (job->params.alpha ? 4 : 3); c++) {
    bytes += round_read((uint64_t)job->plane_width[c] * 2u) * (uint64_t)job->params.height;
  }
  return (int)(bytes / read_unit);
}

/* Read units of the alpha plane's samples, 0 without alpha */
int tb_job_alpha_beats(int id) {
  tb_job *job = job_get(id);
  if (!job->params.alpha) return 0;
  return (int)(round_read((uint64_t)job->plane_width[3] * 2u) * (uint64_t)job->params.height /
               read_unit);
}

void tb_job_submitted(int id) {
  tb_job *job = job_get(id);
  const tb_proxy *proxy = &job->proxy;
  int c;
  if (job->have_buffers && !job->submitted) {
    region_add(job->out_addr, job->params.out_size, id);
    region_add(job->index_addr, 4ull * job->geometry.num_slices, id);
  }

  /* Proxy buffers, and the sample bytes of each proxy line */
  if (proxy->enabled && !job->submitted) {
    region_add(proxy->out_addr, proxy->params.out_size, id);
    region_add(proxy->index_addr, 4ull * proxy->geometry.num_slices, id);
    for (c = 0; c < (job->params.alpha ? 4 : 3); c++) {
      region_add_lines(proxy->plane_addr[c],
                       (uint64_t)proxy->stride[c] * (uint64_t)proxy->params.height, id,
                       proxy->stride[c], 2u * (uint32_t)proxy->plane_width[c]);
    }
  }
  job->submitted = 1;
}

void tb_job_free(int id) {
  tb_job *job = job_get(id);
  int c;
  region_remove_job(id);
  sizes_forget(id);
  for (c = 0; c < 4; c++) free(job->plane[c]);
  for (c = 0; c < 4; c++) free(job->proxy.plane[c]);
  memset(job, 0, sizeof(*job));
}

/* Memory ports of the AXI models */

void tb_mem_read(long long address, int bytes, svBitVecVal *data) {
  int i;
  for (i = 0; i < bytes / 4; i++) data[i] = 0;
  for (i = 0; i < bytes; i++) {
    data[i / 4] |= (svBitVecVal)mem_get((uint64_t)address + (uint64_t)i) << (8 * (i % 4));
  }
}

int tb_mem_write(long long address, int bytes, const svBitVecVal *data, const svBitVecVal *strobe) {
  int i;
  int outside = 0;
  for (i = 0; i < bytes; i++) {
    uint64_t a = (uint64_t)address + (uint64_t)i;
    if (!((strobe[i / 32] >> (i % 32)) & 1u)) continue;
    if (!address_writable(a)) {
      outside++;
      if (outside_reports < MAX_REPORTS) {
        outside_reports++;
        printf("tb: write outside every output buffer and index table at 0x%010llx\n",
               (unsigned long long)a);
      }
    }
    mem_set(a, (uint8_t)(data[i / 4] >> (8 * (i % 4))));
  }
  return outside;
}

/* Comparison against the reference model */

static void describe_offset(const rsl_result *r, int alpha_frame, uint32_t offset, char *text,
                            size_t size) {
  uint32_t j;
  if (offset < RSL_FRAME_HDR_BYTES) {
    snprintf(text, size, "frame header byte %u", offset);
    return;
  }
  if (offset < r->data_offset) {
    uint32_t entry = (offset - RSL_FRAME_HDR_BYTES) / 2;
    if (entry < r->num_slices) {
      snprintf(text, size, "slice table entry %u", entry);
    } else {
      snprintf(text, size, "slice table padding");
    }
    return;
  }
  for (j = 0; j < r->num_slices; j++) {
    if (offset < r->index[j] + r->size[j]) {
      uint32_t in_slice = offset - r->index[j];
      uint32_t alpha = r->alpha_bytes ? r->alpha_bytes[j] : 0;
      uint32_t header = RSL_SLICE_HDR_BYTES + (alpha_frame ? RSL_ALPHA_HDR_BYTES : 0);
      const char *part = in_slice < header                      ? "header"
                         : in_slice < header + r->luma_bytes[j] ? "luma"
                         : in_slice < r->size[j] - alpha        ? "chroma"
                                                                : "alpha";
      snprintf(text, size, "slice %u (scale %u) byte %u, %s", j, r->scale[j], in_slice, part);
      return;
    }
  }
  snprintf(text, size, "past the frame");
}

static void picture_view(const tb_job *job, rsl_picture *pic) {
  int c;
  memset(pic, 0, sizeof(*pic));
  for (c = 0; c < (job->params.alpha ? 4 : 3); c++) {
    pic->plane[c] = job->plane[c];
    pic->stride[c] = job->plane_width[c];
  }
}

/* Model frame size with an unbounded buffer, for sizing overflow tests */
int tb_job_model_bytes(int id) {
  tb_job *job = job_get(id);
  rsl_params params = job->params;
  rsl_picture pic;
  rsl_result r;
  uint32_t bytes = 0;
  picture_view(job, &pic);
  memset(&r, 0, sizeof(r));
  params.out_size = 0xFFFFFFFFu;
  if (rsl_encode_ex(&params, &pic, build_max_width, build_max_slice_mbs, 0, &r) == RSL_OK) {
    bytes = r.frame_bytes;
  }
  rsl_result_free(&r);
  return (int)bytes;
}

static void report_fill(const rsl_result *r, int middle_rate) {
  double sum = 0.0;
  uint32_t counted = 0, left_out = 0, overruns = 0, j;
  for (j = 0; j < r->num_slices; j++) {
    if (r->size[j] > r->budget[j]) overruns++;
    if (r->budget[j] > 0 && r->scale[j] > 1) {
      double f = (double)r->size[j] / (double)r->budget[j];
      sum += f < 1.0 ? f : 1.0;
      counted++;
    } else {
      left_out++;
    }
  }
  if (counted) {
    printf("  model: mean slice fill %.2f%% over %u slices (%u left out), %u over budget\n",
           100.0 * sum / counted, counted, left_out, overruns);
  } else {
    printf("  model: no slice counts towards the fill (%u left out), %u over budget\n", left_out,
           overruns);
  }
  if (smaller_fit_stat && r->smaller_fit_valid) {
    printf("  model: a smaller scale also fits in %u of %u slices\n", r->smaller_fit,
           r->num_slices);
  }
  if (middle_rate) {
    fill_sum += sum;
    fill_slices += counted;
    fill_left_out += left_out;
  }
}

/* Slices above budget in the model's run, for the rate tests */
static uint32_t last_overruns;
static uint32_t last_frame_bytes;
static int last_smaller_fit = -1;
int tb_last_overruns(void) { return (int)last_overruns; }
int tb_last_frame_bytes(void) { return (int)last_frame_bytes; }
/* Slices where the model finds a smaller fitting scale, -1 when not computed */
int tb_last_smaller_fit(void) { return last_smaller_fit; }

/* Alpha figures of the model's last run */
static uint32_t last_alpha_max;   /* largest alpha data of a slice */
static uint32_t last_slice_max;   /* largest slice, header included */
static uint32_t last_alpha_over;  /* slices whose header and alpha alone exceed B(j) */
static uint32_t last_scale64;     /* slices coded at scale 64 */
static uint32_t last_narrow_mbs;  /* macroblocks of the narrowest slice */
int tb_last_alpha_max(void) { return (int)last_alpha_max; }
int tb_last_slice_max(void) { return (int)last_slice_max; }
int tb_last_alpha_over(void) { return (int)last_alpha_over; }
int tb_last_scale64(void) { return (int)last_scale64; }
int tb_last_narrow_mbs(void) { return (int)last_narrow_mbs; }

static void alpha_figures(const tb_job *job, const rsl_result *r) {
  uint32_t j;
  int alpha_header = RSL_SLICE_HDR_BYTES + RSL_ALPHA_HDR_BYTES;
  const rsl_geometry *g = &job->geometry;
  last_alpha_max = 0;
  last_slice_max = 0;
  last_alpha_over = 0;
  last_scale64 = 0;
  last_narrow_mbs = (uint32_t)job->params.slice_mbs;
  for (j = 0; j < r->num_slices; j++) {
    uint32_t alpha = r->alpha_bytes ? r->alpha_bytes[j] : 0;
    int column = (int)(j % (uint32_t)g->slices_per_row) * job->params.slice_mbs;
    int mbs = g->mb_cols - column < job->params.slice_mbs ? g->mb_cols - column
                                                           : job->params.slice_mbs;
    if ((uint32_t)mbs < last_narrow_mbs) last_narrow_mbs = (uint32_t)mbs;
    if (alpha > last_alpha_max) last_alpha_max = alpha;
    if (r->size[j] > last_slice_max) last_slice_max = r->size[j];
    if (job->params.alpha && (int64_t)(alpha_header + alpha) > r->budget[j]) last_alpha_over++;
    if (r->scale[j] == RSL_NUM_SCALES) last_scale64++;
  }
}

/* Decode the frame as written and compare its alpha plane with the source */
static int check_alpha_decode(const tb_job *job, uint32_t bytes) {
  uint8_t *frame = (uint8_t *)malloc(bytes ? bytes : 1u);
  uint16_t *plane[4] = {NULL, NULL, NULL, NULL};
  int stride[4];
  rsl_header h;
  int width = job->params.width, height = job->params.height;
  int chroma_width = job->params.chroma444 ? width : (width + 1) / 2;
  int failures = 0, status, c, x, y;
  uint32_t i, mismatches = 0;

  if (!frame) {
    fprintf(stderr, "tb: out of memory for a decode\n");
    exit(2);
  }
  for (i = 0; i < bytes; i++) frame[i] = mem_get(job->out_addr + i);
  status = rsl_parse_header(frame, bytes, &h);
  if (status != 0 || h.alpha != 1) {
    printf("  FAIL written frame header: parse status %d, alpha flag %d, expected 1\n", status,
           status == 0 ? h.alpha : -1);
    free(frame);
    return 1;
  }
  for (c = 0; c < 4; c++) {
    stride[c] = (c == 1 || c == 2) ? chroma_width : width;
    plane[c] = (uint16_t *)calloc((size_t)stride[c] * (size_t)height, 2);
    if (!plane[c]) {
      fprintf(stderr, "tb: out of memory for a decode\n");
      exit(2);
    }
  }
  status = rsl_decode_ex(frame, bytes, plane, stride);
  if (status != 0) {
    printf("  FAIL written frame does not decode (status %d)\n", status);
    failures++;
  } else {
    uint32_t top = (1u << job->params.bit_depth) - 1u;
    int first_x = 0, first_y = 0;
    for (y = 0; y < height; y++) {
      for (x = 0; x < width; x++) {
        uint32_t seen = plane[3][(size_t)y * width + x];
        uint32_t expected = job->plane[3][(size_t)y * width + x] & top;
        if (seen != expected) {
          if (!mismatches) {
            first_x = x;
            first_y = y;
          }
          mismatches++;
        }
      }
    }
    if (mismatches) {
      printf("  FAIL decoded alpha: %u of %d samples differ, first at (%d, %d): expected %u, seen %u\n",
             mismatches, width * height, first_x, first_y,
             job->plane[3][(size_t)first_y * width + first_x] & top,
             plane[3][(size_t)first_y * width + first_x]);
      failures++;
    } else {
      printf("  decoded alpha: all %d samples equal the source\n", width * height);
    }
  }
  for (c = 0; c < 4; c++) free(plane[c]);
  free(frame);
  return failures;
}

static uint32_t read_be32(uint64_t address) {
  return (uint32_t)mem_get(address) << 24 | (uint32_t)mem_get(address + 1) << 16 |
         (uint32_t)mem_get(address + 2) << 8 | (uint32_t)mem_get(address + 3);
}

/*
 * Check the frame header fields that tell fields apart against the interface
 * document's formulas, worked out here without the model
 */
static int check_field_header(const tb_job *job, int proxy) {
  int width = job->params.width, height = job->params.height;
  int slice_mbs = job->params.slice_mbs;
  uint32_t per_row = (uint32_t)(((width + 15) / 16 + slice_mbs - 1) / slice_mbs);
  uint32_t rows = (uint32_t)((height + 15) / 16);
  uint32_t rows_top = (uint32_t)(((height + 1) / 2 + 15) / 16);
  uint32_t rows_bottom = (uint32_t)((height / 2 + 15) / 16);
  int interlaced = job->params.interlaced;
  uint32_t num_slices = per_row * (interlaced ? rows_top + rows_bottom : rows);
  uint32_t n0 = interlaced ? per_row * (job->params.bottom_first ? rows_bottom : rows_top) : 0;
  uint32_t data_offset = 160u + 32u * ((2u * num_slices + 31u) / 32u);
  int version = interlaced ? 2 : 1;
  int mode = interlaced ? (job->params.bottom_first ? 2 : 1) : 0;
  uint64_t a = job->out_addr;
  int seen_version = mem_get(a + 4), seen_mode = mem_get(a + 25);
  int seen_flag = mem_get(a + 26), seen_zero = mem_get(a + 27);
  uint32_t seen_slices = read_be32(a + 12), seen_offset = read_be32(a + 20);
  uint32_t seen_n0 = read_be32(a + 28);

  if (seen_version != version || seen_mode != mode || seen_flag != proxy || seen_zero ||
      seen_slices != num_slices || seen_offset != data_offset || seen_n0 != n0) {
    if (proxy) {
      printf("  FAIL proxy frame header: version %d, field mode %d, proxy flag %d, byte 27 %d, "
             "num_slices %u, data_offset %u, n0 %u; expected %d, %d, 1, 0, %u, %u, %u\n",
             seen_version, seen_mode, seen_flag, seen_zero, seen_slices, seen_offset, seen_n0,
             version, mode, num_slices, data_offset, n0);
    } else {
      printf("  FAIL frame header: version %d, field mode %d, bytes 26-27 %s, num_slices %u, "
             "data_offset %u, n0 %u; expected %d, %d, zero, %u, %u, %u\n",
             seen_version, seen_mode, seen_flag || seen_zero ? "nonzero" : "zero", seen_slices,
             seen_offset, seen_n0, version, mode, num_slices, data_offset, n0);
    }
    return 1;
  }
  if (interlaced) {
    printf("  frame header: version 2, field mode %d, n0 %u of %u slices, data_offset %u\n", mode,
           n0, num_slices, data_offset);
  }
  return 0;
}

/* Decode the frame as written and print the PSNR of each field of every plane */
static int report_field_psnr(const tb_job *job, uint32_t bytes) {
  static const char *names[3] = {"Y", "Cb", "Cr"};
  uint8_t *frame = (uint8_t *)malloc(bytes ? bytes : 1u);
  uint16_t *plane[4] = {NULL, NULL, NULL, NULL};
  int stride[4];
  int height = job->params.height;
  int status, c;
  uint32_t i;
  char text[160];
  size_t used = 0;

  if (!frame) {
    fprintf(stderr, "tb: out of memory for a decode\n");
    exit(2);
  }
  for (i = 0; i < bytes; i++) frame[i] = mem_get(job->out_addr + i);
  for (c = 0; c < 4; c++) {
    stride[c] = c == 3 || c == 0 ? job->params.width : job->plane_width[c];
    plane[c] = (uint16_t *)calloc((size_t)stride[c] * (size_t)height, 2);
    if (!plane[c]) {
      fprintf(stderr, "tb: out of memory for a decode\n");
      exit(2);
    }
  }
  status = rsl_decode_ex(frame, bytes, plane, stride);
  if (status != 0) {
    printf("  FAIL written frame does not decode (status %d)\n", status);
  } else {
    for (c = 0; c < 3; c++) {
      double psnr[2];
      uint16_t *source = (uint16_t *)malloc((size_t)stride[c] * (size_t)height * 2u);
      size_t k;
      uint16_t top = (uint16_t)((1u << job->params.bit_depth) - 1u);
      if (!source) {
        fprintf(stderr, "tb: out of memory for a decode\n");
        exit(2);
      }
      for (k = 0; k < (size_t)stride[c] * (size_t)height; k++) source[k] = job->plane[c][k] & top;
      rsl_field_psnr(source, plane[c], stride[c], job->plane_width[c], height,
                     job->params.bit_depth, psnr);
      used += (size_t)snprintf(text + used, sizeof(text) - used, "%s %s %.2f/%.2f dB",
                               c ? "," : "", names[c], psnr[0], psnr[1]);
      free(source);
    }
    printf("  PSNR per field (top/bottom):%s\n", text);
  }
  for (c = 0; c < 4; c++) free(plane[c]);
  free(frame);
  return status != 0;
}

/* Run the model on a job's source picture and keep the figures of its run */
/* Plane addresses and strides against the build's plane alignment */
static int planes_aligned(const tb_job *job) {
  int c;
  for (c = 0; c < (job->params.alpha ? 4 : 3); c++) {
    if (job->plane_addr[c] % plane_align || job->stride[c] % plane_align) return 0;
  }
  return 1;
}

static int model_main(const tb_job *job, int stat, rsl_result *r) {
  rsl_picture pic;
  int model_code;
  uint32_t i;

  picture_view(job, &pic);
  memset(r, 0, sizeof(*r));
  if (planes_aligned(job)) {
    model_code = rsl_encode_ex(&job->params, &pic, build_max_width, build_max_slice_mbs, stat, r);
  } else {
    model_code = RSL_INVALID;
  }
  last_overruns = 0;
  last_frame_bytes = r->frame_bytes;
  last_smaller_fit = r->smaller_fit_valid ? (int)r->smaller_fit : -1;
  if (model_code == RSL_OK || model_code == RSL_OVERFLOW) {
    for (i = 0; i < r->num_slices; i++) {
      if ((int64_t)r->size[i] > r->budget[i]) last_overruns++;
    }
    alpha_figures(job, r);
  }
  return model_code;
}

/*
 * Compare a frame that the model coded without error with the one in memory:
 * its bytes, its index table, RESULT_BYTES and its header. The label names
 * the frame in every message ("" for the main frame).
 */
static int check_frame(const tb_job *job, const rsl_result *r, uint32_t result_bytes,
                       int middle_rate, int proxy, const char *label) {
  uint32_t mismatches = 0, first = 0, i;
  int frame_differs;
  int failures = 0;

  if (result_bytes != r->frame_bytes) {
    printf("  FAIL %s: expected %u, seen %u\n", proxy ? "RESULT_PROXY_BYTES" : "RESULT_BYTES",
           r->frame_bytes, result_bytes);
    failures++;
  }
  for (i = 0; i < r->frame_bytes; i++) {
    if (mem_get(job->out_addr + i) != r->frame[i]) {
      if (!mismatches) first = i;
      mismatches++;
    }
  }
  if (mismatches) {
    char where[96];
    describe_offset(r, job->params.alpha, first, where, sizeof(where));
    printf("  FAIL %sframe: %u of %u bytes differ, first at 0x%x (%s): expected 0x%02x, seen 0x%02x\n",
           label, mismatches, r->frame_bytes, first, where, r->frame[first],
           mem_get(job->out_addr + first));
    failures++;
  }
  frame_differs = mismatches != 0;
  mismatches = 0;
  for (i = 0; i < r->num_slices; i++) {
    uint64_t a = job->index_addr + 4ull * i;
    uint32_t seen = (uint32_t)mem_get(a) | (uint32_t)mem_get(a + 1) << 8 |
                    (uint32_t)mem_get(a + 2) << 16 | (uint32_t)mem_get(a + 3) << 24;
    if (seen != r->index[i]) {
      if (!mismatches) {
        printf("  FAIL %sindex table entry %u: expected 0x%08x, seen 0x%08x\n", label, i,
               r->index[i], seen);
      }
      mismatches++;
    }
  }
  if (mismatches) {
    printf("  FAIL %sindex table: %u of %u entries differ\n", label, mismatches, r->num_slices);
    failures++;
  }
  printf("  %sframe: %u bytes for a target of %u (%.1f%%), %u slices\n", label, r->frame_bytes,
         job->params.target, 100.0 * r->frame_bytes / (job->params.target ? job->params.target : 1),
         r->num_slices);
  report_fill(r, middle_rate);
  failures += check_field_header(job, proxy);
  if (job->params.interlaced && !frame_differs) failures += report_field_psnr(job, r->frame_bytes);
  if (job->params.alpha) {
    printf("  model: alpha data up to %u bytes a slice, slices up to %u bytes, %u slices over "
           "budget on header and alpha alone\n",
           last_alpha_max, last_slice_max, last_alpha_over);
    failures += check_alpha_decode(job, result_bytes <= job->params.out_size ? result_bytes
                                                                             : r->frame_bytes);
  }
  return failures;
}

/*
 * Check one descriptor's outcome. expect_code < 0 takes the code from the
 * model and compares the frame and index table on code 0. Returns the
 * number of failed checks.
 */
int tb_job_check(int id, int tag, int result, int result_bytes, int expect_code, int middle_rate) {
  tb_job *job = job_get(id);
  rsl_result r;
  int failures = 0;
  int code = (int)RSL_RESULT_CODE((uint32_t)result);
  int index_valid = ((uint32_t)result & RSL_RESULT_INDEX_VALID) != 0;
  int seen_tag = (int)RSL_RESULT_TAG((uint32_t)result);
  int model_code;

  model_code = model_main(job, smaller_fit_stat && expect_code < 0, &r);
  if (expect_code < 0) expect_code = model_code;

  if (seen_tag != (tag & 0xFFFF)) {
    printf("  FAIL result tag: expected 0x%04x, seen 0x%04x\n", tag & 0xFFFF, seen_tag);
    failures++;
  }
  if (code != expect_code) {
    printf("  FAIL result code: expected %d, seen %d (result word 0x%08x)\n", expect_code, code,
           (uint32_t)result);
    failures++;
  }
  if (index_valid != (expect_code == 0)) {
    printf("  FAIL index-valid bit: expected %d, seen %d\n", expect_code == 0, index_valid);
    failures++;
  }
  if (expect_code != 0 && result_bytes != 0) {
    printf("  FAIL RESULT_BYTES: expected 0 for code %d, seen %u\n", expect_code,
           (uint32_t)result_bytes);
    failures++;
  }

  if (expect_code == 0 && model_code == RSL_OK && code == 0) {
    failures += check_frame(job, &r, (uint32_t)result_bytes, middle_rate, 0, "");
  } else if (expect_code == 0 && model_code == RSL_OVERFLOW) {
    printf("  model: overflow after %u of %u slices\n", r.slices_fit, r.num_slices);
  }

  if (job->canary) failures += check_canary(job, "");
  rsl_result_free(&r);
  return failures;
}

/* Scale choice against the smallest fitting scale */

/* Model size of a slice at a scale (1 to 64), header included, -1 when the job has no such slice */
int tb_job_slice_size(int id, int slice, int scale) {
  tb_job *job = job_get(id);
  if (scale < 1 || scale > 64 || slice < 0 || (uint32_t)slice >= job->geometry.num_slices)
    return -1;
  if (sizes_job != id || sizes_slice != (uint32_t)slice) {
    rsl_params params = job->params;
    rsl_picture pic;
    picture_view(job, &pic);

    /* Lift the target and buffer size, which may not be set yet and which the sizes
       do not depend on */
    params.target = params.out_size = 0xFFFFFFFFu;
    if (rsl_slice_sizes(&params, &pic, (uint32_t)slice, sizes_at)) return -1;
    sizes_job = id;
    sizes_slice = (uint32_t)slice;
  }
  return (int)sizes_at[scale];
}

/* Size of a slice in the slice table as written */
static uint32_t written_size(const tb_job *job, uint32_t slice) {
  uint64_t entry = job->out_addr + RSL_FRAME_HDR_BYTES + 2ull * slice;
  return (uint32_t)mem_get(entry) << 8 | mem_get(entry + 1);
}

/*
 * B(j) of a slice by the model's rate rule, from the target and the slice
 * sizes in the slice table as written
 */
long long tb_job_slice_budget(int id, int slice) {
  tb_job *job = job_get(id);
  rsl_rate_state rate;
  int64_t budget = 0;
  int j;
  rsl_rate_init(&rate, job->params.target, job->geometry.data_offset, job->geometry.num_slices);
  for (j = 0; j <= slice; j++) {
    budget = rsl_rate_budget(&rate);
    rsl_rate_commit(&rate, written_size(job, (uint32_t)j));
  }
  return (long long)budget;
}

/* Scale in the header of a slice as written, found through the slice table */
int tb_job_slice_scale(int id, int slice) {
  tb_job *job = job_get(id);
  uint64_t offset = job->geometry.data_offset;
  int j;
  for (j = 0; j < slice; j++) offset += written_size(job, (uint32_t)j);
  return mem_get(job->out_addr + offset);
}

/* Summary of the middle-rate fill over the run */
void tb_fill_summary(void) {
  if (fill_slices) {
    printf("mean slice fill at the middle rate: %.2f%% over %u slices (%u left out)\n",
           100.0 * fill_sum / fill_slices, fill_slices, fill_left_out);
  }
}

/* Register header values by name, for the testbench's start-up check */

static long long bit_of(uint32_t mask) {
  long long bit = 0;
  if (!mask || (mask & (mask - 1u))) return -1;
  while (!(mask & 1u)) {
    mask >>= 1;
    bit++;
  }
  return bit;
}

static long long bits_in(uint32_t mask) {
  long long count = 0;
  for (; mask; mask >>= 1) count += mask & 1u;
  return count;
}

static long long status_queued_lsb(void) {
  long long k;
  for (k = 0; k < 32; k++) {
    if (RSL_STATUS_QUEUED(1u << k) == 1u) return k;
  }
  return -1;
}

static long long status_results_lsb(void) {
  long long k;
  for (k = 0; k < 32; k++) {
    if (RSL_STATUS_RESULTS(1u << k) == 1u) return k;
  }
  return -1;
}

static long long result_tag_lsb(void) {
  long long k;
  for (k = 0; k < 32; k++) {
    if (RSL_RESULT_TAG(1u << k) == 1u) return k;
  }
  return -1;
}

/* Field 0 lanes, 1 read beat, 2 plane alignment of a CONFIG word */
static uint32_t config_field(int field, uint32_t word) {
  if (field == 0) return RSL_CONFIG_LANES(word);
  if (field == 1) return RSL_CONFIG_READ_BEAT(word);
  return RSL_CONFIG_PLANE_ALIGN(word);
}

static long long config_lsb(int field) {
  long long k;
  for (k = 0; k < 32; k++) {
    if (config_field(field, 1u << k) == 1u) return k;
  }
  return -1;
}

long long tb_reg_header(const char *name) {
  static const struct {
    const char *name;
    long long value;
  } offsets[] = {
      {"ID", RSL_ID},
      {"STATUS", RSL_STATUS},
      {"CONTROL", RSL_CONTROL},
      {"IRQ_STATUS", RSL_IRQ_STATUS},
      {"IRQ_ENABLE", RSL_IRQ_ENABLE},
      {"ERROR", RSL_ERROR},
      {"SUBMIT", RSL_SUBMIT},
      {"RESULT", RSL_RESULT},
      {"RESULT_BYTES", RSL_RESULT_BYTES},
      {"RESULT_POP", RSL_RESULT_POP},
      {"Y_ADDR_LO", RSL_Y_ADDR_LO},
      {"Y_ADDR_HI", RSL_Y_ADDR_HI},
      {"CB_ADDR_LO", RSL_CB_ADDR_LO},
      {"CB_ADDR_HI", RSL_CB_ADDR_HI},
      {"CR_ADDR_LO", RSL_CR_ADDR_LO},
      {"CR_ADDR_HI", RSL_CR_ADDR_HI},
      {"Y_STRIDE", RSL_Y_STRIDE},
      {"C_STRIDE", RSL_C_STRIDE},
      {"OUT_ADDR_LO", RSL_OUT_ADDR_LO},
      {"OUT_ADDR_HI", RSL_OUT_ADDR_HI},
      {"OUT_SIZE", RSL_OUT_SIZE},
      {"INDEX_ADDR_LO", RSL_INDEX_ADDR_LO},
      {"INDEX_ADDR_HI", RSL_INDEX_ADDR_HI},
      {"SIZE", RSL_SIZE},
      {"FORMAT", RSL_FORMAT},
      {"TARGET", RSL_TARGET},
      {"TAG", RSL_TAG},
      {"ALPHA_ADDR_LO", RSL_ALPHA_ADDR_LO},
      {"ALPHA_ADDR_HI", RSL_ALPHA_ADDR_HI},
      {"ALPHA_STRIDE", RSL_ALPHA_STRIDE},
      {"RESULT_PROXY_BYTES", RSL_RESULT_PROXY_BYTES},
      {"CONFIG", RSL_CONFIG},
      {"ALIGN", RSL_ALIGN},
      {"ALIGN_THREE_LANE", RSL_ALIGN_THREE_LANE},
      {"PROXY_Y_ADDR_LO", RSL_PROXY_Y_ADDR_LO},
      {"PROXY_Y_ADDR_HI", RSL_PROXY_Y_ADDR_HI},
      {"PROXY_CB_ADDR_LO", RSL_PROXY_CB_ADDR_LO},
      {"PROXY_CB_ADDR_HI", RSL_PROXY_CB_ADDR_HI},
      {"PROXY_CR_ADDR_LO", RSL_PROXY_CR_ADDR_LO},
      {"PROXY_CR_ADDR_HI", RSL_PROXY_CR_ADDR_HI},
      {"PROXY_ALPHA_ADDR_LO", RSL_PROXY_ALPHA_ADDR_LO},
      {"PROXY_ALPHA_ADDR_HI", RSL_PROXY_ALPHA_ADDR_HI},
      {"PROXY_Y_STRIDE", RSL_PROXY_Y_STRIDE},
      {"PROXY_C_STRIDE", RSL_PROXY_C_STRIDE},
      {"PROXY_OUT_ADDR_LO", RSL_PROXY_OUT_ADDR_LO},
      {"PROXY_OUT_ADDR_HI", RSL_PROXY_OUT_ADDR_HI},
      {"PROXY_OUT_SIZE", RSL_PROXY_OUT_SIZE},
      {"PROXY_INDEX_ADDR_LO", RSL_PROXY_INDEX_ADDR_LO},
      {"PROXY_INDEX_ADDR_HI", RSL_PROXY_INDEX_ADDR_HI},
      {"PROXY_TARGET", RSL_PROXY_TARGET},
      {"PROXY_MIN_SIZE", RSL_PROXY_MIN_SIZE},
      {"MATRIX_Y", RSL_MATRIX_Y(0)},
      {"MATRIX_C", RSL_MATRIX_C(0)},
      {"ACTIVITY", RSL_ACTIVITY(0)},
      {"ID_VALUE", RSL_ID_VALUE},
      {"CHROMA_422", RSL_CHROMA_422},
      {"CHROMA_444", RSL_CHROMA_444},
      {"RESULT_OK", RSL_RESULT_OK},
      {"RESULT_READ_ERROR", RSL_RESULT_READ_ERROR},
      {"RESULT_WRITE_ERROR", RSL_RESULT_WRITE_ERROR},
      {"RESULT_OVERFLOW", RSL_RESULT_OVERFLOW},
      {"RESULT_ABORTED", RSL_RESULT_ABORTED},
      {"RESULT_INVALID", RSL_RESULT_INVALID},
      {"QUEUE_DEPTH", RSL_QUEUE_DEPTH},
      {"RESULT_DEPTH", RSL_RESULT_DEPTH},
  };
  static const struct {
    const char *name;
    uint32_t mask;
  } bits[] = {
      {"STATUS_IDLE", RSL_STATUS_IDLE},
      {"STATUS_BUSY", RSL_STATUS_BUSY},
      {"STATUS_QUEUE_FULL", RSL_STATUS_QUEUE_FULL},
      {"STATUS_RESULT_VALID", RSL_STATUS_RESULT_VALID},
      {"CONTROL_ABORT", RSL_CONTROL_ABORT},
      {"CONTROL_STOP", RSL_CONTROL_STOP},
      {"IRQ_DONE", RSL_IRQ_DONE},
      {"IRQ_ERROR", RSL_IRQ_ERROR},
      {"IRQ_QUEUE_SPACE", RSL_IRQ_QUEUE_SPACE},
      {"ERROR_SUBMIT_FULL", RSL_ERROR_SUBMIT_FULL},
      {"ERROR_POP_EMPTY", RSL_ERROR_POP_EMPTY},
      {"RESULT_INDEX_VALID", RSL_RESULT_INDEX_VALID},
      {"FORMAT_ALPHA", RSL_FORMAT_ALPHA},
      {"FORMAT_INTERLACED", RSL_FORMAT_INTERLACED},
      {"FORMAT_BOTTOM_FIRST", RSL_FORMAT_BOTTOM_FIRST},
      {"FORMAT_PROXY", RSL_FORMAT_PROXY},
      {"RESULT_PROXY_INDEX_VALID", RSL_RESULT_PROXY_INDEX_VALID},
      {"RESULT_PROXY_PASS", RSL_RESULT_PROXY_PASS},
  };
  size_t i;

  for (i = 0; i < sizeof(offsets) / sizeof(offsets[0]); i++) {
    if (!strcmp(name, offsets[i].name)) return offsets[i].value;
  }
  for (i = 0; i < sizeof(bits) / sizeof(bits[0]); i++) {
    if (!strcmp(name, bits[i].name)) return bit_of(bits[i].mask);
  }

  /* Field positions and widths from the packing macros */
  if (!strcmp(name, "STATUS_QUEUE_LSB")) return status_queued_lsb();
  if (!strcmp(name, "STATUS_RESULTS_LSB")) return status_results_lsb();
  if (!strcmp(name, "RESULT_TAG_LSB")) return result_tag_lsb();
  if (!strcmp(name, "FORMAT_CHROMA_LSB")) return bit_of(RSL_FORMAT_VALUE(1u, 0u, 0u));
  if (!strcmp(name, "FORMAT_CHROMA_W")) return bits_in(RSL_FORMAT_VALUE(~0u, 0u, 0u));
  if (!strcmp(name, "FORMAT_DEPTH_LSB")) return bit_of(RSL_FORMAT_VALUE(0u, 1u, 0u));
  if (!strcmp(name, "FORMAT_DEPTH_W")) return bits_in(RSL_FORMAT_VALUE(0u, ~0u, 0u));
  if (!strcmp(name, "FORMAT_SLICE_MBS_LSB")) return bit_of(RSL_FORMAT_VALUE(0u, 0u, 1u));
  if (!strcmp(name, "FORMAT_SLICE_MBS_W")) return bits_in(RSL_FORMAT_VALUE(0u, 0u, ~0u));
  if (!strcmp(name, "SIZE_HEIGHT_LSB")) return bit_of(RSL_SIZE_VALUE(0u, 1u));
  if (!strcmp(name, "CONFIG_LANES_LSB")) return config_lsb(0);
  if (!strcmp(name, "CONFIG_LANES_W")) return bits_in(config_field(0, ~0u));
  if (!strcmp(name, "CONFIG_READ_BEAT_LSB")) return config_lsb(1);
  if (!strcmp(name, "CONFIG_READ_BEAT_W")) return bits_in(config_field(1, ~0u));
  if (!strcmp(name, "CONFIG_PLANE_ALIGN_LSB")) return config_lsb(2);
  if (!strcmp(name, "CONFIG_PLANE_ALIGN_W")) return bits_in(config_field(2, ~0u));

  printf("tb: the register header has no value for %s\n", name);
  return -1;
}

/* Quarter-resolution proxy of a job */

/* Canary bytes have their top two bits set, so a sample container left
   unwritten never matches an expected one, whose upper bits are zero. */
static uint8_t canary_byte(uint64_t address) {
  uint64_t h = (address + 0x5bd1e995u) * 0xC2B2AE3D27D4EB4Full;
  return (uint8_t)(0xC0u | (h >> 58));
}

static int proxy_planes(const tb_job *job) { return job->params.alpha ? 4 : 3; }

/* Geometry of the proxy frame, with the fields of an interlaced one */
static void proxy_geometry(int width, int height, int slice_mbs, int interlaced, int bottom_first,
                           rsl_geometry *g) {
  int proxy_width, proxy_height;
  rsl_proxy_size(width, height, interlaced, &proxy_width, &proxy_height);
  rsl_frame_geometry_ex(proxy_width, proxy_height, slice_mbs, interlaced, bottom_first, g);
}

/* Output buffer and index table of the proxy frame, with the canary word */
static void proxy_buffers(tb_job *job, uint32_t target, uint32_t out_size) {
  tb_proxy *proxy = &job->proxy;
  const rsl_geometry *g = &proxy->geometry;
  uint64_t index_bytes = 4ull * g->num_slices;
  uint64_t pixels = (uint64_t)proxy->params.width * (uint64_t)proxy->params.height;
  uint64_t a, i;
  int c;

  /* Default target from the main target, or the middle rate */
  if (target == 0) {
    uint64_t source = (uint64_t)job->params.width * (uint64_t)job->params.height;
    if (job->params.target) {
      target = (uint32_t)((uint64_t)job->params.target * pixels / source);
    } else {
      target = (uint32_t)(job->params.chroma444 ? pixels * 9u / 16u : pixels * 3u / 8u);
    }
    if (target < g->data_offset) target = g->data_offset;
  }

  /* Default size that no frame can overflow */
  if (out_size == 0) {
    uint64_t mbs = (uint64_t)g->mb_cols * (uint64_t)g->mb_rows;
    uint64_t bytes = g->data_offset + 4ull * g->num_slices +
                     mbs * (job->params.chroma444 ? 3072u : 2048u);
    if (job->params.alpha) bytes += 2ull * g->num_slices + mbs * 1024u;
    out_size = (uint32_t)bytes;
  }
  proxy->params.target = target;
  proxy->params.out_size = out_size;

  proxy->out_addr = allocate(out_size);
  proxy->index_addr = allocate(index_bytes);
  for (i = 0; i < out_size; i++) mem_set(proxy->out_addr + i, 0xA5);
  for (i = 0; i < index_bytes; i++) mem_set(proxy->index_addr + i, 0x5A);
  a = proxy->index_addr + index_bytes;
  if (next_address < a + 4u) next_address = (a + 4u + plane_align - 1u) & ~(uint64_t)(plane_align - 1u);
  for (c = 0; c < 4; c++) mem_set(a + (uint64_t)c, (uint8_t)(CANARY_WORD >> (8 * c)));
}

static void proxy_release(tb_job *job) {
  int c;
  for (c = 0; c < 4; c++) free(job->proxy.plane[c]);
  memset(&job->proxy, 0, sizeof(job->proxy));
}

/*
 * Make a job a proxy job (enable 1) or a plain one (enable 0), after its
 * picture, alpha, fields and buffers. The proxy planes get PROXY_Y_STRIDE
 * and PROXY_C_STRIDE of whole 32-byte units plus pad_units more (a random 0
 * to 2 when negative), and every byte of them, padding included, holds a
 * canary. The proxy output buffer and index table get the defaults of
 * tb_job_proxy_buffers and a canary word after the table. Returns -1 when W
 * or H is below the proxy's smallest source, whose descriptor is invalid.
 */
int tb_job_proxy(int id, int enable, int pad_units) {
  tb_job *job = job_get(id);
  tb_proxy *proxy = &job->proxy;
  int c;

  proxy_release(job);
  if (!enable) return 0;
  proxy->enabled = 1;
  rsl_proxy_params(&job->params, 0, 0, &proxy->params);
  proxy_geometry(job->params.width, job->params.height, job->params.slice_mbs,
                 job->params.interlaced, job->params.bottom_first, &proxy->geometry);
  rsl_plane_widths(&proxy->params, proxy->plane_width);

  /* Strides of whole alignment units plus padding, alpha at the luma stride */
  for (c = 0; c < 2; c++) {
    uint32_t pad = plane_align * (pad_units < 0 ? rng_next() % 3u : (uint32_t)pad_units);
    proxy->stride[c] = align_plane(2u * (uint32_t)proxy->plane_width[c]) + pad;
  }
  proxy->stride[2] = proxy->stride[1];
  proxy->stride[3] = proxy->stride[0];

  /* Fill the planes with canaries, padding and one guard line past the last included */
  for (c = 0; c < proxy_planes(job); c++) {
    uint64_t bytes = (uint64_t)proxy->stride[c] * (uint64_t)(proxy->params.height + 1);
    uint64_t i;
    proxy->plane_addr[c] = allocate(bytes);
    for (i = 0; i < bytes; i++) mem_set(proxy->plane_addr[c] + i, canary_byte(proxy->plane_addr[c] + i));
    proxy->plane[c] =
        (uint16_t *)calloc((size_t)proxy->plane_width[c] * (size_t)proxy->params.height, 2);
    if (!proxy->plane[c]) {
      fprintf(stderr, "tb: out of memory for a proxy plane\n");
      exit(2);
    }
  }
  proxy_buffers(job, 0, 0);
  printf("tb: job %d proxy %dx%d, %u slices, strides %u and %u, target %u, buffer %u\n", id,
         proxy->params.width, proxy->params.height, proxy->geometry.num_slices, proxy->stride[0],
         proxy->stride[1], proxy->params.target, proxy->params.out_size);
  if (job->params.width < RSL_PROXY_MIN_SOURCE || job->params.height < RSL_PROXY_MIN_SOURCE)
    return -1;
  return 0;
}

static tb_job *proxy_job(int id, const char *caller);

/*
 * Move proxy plane c (0 Y, 1 Cb, 2 Cr, 3 alpha) to a new stride, or keep it
 * with stride 0, at offset bytes past a fresh allocation, filled with
 * canaries. The alpha plane takes the luma stride and Cr the chroma stride,
 * so they follow a new stride of plane 0 or 1 and are moved with it.
 */
void tb_job_proxy_move(int id, int c, int stride, int offset) {
  tb_job *job = proxy_job(id, "tb_job_proxy_move");
  tb_proxy *proxy = &job->proxy;
  int plane;
  if (stride > 0) {
    proxy->stride[c] = (uint32_t)stride;
    if (c == 0) proxy->stride[3] = (uint32_t)stride;
    if (c == 1) proxy->stride[2] = (uint32_t)stride;
  }
  for (plane = 0; plane < proxy_planes(job); plane++) {
    int follows = stride > 0 && ((c == 0 && plane == 3) || (c == 1 && plane == 2));
    uint64_t bytes, i;
    if (plane != c && !follows) continue;
    bytes = (uint64_t)proxy->stride[plane] * (uint64_t)(proxy->params.height + 1);
    proxy->plane_addr[plane] = allocate(bytes + (uint64_t)offset) + (uint64_t)offset;
    for (i = 0; i < bytes; i++) {
      mem_set(proxy->plane_addr[plane] + i, canary_byte(proxy->plane_addr[plane] + i));
    }
  }
}

static tb_job *proxy_job(int id, const char *caller) {
  tb_job *job = job_get(id);
  if (!job->proxy.enabled) {
    fprintf(stderr, "tb: %s on job %d, which has no proxy\n", caller, id);
    exit(2);
  }
  return job;
}

/*
 * Move proxy plane c of a proxy job to a new address that lies page_offset
 * bytes into a 4 KB page (a multiple of 32), with canaries in every byte as
 * tb_job_proxy places them. Call it before the job is submitted.
 */
void tb_job_proxy_place(int id, int c, int page_offset) {
  tb_job *job = proxy_job(id, "tb_job_proxy_place");
  tb_proxy *proxy = &job->proxy;
  uint64_t bytes = (uint64_t)proxy->stride[c] * (uint64_t)(proxy->params.height + 1);
  uint64_t low, i;

  /* Take a page more than the plane needs and start page_offset into it */
  low = allocate(bytes + 4096u);
  low += ((uint64_t)page_offset - low) & 4095u;
  proxy->plane_addr[c] = low;
  for (i = 0; i < bytes; i++) mem_set(low + i, canary_byte(low + i));
  printf("tb: job %d proxy plane %d at 0x%010llx, %d bytes into its 4 KB page\n", id, c,
         (unsigned long long)low, page_offset);
}

/*
 * New proxy output buffer and index table. A target of 0 scales the main
 * target by the ratio of proxy to source pixels (the middle rate before
 * tb_job_buffers), and an out_size of 0 gives a buffer that no proxy frame
 * can overflow.
 */
void tb_job_proxy_buffers(int id, int target, int out_size) {
  tb_job *job = proxy_job(id, "tb_job_proxy_buffers");
  proxy_buffers(job, (uint32_t)target, (uint32_t)out_size);
}

/* Expected proxy picture, made again from the source as it stands now */
static void proxy_make_picture(tb_job *job) {
  rsl_picture source;
  picture_view(job, &source);
  rsl_proxy_picture(&job->params, &source, job->proxy.plane, job->proxy.plane_width);
}

/* The proxy frame seen as a job of its own, for the frame checks */
static void proxy_view(const tb_job *job, tb_job *view) {
  const tb_proxy *proxy = &job->proxy;
  int c;
  memset(view, 0, sizeof(*view));
  view->used = 1;
  view->params = proxy->params;
  view->geometry = proxy->geometry;
  for (c = 0; c < 4; c++) {
    view->plane_addr[c] = proxy->plane_addr[c];
    view->stride[c] = proxy->stride[c];
    view->plane_width[c] = proxy->plane_width[c];
    view->plane[c] = proxy->plane[c];
  }
  view->out_addr = proxy->out_addr;
  view->index_addr = proxy->index_addr;
  view->have_buffers = 1;
  view->canary = 1;
}

/* Proxy fields as the interface document checks them */
static int proxy_fields_valid(const tb_job *job) {
  const tb_proxy *proxy = &job->proxy;
  int c;
  if (build_max_width < RSL_PROXY_MIN_SOURCE) return 0;
  if (!rsl_proxy_valid(&job->params, proxy->params.target, proxy->params.out_size)) return 0;
  for (c = 0; c < proxy_planes(job); c++) {
    if (proxy->plane_addr[c] % plane_align) return 0;
  }
  if (proxy->stride[0] % plane_align || proxy->stride[1] % plane_align) return 0;
  if (proxy->out_addr % RSL_ALIGN || proxy->index_addr % RSL_ALIGN) return 0;
  if (proxy->stride[0] < 2u * (uint32_t)proxy->plane_width[0]) return 0;
  if (proxy->stride[1] < 2u * (uint32_t)proxy->plane_width[1]) return 0;
  return 1;
}

/*
 * Compare the proxy planes in memory. With samples set, every sample must
 * equal the expected proxy picture, and with untouched set, every byte must
 * still be its canary. The padding canaries are always checked.
 */
static int check_proxy_picture(const tb_job *job, int samples, int untouched) {
  static const char *names[4] = {"Y", "Cb", "Cr", "alpha"};
  const tb_proxy *proxy = &job->proxy;
  int failures = 0, c, x, y;

  for (c = 0; c < proxy_planes(job); c++) {
    uint32_t line_bytes = 2u * (uint32_t)proxy->plane_width[c];
    uint32_t wrong = 0, padding = 0, written = 0;
    int first_x = -1, first_y = -1;
    uint64_t first_padding = 0;
    for (y = 0; y <= proxy->params.height; y++) {
      uint64_t line = proxy->plane_addr[c] + (uint64_t)y * proxy->stride[c];
      uint32_t b;

      /* Check the guard line after the last line as padding */
      if (y == proxy->params.height) {
        for (b = 0; b < proxy->stride[c]; b++) {
          if (mem_get(line + b) != canary_byte(line + b)) {
            if (!padding) first_padding = line + b;
            padding++;
          }
        }
        continue;
      }
      for (x = 0; x < proxy->plane_width[c]; x++) {
        uint64_t a = line + 2u * (uint32_t)x;
        uint16_t seen = (uint16_t)(mem_get(a) | mem_get(a + 1) << 8);
        uint16_t expected = proxy->plane[c][(size_t)y * proxy->plane_width[c] + x];
        if (samples && seen != expected) {
          if (!wrong) first_x = x, first_y = y;
          wrong++;
        }
        if (untouched && (mem_get(a) != canary_byte(a) || mem_get(a + 1) != canary_byte(a + 1)))
          written++;
      }
      for (b = line_bytes; b < proxy->stride[c]; b++) {
        if (mem_get(line + b) != canary_byte(line + b)) {
          if (!padding) first_padding = line + b;
          padding++;
        }
      }
    }
    if (wrong) {
      uint64_t a = proxy->plane_addr[c] + (uint64_t)first_y * proxy->stride[c] + 2u * first_x;
      printf("  FAIL proxy %s plane: %u of %d samples differ, first at (%d, %d): expected %u, "
             "seen 0x%04x\n",
             names[c], wrong, proxy->plane_width[c] * proxy->params.height, first_x, first_y,
             proxy->plane[c][(size_t)first_y * proxy->plane_width[c] + first_x],
             (unsigned)(mem_get(a) | mem_get(a + 1) << 8));
      failures++;
    }
    if (written) {
      printf("  FAIL proxy %s plane: %u samples written by a descriptor that wrote no proxy\n",
             names[c], written);
      failures++;
    }
    if (padding) {
      printf("  FAIL proxy %s plane: %u bytes of stride padding or of the line after the plane "
             "overwritten, first at 0x%010llx\n",
             names[c], padding, (unsigned long long)first_padding);
      failures++;
    }
    if (!wrong && !written && !padding) {
      printf("  proxy %s plane: %dx%d%s, stride %u, padding canaries intact\n", names[c],
             proxy->plane_width[c], proxy->params.height,
             samples ? " exact" : untouched ? " untouched" : "", proxy->stride[c]);
    }
  }
  return failures;
}

/* The proxy output buffer and index table hold their poison still */
static int check_proxy_untouched(const tb_job *job) {
  const tb_proxy *proxy = &job->proxy;
  uint64_t i, index_bytes = 4ull * proxy->geometry.num_slices;
  uint64_t out_written = 0, index_written = 0;
  for (i = 0; i < proxy->params.out_size; i++) out_written += mem_get(proxy->out_addr + i) != 0xA5;
  for (i = 0; i < index_bytes; i++) index_written += mem_get(proxy->index_addr + i) != 0x5A;
  if (out_written || index_written) {
    printf("  FAIL proxy pass did not run, yet %llu output and %llu index table bytes changed\n",
           (unsigned long long)out_written, (unsigned long long)index_written);
    return 1;
  }
  printf("  proxy output buffer and index table untouched\n");
  return 0;
}

/* Decode the proxy frame in memory, planes sized for the proxy */
static int proxy_decode(const tb_job *job, uint16_t *plane[4], int stride[4]) {
  const tb_proxy *proxy = &job->proxy;
  uint32_t bytes = (uint32_t)mem_get(proxy->out_addr + 16) << 24 |
                   (uint32_t)mem_get(proxy->out_addr + 17) << 16 |
                   (uint32_t)mem_get(proxy->out_addr + 18) << 8 | mem_get(proxy->out_addr + 19);
  uint8_t *frame;
  rsl_header h;
  uint32_t i;
  int c, status;

  if (bytes > proxy->params.out_size) bytes = proxy->params.out_size;
  frame = (uint8_t *)malloc(bytes ? bytes : 1u);
  if (!frame) {
    fprintf(stderr, "tb: out of memory for a decode\n");
    exit(2);
  }
  for (i = 0; i < bytes; i++) frame[i] = mem_get(proxy->out_addr + i);
  status = rsl_parse_header(frame, bytes, &h);
  if (status == 0 && (h.width != proxy->params.width || h.height != proxy->params.height))
    status = -100;
  for (c = 0; c < 4; c++) {
    stride[c] = proxy->plane_width[c];
    plane[c] = (uint16_t *)calloc((size_t)stride[c] * (size_t)proxy->params.height, 2);
    if (!plane[c]) {
      fprintf(stderr, "tb: out of memory for a decode\n");
      exit(2);
    }
  }
  if (status == 0) status = rsl_decode_ex(frame, bytes, plane, stride);
  free(frame);
  return status;
}

/*
 * PSNR of one plane (0 Y, 1 Cb, 2 Cr, 3 alpha) of the proxy frame in memory
 * against the proxy picture, or -1 when the frame does not decode
 */
double tb_job_proxy_psnr(int id, int plane_number) {
  tb_job *job = proxy_job(id, "tb_job_proxy_psnr");
  tb_proxy *proxy = &job->proxy;
  uint16_t *plane[4];
  int stride[4], c;
  double psnr = -1.0;

  proxy_make_picture(job);
  if (plane_number >= 0 && plane_number < proxy_planes(job) && proxy_decode(job, plane, stride) == 0) {
    psnr = rsl_plane_psnr(proxy->plane[plane_number], proxy->plane_width[plane_number],
                          plane[plane_number], stride[plane_number],
                          proxy->plane_width[plane_number], proxy->params.height,
                          proxy->params.bit_depth);
  } else if (plane_number >= 0 && plane_number < proxy_planes(job)) {
    printf("  proxy frame in memory does not decode\n");
  }
  if (plane_number >= 0 && plane_number < proxy_planes(job)) {
    for (c = 0; c < 4; c++) free(plane[c]);
  }
  return psnr;
}

/* Print the PSNR of every plane of the decoded proxy frame */
static int report_proxy_psnr(const tb_job *job) {
  static const char *names[4] = {"Y", "Cb", "Cr", "alpha"};
  const tb_proxy *proxy = &job->proxy;
  uint16_t *plane[4];
  int stride[4], c, status;
  char text[160];
  size_t used = 0;

  status = proxy_decode(job, plane, stride);
  if (status != 0) {
    printf("  FAIL proxy frame does not decode (status %d)\n", status);
  } else {
    for (c = 0; c < proxy_planes(job); c++) {
      double psnr = rsl_plane_psnr(proxy->plane[c], proxy->plane_width[c], plane[c], stride[c],
                                   proxy->plane_width[c], proxy->params.height,
                                   proxy->params.bit_depth);
      used += (size_t)snprintf(text + used, sizeof(text) - used, "%s %s %.2f dB", c ? "," : "",
                               names[c], psnr);
    }
    printf("  proxy PSNR against the proxy picture:%s\n", text);
  }
  for (c = 0; c < 4; c++) free(plane[c]);
  return status != 0;
}

/*
 * Check a proxy descriptor's outcome, main frame included. expect_code < 0
 * takes the code and its pass from the model. Otherwise expect_pass says
 * where the code belongs: 0 the main pass, 1 the proxy pass, 2 either pass
 * as the result word says (an abort that races the end of the main pass),
 * 3 between the passes (no proxy traffic). Writes the expected RESULT_BYTES
 * and RESULT_PROXY_BYTES and returns the number of failed checks.
 */
int tb_job_proxy_check(int id, int tag, int result, int result_bytes, int result_proxy_bytes,
                       int expect_code, int expect_pass, int middle_rate, int *expect_bytes,
                       int *expect_proxy_bytes) {
  tb_job *job = proxy_job(id, "tb_job_proxy_check");
  tb_proxy *proxy = &job->proxy;
  uint32_t word = (uint32_t)result;
  int code = (int)RSL_RESULT_CODE(word);
  int seen_index = (word & RSL_RESULT_INDEX_VALID) != 0;
  int seen_proxy_index = (word & RSL_RESULT_PROXY_INDEX_VALID) != 0;
  int seen_proxy_pass = (word & RSL_RESULT_PROXY_PASS) != 0;
  int seen_tag = (int)RSL_RESULT_TAG(word);
  int failures = 0;
  int main_code, proxy_code = -1;
  int main_done, proxy_done, proxy_pass, proxy_ran;
  rsl_result main_result, proxy_result;
  tb_job view;

  /* Run the model on the main frame, then on the proxy if the main frame fits */
  memset(&proxy_result, 0, sizeof(proxy_result));
  main_code = model_main(job, smaller_fit_stat && expect_code < 0, &main_result);
  proxy_make_picture(job);
  proxy_view(job, &view);
  if (main_code == RSL_OK && !proxy_fields_valid(job)) main_code = RSL_INVALID;
  if (main_code == RSL_OK) {
    rsl_picture pic;
    picture_view(&view, &pic);
    proxy_code = rsl_encode_proxy(&proxy->params, &pic, build_max_width, build_max_slice_mbs,
                                  smaller_fit_stat && expect_code < 0, &proxy_result);
  }

  /* Work out the expected outcome */
  if (expect_code < 0) {
    expect_code = main_code != RSL_OK ? main_code : proxy_code;
    expect_pass = main_code != RSL_OK ? 0 : 1;
  } else if (expect_pass == 2) {
    expect_pass = seen_proxy_pass ? 1 : 0;
    printf("  the %s took the %s pass, as the result word says\n",
           expect_code == 4 ? "abort" : "event", expect_pass ? "proxy" : "main");
  }
  main_done = expect_code == 0 || expect_pass != 0;
  proxy_done = expect_code == 0;
  proxy_pass = expect_code != 0 && expect_pass != 0;
  proxy_ran = proxy_done || expect_pass == 1;
  if (main_done && main_code != RSL_OK) {
    printf("  FAIL model: the main frame ends in code %d, so it cannot be valid\n", main_code);
    failures++;
    main_done = 0;
  }
  if (proxy_done && proxy_code != RSL_OK) {
    printf("  FAIL model: the proxy frame ends in code %d, so it cannot be valid\n", proxy_code);
    failures++;
    proxy_done = 0;
  }
  *expect_bytes = main_done ? (int)main_result.frame_bytes : 0;
  *expect_proxy_bytes = proxy_done ? (int)proxy_result.frame_bytes : 0;

  /* Compare the result word and byte counts */
  if (seen_tag != (tag & 0xFFFF)) {
    printf("  FAIL result tag: expected 0x%04x, seen 0x%04x\n", tag & 0xFFFF, seen_tag);
    failures++;
  }
  if (code != expect_code || seen_index != main_done || seen_proxy_index != proxy_done ||
      seen_proxy_pass != proxy_pass) {
    printf("  FAIL result word 0x%08x: code %d, index valid %d, proxy index valid %d, proxy pass "
           "%d; expected %d, %d, %d, %d\n",
           word, code, seen_index, seen_proxy_index, seen_proxy_pass, expect_code, main_done,
           proxy_done, proxy_pass);
    failures++;
  }
  if (!main_done && (uint32_t)result_bytes != 0) {
    printf("  FAIL RESULT_BYTES: expected 0 without a valid main frame, seen %u\n",
           (uint32_t)result_bytes);
    failures++;
  }
  if (!proxy_done && (uint32_t)result_proxy_bytes != 0) {
    printf("  FAIL RESULT_PROXY_BYTES: expected 0 without a valid proxy frame, seen %u\n",
           (uint32_t)result_proxy_bytes);
    failures++;
  }

  /* Main frame */
  if (main_done && seen_index) {
    failures += check_frame(job, &main_result, (uint32_t)result_bytes, middle_rate, 0, "");
  } else if (main_code == RSL_OVERFLOW) {
    printf("  model: main frame overflows after %u of %u slices\n", main_result.slices_fit,
           main_result.num_slices);
  }
  if (job->canary) failures += check_canary(job, "");

  /* Check the proxy picture, which an invalid descriptor never writes */
  failures += check_proxy_picture(job, main_done, expect_code == RSL_INVALID);

  /* Proxy frame */
  if (proxy_done && seen_proxy_index) {
    failures += check_frame(&view, &proxy_result, (uint32_t)result_proxy_bytes, 0, 1, "proxy ");
    failures += report_proxy_psnr(job);
  } else if (proxy_code == RSL_OVERFLOW) {
    printf("  model: proxy frame overflows after %u of %u slices\n", proxy_result.slices_fit,
           proxy_result.num_slices);
  }
  if (!proxy_ran) failures += check_proxy_untouched(job);
  failures += check_canary(&view, "proxy ");

  rsl_result_free(&main_result);
  rsl_result_free(&proxy_result);
  return failures;
}

/* Proxy frame size with an unbounded buffer, for sizing overflow tests */
int tb_job_proxy_model_bytes(int id) {
  tb_job *job = proxy_job(id, "tb_job_proxy_model_bytes");
  rsl_params params = job->proxy.params;
  rsl_picture pic;
  rsl_result r;
  tb_job view;
  uint32_t bytes = 0;

  proxy_make_picture(job);
  proxy_view(job, &view);
  picture_view(&view, &pic);
  params.out_size = 0xFFFFFFFFu;
  if (rsl_encode_proxy(&params, &pic, build_max_width, build_max_slice_mbs, 0, &r) == RSL_OK)
    bytes = r.frame_bytes;
  rsl_result_free(&r);
  return (int)bytes;
}

/* 8x8 blocks of the proxy frame, for the speed over both frames */
int tb_job_proxy_blocks(int id) {
  tb_job *job = proxy_job(id, "tb_job_proxy_blocks");
  const rsl_geometry *g = &job->proxy.geometry;
  return g->mb_cols * g->mb_rows * (job->params.chroma444 ? 12 : 8);
}

/* Read units of the proxy planes' samples, which the proxy pass reads */
int tb_job_proxy_read_beats(int id) {
  tb_job *job = proxy_job(id, "tb_job_proxy_read_beats");
  uint64_t bytes = 0;
  int c;
  for (c = 0; c < proxy_planes(job); c++) {
    bytes += round_read(2u * (uint64_t)job->proxy.plane_width[c]) *
             (uint64_t)job->proxy.params.height;
  }
  return (int)(bytes / read_unit);
}

/*
 * Proxy plane (0 Y, 1 Cb, 2 Cr, 3 alpha) of any proxy job whose sample bytes
 * hold the address, or -1, so a memory model can aim an error at the proxy
 */
int tb_proxy_plane_of(long long address) {
  uint64_t a = (uint64_t)address;
  int id, c;
  for (id = 0; id < MAX_JOBS; id++) {
    const tb_job *job = &jobs[id];
    if (!job->used || !job->proxy.enabled) continue;
    for (c = 0; c < proxy_planes(job); c++) {
      uint64_t low = job->proxy.plane_addr[c];
      uint64_t high = low + (uint64_t)job->proxy.stride[c] * (uint64_t)job->proxy.params.height;
      if (a >= low && a < high &&
          (a - low) % job->proxy.stride[c] < 2u * (uint32_t)job->proxy.plane_width[c])
        return c;
    }
  }
  return -1;
}

/*
 * Proxy geometry of a source (field_mode 0 progressive, 1 top first, 2
 * bottom first): which 0 W_p, 1 H_p, 2 num_slices, 3 data_offset, 4 slices
 * of the first coded field, 5 lines of the top proxy field, 6 lines of the
 * bottom proxy field
 */
int tb_proxy_geometry(int width, int height, int slice_mbs, int field_mode, int which) {
  rsl_geometry g;
  int proxy_width, proxy_height;
  rsl_proxy_size(width, height, field_mode != 0, &proxy_width, &proxy_height);
  proxy_geometry(width, height, slice_mbs, field_mode != 0, field_mode == 2, &g);
  switch (which) {
    case 0:
      return proxy_width;
    case 1:
      return proxy_height;
    case 2:
      return (int)g.num_slices;
    case 3:
      return (int)g.data_offset;
    case 4:
      return (int)g.first_slices;
    case 5:
      return field_mode ? (proxy_height + 1) / 2 : proxy_height;
    default:
      return field_mode ? proxy_height / 2 : 0;
  }
}
