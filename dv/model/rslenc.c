/* Reference encoder and decoder command line */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rsl_model.h"

static void usage(void) {
  fprintf(stderr,
          "usage: rslenc encode -i in.yuv -W width -H height -f 422|444 -d 10|12\n"
          "                     -s slice_mbs -r low|middle|high|<bpp> [-n frames]\n"
          "                     -o out.rsl [-a alpha.yuv | -l] [-I top|bottom] [-q] [-v]\n"
          "                     [-p proxy.rsl [-P proxy.yuv]]\n"
          "       rslenc decode -i in.rsl -o out.yuv [-a alpha.yuv]\n"
          "       rslenc sizes -i in.yuv -W width -H height -f 422|444 -d 10|12 -s slice_mbs\n"
          "  -a  encode: code an alpha plane read from this file, W x H samples a frame\n"
          "      decode: write the alpha plane of every frame with alpha to this file\n"
          "  -l  code the picture's own luma again as its alpha plane\n"
          "  -I  code every frame interlaced, as two fields, this field first in time\n"
          "  -p  also code the quarter-resolution proxy of every frame, at the same rate\n"
          "  -P  write the proxy pictures (Y, Cb, Cr) to this file\n"
          "  -q  skip the smaller-fit statistic (codes 15 scales a slice, not 64)\n"
          "  -v  print every slice: scale, budget, size, luma and alpha bytes\n"
          "  sizes prints the exact size of every slice of the first frame at scales 1 to 64\n");
}

/* Bits per luma pixel of the named rates, by chroma format */
static double named_rate(const char *name, int chroma444) {
  static const char *names[3] = {"low", "middle", "high"};
  static const double rates[2][3] = {{1.5, 3.0, 6.0}, {2.25, 4.5, 9.0}};
  int i;
  for (i = 0; i < 3; i++)
    if (strcmp(name, names[i]) == 0) return rates[chroma444][i];
  return atof(name);
}

static int compare_int(const void *a, const void *b) {
  return *(const int *)a - *(const int *)b;
}

/* Make, code and write the proxy of one frame */
static int encode_proxy(const rsl_params *params, const rsl_params *proxy,
                        const rsl_picture *source, uint16_t *const plane[4], const int stride[4],
                        int stat, int frame, FILE *out, FILE *picture_out) {
  rsl_picture pic;
  rsl_result result;
  int c;

  rsl_proxy_picture(params, source, plane, stride);
  memset(&pic, 0, sizeof(pic));
  for (c = 0; c < (proxy->alpha ? 4 : 3); c++) {
    pic.plane[c] = plane[c];
    pic.stride[c] = stride[c];
  }
  rsl_encode_proxy(proxy, &pic, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, stat, &result);
  if (result.code != RSL_OK) {
    fprintf(stderr, "rslenc: proxy of frame %d result code %d\n", frame, result.code);
    rsl_result_free(&result);
    return 1;
  }
  fwrite(result.frame, 1, result.frame_bytes, out);

  /* Proxy picture as little-endian containers */
  if (picture_out) {
    for (c = 0; c < 3; c++) {
      size_t k, count = (size_t)stride[c] * (size_t)proxy->height;
      for (k = 0; k < count; k++) {
        uint8_t bytes[2] = {(uint8_t)plane[c][k], (uint8_t)(plane[c][k] >> 8)};
        fwrite(bytes, 1, 2, picture_out);
      }
    }
  }
  printf("proxy %d: %dx%d, %u bytes, %.4f of target\n", frame, proxy->width, proxy->height,
         result.frame_bytes, (double)result.frame_bytes / proxy->target);
  rsl_result_free(&result);
  return 0;
}

static int encode_clip(int argc, char **argv) {
  const char *in_name = NULL, *out_name = NULL, *rate_name = NULL, *alpha_name = NULL;
  const char *field_order = NULL;
  const char *proxy_name = NULL, *proxy_picture_name = NULL;
  int alpha_luma = 0;
  int width = 0, height = 0, format = 422, depth = 10, slice_mbs = 8;
  int max_frames = -1, stat = 1, verbose = 0;
  rsl_params params, proxy;
  FILE *in, *out, *alpha_in = NULL, *proxy_out = NULL, *proxy_picture_out = NULL;
  uint16_t *proxy_plane[4] = {NULL, NULL, NULL, NULL};
  int proxy_stride[4] = {0, 0, 0, 0};
  size_t chroma_w, plane_samples[3], frame_samples;
  uint16_t *alpha = NULL;
  uint16_t *samples;
  uint8_t *raw;
  double rate;
  int frames = 0, i, status = 0;
  uint64_t total_bytes = 0, total_target = 0, total_slices = 0, excluded = 0;
  uint64_t smaller_fit = 0, over_target = 0, unfit = 0, alpha_total = 0;
  double fill_sum = 0.0, worst_ratio = 0.0;
  int fill_frames = 0;
  uint64_t histogram[64];
  int *all_scales = NULL;
  size_t all_count = 0, all_capacity = 0;

  /* Options */
  for (i = 2; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (strcmp(arg, "-q") == 0) {
      stat = 0;
      continue;
    }
    if (strcmp(arg, "-v") == 0) {
      verbose = 1;
      continue;
    }
    if (strcmp(arg, "-l") == 0) {
      alpha_luma = 1;
      continue;
    }
    if (!value) {
      usage();
      return 2;
    }
    i++;
    if (strcmp(arg, "-i") == 0)
      in_name = value;
    else if (strcmp(arg, "-o") == 0)
      out_name = value;
    else if (strcmp(arg, "-W") == 0)
      width = atoi(value);
    else if (strcmp(arg, "-H") == 0)
      height = atoi(value);
    else if (strcmp(arg, "-f") == 0)
      format = atoi(value);
    else if (strcmp(arg, "-d") == 0)
      depth = atoi(value);
    else if (strcmp(arg, "-s") == 0)
      slice_mbs = atoi(value);
    else if (strcmp(arg, "-r") == 0)
      rate_name = value;
    else if (strcmp(arg, "-n") == 0)
      max_frames = atoi(value);
    else if (strcmp(arg, "-a") == 0)
      alpha_name = value;
    else if (strcmp(arg, "-I") == 0)
      field_order = value;
    else if (strcmp(arg, "-p") == 0)
      proxy_name = value;
    else if (strcmp(arg, "-P") == 0)
      proxy_picture_name = value;
    else {
      usage();
      return 2;
    }
  }
  if (!in_name || !out_name || !rate_name || width <= 0 || height <= 0 ||
      (format != 422 && format != 444) || (alpha_name && alpha_luma) ||
      (proxy_picture_name && !proxy_name) ||
      (field_order && strcmp(field_order, "top") != 0 && strcmp(field_order, "bottom") != 0)) {
    usage();
    return 2;
  }

  /* Descriptor with the test matrix */
  memset(&params, 0, sizeof(params));
  params.width = width;
  params.height = height;
  params.chroma444 = format == 444;
  params.bit_depth = depth;
  params.slice_mbs = slice_mbs;
  params.alpha = alpha_name || alpha_luma;
  params.interlaced = field_order != NULL;
  params.bottom_first = field_order && strcmp(field_order, "bottom") == 0;
  for (i = 0; i < 64; i++) {
    int u = i % 8, v = i / 8;
    params.matrix_y[i] = params.matrix_c[i] = (uint8_t)(1 + ((u + v) >> 1));
  }
  rate = named_rate(rate_name, params.chroma444);
  params.target = (uint32_t)floor((double)width * (double)height * rate / 8.0);
  {
    rsl_geometry g;
    uint64_t worst;
    rsl_frame_geometry_ex(width, height, slice_mbs, params.interlaced, params.bottom_first, &g);
    worst = g.data_offset + (uint64_t)g.num_slices * (params.chroma444 ? 24580u : 16388u);
    if (params.alpha) worst += (uint64_t)g.num_slices * (RSL_ALPHA_HDR_BYTES + 8192u);
    params.out_size = worst > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)worst;
  }

  chroma_w = params.chroma444 ? (size_t)width : (size_t)(width + 1) / 2;
  plane_samples[0] = (size_t)width * (size_t)height;
  plane_samples[1] = plane_samples[2] = chroma_w * (size_t)height;
  frame_samples = plane_samples[0] + 2 * plane_samples[1];
  samples = malloc(frame_samples * sizeof(uint16_t));
  raw = malloc(frame_samples * 2);
  in = fopen(in_name, "rb");
  out = fopen(out_name, "wb");
  if (!samples || !raw || !in || !out) {
    fprintf(stderr, "rslenc: cannot open %s or %s\n", in_name, out_name);
    return 1;
  }
  if (alpha_name) {
    alpha = malloc(plane_samples[0] * sizeof(uint16_t));
    alpha_in = fopen(alpha_name, "rb");
    if (!alpha || !alpha_in) {
      fprintf(stderr, "rslenc: cannot open %s\n", alpha_name);
      return 1;
    }
  }
  /* Proxy descriptor at the same rate, with a buffer that cannot overflow */
  if (proxy_name) {
    rsl_geometry g;
    int widths[4], c;
    uint64_t worst;
    rsl_proxy_params(&params, 0, 0, &proxy);
    proxy.target = (uint32_t)floor((double)proxy.width * (double)proxy.height * rate / 8.0);
    rsl_frame_geometry_ex(proxy.width, proxy.height, slice_mbs, proxy.interlaced,
                          proxy.bottom_first, &g);
    worst = g.data_offset + (uint64_t)g.num_slices * (proxy.chroma444 ? 24580u : 16388u);
    if (proxy.alpha) worst += (uint64_t)g.num_slices * (RSL_ALPHA_HDR_BYTES + 8192u);
    proxy.out_size = worst > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)worst;
    if (!rsl_proxy_valid(&params, proxy.target, proxy.out_size)) {
      fprintf(stderr, "rslenc: a proxy needs a picture of at least %d x %d\n", RSL_PROXY_MIN_SOURCE,
              RSL_PROXY_MIN_SOURCE);
      return 2;
    }
    rsl_plane_widths(&proxy, widths);
    for (c = 0; c < 4; c++) {
      proxy_stride[c] = widths[c];
      proxy_plane[c] = calloc((size_t)widths[c] * (size_t)proxy.height, sizeof(uint16_t));
      if (!proxy_plane[c]) {
        fprintf(stderr, "rslenc: out of memory for the proxy picture\n");
        return 1;
      }
    }
    proxy_out = fopen(proxy_name, "wb");
    if (proxy_picture_name) proxy_picture_out = fopen(proxy_picture_name, "wb");
    if (!proxy_out || (proxy_picture_name && !proxy_picture_out)) {
      fprintf(stderr, "rslenc: cannot open %s\n", proxy_out ? proxy_picture_name : proxy_name);
      return 1;
    }
  }

  memset(histogram, 0, sizeof(histogram));
  printf("encode %s: %dx%d %d %d-bit, slices of %d, target %u bytes (%.3g bpp)%s%s%s\n",
         in_name, width, height, format, depth, slice_mbs, params.target, rate,
         params.alpha ? ", alpha from " : "", alpha_name ? alpha_name : alpha_luma ? "luma" : "",
         !field_order ? "" : params.bottom_first ? ", interlaced, bottom field first"
                                                 : ", interlaced, top field first");

  /* Frames */
  while (max_frames < 0 || frames < max_frames) {
    rsl_picture pic;
    rsl_result result;
    size_t k;
    uint32_t j, counted = 0;
    double fill = 0.0;
    if (fread(raw, 2, frame_samples, in) != frame_samples) break;
    for (k = 0; k < frame_samples; k++)
      samples[k] = (uint16_t)(raw[2 * k] | (raw[2 * k + 1] << 8));
    pic.plane[0] = samples;
    pic.plane[1] = samples + plane_samples[0];
    pic.plane[2] = samples + plane_samples[0] + plane_samples[1];
    pic.stride[0] = width;
    pic.stride[1] = pic.stride[2] = (int)chroma_w;
    pic.plane[3] = NULL;
    pic.stride[3] = 0;

    /* Alpha plane from its own file or from luma */
    if (alpha_in) {
      if (fread(raw, 2, plane_samples[0], alpha_in) != plane_samples[0]) {
        fprintf(stderr, "rslenc: %s ends before frame %d\n", alpha_name, frames);
        status = 1;
        break;
      }
      for (k = 0; k < plane_samples[0]; k++)
        alpha[k] = (uint16_t)(raw[2 * k] | (raw[2 * k + 1] << 8));
      pic.plane[3] = alpha;
      pic.stride[3] = width;
    } else if (alpha_luma) {
      pic.plane[3] = pic.plane[0];
      pic.stride[3] = width;
    }

    rsl_encode_ex(&params, &pic, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, stat, &result);
    if (result.code != RSL_OK) {
      fprintf(stderr, "rslenc: frame %d result code %d\n", frames, result.code);
      rsl_result_free(&result);
      status = 1;
      break;
    }
    fwrite(result.frame, 1, result.frame_bytes, out);
    if (proxy_out && encode_proxy(&params, &proxy, &pic, proxy_plane, proxy_stride, stat, frames,
                                  proxy_out, proxy_picture_out)) {
      rsl_result_free(&result);
      status = 1;
      break;
    }

    /* Statistics */
    for (j = 0; j < result.num_slices; j++) {
      int s = result.scale[j];
      histogram[s - 1]++;
      if ((int64_t)result.size[j] > result.budget[j]) unfit++;
      if (result.budget[j] > 0 && s > 1) {
        double ratio = (double)result.size[j] / (double)result.budget[j];
        fill += ratio < 1.0 ? ratio : 1.0;
        counted++;
      } else {
        excluded++;
      }
      if (verbose)
        printf("  frame %d slice %u: scale %d budget %lld size %u luma %u alpha %u\n", frames,
               j, s, (long long)result.budget[j], result.size[j], result.luma_bytes[j],
               result.alpha_bytes[j]);
      alpha_total += result.alpha_bytes[j];
      if (all_count == all_capacity) {
        all_capacity = all_capacity * 2 + 1024;
        all_scales = realloc(all_scales, all_capacity * sizeof(int));
      }
      all_scales[all_count++] = s;
    }
    if (counted) {
      fill_sum += fill / counted;
      fill_frames++;
    }
    total_slices += result.num_slices;
    total_bytes += result.frame_bytes;
    total_target += params.target;
    smaller_fit += result.smaller_fit;
    if (result.frame_bytes > params.target) over_target++;
    if ((double)result.frame_bytes / params.target > worst_ratio)
      worst_ratio = (double)result.frame_bytes / params.target;
    printf("frame %d: %u bytes, %.4f of target, fill %.4f\n", frames, result.frame_bytes,
           (double)result.frame_bytes / params.target, counted ? fill / counted : 0.0);
    fflush(stdout);
    rsl_result_free(&result);
    frames++;
  }
  fclose(in);
  fclose(out);
  if (alpha_in) fclose(alpha_in);
  if (proxy_out) fclose(proxy_out);
  if (proxy_picture_out) fclose(proxy_picture_out);
  for (i = 0; i < 4; i++) free(proxy_plane[i]);

  /* Clip summary */
  if (frames > 0) {
    double mean_scale = 0.0;
    qsort(all_scales, all_count, sizeof(int), compare_int);
    for (i = 0; i < (int)all_count; i++) mean_scale += all_scales[i];
    mean_scale /= (double)all_count;
    printf("frames         %d\n", frames);
    printf("bytes          %llu of %llu target (%.4f), largest frame %.4f of target, "
           "%llu frames over\n",
           (unsigned long long)total_bytes, (unsigned long long)total_target,
           (double)total_bytes / (double)total_target, worst_ratio,
           (unsigned long long)over_target);
    if (params.alpha)
      printf("alpha bytes    %llu (%.4f of all bytes)\n", (unsigned long long)alpha_total,
             (double)alpha_total / (double)total_bytes);
    if (fill_frames)
      printf("mean fill      %.4f (%.2f%% of slices left out)\n", fill_sum / fill_frames,
             100.0 * (double)excluded / (double)total_slices);
    else
      printf("mean fill      none (every slice left out)\n");
    printf("scales         min %d, median %d, mean %.2f, max %d, %llu slices over budget\n",
           all_scales[0], all_scales[all_count / 2], mean_scale, all_scales[all_count - 1],
           (unsigned long long)unfit);
    printf("scale bands   ");
    for (i = 0; i < 8; i++) {
      uint64_t band = 0;
      int s;
      for (s = 0; s < 8; s++) band += histogram[i * 8 + s];
      printf(" %d-%d:%llu", i * 8 + 1, i * 8 + 8, (unsigned long long)band);
    }
    printf("\n");
    if (stat)
      printf("smaller fit    %llu of %llu slices (%.3f%%)\n", (unsigned long long)smaller_fit,
             (unsigned long long)total_slices, 100.0 * (double)smaller_fit / (double)total_slices);
    else
      printf("smaller fit    not computed\n");
  } else {
    fprintf(stderr, "rslenc: no whole frame in %s\n", in_name);
    status = 1;
  }
  free(all_scales);
  free(alpha);
  free(samples);
  free(raw);
  return status;
}

static int decode_clip(int argc, char **argv) {
  const char *in_name = NULL, *out_name = NULL, *alpha_name = NULL;
  FILE *in, *out, *alpha_out = NULL;
  uint8_t *data;
  long length;
  uint32_t offset = 0;
  int frames = 0, i;

  for (i = 2; i + 1 < argc; i += 2) {
    if (strcmp(argv[i], "-i") == 0)
      in_name = argv[i + 1];
    else if (strcmp(argv[i], "-o") == 0)
      out_name = argv[i + 1];
    else if (strcmp(argv[i], "-a") == 0)
      alpha_name = argv[i + 1];
    else {
      usage();
      return 2;
    }
  }
  if (!in_name || !out_name) {
    usage();
    return 2;
  }
  in = fopen(in_name, "rb");
  if (!in) {
    fprintf(stderr, "rslenc: cannot open %s\n", in_name);
    return 1;
  }
  fseek(in, 0, SEEK_END);
  length = ftell(in);
  fseek(in, 0, SEEK_SET);
  data = malloc((size_t)length + 1);
  if (!data || fread(data, 1, (size_t)length, in) != (size_t)length) {
    fprintf(stderr, "rslenc: cannot read %s\n", in_name);
    return 1;
  }
  fclose(in);
  out = fopen(out_name, "wb");
  if (alpha_name) alpha_out = fopen(alpha_name, "wb");
  if (!out || (alpha_name && !alpha_out)) {
    fprintf(stderr, "rslenc: cannot open %s\n", !out ? out_name : alpha_name);
    return 1;
  }

  /* Frames back to back */
  while (offset < (uint32_t)length) {
    rsl_header h;
    uint16_t *planes[4];
    int stride[4], p, status;
    size_t samples[4], k;
    status = rsl_parse_header(data + offset, (uint32_t)length - offset, &h);
    if (status) {
      fprintf(stderr, "rslenc: frame %d: bad header (%d)\n", frames, status);
      return 1;
    }
    stride[0] = h.width;
    stride[1] = stride[2] = h.chroma444 ? h.width : (h.width + 1) / 2;
    stride[3] = h.width;
    for (p = 0; p < 4; p++) {
      samples[p] = (size_t)stride[p] * (size_t)h.height;
      planes[p] = calloc(samples[p], sizeof(uint16_t));
    }
    status = rsl_decode_ex(data + offset, h.frame_bytes, planes, stride);
    if (status) {
      fprintf(stderr, "rslenc: frame %d: decode error %d\n", frames, status);
      return 1;
    }
    for (p = 0; p < 4; p++) {
      FILE *file = p < 3 ? out : alpha_out;
      for (k = 0; file && (p < 3 || h.alpha) && k < samples[p]; k++) {
        uint8_t pair[2];
        pair[0] = (uint8_t)planes[p][k];
        pair[1] = (uint8_t)(planes[p][k] >> 8);
        fwrite(pair, 1, 2, file);
      }
      free(planes[p]);
    }
    printf("frame %d: %s%dx%d %s %d-bit%s%s, %u slices, %u bytes decoded\n", frames,
           h.proxy ? "proxy " : "", h.width, h.height, h.chroma444 ? "444" : "422", h.bit_depth,
           h.alpha ? " with alpha" : "",
           h.field_mode == 0   ? ""
           : h.field_mode == 1 ? " interlaced top field first"
                               : " interlaced bottom field first",
           h.num_slices, h.frame_bytes);
    offset += h.frame_bytes;
    frames++;
  }
  fclose(out);
  if (alpha_out) fclose(alpha_out);
  free(data);
  printf("decoded %d frames\n", frames);
  return frames > 0 ? 0 : 1;
}

/* Exact size of every slice of one frame at every scale, with the test matrix */
static int slice_sizes(int argc, char **argv) {
  const char *in_name = NULL;
  int width = 0, height = 0, format = 422, depth = 10, slice_mbs = 8;
  rsl_params params;
  rsl_picture pic;
  rsl_geometry g;
  FILE *in;
  size_t chroma_w, count, k;
  uint16_t *samples;
  uint8_t *raw;
  uint32_t j;
  int i, status = 0;

  for (i = 2; i + 1 < argc; i += 2) {
    const char *arg = argv[i], *value = argv[i + 1];
    if (strcmp(arg, "-i") == 0)
      in_name = value;
    else if (strcmp(arg, "-W") == 0)
      width = atoi(value);
    else if (strcmp(arg, "-H") == 0)
      height = atoi(value);
    else if (strcmp(arg, "-f") == 0)
      format = atoi(value);
    else if (strcmp(arg, "-d") == 0)
      depth = atoi(value);
    else if (strcmp(arg, "-s") == 0)
      slice_mbs = atoi(value);
    else {
      usage();
      return 2;
    }
  }
  if (i != argc || !in_name || width <= 0 || height <= 0 || (format != 422 && format != 444)) {
    usage();
    return 2;
  }

  /* Descriptor with the test matrix and a target that every slice meets */
  memset(&params, 0, sizeof(params));
  params.width = width;
  params.height = height;
  params.chroma444 = format == 444;
  params.bit_depth = depth;
  params.slice_mbs = slice_mbs;
  for (i = 0; i < 64; i++) {
    int u = i % 8, v = i / 8;
    params.matrix_y[i] = params.matrix_c[i] = (uint8_t)(1 + ((u + v) >> 1));
  }
  params.target = params.out_size = 0xFFFFFFFFu;

  /* First frame */
  chroma_w = params.chroma444 ? (size_t)width : (size_t)(width + 1) / 2;
  count = ((size_t)width + 2 * chroma_w) * (size_t)height;
  samples = malloc(count * sizeof(uint16_t));
  raw = malloc(count * 2);
  in = fopen(in_name, "rb");
  if (!samples || !raw || !in || fread(raw, 2, count, in) != count) {
    fprintf(stderr, "rslenc: cannot read a frame from %s\n", in_name);
    return 1;
  }
  fclose(in);
  for (k = 0; k < count; k++) samples[k] = (uint16_t)(raw[2 * k] | (raw[2 * k + 1] << 8));
  memset(&pic, 0, sizeof(pic));
  pic.plane[0] = samples;
  pic.plane[1] = samples + (size_t)width * (size_t)height;
  pic.plane[2] = pic.plane[1] + chroma_w * (size_t)height;
  pic.stride[0] = width;
  pic.stride[1] = pic.stride[2] = (int)chroma_w;

  /* One line a slice */
  rsl_frame_geometry(width, height, slice_mbs, &g);
  printf("sizes %s: %dx%d %d %d-bit, slices of %d, data_offset %u, %u slices\n", in_name, width,
         height, format, depth, slice_mbs, g.data_offset, g.num_slices);
  for (j = 0; j < g.num_slices; j++) {
    uint32_t sizes[65];
    int s;
    if (rsl_slice_sizes(&params, &pic, j, sizes)) {
      fprintf(stderr, "rslenc: descriptor refused\n");
      status = 1;
      break;
    }
    printf("slice %u:", j);
    for (s = 1; s <= 64; s++) printf(" %u", sizes[s]);
    printf("\n");
  }
  free(samples);
  free(raw);
  return status;
}

int main(int argc, char **argv) {
  if (argc >= 2 && strcmp(argv[1], "encode") == 0) return encode_clip(argc, argv);
  if (argc >= 2 && strcmp(argv[1], "decode") == 0) return decode_clip(argc, argv);
  if (argc >= 2 && strcmp(argv[1], "sizes") == 0) return slice_sizes(argc, argv);
  usage();
  return 2;
}
