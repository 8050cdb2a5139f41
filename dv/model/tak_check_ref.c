/* Check-pattern reference: the bank as a private event with exact superstrips */
#include "svdpi.h"
#include "tak_model.h"

#define PATTERNS 4096
#define LAYERS 8

#ifdef __cplusplus
extern "C" {
#endif
int tak_model_check(const svBitVecVal *check_words, int mask);
int tak_model_check_address(int index);
#ifdef __cplusplus
}
#endif

static int fired[PATTERNS];
static int fired_count;

int tak_check_ref(const uint32_t check_words[8], unsigned mask, int *addresses, int max)
{
  int address, l, count = 0;
  uint32_t words[LAYERS];

  mask &= 0xFFu;
  if (mask == 0)
    return 0;
  for (address = 0; address < PATTERNS; address++) {
    int match = 1;
    if (!tak_model_pattern(address, words))
      continue;
    for (l = 0; l < LAYERS && match; l++)
      if (((mask >> l) & 1) && (words[l] & 0xFFFFu) != (check_words[l] & 0xFFFFu))
        match = 0;
    if (!match)
      continue;
    if (count < max)
      addresses[count] = address;
    count++;
  }
  return count;
}

/* Check words packed as in CHECK_WORDk, 18 bits per layer at 18l */
int tak_model_check(const svBitVecVal *check_words, int mask)
{
  uint32_t words[LAYERS];
  int l, b;

  for (l = 0; l < LAYERS; l++) {
    words[l] = 0;
    for (b = 0; b < 18; b++) {
      unsigned bit = 18u * (unsigned)l + (unsigned)b;
      words[l] |= ((check_words[bit / 32] >> (bit % 32)) & 1u) << b;
    }
  }
  fired_count = tak_check_ref(words, (unsigned)mask, fired, PATTERNS);
  return fired_count;
}

int tak_model_check_address(int index)
{
  if (index < 0 || index >= fired_count || index >= PATTERNS)
    return -1;
  return fired[index];
}
