/* Rossland-VENC register map */

#ifndef RSL_VENC_REGS_H
#define RSL_VENC_REGS_H

/* Register offsets */
#define RSL_ID               0x000u
#define RSL_STATUS           0x004u
#define RSL_CONTROL          0x008u
#define RSL_IRQ_STATUS       0x00Cu
#define RSL_IRQ_ENABLE       0x010u
#define RSL_ERROR            0x014u
#define RSL_SUBMIT           0x018u
#define RSL_RESULT           0x020u
#define RSL_RESULT_BYTES     0x024u
#define RSL_RESULT_POP       0x028u
#define RSL_RESULT_PROXY_BYTES 0x02Cu
#define RSL_CONFIG           0x030u
#define RSL_Y_ADDR_LO        0x100u
#define RSL_Y_ADDR_HI        0x104u
#define RSL_CB_ADDR_LO       0x108u
#define RSL_CB_ADDR_HI       0x10Cu
#define RSL_CR_ADDR_LO       0x110u
#define RSL_CR_ADDR_HI       0x114u
#define RSL_Y_STRIDE         0x118u
#define RSL_C_STRIDE         0x11Cu
#define RSL_OUT_ADDR_LO      0x120u
#define RSL_OUT_ADDR_HI      0x124u
#define RSL_OUT_SIZE         0x128u
#define RSL_INDEX_ADDR_LO    0x12Cu
#define RSL_INDEX_ADDR_HI    0x130u
#define RSL_SIZE             0x134u
#define RSL_FORMAT           0x138u
#define RSL_TARGET           0x13Cu
#define RSL_TAG              0x140u
#define RSL_ALPHA_ADDR_LO    0x144u
#define RSL_ALPHA_ADDR_HI    0x148u
#define RSL_ALPHA_STRIDE     0x14Cu
#define RSL_PROXY_Y_ADDR_LO      0x150u
#define RSL_PROXY_Y_ADDR_HI      0x154u
#define RSL_PROXY_CB_ADDR_LO     0x158u
#define RSL_PROXY_CB_ADDR_HI     0x15Cu
#define RSL_PROXY_CR_ADDR_LO     0x160u
#define RSL_PROXY_CR_ADDR_HI     0x164u
#define RSL_PROXY_ALPHA_ADDR_LO  0x168u
#define RSL_PROXY_ALPHA_ADDR_HI  0x16Cu
#define RSL_PROXY_Y_STRIDE       0x170u
#define RSL_PROXY_C_STRIDE       0x174u
#define RSL_PROXY_OUT_ADDR_LO    0x178u
#define RSL_PROXY_OUT_ADDR_HI    0x17Cu
#define RSL_PROXY_OUT_SIZE       0x180u
#define RSL_PROXY_INDEX_ADDR_LO  0x184u
#define RSL_PROXY_INDEX_ADDR_HI  0x188u
#define RSL_PROXY_TARGET         0x18Cu
#define RSL_MATRIX_Y(n)      (0x200u + 4u * (n))
#define RSL_MATRIX_C(n)      (0x240u + 4u * (n))
#define RSL_ACTIVITY(r)      (0x400u + 4u * (r))

#define RSL_ID_VALUE         0x52560001u

/* STATUS fields */
#define RSL_STATUS_IDLE          (1u << 0)
#define RSL_STATUS_BUSY          (1u << 1)
#define RSL_STATUS_QUEUE_FULL    (1u << 2)
#define RSL_STATUS_RESULT_VALID  (1u << 3)
#define RSL_STATUS_QUEUED(s)     (((s) >> 8) & 0xFu)
#define RSL_STATUS_RESULTS(s)    (((s) >> 12) & 0xFu)

/* CONFIG fields: lane count, read beat bytes, plane alignment bytes */
#define RSL_CONFIG_LANES(c)        ((c) & 0xFu)
#define RSL_CONFIG_READ_BEAT(c)    (((c) >> 8) & 0xFFu)
#define RSL_CONFIG_PLANE_ALIGN(c)  (((c) >> 16) & 0xFFu)

/* CONTROL fields */
#define RSL_CONTROL_ABORT    (1u << 0)
#define RSL_CONTROL_STOP     (1u << 1)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define RSL_IRQ_DONE         (1u << 0)
#define RSL_IRQ_ERROR        (1u << 1)
#define RSL_IRQ_QUEUE_SPACE  (1u << 2)

/* ERROR bits */
#define RSL_ERROR_SUBMIT_FULL  (1u << 0)
#define RSL_ERROR_POP_EMPTY    (1u << 1)

/* SIZE and FORMAT fields */
#define RSL_SIZE_VALUE(w, h)     (((unsigned)(h) << 16) | ((unsigned)(w) & 0xFFFFu))
#define RSL_CHROMA_422           0u
#define RSL_CHROMA_444           1u
#define RSL_FORMAT_VALUE(chroma, depth, slice_mbs) \
  (((unsigned)(chroma) & 0x3u) | (((unsigned)(depth) & 0xFu) << 8) | \
   (((unsigned)(slice_mbs) & 0xFu) << 16))
#define RSL_FORMAT_ALPHA         (1u << 24)
#define RSL_FORMAT_INTERLACED    (1u << 25)
#define RSL_FORMAT_BOTTOM_FIRST  (1u << 26)
#define RSL_FORMAT_PROXY         (1u << 27)

/* Slice count and data offset of a frame, interlaced or not */
static inline unsigned rsl_ceil_div(unsigned a, unsigned b) { return (a + b - 1u) / b; }
static inline unsigned rsl_num_slices(unsigned w, unsigned h, unsigned slice_mbs, int interlaced) {
  unsigned per_row = rsl_ceil_div(rsl_ceil_div(w, 16u), slice_mbs);
  unsigned rows = interlaced ? rsl_ceil_div((h + 1u) / 2u, 16u) + rsl_ceil_div(h / 2u, 16u)
                             : rsl_ceil_div(h, 16u);
  return per_row * rows;
}
static inline unsigned rsl_index_bytes(unsigned num_slices) { return 4u * num_slices; }
static inline unsigned rsl_data_offset(unsigned num_slices) {
  return 160u + 32u * rsl_ceil_div(2u * num_slices, 32u);
}

/* Proxy geometry, slice count and data offset */
static inline unsigned rsl_proxy_width(unsigned w) { return rsl_ceil_div(w, 2u); }
static inline unsigned rsl_proxy_height(unsigned h, int interlaced) {
  return interlaced ? rsl_ceil_div((h + 1u) / 2u, 2u) + rsl_ceil_div(h / 2u, 2u)
                    : rsl_ceil_div(h, 2u);
}
static inline unsigned rsl_proxy_chroma_width(unsigned w, int chroma444) {
  return chroma444 ? rsl_proxy_width(w) : rsl_ceil_div(rsl_proxy_width(w), 2u);
}
static inline unsigned rsl_proxy_num_slices(unsigned w, unsigned h, unsigned slice_mbs,
                                            int interlaced) {
  return rsl_num_slices(rsl_proxy_width(w), rsl_proxy_height(h, interlaced), slice_mbs,
                        interlaced);
}
static inline unsigned rsl_proxy_data_offset(unsigned w, unsigned h, unsigned slice_mbs,
                                             int interlaced) {
  return rsl_data_offset(rsl_proxy_num_slices(w, h, slice_mbs, interlaced));
}

/* RESULT fields */
#define RSL_RESULT_CODE(r)         ((r) & 0xFu)
#define RSL_RESULT_INDEX_VALID     (1u << 4)
#define RSL_RESULT_PROXY_INDEX_VALID (1u << 5)
#define RSL_RESULT_PROXY_PASS      (1u << 6)
#define RSL_RESULT_TAG(r)          (((r) >> 16) & 0xFFFFu)
#define RSL_RESULT_OK              0u
#define RSL_RESULT_READ_ERROR      1u
#define RSL_RESULT_WRITE_ERROR     2u
#define RSL_RESULT_OVERFLOW        3u
#define RSL_RESULT_ABORTED         4u
#define RSL_RESULT_INVALID         5u

/* Sizes */
#define RSL_QUEUE_DEPTH      8u
#define RSL_RESULT_DEPTH     8u
#define RSL_PROXY_MIN_SIZE   32u

/* Output buffers and index tables take RSL_ALIGN on every build, and so do
   the planes of the two-lane builds. Read CONFIG for the build's plane
   alignment, or place every plane at RSL_ALIGN_THREE_LANE to suit both. */
#define RSL_ALIGN            32u
#define RSL_ALIGN_THREE_LANE 64u

/* Smallest valid proxy strides of the two-lane builds, and proxy plane sizes in bytes */
static inline unsigned rsl_proxy_y_stride_min(unsigned w) {
  return RSL_ALIGN * rsl_ceil_div(2u * rsl_proxy_width(w), RSL_ALIGN);
}
static inline unsigned rsl_proxy_c_stride_min(unsigned w, int chroma444) {
  return RSL_ALIGN * rsl_ceil_div(2u * rsl_proxy_chroma_width(w, chroma444), RSL_ALIGN);
}
static inline unsigned long long rsl_proxy_plane_bytes(unsigned h, int interlaced,
                                                       unsigned stride) {
  return (unsigned long long)rsl_proxy_height(h, interlaced) * stride;
}

#endif
