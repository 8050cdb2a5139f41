/* DPI-C entry points for the bank and copy upsets of the top-level testbench */
#include "svdpi.h"
#include "tak_model.h"

/* Verilator builds .c sources as C++, so the entry points need C linkage */
#ifdef __cplusplus
extern "C" {
#endif
void tak_dpi_set_pattern(int address, const svBitVecVal *word, int enable);
void tak_dpi_set_copy(int address, const svBitVecVal *word);
int tak_dpi_copy(int address, svBitVecVal *word);
#ifdef __cplusplus
}
#endif

/* Pattern words of 144 bits, layer l at [18l+17:18l] */
static void unpack_pattern(const svBitVecVal *word, uint32_t layers[8])
{
  int l, b;
  for (l = 0; l < 8; l++) {
    layers[l] = 0;
    for (b = 0; b < 18; b++) {
      unsigned bit = 18u * (unsigned)l + (unsigned)b;
      layers[l] |= ((word[bit / 32] >> (bit % 32)) & 1u) << b;
    }
  }
}

void tak_dpi_set_pattern(int address, const svBitVecVal *word, int enable)
{
  uint32_t layers[8];
  unpack_pattern(word, layers);
  tak_model_set_pattern(address, layers, enable);
}

void tak_dpi_set_copy(int address, const svBitVecVal *word)
{
  uint32_t layers[8];
  unpack_pattern(word, layers);
  tak_model_set_copy(address, layers);
}

int tak_dpi_copy(int address, svBitVecVal *word)
{
  uint32_t layers[8];
  int l, b, nonzero = tak_model_copy(address, layers);
  for (l = 0; l < 5; l++)
    word[l] = 0;
  for (l = 0; l < 8; l++) {
    for (b = 0; b < 18; b++) {
      unsigned bit = 18u * (unsigned)l + (unsigned)b;
      word[bit / 32] |= ((layers[l] >> b) & 1u) << (bit % 32);
    }
  }
  return nonzero;
}
