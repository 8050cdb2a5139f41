/* DPI-C entry points of the reference model */
#include "svdpi.h"
#include "tak_model.h"

/* Verilator builds .c sources as C++, so the entry points need C linkage */
#ifdef __cplusplus
extern "C" {
#endif
void tak_dpi_fit(const svBitVecVal *cset, const svBitVecVal *coords, int layers,
                 int majority, int missing, svBitVecVal *track_fields);
#ifdef __cplusplus
}
#endif

static void put_field(svBitVecVal *vec, unsigned lsb, unsigned width, uint64_t value)
{
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((value >> i) & 1)
      vec[bit / 32] |= 1u << (bit % 32);
    else
      vec[bit / 32] &= ~(1u << (bit % 32));
  }
}

void tak_dpi_fit(const svBitVecVal *cset, const svBitVecVal *coords, int layers,
                 int majority, int missing, svBitVecVal *track_fields)
{
  uint64_t words[24];
  int16_t x[8];
  tak_fit_result fit;
  int i;

  for (i = 0; i < 24; i++)
    words[i] = (uint64_t)cset[2 * i] | ((uint64_t)cset[2 * i + 1] << 32);
  for (i = 0; i < 8; i++)
    x[i] = (int16_t)((coords[i / 2] >> (16 * (i % 2))) & 0xFFFFu);

  tak_fit_ref(words, x, (unsigned)layers, majority, missing, &fit);

  for (i = 0; i < 8; i++)
    track_fields[i] = 0;
  for (i = 0; i < 5; i++)
    put_field(track_fields, 20 + 18 * i, 18, (uint64_t)(uint32_t)fit.p[i]);
  put_field(track_fields, 110, 24, fit.chi2);
  put_field(track_fields, 206, 16, (uint64_t)(uint32_t)fit.restored);
  put_field(track_fields, 234, 5, fit.psat);
  put_field(track_fields, 239, 1, fit.chi2_sat);
  put_field(track_fields, 240, 1, fit.rest_sat);
}
