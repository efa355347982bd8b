/* C entry points of the reference model, for DPI-C and plain C callers */

#ifndef CYB_MODEL_C_H
#define CYB_MODEL_C_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Arrays are 432 entries unless noted. Field elements are passed as int.
   From SystemVerilog, a fixed-size unpacked array of byte, byte unsigned or
   int maps onto these pointers. */

void cyb_c_encode_row(uint8_t* cw);
void cyb_c_syndrome(const uint8_t* bits, int* synd /* s1, s3, s5, s7 */);
void cyb_c_pos_synd(int pos, int* synd);
int cyb_c_pos_locator(int pos);
int cyb_c_gf_mul(int a, int b);

/* returns ok; count, pos[4] (-1 unused) and loc[4] (0 unused) */
int cyb_c_bch_decode(const int* synd, int chain_start, int* count, int* pos, int* loc);

/* returns 1 when uncorrectable; ext_out and hd_out are 432 entries;
   lrp is 8 entries; select is best, competitor, metric_best, metric_comp */
int cyb_c_soft_decode(const int8_t* llr, const int8_t* ext, int alpha, int beta, int tp,
                      int chain_start, int8_t* ext_out, uint8_t* hd_out, int* lrp,
                      int* select);

/* per-lane view of the same decode: lane_ok and lane_metric are 93 entries,
   synd is S1, S3, S5, S7 of the hard decision */
void cyb_c_soft_lanes(const int8_t* llr, const int8_t* ext, int alpha, int tp, int chain_start,
                      int* synd, int* lane_ok, int* lane_metric);

/* returns 1 when uncorrectable; count and pos[4] of the flips */
int cyb_c_hard_decode(const uint8_t* dec, int chain_start, int* count, int* pos);

/* soft input r = sat(L + floor((alpha * W + 8) / 16)) */
int cyb_c_soft_input(int llr, int ext, int alpha);

#ifdef __cplusplus
}
#endif

#endif
