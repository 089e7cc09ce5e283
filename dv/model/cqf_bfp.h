#ifndef CQF_BFP_H
#define CQF_BFP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CQF_BFP_VALUES 24
#define CQF_BFP_MAX_BYTES 49

/* Mantissa width of a udCompHdr: 0 for uncompressed, -1 if unsupported */
int cqf_bfp_width(unsigned comp_hdr);

/* Bytes of one PRB under a udCompHdr, -1 if unsupported */
int cqf_bfp_prb_bytes(unsigned comp_hdr);

/* Values are I0, Q0, I1, Q1 .. Q11. Bit 11 of remask is RE 0. Bytes past the
   returned count are cleared. */
int cqf_bfp_compress_prb(const int16_t values[24], unsigned comp_hdr, unsigned remask, uint8_t out[49]);

/* Returns the bytes consumed, -1 if comp_hdr is unsupported */
int cqf_bfp_decompress_prb(const uint8_t *in, unsigned comp_hdr, int16_t values[24]);

#ifdef __cplusplus
}
#endif

#endif
