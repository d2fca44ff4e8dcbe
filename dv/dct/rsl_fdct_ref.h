/* Forward DCT reference */

#ifndef RSL_FDCT_REF_H
#define RSL_FDCT_REF_H

#ifdef __cplusplus
extern "C" {
#endif

void rsl_fdct_ref(const int in[64], int out[64]);

#ifdef __cplusplus
}
#endif

#endif
