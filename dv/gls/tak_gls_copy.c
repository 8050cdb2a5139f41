/* Copy words of the netlist's pattern RAM, read and written for tb_tak_top by its macros */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"

/* Verilator builds .c sources as C++, so the entry points need C linkage */
#ifdef __cplusplus
extern "C" {
#endif
int tak_gls_copy_place(const char *scope);
int tak_gls_copy_poll(int place, int *line, svBitVecVal *word);
void tak_gls_copy_seen(int place, const svBitVecVal *word);
void tak_gls_copy_ask(int address, int deposit, const svBitVecVal *word);
int tak_gls_copy_take(svBitVecVal *word);
int tak_gls_copy_macros(void);
#ifdef __cplusplus
}
#endif

/* The 4096 x 144 copy: two rows of 2,048 lines, four columns of 39 bits */
#define LINES 2048
#define ROWS 2
#define COLUMNS 4
#define MACRO_WIDTH 39
#define WORD_WIDTH 144

static int asked_row = -1;
static int asked_line;
static int asked_deposit;
static uint64_t asked[COLUMNS];
static int answered[COLUMNS];
static uint64_t answers[COLUMNS];
static int macros;

static int index_after(const char *scope, const char *key)
{
  const char *at = strstr(scope, key);
  return at ? atoi(at + strlen(key)) : -1;
}

static uint64_t get_bits(const svBitVecVal *vec, unsigned lsb, unsigned width)
{
  uint64_t value = 0;
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint64_t)((vec[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static void put_bits(svBitVecVal *vec, unsigned lsb, unsigned width, uint64_t value)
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

static unsigned column_width(int column)
{
  unsigned lsb = (unsigned)column * MACRO_WIDTH;
  return lsb + MACRO_WIDTH > WORD_WIDTH ? WORD_WIDTH - lsb : MACRO_WIDTH;
}

/* Every fakeram7_2048x39 asks once. Only those of the pattern copy get a place. */
int tak_gls_copy_place(const char *scope)
{
  int row, column;
  if (!strstr(scope, "u_pattern_ram."))
    return -1;
  row = index_after(scope, "g_row[");
  column = index_after(scope, "g_col[");
  if (row < 0 || row >= ROWS || column < 0 || column >= COLUMNS)
    return -1;
  macros++;
  return row * COLUMNS + column;
}

/* 0 when nothing is asked of this macro, 1 for a read, 2 for a write of word */
int tak_gls_copy_poll(int place, int *line, svBitVecVal *word)
{
  if (place / COLUMNS != asked_row)
    return 0;
  *line = asked_line;
  put_bits(word, 0, MACRO_WIDTH, asked[place % COLUMNS]);
  return asked_deposit ? 2 : 1;
}

void tak_gls_copy_seen(int place, const svBitVecVal *word)
{
  answered[place % COLUMNS] = 1;
  answers[place % COLUMNS] = get_bits(word, 0, MACRO_WIDTH);
}

void tak_gls_copy_ask(int address, int deposit, const svBitVecVal *word)
{
  int column;
  asked_row = address / LINES;
  asked_line = address % LINES;
  asked_deposit = deposit;
  for (column = 0; column < COLUMNS; column++) {
    asked[column] = get_bits(word, (unsigned)column * MACRO_WIDTH, column_width(column));
    answered[column] = 0;
  }
}

/* The word the columns gave, and how many of them answered */
int tak_gls_copy_take(svBitVecVal *word)
{
  int column, count = 0;
  for (column = 0; column < COLUMNS; column++) {
    if (!answered[column])
      continue;
    count++;
    put_bits(word, (unsigned)column * MACRO_WIDTH, column_width(column), answers[column]);
  }
  asked_row = -1;
  return count;
}

int tak_gls_copy_macros(void)
{
  return macros;
}
